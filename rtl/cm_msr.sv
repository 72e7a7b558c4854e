// ============================================================================
// cm_msr.sv : multiplicity shift-register analyzer
// ============================================================================

module cm_msr
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN      = NUM_CHANNELS,
    parameter int unsigned HISTORY_WORDS = MSR_HISTORY_WORDS
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic         [NUM_CHAN-1:0] rel_msr_neutron_i,
    input  logic         [NUM_CHAN-1:0] rel_msr_gamma_i,
    input  logic         [NUM_CHAN-1:0] rel_msr_pileup_i,
    input  logic         [NUM_CHAN-1:0] rel_msr_saturated_i,
    input  logic         [    TS_W-1:0] time_msr_ts_i,
    input  msr_cfg_t                    regs_msr_cfg_i,
    input  msr_command_t                regs_msr_command_i,
    input  msr_read_t                   regs_msr_read_i,
    output msr_rdata_t                  msr_regs_rdata_o,
    output msr_status_t                 msr_regs_status_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // DELTA is the lag of the trigger stream behind the history input. The
  // history needs two words plus the read latency (15), and the edge above
  // that is slack between the write of word 0 and its first read.
  localparam int unsigned DELTA = 16;

  localparam int unsigned GROUP_W = 4;
  localparam int unsigned GROUPS = (NUM_CHAN + GROUP_W - 1) / GROUP_W;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_W + 1);
  localparam int unsigned PHASE_W = MSR_DELAY_W + 1;
  localparam int unsigned BIN_LAST = MSR_BINS - 1;

  localparam int unsigned ARRAY_W = MSR_RESULT_W - MSR_BIN_W;

  localparam logic [ARRAY_W-1:0] ARRAY_RA = ARRAY_W'(MSR_RESULT_RA >> MSR_BIN_W);
  localparam logic [ARRAY_W-1:0] ARRAY_A = ARRAY_W'(MSR_RESULT_A >> MSR_BIN_W);
  localparam logic [PHASE_W-1:0] CLEAR_LAST = PHASE_W'(MSR_SWEEP - 1);
  localparam logic [PHASE_W-1:0] DRAIN_LAST = PHASE_W'(MSR_DRAIN - 1);

  typedef logic [MSR_EVENT_W-1:0] count_t;
  typedef logic [MSR_WINDOW_W-1:0] window_t;
  typedef logic [MSR_VALUE_W-1:0] value_t;
  typedef logic [MSR_BIN_W-1:0] bin_t;
  typedef logic [ARRAY_W-1:0] array_t;

  typedef enum logic [2:0] {
    RUN_IDLE     = 3'd0,
    RUN_CLEARING = 3'd1,
    RUN_FILLING  = 3'd2,
    RUN_COUNTING = 3'd3,
    RUN_DRAINING = 3'd4
  } run_state_e;

  // One edge of the stream: its events and whether the run counts it
  typedef struct packed {
    logic   counted;
    count_t events;
  } edge_t;

  if (NUM_CHAN >= (1 << MSR_EVENT_W)) begin : gen_width_error
    $error("cm_msr: NUM_CHAN %0d does not fit the %0d-bit event count", NUM_CHAN, MSR_EVENT_W);
  end

  function automatic logic [GROUP_COUNT_W-1:0] group_count(input logic [GROUP_W-1:0] bits);
    logic [GROUP_COUNT_W-1:0] count;
    count = '0;
    for (int index = 0; index < GROUP_W; index++) begin
      count = count + GROUP_COUNT_W'(bits[index]);
    end
    return count;
  endfunction

  function automatic bin_t clamp_bin(input window_t multiplicity);
    return (multiplicity > window_t'(BIN_LAST)) ? bin_t'(BIN_LAST) : multiplicity[MSR_BIN_W-1:0];
  endfunction

  // ==========================================================================
  // Run state
  // ==========================================================================
  run_state_e               run_state_q;
  run_state_e               run_state_d;
  logic       [PHASE_W-1:0] phase_q;
  logic       [PHASE_W-1:0] phase_d;
  logic       [   TS_W-1:0] remaining_q;
  logic                     count_forever_q;
  logic                     run_idle;
  logic                     run_active;
  logic                     start_accept;
  logic                     clear_accept;
  logic                     stop_accept;
  logic                     count_end;
  logic                     counted;
  logic                     first_counted;
  logic                     run_end;
  logic       [PHASE_W-1:0] fill_last;

  assign run_idle     = run_state_q == RUN_IDLE;
  assign run_active   = (run_state_q == RUN_FILLING) || (run_state_q == RUN_COUNTING);
  assign clear_accept = run_idle && regs_msr_command_i.clear;
  assign start_accept = run_idle && regs_msr_command_i.start && !regs_msr_command_i.clear;
  assign stop_accept  = run_active && regs_msr_command_i.stop;
  assign count_end    = !count_forever_q && (remaining_q == '0);
  assign fill_last    = PHASE_W'(regs_msr_cfg_i.delay) + PHASE_W'(regs_msr_cfg_i.gate) - 1'b1;

  // The state and phase of edge k are loaded at edge k, so the status port
  // shows edge k in the cycle ending with edge k + 1
  always_comb begin
    run_state_d = run_state_q;
    phase_d     = phase_q;
    unique case (run_state_q)
      RUN_IDLE: begin
        if (clear_accept) begin
          run_state_d = RUN_CLEARING;
          phase_d     = CLEAR_LAST;
        end else if (start_accept) begin
          run_state_d = RUN_FILLING;
          phase_d     = fill_last;
        end
      end
      RUN_CLEARING, RUN_DRAINING: begin
        if (phase_q == '0) begin
          run_state_d = RUN_IDLE;
        end else begin
          phase_d = phase_q - 1'b1;
        end
      end
      RUN_FILLING: begin
        if (stop_accept) begin
          run_state_d = RUN_DRAINING;
          phase_d     = DRAIN_LAST;
        end else if (phase_q == '0) begin
          run_state_d = RUN_COUNTING;
        end else begin
          phase_d = phase_q - 1'b1;
        end
      end
      RUN_COUNTING: begin
        if (stop_accept || count_end) begin
          run_state_d = RUN_DRAINING;
          phase_d     = DRAIN_LAST;
        end
      end
      default: begin
        run_state_d = RUN_IDLE;
      end
    endcase
  end

  // Reset starts the clear of edges 0 to 79. The reset value stands for the
  // edge before edge 0, so its phase is one above that of a commanded clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_state_q <= RUN_CLEARING;
      phase_q     <= CLEAR_LAST + 1'b1;
    end else begin
      run_state_q <= run_state_d;
      phase_q     <= phase_d;
    end
  end

  assign counted       = run_state_d == RUN_COUNTING;
  assign first_counted = counted && (run_state_q == RUN_FILLING);
  assign run_end       = (run_state_q == RUN_DRAINING) && (run_state_d == RUN_IDLE);

  // Count time left, taken whole at the start so the compare sees a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q     <= '0;
      count_forever_q <= 1'b0;
    end else if (start_accept) begin
      remaining_q     <= regs_msr_cfg_i.count_time;
      count_forever_q <= regs_msr_cfg_i.count_time == '0;
    end else if (counted && !count_forever_q) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  logic   done_q;
  logic   done_event_q;
  logic   saturated_q;
  logic   bins_ra_saturate;
  logic   bins_a_saturate;
  logic   totals_saturate;
  value_t start_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (start_accept || clear_accept) begin
      done_q <= 1'b0;
    end else if (run_end) begin
      done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_event_q <= 1'b0;
    end else begin
      done_event_q <= run_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= 1'b0;
    end else if (clear_accept) begin
      saturated_q <= 1'b0;
    end else if (bins_ra_saturate || bins_a_saturate || totals_saturate) begin
      saturated_q <= 1'b1;
    end
  end

  // TS(c0) is on the timestamp input in the cycle ending with edge c0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_stamp_q <= '0;
    end else if (first_counted) begin
      start_stamp_q <= value_t'(time_msr_ts_i);
    end
  end

  assign msr_regs_status_o = '{
          busy: run_state_q != RUN_IDLE,
          clearing: run_state_q == RUN_CLEARING,
          filling: run_state_q == RUN_FILLING,
          counting: run_state_q == RUN_COUNTING,
          draining: run_state_q == RUN_DRAINING,
          done: done_q,
          saturated: saturated_q,
          done_event: done_event_q
      };

  // ==========================================================================
  // Commands to the results
  // ==========================================================================
  logic clear_q;
  logic start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      clear_q <= clear_accept;
      start_q <= start_accept;
    end
  end

  // ==========================================================================
  // Strobe register and masks
  // ==========================================================================
  // The strobes of edge k are loaded at edge k, with the state of edge k
  logic [NUM_CHAN-1:0] selected;
  logic [NUM_CHAN-1:0] event_q;

  assign selected = regs_msr_cfg_i.channels[NUM_CHAN-1:0] & (
      ({NUM_CHAN{regs_msr_cfg_i.classes[CLASS_GAMMA]}} & rel_msr_gamma_i) |
      ({NUM_CHAN{regs_msr_cfg_i.classes[CLASS_NEUTRON]}} & rel_msr_neutron_i) |
      ({NUM_CHAN{regs_msr_cfg_i.classes[CLASS_PILEUP]}} & rel_msr_pileup_i) |
      ({NUM_CHAN{regs_msr_cfg_i.classes[CLASS_SATURATED]}} & rel_msr_saturated_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= selected;
    end
  end

  // ==========================================================================
  // Popcount
  // ==========================================================================
  logic   [GROUPS*GROUP_W-1:0]                    event_padded;
  logic   [        GROUPS-1:0][GROUP_COUNT_W-1:0] group_q;
  logic                                           group_counted_q;
  logic                                           group_start_q;
  count_t                                         group_sum;
  edge_t                                          edge_q;
  count_t                                         edge_events;

  assign event_padded = (GROUPS * GROUP_W)'(event_q);

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_q[group] <= '0;
      end else begin
        group_q[group] <= group_count(event_padded[group*GROUP_W+:GROUP_W]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_counted_q <= 1'b0;
      group_start_q   <= 1'b0;
    end else begin
      group_counted_q <= run_state_q == RUN_COUNTING;
      group_start_q   <= start_q;
    end
  end

  always_comb begin
    group_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      group_sum = group_sum + count_t'(group_q[group]);
    end
  end

  // e(n), as it enters the history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q <= '0;
    end else begin
      edge_q <= '{counted: group_counted_q, events: group_sum};
    end
  end

  assign edge_events = edge_q.events;

  // ==========================================================================
  // History and taps
  // ==========================================================================
  // group_start_q is high in the cycle before e(n0) enters the history
  logic   history_run;
  count_t tap_ra_enter;
  count_t tap_ra_leave;
  count_t tap_a_enter;
  count_t tap_a_leave;

  // The history is held in the cycle of start_q, because a tap's countdown
  // left running from the last run could otherwise set its fetch flag there
  // and read a word of that run in the start cycle
  assign history_run = (run_state_q != RUN_IDLE) && (run_state_q != RUN_CLEARING) && !start_q;

  cm_msr_history #(
      .HISTORY_WORDS(HISTORY_WORDS),
      .DELTA        (DELTA)
  ) u_history (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (group_start_q),
      .run_i         (history_run),
      .events_i      (edge_events),
      .predelay_i    (regs_msr_cfg_i.predelay),
      .gate_i        (regs_msr_cfg_i.gate),
      .delay_i       (regs_msr_cfg_i.delay),
      .tap_ra_enter_o(tap_ra_enter),
      .tap_ra_leave_o(tap_ra_leave),
      .tap_a_enter_o (tap_a_enter),
      .tap_a_leave_o (tap_a_leave)
  );

  // ==========================================================================
  // Trigger line
  // ==========================================================================
  // trigger_line_q[DELTA - 1] carries edge n in the cycle in which the taps
  // give e(n - P), e(n - P - G), e(n - D) and e(n - D - G)
  edge_t [DELTA-1:0] trigger_line_q;
  edge_t             trigger_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_line_q <= '0;
    end else begin
      trigger_line_q <= {trigger_line_q[DELTA-2:0], edge_q};
    end
  end

  assign trigger_stream = trigger_line_q[DELTA-1];

  // ==========================================================================
  // Window counts
  // ==========================================================================
  // window_ra_q and window_a_q hold the gate sums of the edge in trigger_q
  edge_t   trigger_q;
  window_t window_ra_q;
  window_t window_a_q;
  logic    self_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_q <= '0;
    end else begin
      trigger_q <= trigger_stream;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_ra_q <= '0;
      window_a_q  <= '0;
    end else if (group_start_q) begin
      window_ra_q <= '0;
      window_a_q  <= '0;
    end else begin
      window_ra_q <= window_ra_q + window_t'(tap_ra_enter) - window_t'(tap_ra_leave);
      window_a_q  <= window_a_q + window_t'(tap_a_enter) - window_t'(tap_a_leave);
    end
  end

  // With P = 0 the R+A gate holds the trigger's own edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      self_count_q <= 1'b0;
    end else if (start_accept) begin
      self_count_q <= regs_msr_cfg_i.predelay == '0;
    end
  end

  // ==========================================================================
  // Multiplicities and bins
  // ==========================================================================
  logic        trigger_has_events;
  window_t     mult_ra;
  msr_update_t update_q;
  logic        bin_update_q;
  bin_t        bin_ra_q;
  bin_t        bin_a_q;

  assign trigger_has_events = trigger_q.events != '0;
  assign mult_ra            = window_ra_q - window_t'(self_count_q && trigger_has_events);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q.valid <= 1'b0;
      bin_update_q   <= 1'b0;
    end else begin
      update_q.valid <= trigger_q.counted;
      bin_update_q   <= trigger_q.counted && trigger_has_events;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q.events  <= '0;
      update_q.mult_ra <= '0;
      update_q.mult_a  <= '0;
      bin_ra_q         <= '0;
      bin_a_q          <= '0;
    end else begin
      update_q.events  <= trigger_q.events;
      update_q.mult_ra <= mult_ra;
      update_q.mult_a  <= window_a_q;
      bin_ra_q         <= clamp_bin(mult_ra);
      bin_a_q          <= clamp_bin(window_a_q);
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  logic                      run_clearing;
  logic                      read_valid;
  logic   [MSR_RESULT_W-1:0] read_result;
  array_t                    read_array;
  logic                      read_bins_ra;
  logic                      read_bins_a;
  logic                      read_direct;
  logic                      bins_read_q;
  logic                      bins_read_a_q;
  bin_t                      bins_read_bin_q;
  logic                      bins_ra_read;
  logic                      bins_a_read;
  logic                      bins_ra_taken;
  logic                      bins_a_taken;
  logic                      bins_ra_valid;
  logic                      bins_a_valid;
  value_t                    bins_ra_data;
  value_t                    bins_a_data;
  logic                      bins_ra_clearing;
  logic                      bins_a_clearing;
  logic                      bins_ra_busy;
  logic                      bins_a_busy;
  logic                      totals_busy;
  value_t [  MSR_TOTALS-1:0] totals;

  // Results 0 to 63 are R+A bins and 64 to 127 A bins
  assign run_clearing = run_state_q == RUN_CLEARING;
  assign read_valid   = regs_msr_read_i.valid;
  assign read_result  = regs_msr_read_i.result;
  assign read_array   = read_result[MSR_RESULT_W-1:MSR_BIN_W];
  assign read_bins_ra = read_valid && !run_clearing && (read_array == ARRAY_RA);
  assign read_bins_a  = read_valid && !run_clearing && (read_array == ARRAY_A);
  assign read_direct  = read_valid && !read_bins_ra && !read_bins_a;

  // A bin read waits here until its histogram takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bins_read_q <= 1'b0;
    end else if (read_bins_ra || read_bins_a) begin
      bins_read_q <= 1'b1;
    end else if (bins_ra_taken || bins_a_taken) begin
      bins_read_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_bins_ra || read_bins_a) begin
      bins_read_a_q   <= read_bins_a;
      bins_read_bin_q <= read_result[MSR_BIN_W-1:0];
    end
  end

  assign bins_ra_read = bins_read_q && !bins_read_a_q;
  assign bins_a_read  = bins_read_q && bins_read_a_q;

  cm_bin_array #(
      .BINS    (MSR_BINS),
      .VALUE_W (MSR_VALUE_W),
      .ADDEND_W(MSR_EVENT_W)
  ) u_bins_ra (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_q),
      .clearing_o   (bins_ra_clearing),
      .update_i     (bin_update_q),
      .bin_i        (bin_ra_q),
      .addend_i     (update_q.events),
      .read_i       (bins_ra_read),
      .read_bin_i   (bins_read_bin_q),
      .read_taken_o (bins_ra_taken),
      .rdata_valid_o(bins_ra_valid),
      .rdata_o      (bins_ra_data),
      .saturate_o   (bins_ra_saturate),
      .busy_o       (bins_ra_busy)
  );

  cm_bin_array #(
      .BINS    (MSR_BINS),
      .VALUE_W (MSR_VALUE_W),
      .ADDEND_W(MSR_EVENT_W)
  ) u_bins_a (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_q),
      .clearing_o   (bins_a_clearing),
      .update_i     (bin_update_q),
      .bin_i        (bin_a_q),
      .addend_i     (update_q.events),
      .read_i       (bins_a_read),
      .read_bin_i   (bins_read_bin_q),
      .read_taken_o (bins_a_taken),
      .rdata_valid_o(bins_a_valid),
      .rdata_o      (bins_a_data),
      .saturate_o   (bins_a_saturate),
      .busy_o       (bins_a_busy)
  );

  cm_msr_totals u_totals (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_q),
      .update_i  (update_q),
      .total_o   (totals),
      .saturate_o(totals_saturate),
      .busy_o    (totals_busy)
  );

  // ==========================================================================
  // Read port
  // ==========================================================================
  // Bins and totals read 0 while CLEARING, whatever the sweep has reached
  value_t     direct_data;
  msr_rdata_t rdata_q;

  always_comb begin
    direct_data = '0;
    if (read_result == MSR_RESULT_W'(MSR_RESULT_START_TS)) begin
      direct_data = start_stamp_q;
    end else if (!run_clearing) begin
      for (int total = 0; total < MSR_TOTALS; total++) begin
        if (read_result == MSR_RESULT_W'(MSR_RESULT_TRIGGERS + total)) begin
          direct_data = totals[total];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q.valid <= 1'b0;
    end else begin
      rdata_q.valid <= read_direct || bins_ra_valid || bins_a_valid;
    end
  end

  // The data is loaded in every cycle and only read with valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q.data <= '0;
    end else if (read_direct) begin
      rdata_q.data <= direct_data;
    end else if (bins_ra_valid) begin
      rdata_q.data <= bins_ra_data;
    end else begin
      rdata_q.data <= bins_a_data;
    end
  end

  assign msr_regs_rdata_o = rdata_q;

  // ==========================================================================
  // Outputs not used here
  // ==========================================================================
  // The run state alone times the clear and the drain, and the checker
  // holds the bins and totals to those bounds
  logic unused_outputs;
  assign unused_outputs = ^{
    bins_ra_clearing,
    bins_a_clearing,
    bins_ra_busy,
    bins_a_busy,
    totals_busy
  };

endmodule
