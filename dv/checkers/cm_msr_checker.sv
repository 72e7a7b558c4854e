// ============================================================================
// cm_msr_checker.sv : window count, schedule and run assertions for cm_msr
// ============================================================================

// The checker reads only some fields of the trigger line, the status and
// the read port
/* verilator lint_off UNUSEDSIGNAL */
module cm_msr_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN      = NUM_CHANNELS,
    parameter int unsigned HISTORY_WORDS = MSR_HISTORY_WORDS,
    parameter int unsigned DELTA         = 16,
    parameter int unsigned ADDR_W        = $clog2(HISTORY_WORDS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [NUM_CHAN-1:0] rel_msr_neutron_i,
    input logic         [NUM_CHAN-1:0] rel_msr_gamma_i,
    input logic         [NUM_CHAN-1:0] rel_msr_pileup_i,
    input logic         [NUM_CHAN-1:0] rel_msr_saturated_i,
    input msr_cfg_t                    regs_msr_cfg_i,
    input msr_command_t                regs_msr_command_i,
    input msr_read_t                   regs_msr_read_i,
    input msr_rdata_t                  msr_regs_rdata_o,
    input msr_status_t                 msr_regs_status_o,

    input logic [2:0] run_state_q,
    input logic       start_accept,
    input logic       clear_accept,

    input logic                                     history_start,
    input logic                                     history_run,
    input logic [  MSR_EVENT_W-1:0]                 history_events,
    input logic [              2:0]                 frame_slot,
    input logic                                     history_write,
    input logic [       ADDR_W-1:0]                 history_write_addr,
    input logic [              3:0]                 tap_read,
    input logic [              3:0][  ADDR_W-1:0]   tap_addr,
    input logic [              3:0]                 tap_live,
    input logic [              3:0][MSR_EVENT_W-1:0] tap_events,
    input logic                                     ram_enable,
    input logic [       ADDR_W-1:0]                 ram_addr,

    input logic [DELTA*(MSR_EVENT_W+1)-1:0] trigger_line,
    input logic                             edge_counted,
    input logic                             group_counted,
    input logic                             trigger_counted,
    input logic [         MSR_EVENT_W-1:0]  trigger_events,
    input logic [        MSR_WINDOW_W-1:0]  window_ra,
    input logic [        MSR_WINDOW_W-1:0]  window_a,
    input logic                             update_valid,
    input logic                             bin_update,

    input logic bins_ra_clearing,
    input logic bins_a_clearing,
    input logic bins_ra_busy,
    input logic bins_a_busy,
    input logic bins_ra_sweep,
    input logic bins_a_sweep,
    input logic [MSR_BIN_W-1:0] bins_ra_sweep_bin,
    input logic [MSR_BIN_W-1:0] bins_a_sweep_bin,
    input logic bins_ra_update_write,
    input logic bins_a_update_write,
`ifdef FORMAL
    input logic                                                command_start,
    input logic [                                 MSR_DELAY_W:0] run_phase,
    input logic [                                  NUM_CHAN-1:0] event_bits,
    input logic [                               MSR_EVENT_W-1:0] group_sum,
    input logic [(MSR_EDGES_PER_WORD-1)*MSR_EVENT_W-1:0]         assembly,
    input logic [    MSR_EDGES_PER_WORD*MSR_EVENT_W-1:0]         ram_rdata,
    input logic [    MSR_EDGES_PER_WORD*MSR_EVENT_W-1:0]         ram_words    [HISTORY_WORDS],
    input logic [3:0][$clog2(DELTA+(1<<MSR_DELAY_W)+(1<<MSR_GATE_W)-1)-1:0] tap_countdown,
    input logic [3:0]                                            tap_fetch,
    input logic [3:0]                                            tap_return,
    input logic [3:0][                                      2:0] tap_position,
    input logic [3:0][MSR_EDGES_PER_WORD*MSR_EVENT_W-1:0]        tap_next,
    input logic [3:0][MSR_EDGES_PER_WORD*MSR_EVENT_W-1:0]        tap_word,
`endif
    input logic totals_busy
);

  localparam int unsigned TAPS = 4;
  localparam int unsigned WORD_EDGES = MSR_EDGES_PER_WORD;
  localparam int unsigned HISTORY_EDGES = WORD_EDGES * HISTORY_WORDS;
  localparam int unsigned EDGE_W = MSR_EVENT_W + 1;
  localparam bit DIRECT_SUM = WORD_EDGES * HISTORY_WORDS <= 128;
  localparam int unsigned INDEX_W = DIRECT_SUM ? 10 : 32;
  localparam int unsigned GATE_SUM_W = MSR_WINDOW_W + 2;
  localparam int unsigned PORT_LATENCY = 3;
  localparam int unsigned TRIGGER_LAG = DELTA + 1;
  localparam int unsigned READ_BOUND = 64;
  localparam int unsigned STROBE_SPACING = 17;

  // Reduced histories keep the last edges in a shift register and sum the
  // gates over it directly. The full history keeps a circular buffer of its
  // own with running gate sums, because a direct sum over 12,000 edges every
  // cycle would stall the simulation.
  localparam int unsigned SHIFT_EDGES = DELTA + HISTORY_EDGES;
  localparam int unsigned RING_EDGES = 1 << $clog2(HISTORY_EDGES + DELTA + 1);
  localparam int unsigned RING_W = $clog2(RING_EDGES);

  localparam logic [2:0] RUN_IDLE = 3'd0;
  localparam logic [2:0] RUN_CLEARING = 3'd1;
  localparam logic [2:0] RUN_FILLING = 3'd2;
  localparam logic [2:0] RUN_COUNTING = 3'd3;
  localparam logic [2:0] RUN_DRAINING = 3'd4;

  typedef logic [MSR_EVENT_W-1:0] count_t;
  typedef logic [GATE_SUM_W-1:0] sum_t;

  // ==========================================================================
  // Events at the ports
  // ==========================================================================
  count_t port_events;

  always_comb begin
    port_events = '0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (regs_msr_cfg_i.channels[ch] &&
          ((regs_msr_cfg_i.classes[CLASS_GAMMA] && rel_msr_gamma_i[ch]) ||
           (regs_msr_cfg_i.classes[CLASS_NEUTRON] && rel_msr_neutron_i[ch]) ||
           (regs_msr_cfg_i.classes[CLASS_PILEUP] && rel_msr_pileup_i[ch]) ||
           (regs_msr_cfg_i.classes[CLASS_SATURATED] && rel_msr_saturated_i[ch]))) begin
        port_events = port_events + 1'b1;
      end
    end
  end

  count_t [PORT_LATENCY-1:0] port_line_q;
  logic   [PORT_LATENCY-1:0] start_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_line_q  <= '0;
      start_line_q <= '0;
    end else begin
      port_line_q  <= {port_line_q[PORT_LATENCY-2:0], port_events};
      start_line_q <= {start_line_q[PORT_LATENCY-2:0], start_accept};
    end
  end

  // ==========================================================================
  // Edges of the run
  // ==========================================================================
  // run_index_q is the index in the run of the edge now at the history input,
  // edge n0 having index 0
  logic                 in_run_q;
  logic [INDEX_W-1:0]   run_index_q;
  logic [INDEX_W-1:0]   trigger_index;
  logic                 trigger_in_run;
  logic [INDEX_W-1:0]   fill_edges;

  // A reduced history counts the index up to 2 HALF_EDGES - 1 and then
  // repeats its upper half. The writer and every tap repeat with a period of
  // HALF_EDGES, and every gate lies below it, so the proof needs no wider
  // counter.
  localparam int unsigned HALF_EDGES = 2 * HISTORY_EDGES;
  localparam logic [INDEX_W-1:0] CYCLE_LAST = DIRECT_SUM ? INDEX_W'(2 * HALF_EDGES - 1) : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_run_q    <= 1'b0;
      run_index_q <= '0;
    end else if (history_start) begin
      in_run_q    <= 1'b1;
      run_index_q <= '0;
    end else if (!history_run) begin
      in_run_q <= 1'b0;
    end else if (in_run_q && run_index_q == CYCLE_LAST) begin
      run_index_q <= DIRECT_SUM ? INDEX_W'(HALF_EDGES) : run_index_q;
    end else if (in_run_q) begin
      run_index_q <= run_index_q + 1'b1;
    end
  end

  assign trigger_in_run = in_run_q && run_index_q >= INDEX_W'(TRIGGER_LAG);
  assign trigger_index  = run_index_q - INDEX_W'(TRIGGER_LAG);
  assign fill_edges     = INDEX_W'(regs_msr_cfg_i.delay) + INDEX_W'(regs_msr_cfg_i.gate);

  // ==========================================================================
  // Shadow of the gates
  // ==========================================================================
  // shadow_ra and shadow_a are the gate sums of the edge in the trigger
  // register, counted from the events that entered the history in this run
  sum_t shadow_ra;
  sum_t shadow_a;

  if (DIRECT_SUM) begin : g_direct
    // edge_age_q[k] holds the edge that entered k + 1 cycles ago
    count_t [SHIFT_EDGES-1:0] edge_age_q;
    sum_t                     sum_ra;
    sum_t                     sum_a;
    int unsigned              ra_first;
    int unsigned              a_first;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_age_q <= '0;
      end else if (history_start) begin
        edge_age_q <= '0;
      end else if (in_run_q) begin
        edge_age_q <= {edge_age_q[SHIFT_EDGES-2:0], history_events};
      end
    end

    assign ra_first = DELTA + int'(regs_msr_cfg_i.predelay);
    assign a_first  = DELTA + int'(regs_msr_cfg_i.delay);

    always_comb begin
      sum_ra = '0;
      sum_a  = '0;
      for (int age = 0; age < SHIFT_EDGES; age++) begin
        if (age >= ra_first && age < ra_first + int'(regs_msr_cfg_i.gate)) begin
          sum_ra = sum_ra + sum_t'(edge_age_q[age]);
        end
        if (age >= a_first && age < a_first + int'(regs_msr_cfg_i.gate)) begin
          sum_a = sum_a + sum_t'(edge_age_q[age]);
        end
      end
    end

    assign shadow_ra = sum_ra;
    assign shadow_a  = sum_a;

  end else begin : g_running
    count_t                   edge_ring_q[RING_EDGES];
    sum_t                     sum_ra_q;
    sum_t                     sum_a_q;
    count_t                   ra_enter;
    count_t                   ra_leave;
    count_t                   a_enter;
    count_t                   a_leave;

    function automatic count_t edge_at(input logic [INDEX_W-1:0] back);
      if (back == '0 || back > run_index_q) return '0;
      return edge_ring_q[RING_W'(run_index_q - back)];
    endfunction

    assign ra_enter = edge_at(INDEX_W'(DELTA) + INDEX_W'(regs_msr_cfg_i.predelay));
    assign ra_leave = edge_at(INDEX_W'(DELTA) + INDEX_W'(regs_msr_cfg_i.predelay) +
                              INDEX_W'(regs_msr_cfg_i.gate));
    assign a_enter  = edge_at(INDEX_W'(DELTA) + INDEX_W'(regs_msr_cfg_i.delay));
    assign a_leave  = edge_at(INDEX_W'(DELTA) + INDEX_W'(regs_msr_cfg_i.delay) +
                              INDEX_W'(regs_msr_cfg_i.gate));

    always_ff @(posedge clk_i) begin
      if (in_run_q) begin
        edge_ring_q[RING_W'(run_index_q)] <= history_events;
      end
    end

    // The enter and leave edges are those of the run edge that the trigger
    // register takes at this clock
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_ra_q <= '0;
        sum_a_q  <= '0;
      end else if (history_start) begin
        sum_ra_q <= '0;
        sum_a_q  <= '0;
      end else if (in_run_q) begin
        sum_ra_q <= sum_ra_q + sum_t'(ra_enter) - sum_t'(ra_leave);
        sum_a_q  <= sum_a_q + sum_t'(a_enter) - sum_t'(a_leave);
      end
    end

    assign shadow_ra = sum_ra_q;
    assign shadow_a  = sum_a_q;
  end

  // ==========================================================================
  // Words written in this run
  // ==========================================================================
  logic [HISTORY_WORDS-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (history_start) begin
      written_q <= '0;
    end else if (history_write) begin
      written_q[history_write_addr] <= 1'b1;
    end
  end

  // ==========================================================================
  // Updates in flight and the sweep
  // ==========================================================================
  logic line_counted;
  logic pipe_counted;

  always_comb begin
    line_counted = 1'b0;
    for (int stage = 0; stage < DELTA; stage++) begin
      line_counted = line_counted | trigger_line[stage*EDGE_W+EDGE_W-1];
    end
  end

  assign pipe_counted = group_counted || edge_counted || line_counted || trigger_counted ||
                        update_valid || bin_update;

  logic [MSR_BINS-1:0] swept_ra_q;
  logic [MSR_BINS-1:0] swept_a_q;

  // ==========================================================================
  // Read requests
  // ==========================================================================
  logic                     read_open_q;
  logic [$clog2(READ_BOUND):0] read_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= 1'b0;
      read_wait_q <= '0;
    end else if (regs_msr_read_i.valid) begin
      read_open_q <= 1'b1;
      read_wait_q <= '0;
    end else if (msr_regs_rdata_o.valid) begin
      read_open_q <= 1'b0;
    end else if (read_open_q && read_wait_q != '1) begin
      read_wait_q <= read_wait_q + 1'b1;
    end
  end

  // The read bound rests on the dead time of the channels, which keeps the
  // strobes of one channel 17 edges apart. A unit bench may drive them closer,
  // and a read that waits through such strobes is not held to the bound.
  logic [NUM_CHAN-1:0]      port_strobe;
  logic [NUM_CHAN-1:0][4:0] strobe_age_q;
  logic                     strobes_dense;
  logic                     read_dense_q;

  assign port_strobe = rel_msr_neutron_i | rel_msr_gamma_i | rel_msr_pileup_i | rel_msr_saturated_i;

  always_comb begin
    strobes_dense = 1'b0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (port_strobe[ch] && int'(strobe_age_q[ch]) < STROBE_SPACING) strobes_dense = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_age_q <= '1;
      read_dense_q <= 1'b0;
    end else begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        if (port_strobe[ch]) strobe_age_q[ch] <= 5'd1;
        else if (strobe_age_q[ch] != '1) strobe_age_q[ch] <= strobe_age_q[ch] + 1'b1;
      end
      if (regs_msr_read_i.valid) read_dense_q <= strobes_dense;
      else if (strobes_dense) read_dense_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Window arithmetic
  // ==========================================================================
  logic [MSR_WINDOW_W:0] ra_gain;
  logic [MSR_WINDOW_W:0] a_gain;

  assign ra_gain = (MSR_WINDOW_W + 1)'(window_ra) + (MSR_WINDOW_W + 1)'(tap_events[0]);
  assign a_gain  = (MSR_WINDOW_W + 1)'(window_a) + (MSR_WINDOW_W + 1)'(tap_events[2]);

  logic window_ra_exact;
  logic window_a_exact;
  logic window_ra_floor;
  logic window_a_floor;
  logic counted_after_fill;

  assign window_ra_exact    = !in_run_q || sum_t'(window_ra) == shadow_ra;
  assign window_a_exact     = !in_run_q || sum_t'(window_a) == shadow_a;
  assign window_ra_floor    = history_start || ra_gain >= (MSR_WINDOW_W + 1)'(tap_events[1]);
  assign window_a_floor     = history_start || a_gain >= (MSR_WINDOW_W + 1)'(tap_events[3]);
  assign counted_after_fill = !trigger_counted || (trigger_in_run && trigger_index >= fill_edges);

  logic ram_one_request;
  logic ram_address;
  logic [TAPS-1:0] tap_read_written;

  assign ram_one_request = $countones({history_write, tap_read}) <= 1;
  assign ram_address = (!history_write || (ram_enable && ram_addr == history_write_addr)) &&
                       (!tap_read[0] || (ram_enable && ram_addr == tap_addr[0])) &&
                       (!tap_read[1] || (ram_enable && ram_addr == tap_addr[1])) &&
                       (!tap_read[2] || (ram_enable && ram_addr == tap_addr[2])) &&
                       (!tap_read[3] || (ram_enable && ram_addr == tap_addr[3]));

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_written
    assign tap_read_written[tap] = !tap_read[tap] || (!history_start && written_q[tap_addr[tap]]);
  end

`ifdef FORMAL
  // ==========================================================================
  // Proof environment
  // ==========================================================================
  // Reset is asserted in the first cycle only. The configuration changes
  // only between two idle cycles, and keeps the gates inside the reduced
  // history. cm_regs gives no start or clear while busy.
  logic     first_q = 1'b1;
  msr_cfg_t cfg_q;
  logic     was_idle_q;

  always_ff @(posedge clk_i) begin
    first_q    <= 1'b0;
    cfg_q      <= regs_msr_cfg_i;
    was_idle_q <= run_state_q == RUN_IDLE;
  end

  // cm_regs takes a configuration write at the edge that completes it, and
  // refuses it while busy, so the first idle cycle after a run still sees
  // the configuration of the run. The last window check of a run falls in
  // that cycle.
  always_comb begin
    assume (rst_ni == !first_q);
    if (!first_q && (run_state_q != RUN_IDLE || !was_idle_q)) assume (regs_msr_cfg_i == cfg_q);
    assume (regs_msr_cfg_i.gate != '0);
    assume (int'(regs_msr_cfg_i.delay) >=
            int'(regs_msr_cfg_i.predelay) + int'(regs_msr_cfg_i.gate));
    assume (DELTA + int'(regs_msr_cfg_i.delay) + int'(regs_msr_cfg_i.gate) <= HISTORY_EDGES);
    assume ($countones({regs_msr_command_i.start, regs_msr_command_i.stop,
                        regs_msr_command_i.clear}) <= 1);
    if (run_state_q != RUN_IDLE) begin
      assume (!regs_msr_command_i.start && !regs_msr_command_i.clear);
    end
    assume (!regs_msr_read_i.valid);
  end

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  // Each is one boolean, sampled at every clock edge out of reset
  ap_window_ra_exact :
  assert property (@(posedge clk_i) !rst_ni || window_ra_exact);
  ap_window_a_exact :
  assert property (@(posedge clk_i) !rst_ni || window_a_exact);
  ap_window_ra_floor :
  assert property (@(posedge clk_i) !rst_ni || window_ra_floor);
  ap_window_a_floor :
  assert property (@(posedge clk_i) !rst_ni || window_a_floor);
  ap_counted_after_fill :
  assert property (@(posedge clk_i) !rst_ni || counted_after_fill);
  ap_ram_one_request :
  assert property (@(posedge clk_i) !rst_ni || ram_one_request);
  ap_ram_address :
  assert property (@(posedge clk_i) !rst_ni || ram_address);
  ap_tap_read_written :
  assert property (@(posedge clk_i) !rst_ni || &tap_read_written);
  ap_history_events :
  assert property (@(posedge clk_i) !rst_ni || !in_run_q ||
                   history_events == port_line_q[PORT_LATENCY-1]);
  ap_history_start :
  assert property (@(posedge clk_i) !rst_ni || history_start == start_line_q[1]);

  // ==========================================================================
  // Induction helpers
  // ==========================================================================
  // Each ties registers of the run state or the history to the run index and
  // the shadow, so that the window counts close by induction. They are
  // asserted, and so proved, not assumed.
  if (DIRECT_SUM) begin : g_induction
    localparam int unsigned FETCH_LEAD = WORD_EDGES + 1;
    localparam int unsigned WORD_W = WORD_EDGES * MSR_EVENT_W;
    localparam int unsigned LAG_W = $bits(tap_countdown[0]);
    localparam int unsigned DRAIN_LAST = MSR_DRAIN - 1;
    localparam int unsigned COUNTED_STAGES = DELTA + 3;

    typedef logic [INDEX_W-1:0] index_t;
    typedef logic [MSR_DELAY_W:0] phase_t;

    if ((HISTORY_WORDS & (HISTORY_WORDS - 1)) != 0) begin : gen_depth_error
      $error("cm_msr_checker: the proof needs a power-of-two HISTORY_WORDS, not %0d", HISTORY_WORDS);
    end

    // Remainder and quotient by the word length, by restoring subtraction
    function automatic index_t word_remainder(input index_t value);
      index_t rest;
      rest = value;
      for (int step = INDEX_W - 3; step >= 0; step--) begin
        if (rest >= index_t'(WORD_EDGES << step)) rest = rest - index_t'(WORD_EDGES << step);
      end
      return rest;
    endfunction

    function automatic index_t word_quotient(input index_t value);
      index_t rest;
      index_t quotient;
      rest     = value;
      quotient = '0;
      for (int step = INDEX_W - 3; step >= 0; step--) begin
        if (rest >= index_t'(WORD_EDGES << step)) begin
          rest     = rest - index_t'(WORD_EDGES << step);
          quotient = quotient | index_t'(1 << step);
        end
      end
      return quotient;
    endfunction

    // Shadow edge at an age, 0 past the shift register
    function automatic count_t aged(input count_t [SHIFT_EDGES-1:0] ages, input index_t age);
      return (age < index_t'(SHIFT_EDGES)) ? ages[age] : '0;
    endfunction

    function automatic count_t element(input logic [WORD_W-1:0] word, input int unsigned index);
      return word[index*MSR_EVENT_W+:MSR_EVENT_W];
    endfunction

    // Run index, frame and lags
    index_t                 run_index;
    index_t                 slot;
    index_t                 fill;
    phase_t                 fill_last;
    index_t [TAPS-1:0]      tap_lag;
    index_t [TAPS-1:0]      first_read;
    index_t [TAPS-1:0]      read_offset;
    count_t [SHIFT_EDGES-1:0] ages;

    assign run_index = run_index_q;
    assign slot      = index_t'(frame_slot);
    assign fill      = fill_edges;
    assign fill_last = phase_t'(regs_msr_cfg_i.delay) + phase_t'(regs_msr_cfg_i.gate) - 1'b1;
    assign ages      = g_direct.edge_age_q;

    assign tap_lag[0] = index_t'(DELTA) + index_t'(regs_msr_cfg_i.predelay);
    assign tap_lag[1] = tap_lag[0] + index_t'(regs_msr_cfg_i.gate);
    assign tap_lag[2] = index_t'(DELTA) + index_t'(regs_msr_cfg_i.delay);
    assign tap_lag[3] = tap_lag[2] + index_t'(regs_msr_cfg_i.gate);

    // A tap reads first in its own slot at or after its lag less the fetch
    // lead, and then once a frame, read_offset words behind the writer
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_first_read
      assign first_read[tap] = tap_lag[tap] - index_t'(FETCH_LEAD) +
          word_remainder(index_t'(tap + 1 + 9 * WORD_EDGES) - tap_lag[tap]);
      assign read_offset[tap] = word_quotient(first_read[tap]);
    end

    // Command line and popcount
    logic command_line;
    logic popcount_line;

    assign command_line  = start_line_q[0] == command_start && start_line_q[1] == history_start;
    assign popcount_line = port_line_q[0] == count_t'($countones(event_bits)) &&
                           port_line_q[1] == group_sum && port_line_q[2] == history_events;

    // Run state against the run index
    logic run_shape;
    logic run_start;
    logic run_fill;
    logic run_count;
    logic run_history;

    assign run_shape = run_state_q <= RUN_DRAINING &&
        (run_state_q != RUN_CLEARING || run_phase <= phase_t'(MSR_SWEEP)) &&
        (run_state_q != RUN_DRAINING || run_phase <= phase_t'(DRAIN_LAST)) &&
        (run_state_q != RUN_FILLING || run_phase <= fill_last) &&
        run_index <= CYCLE_LAST;
    assign run_start =
        (!command_start || (run_state_q == RUN_FILLING && run_phase == fill_last &&
                            !history_start && !in_run_q)) &&
        (!history_start || (!in_run_q && !command_start &&
                            ((run_state_q == RUN_FILLING && run_phase == fill_last - 1'b1) ||
                             (run_state_q == RUN_DRAINING && run_phase == phase_t'(DRAIN_LAST)))));
    assign run_fill = !in_run_q || run_state_q != RUN_FILLING ||
                      phase_t'(run_index) + 2'd2 + run_phase == fill_last;
    assign run_count = !in_run_q || run_state_q != RUN_COUNTING || run_index + 2'd2 >= fill;
    assign run_history =
        (!in_run_q || (run_state_q != RUN_CLEARING && !command_start && !history_start)) &&
        (in_run_q || command_start || history_start ||
         run_state_q == RUN_IDLE || run_state_q == RUN_CLEARING);

    // Counted flags of the pipeline. Stage j holds the run state of j edges
    // ago, so its flag is set only for an edge of the counting period.
    logic [COUNTED_STAGES:1] stage_counted;
    logic                   counted_stages;

    assign stage_counted[1] = group_counted;
    assign stage_counted[2] = edge_counted;
    for (genvar stage = 0; stage < DELTA; stage++) begin : g_stage
      assign stage_counted[stage+3] = trigger_line[stage*EDGE_W+EDGE_W-1];
    end
    assign stage_counted[COUNTED_STAGES] = trigger_counted;

    always_comb begin
      counted_stages = 1'b1;
      for (int stage = 1; stage <= COUNTED_STAGES; stage++) begin
        if (stage_counted[stage] &&
            !(in_run_q && (run_state_q == RUN_COUNTING || run_state_q == RUN_DRAINING) &&
              run_index + 2'd2 >= fill + index_t'(stage) &&
              !(run_state_q == RUN_DRAINING &&
                phase_t'(stage) + run_phase <= phase_t'(DRAIN_LAST)))) begin
          counted_stages = 1'b0;
        end
      end
    end

    // Writer, assembly word and RAM words
    logic frame;
    logic assembled;
    logic memory;

    always_comb begin
      frame = slot == word_remainder(run_index) &&
              history_write_addr == ADDR_W'(word_quotient(run_index));
      for (int word = 0; word < HISTORY_WORDS; word++) begin
        if (written_q[word] != (run_index >= index_t'(WORD_EDGES * word + WORD_EDGES))) begin
          frame = 1'b0;
        end
      end
      for (int age = 0; age < SHIFT_EDGES; age++) begin
        if (index_t'(age) >= run_index && ages[age] != '0) frame = 1'b0;
      end
      frame = !in_run_q || frame;
    end

    always_comb begin
      assembled = 1'b1;
      for (int index = 0; index < WORD_EDGES - 1; index++) begin
        if (index_t'(index) + slot >= index_t'(WORD_EDGES - 1) &&
            assembly[index*MSR_EVENT_W+:MSR_EVENT_W] != ages[WORD_EDGES-2-index]) begin
          assembled = 1'b0;
        end
      end
      assembled = !in_run_q || assembled;
    end

    // The word at address a was written d + 1 words ago, d counted back from
    // the word being assembled
`ifdef MSR_FIXED_GATES
    // With the gates fixed, the words are taken by their distance behind the
    // writer and the frame slot is split into its seven values. Every shadow
    // look-up is then at a constant age, which keeps the induction step small.
    always_comb begin
      logic [ADDR_W-1:0] word;
      memory = 1'b1;
      for (int back = 0; back < HISTORY_WORDS; back++) begin
        word = history_write_addr - 1'b1 - ADDR_W'(back);
        for (int at = 0; at < WORD_EDGES; at++) begin
          for (int index = 0; index < WORD_EDGES; index++) begin
            if (slot == index_t'(at) && written_q[word] &&
                element(ram_words[word], index) !=
                aged(ages, index_t'(at + WORD_EDGES - 1 + WORD_EDGES * back - index))) begin
              memory = 1'b0;
            end
          end
        end
      end
      memory = !in_run_q || memory;
    end
`else
    always_comb begin
      logic [ADDR_W-1:0] back;
      memory = 1'b1;
      for (int word = 0; word < HISTORY_WORDS; word++) begin
        back = history_write_addr - 1'b1 - ADDR_W'(word);
        for (int index = 0; index < WORD_EDGES; index++) begin
          if (written_q[word] &&
              element(ram_words[word], index) !=
              aged(ages, slot + index_t'(WORD_EDGES - 1) + index_t'(WORD_EDGES) * index_t'(back) -
                   index_t'(index))) begin
            memory = 1'b0;
          end
        end
      end
      memory = !in_run_q || memory;
    end
`endif

    // Taps
    logic [TAPS-1:0] tap_flags;
    logic [TAPS-1:0] tap_count;
    logic [TAPS-1:0] tap_address;
    logic [TAPS-1:0] tap_buffer;

    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      index_t lag;
      index_t first;
      index_t phase;

      assign lag   = tap_lag[tap];
      assign first = first_read[tap];
      assign phase = word_remainder(slot + index_t'(WORD_EDGES - tap));

      assign tap_flags[tap] = in_run_q ?
          (tap_fetch[tap] == (run_index + index_t'(FETCH_LEAD) >= lag) &&
           tap_live[tap] == (run_index >= lag) &&
           tap_return[tap] == (run_index >= first + 1'b1 && phase == index_t'(1))) :
          (!tap_fetch[tap] && !tap_live[tap] && !tap_return[tap]);

      assign tap_count[tap] = !in_run_q ||
          (tap_live[tap] ? 3'(word_remainder(run_index - lag)) == tap_position[tap] :
                           (tap_position[tap] == '0 &&
                            tap_countdown[tap] == LAG_W'(lag) - LAG_W'(run_index)));

      assign tap_address[tap] = !in_run_q ||
          tap_addr[tap] == (tap_fetch[tap] ?
                            history_write_addr - ADDR_W'(read_offset[tap]) +
                            ADDR_W'(slot > index_t'(tap)) : '0);

      // A returning word is read_offset words old, next_q holds the last
      // returned word and word_q the word being shifted out
      always_comb begin
        tap_buffer[tap] = 1'b1;
        for (int index = 0; index < WORD_EDGES; index++) begin
          if (tap_return[tap] &&
              element(ram_rdata, index) != aged(ages, first - index_t'(index))) begin
            tap_buffer[tap] = 1'b0;
          end
`ifdef MSR_FIXED_GATES
          for (int at = 0; at < WORD_EDGES; at++) begin
            if (slot == index_t'(at) && run_index >= first + 2'd2 &&
                element(tap_next[tap], index) !=
                aged(ages, first + 1'b1 + index_t'((at + 2 * WORD_EDGES - 2 - tap) % WORD_EDGES) -
                     index_t'(index))) begin
              tap_buffer[tap] = 1'b0;
            end
          end
`else
          if (run_index >= first + 2'd2 &&
              element(tap_next[tap], index) !=
              aged(ages, first + 1'b1 + word_remainder(phase + index_t'(WORD_EDGES - 2)) -
                   index_t'(index))) begin
            tap_buffer[tap] = 1'b0;
          end
`endif
          if (tap_live[tap] && index + int'(tap_position[tap]) < WORD_EDGES &&
              element(tap_word[tap], index) != aged(ages, lag - 1'b1 - index_t'(index))) begin
            tap_buffer[tap] = 1'b0;
          end
        end
        tap_buffer[tap] = !in_run_q || tap_buffer[tap];
      end
    end

    ah_command_line :
    assert property (@(posedge clk_i) !rst_ni || command_line);
    ah_popcount_line :
    assert property (@(posedge clk_i) !rst_ni || popcount_line);
    ah_run_shape :
    assert property (@(posedge clk_i) !rst_ni || run_shape);
    ah_run_start :
    assert property (@(posedge clk_i) !rst_ni || run_start);
    ah_run_fill :
    assert property (@(posedge clk_i) !rst_ni || run_fill);
    ah_run_count :
    assert property (@(posedge clk_i) !rst_ni || run_count);
    ah_run_history :
    assert property (@(posedge clk_i) !rst_ni || run_history);
    ah_counted_stages :
    assert property (@(posedge clk_i) !rst_ni || counted_stages);
    ah_frame :
    assert property (@(posedge clk_i) !rst_ni || frame);
    ah_assembly :
    assert property (@(posedge clk_i) !rst_ni || assembled);
    ah_memory :
    assert property (@(posedge clk_i) !rst_ni || memory);
    ah_tap_flags :
    assert property (@(posedge clk_i) !rst_ni || &tap_flags);
    ah_tap_count :
    assert property (@(posedge clk_i) !rst_ni || &tap_count);
    ah_tap_address :
    assert property (@(posedge clk_i) !rst_ni || &tap_address);
    ah_tap_buffer :
    assert property (@(posedge clk_i) !rst_ni || &tap_buffer);
  end

`else
  // ==========================================================================
  // Commands and configuration
  // ==========================================================================
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert_one_command :
  assert property ($onehot0({regs_msr_command_i.start, regs_msr_command_i.stop,
                             regs_msr_command_i.clear}));

  assert_no_start_while_busy :
  assert property (regs_msr_command_i.start |-> run_state_q == RUN_IDLE);

  assert_no_clear_while_busy :
  assert property (regs_msr_command_i.clear |-> run_state_q == RUN_IDLE);

  assert_config_stable_while_busy :
  assert property (run_state_q != RUN_IDLE |-> $stable(regs_msr_cfg_i));

  assert_gates_in_range :
  assert property (start_accept |-> regs_msr_cfg_i.gate != '0 &&
      int'(regs_msr_cfg_i.delay) >= int'(regs_msr_cfg_i.predelay) + int'(regs_msr_cfg_i.gate));

  assert_status_state :
  assert property (msr_regs_status_o.busy == (run_state_q != RUN_IDLE) &&
                   msr_regs_status_o.clearing == (run_state_q == RUN_CLEARING) &&
                   msr_regs_status_o.filling == (run_state_q == RUN_FILLING) &&
                   msr_regs_status_o.counting == (run_state_q == RUN_COUNTING) &&
                   msr_regs_status_o.draining == (run_state_q == RUN_DRAINING));

  // ==========================================================================
  // History input
  // ==========================================================================
  assert_history_start :
  assert property (history_start == start_line_q[1]);

  assert_history_events :
  assert property (in_run_q |-> history_events == port_line_q[PORT_LATENCY-1]);

  // ==========================================================================
  // History memory schedule
  // ==========================================================================
  assert_ram_one_request :
  assert property (ram_one_request);

  assert_ram_address :
  assert property (ram_address);

  assert_tap_read_written :
  assert property (&tap_read_written);

  assert_write_in_write_slot :
  assert property (history_write |-> frame_slot == 3'(WORD_EDGES - 1));

  // ==========================================================================
  // Window counts
  // ==========================================================================
  assert_window_ra_floor :
  assert property (window_ra_floor);

  assert_window_a_floor :
  assert property (window_a_floor);

  assert_window_ra_exact :
  assert property (window_ra_exact);

  assert_window_a_exact :
  assert property (window_a_exact);

  assert_window_ra_bound :
  assert property (int'(window_ra) <= NUM_CHAN * int'(regs_msr_cfg_i.gate) || !in_run_q);

  assert_counted_after_fill :
  assert property (counted_after_fill);

  assert_first_counted_at_fill_end :
  assert property (trigger_counted && !$past(trigger_counted) |-> trigger_index == fill_edges);

  assert_counted_trigger_events :
  assert property (trigger_counted |-> trigger_in_run);

  // ==========================================================================
  // Updates and the end of a run
  // ==========================================================================
  assert_idle_quiet :
  assert property (run_state_q == RUN_IDLE |->
      !pipe_counted && !bins_ra_busy && !bins_a_busy && !totals_busy);

  assert_counted_only_in_run :
  assert property (trigger_counted |-> run_state_q == RUN_COUNTING || run_state_q == RUN_DRAINING);

  // ==========================================================================
  // Clear sweep
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_ra_q <= '0;
      swept_a_q  <= '0;
    end else begin
      if (clear_accept) swept_ra_q <= '0;
      else if (bins_ra_sweep) swept_ra_q[bins_ra_sweep_bin] <= 1'b1;
      if (clear_accept) swept_a_q <= '0;
      else if (bins_a_sweep) swept_a_q[bins_a_sweep_bin] <= 1'b1;
    end
  end

  assert_sweep_starts :
  assert property (clear_accept |-> ##2 bins_ra_clearing && bins_a_clearing);

  assert_sweep_in_clearing :
  assert property (run_state_q != RUN_CLEARING |-> !bins_ra_clearing && !bins_a_clearing);

  assert_sweep_whole :
  assert property (run_state_q == RUN_CLEARING ##1 run_state_q == RUN_IDLE |->
      &swept_ra_q && &swept_a_q);

  assert_sweep_meets_no_update :
  assert property (!(bins_ra_sweep && bins_ra_update_write) && !(bins_a_sweep && bins_a_update_write));

  // ==========================================================================
  // Read port
  // ==========================================================================
  assert_one_read_at_a_time :
  assert property (regs_msr_read_i.valid |-> !read_open_q);

  assert_response_only_when_asked :
  assert property (msr_regs_rdata_o.valid |-> read_open_q);

  assert_response_in_bound :
  assert property (read_open_q && !read_dense_q |-> int'(read_wait_q) < READ_BOUND);

  // ==========================================================================
  // Tap start slots
  // ==========================================================================
  // The frame slot in which a tap gives its first count of a run. Verilator
  // declares the arguments of sample twice and reports each as hidden.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_msr_taps with function sample (int unsigned tap_number, int unsigned slot_number);
    cp_tap: coverpoint tap_number {bins tap[] = {[0 : 3]};}
    cp_slot: coverpoint slot_number {bins slot[] = {[0 : 6]};}
    tap_in_slot: cross cp_tap, cp_slot;
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_msr_taps u_taps = new;

  logic [TAPS-1:0] tap_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_live_q <= '0;
    end else begin
      tap_live_q <= tap_live;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        if (tap_live[tap] && !tap_live_q[tap]) u_taps.sample(tap, int'(frame_slot));
      end
    end
  end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cm_msr cm_msr_checker #(
    .NUM_CHAN     (NUM_CHAN),
    .HISTORY_WORDS(HISTORY_WORDS),
    .DELTA        (DELTA)
) u_cm_msr_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .rel_msr_neutron_i   (rel_msr_neutron_i),
    .rel_msr_gamma_i     (rel_msr_gamma_i),
    .rel_msr_pileup_i    (rel_msr_pileup_i),
    .rel_msr_saturated_i (rel_msr_saturated_i),
    .regs_msr_cfg_i      (regs_msr_cfg_i),
    .regs_msr_command_i  (regs_msr_command_i),
    .regs_msr_read_i     (regs_msr_read_i),
    .msr_regs_rdata_o    (msr_regs_rdata_o),
    .msr_regs_status_o   (msr_regs_status_o),
    .run_state_q         (run_state_q),
    .start_accept        (start_accept),
    .clear_accept        (clear_accept),
    .history_start       (u_history.start_i),
    .history_run         (u_history.run_i),
    .history_events      (u_history.events_i),
    .frame_slot          (u_history.slot_q),
    .history_write       (u_history.write),
    .history_write_addr  (u_history.write_addr_q),
    .tap_read            (u_history.tap_read),
    .tap_addr            (u_history.tap_addr),
    .tap_live            ({u_history.g_tap[3].live_q, u_history.g_tap[2].live_q,
                           u_history.g_tap[1].live_q, u_history.g_tap[0].live_q}),
    .tap_events          (u_history.tap_events),
    .ram_enable          (u_history.ram_enable),
    .ram_addr            (u_history.ram_addr),
    .trigger_line        (trigger_line_q),
    .edge_counted        (edge_q.counted),
    .group_counted       (group_counted_q),
    .trigger_counted     (trigger_q.counted),
    .trigger_events      (trigger_q.events),
    .window_ra           (window_ra_q),
    .window_a            (window_a_q),
    .update_valid        (update_q.valid),
    .bin_update          (bin_update_q),
    .bins_ra_clearing    (u_bins_ra.clearing_q),
    .bins_a_clearing     (u_bins_a.clearing_q),
    .bins_ra_busy        (u_bins_ra.busy_o),
    .bins_a_busy         (u_bins_a.busy_o),
    .bins_ra_sweep       (u_bins_ra.sweep_write),
    .bins_a_sweep        (u_bins_a.sweep_write),
    .bins_ra_sweep_bin   (u_bins_ra.sweep_bin_q),
    .bins_a_sweep_bin    (u_bins_a.sweep_bin_q),
    .bins_ra_update_write(u_bins_ra.write_valid_q),
    .bins_a_update_write (u_bins_a.write_valid_q),
`ifdef FORMAL
    .command_start       (start_q),
    .run_phase           (phase_q),
    .event_bits          (event_q),
    .group_sum           (group_sum),
    .assembly            (u_history.assembly_q),
    .ram_rdata           (u_history.ram_rdata),
    .ram_words           (u_history.u_ram.memory_q),
    .tap_countdown       ({u_history.g_tap[3].lag_left_q, u_history.g_tap[2].lag_left_q,
                           u_history.g_tap[1].lag_left_q, u_history.g_tap[0].lag_left_q}),
    .tap_fetch           ({u_history.g_tap[3].fetch_q, u_history.g_tap[2].fetch_q,
                           u_history.g_tap[1].fetch_q, u_history.g_tap[0].fetch_q}),
    .tap_return          ({u_history.g_tap[3].return_q, u_history.g_tap[2].return_q,
                           u_history.g_tap[1].return_q, u_history.g_tap[0].return_q}),
    .tap_position        ({u_history.g_tap[3].position_q, u_history.g_tap[2].position_q,
                           u_history.g_tap[1].position_q, u_history.g_tap[0].position_q}),
    .tap_next            ({u_history.g_tap[3].next_q, u_history.g_tap[2].next_q,
                           u_history.g_tap[1].next_q, u_history.g_tap[0].next_q}),
    .tap_word            ({u_history.g_tap[3].word_q, u_history.g_tap[2].word_q,
                           u_history.g_tap[1].word_q, u_history.g_tap[0].word_q}),
`endif
    .totals_busy         (u_totals.busy_o)
);
