// ============================================================================
// tb_cm_rel.sv : release stage test at the lead boundaries
// ============================================================================

module tb_cm_rel;

  import cm_pkg::*;

  localparam int unsigned NUM_CHAN = NUM_CHANNELS;
  localparam int CHANNELS = int'(NUM_CHAN);
  // The late rule's figures are typed in from the specification, not taken
  // from the package, so that a wrong constant of the design fails the test
  localparam int TURN = 8192;
  localparam longint TURN_EDGES = longint'(TURN);
  localparam longint HALF_TURN = TURN_EDGES / 2;
  localparam int SETUP = 3;
  localparam int LEAD_LIMIT = 4095;
  localparam int DEPTH = 8;
  localparam int FINE_TURN = 1 << FINE_W;
  localparam int LATENCY_DEFAULT = 1024;
  localparam int LATENCY_LOWEST = 49;

  // Leads of the boundary cases, R - 1 to R + 1 and 4,094 to 4,096
  localparam int BOUNDARY_COUNT = 6;
  localparam int BOUNDARY_LEADS[BOUNDARY_COUNT] = '{2, 3, 4, 4094, 4095, 4096};

  // The late pulse may follow its decision by one to three edges, and the
  // counter and cause are read once no late decision is this close
  localparam longint LATE_LAG_MAX = 3;
  localparam longint QUIET_EDGES = 16;
  localparam longint RECENT_EDGES = 16;
  localparam int APB_WAIT_MAX = 64;
  localparam longint WATCHDOG_EDGES = 64'd4_000_000;

  // Registers
  localparam int REG_CTRL = 'h008;
  localparam int REG_STATUS = 'h00C;
  localparam int REG_LATENCY = 'h010;
  localparam int REG_LATENCY_MIN = 'h014;
  localparam int REG_IRQ_STATUS = 'h030;
  localparam int REG_IRQ_ENABLE = 'h034;
  localparam int REG_LATE_COUNT = 'h044;
  localparam int STATUS_IDLE = 0;
  localparam int IRQ_LATE = 3;

  // Bin value of the late counter in the drop cover group of the top level
  localparam int DROP_LATE = 6;

  // ==========================================================================
  // Edge numbers
  // ==========================================================================
  // Edge k is the rising edge at which time_rel_cycle_i reads k modulo
  // 8,192, as cm_time drives it. A decision of edge t_d is driven just after
  // edge t_d, like the engine's decision register loaded at t_d, so cm_rel
  // samples it at t_d + 1 and its lead is t_r - t_d. The strobe of edge t_r
  // is the value sampled at edge t_r, which cm_rel loaded at t_r - 1.

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                   clk;
  logic                                   rst_n;
  decision_t                              decision;
  global_cfg_t                            global_cfg;
  logic        [ STAMP_W-1:0]             cycle;
  logic        [    TS_W-1:0]             timestamp;
  logic        [NUM_CHAN-1:0]             neutron;
  logic        [NUM_CHAN-1:0]             gamma;
  logic        [NUM_CHAN-1:0]             pileup;
  logic        [NUM_CHAN-1:0]             saturated;
  logic        [NUM_CHAN-1:0][FINE_W-1:0] fine;
  logic                                   late;
  logic                                   rel_busy;

  cm_rel #(
      .NUM_CHAN(NUM_CHAN)
  ) u_rel (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tree_rel_decision_i(decision),
      .regs_rel_global_i  (global_cfg),
      .time_rel_cycle_i   (cycle),
      .rel_out_neutron_o  (neutron),
      .rel_out_gamma_o    (gamma),
      .rel_out_pileup_o   (pileup),
      .rel_out_saturated_o(saturated),
      .rel_tof_fine_o     (fine),
      .rel_regs_late_o    (late),
      .rel_regs_busy_o    (rel_busy)
  );

  // Late decisions are driven on purpose, which L_min prevents at the top level
  /* verilator lint_off DEFPARAM */
  defparam u_rel.u_cm_rel_checker.ALLOW_LATE = 1'b1;
  /* verilator lint_on DEFPARAM */

  // Register block, every other unit idle
  logic                                                 psel;
  logic                                                 penable;
  logic                                                 pwrite;
  logic             [  APB_ADDR_W-1:0]                  paddr;
  logic             [  APB_DATA_W-1:0]                  pwdata;
  logic             [APB_DATA_W/8-1:0]                  pstrb;
  logic                                                 pready;
  logic             [  APB_DATA_W-1:0]                  prdata;
  logic                                                 pslverr;
  logic                                                 irq;
  channel_cfg_vec_t                                     channel_cfg;
  logic             [NUM_CHANNELS-1:0][DEAD_TIME_W-1:0] dead_time;
  ring_cfg_t                                            event_ring;
  ring_cfg_t                                            wave_ring;
  logic             [             1:0]                  ring_restart;
  hist_cfg_t                                            hist_cfg;
  logic                                                 hist_clear;
  logic                                                 hist_bank;
  bank_state_t                                          bank_state;
  hist_read_t                                           hist_read;
  model_access_t                                        model_access;
  msr_read_t                                            msr_read;
  tof_read_t                                            tof_read;
  msr_cfg_t                                             msr_cfg;
  msr_command_t                                         msr_command;
  tof_cfg_t                                             tof_cfg;
  tof_command_t                                         tof_command;
  gain_cfg_t                                            gain_cfg;
  gain_command_t                                        gain_command;

  cm_regs u_regs (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .psel_i                 (psel),
      .penable_i              (penable),
      .pwrite_i               (pwrite),
      .paddr_i                (paddr),
      .pwdata_i               (pwdata),
      .pstrb_i                (pstrb),
      .pprot_i                (3'b000),
      .pready_o               (pready),
      .prdata_o               (prdata),
      .pslverr_o              (pslverr),
      .regs_all_global_o      (global_cfg),
      .regs_all_channel_o     (channel_cfg),
      .regs_front_dead_time_o (dead_time),
      .regs_dma_event_ring_o  (event_ring),
      .regs_dma_wave_ring_o   (wave_ring),
      .regs_dma_restart_o     (ring_restart),
      .regs_hist_cfg_o        (hist_cfg),
      .regs_hist_clear_o      (hist_clear),
      .regs_fab_hist_bank_o   (hist_bank),
      .regs_arb_bank_o        (bank_state),
      .regs_hist_read_o       (hist_read),
      .hist_regs_rdata_i      ('0),
      .hist_regs_clearing_i   (1'b0),
      .hist_regs_drop_i       (1'b0),
      .regs_tree_model_o      (model_access),
      .tree_regs_model_ready_i(1'b0),
      .tree_regs_model_rdata_i('0),
      .regs_msr_read_o        (msr_read),
      .msr_regs_rdata_i       ('0),
      .regs_tof_read_o        (tof_read),
      .tof_regs_rdata_i       ('0),
      .regs_msr_cfg_o         (msr_cfg),
      .regs_msr_command_o     (msr_command),
      .msr_regs_status_i      ('0),
      .regs_tof_cfg_o         (tof_cfg),
      .regs_tof_command_o     (tof_command),
      .tof_regs_status_i      ('0),
      .regs_gain_cfg_o        (gain_cfg),
      .regs_gain_command_o    (gain_command),
      .gain_regs_gain_i       ('0),
      .gain_regs_accum_i      ('0),
      .gain_regs_limit_i      ('0),
      .gain_regs_busy_i       (1'b0),
      .time_regs_ts_i         (timestamp),
      .time_regs_cycle_i      (cycle),
      .adc_regs_overrun_i     ('0),
      .adc_regs_underrun_i    ('0),
      .front_regs_trigger_i   ('0),
      .front_regs_loss_i      ('0),
      .front_regs_busy_i      ('0),
      .feat_regs_busy_i       ('0),
      .arb_regs_busy_i        (1'b0),
      .arb_regs_stat_i        ('0),
      .tree_regs_busy_i       (1'b0),
      .rel_regs_busy_i        (rel_busy),
      .rel_regs_late_i        (late),
      .fab_regs_busy_i        (1'b0),
      .fab_regs_drop_event_i  (1'b0),
      .fab_regs_drop_wave_i   (1'b0),
      .fab_regs_drop_hist_i   (1'b0),
      .dma_regs_event_status_i('0),
      .dma_regs_wave_status_i ('0),
      .dma_regs_event_event_i ('0),
      .dma_regs_wave_event_i  ('0),
      .dma_regs_busy_i        (1'b0),
      .irq_o                  (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Package against the specification
  initial begin
    if ((1 << STAMP_W) != TURN || int'(RELEASE_SETUP) != SETUP || int'(REL_QUEUE_DEPTH) != DEPTH) begin
      $display("TEST FAILED: release counter of %0d, R of %0d or queue of %0d entries in the package",
               1 << STAMP_W, RELEASE_SETUP, REL_QUEUE_DEPTH);
      $finish;
    end
  end

  // Release counter and timestamp, as cm_time counts them from reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle     <= '0;
      timestamp <= '0;
    end else begin
      cycle     <= cycle + 1'b1;
      timestamp <= timestamp + 1'b1;
    end
  end

  // ==========================================================================
  // Bench state
  // ==========================================================================
  typedef struct {
    longint release_at;
    longint decided_at;
    int     lead;
    int     class_id;
    int     fine;
  } entry_t;

  typedef struct {
    int channel;
    int lead;
    int class_id;
    int offset;
    int fraction;
  } offer_t;

  longint      edge_now;
  int          latency;
  int          spacing;
  bit          trace;
  int unsigned errors;
  int unsigned bench_errors;

  // Queued decisions of each channel, oldest first, by the rule of the
  // specification
  entry_t      queue               [      CHANNELS] [      $];
  longint      last_release        [      CHANNELS];

  // Late decisions awaiting their pulse, by decision edge
  longint      late_waiting        [             $];
  longint      late_lag;
  longint      last_late_at;
  int unsigned late_since_clear;
  bit          cause_expected;

  // Planned decisions by edge, and the random source
  offer_t      plan                [longint];
  int          random_rate;
  int          hot_channel;

  // Counts
  int unsigned decisions;
  int unsigned queued;
  int unsigned released;
  int unsigned lates;
  int unsigned late_pulses;
  int unsigned fields_checked;
  int unsigned lead_hits           [BOUNDARY_COUNT] [DEPTH+1];
  int unsigned wrap_release_hits   [BOUNDARY_COUNT];
  int unsigned wrap_decision_hits  [BOUNDARY_COUNT];
  int unsigned class_hits          [   NUM_CLASSES];
  int unsigned queue_wraps;
  int unsigned most_strobes;
  int unsigned low_pair_edges;
  int unsigned high_pair_edges;
  int unsigned mixed_edges;
  int unsigned late_beside_release;
  int unsigned late_beside_own;
  int unsigned count_reads;
  int unsigned cause_reads;
  int unsigned latency_changes;

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // The same points as the drop and interrupt groups of the top-level
  // testbench, sampled by the same register reads
  covergroup cg_drops with function sample (int kind);
    cp_counter: coverpoint kind {bins late_count = {DROP_LATE};}
  endgroup

  covergroup cg_irq with function sample (int unsigned kind);
    cp_cause: coverpoint kind {bins late = {IRQ_LATE};}
  endgroup

  cg_drops u_drops = new();
  cg_irq   u_irq = new();

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 30) begin
        $display("TEST FAILED at edge %0d: %s", edge_now, message);
      end
    end
  endfunction

  function automatic void fail(input string message);
    check(1'b0, message);
  endfunction

  // The stimulus broke a rule of the specification
  function automatic void bench_fail(input string message);
    bench_errors++;
    fail({"stimulus: ", message});
  endfunction

  function automatic int modulo(input longint value, input int base);
    longint rest;
    rest = value % longint'(base);
    if (rest < 0) rest += longint'(base);
    return int'(rest);
  endfunction

  function automatic longint shift(input longint at_edge, input int edges);
    return at_edge + longint'(edges);
  endfunction

  function automatic bit is_late(input int lead);
    return lead < SETUP || lead > LEAD_LIMIT;
  endfunction

  function automatic int boundary_index(input int lead);
    for (int i = 0; i < BOUNDARY_COUNT; i++) begin
      if (BOUNDARY_LEADS[i] == lead) return i;
    end
    return -1;
  endfunction

  function automatic bit near_wrap(input longint at_edge);
    int residue;
    residue = modulo(at_edge, TURN);
    return residue >= TURN - 3 || residue <= 2;
  endfunction

  // Releases of a channel are at least 2 DT - 1 edges apart, DT at least
  // ceil((W + 1) / 2) = 9 at T_max = 1 and at least ceil(L / 16)
  function automatic int spacing_for(input int value);
    int dead;
    dead = (value + 15) / 16;
    if (dead < 9) dead = 9;
    return 2 * dead - 1;
  endfunction

  // The fine-field checker wants a channel's next release within half a turn
  // of the one before while that one is recent. At the top level a decision
  // comes at least F + P_e edges after its trigger, so this holds, but a lead
  // near 4,095 just after a release could break it, and such a decision is
  // kept back.
  function automatic bit recent_ok(input int ch, input longint decided_at,
                                   input longint release_at);
    return decided_at - last_release[ch] >= RECENT_EDGES ||
        release_at - last_release[ch] < HALF_TURN;
  endfunction

  // ==========================================================================
  // Reference
  // ==========================================================================
  function automatic void take_decision(input longint decided_at);
    entry_t entry;
    int     ch;
    int     lead;
    int     depth;
    int     index;
    int     offset;
    ch     = int'(decision.pulse.channel);
    lead   = modulo(longint'(decision.pulse.stamp) + longint'(latency) - decided_at, TURN);
    depth  = queue[ch].size();
    index  = boundary_index(lead);
    offset = int'($signed(decision.pulse.cfd_offset));
    decisions++;
    if (index >= 0) begin
      lead_hits[index][(depth>DEPTH)?DEPTH : depth]++;
      if (near_wrap(decided_at + longint'(lead))) wrap_release_hits[index]++;
      if (near_wrap(decided_at)) wrap_decision_hits[index]++;
    end
    if (trace) begin
      $display("edge %0d: decision of %0d, channel %0d, lead %0d, depth %0d", edge_now, decided_at,
               ch, lead, depth);
    end

    if (is_late(lead)) begin
      late_waiting.push_back(decided_at);
      last_late_at = decided_at;
      lates++;
      late_since_clear++;
      cause_expected = 1'b1;
      for (int c = 0; c < CHANNELS; c++) begin
        if (queue[c].size() > 0 && queue[c][0].release_at - edge_now <= 1 &&
            queue[c][0].release_at >= edge_now) begin
          late_beside_release++;
          if (c == ch) late_beside_own++;
        end
      end
      return;
    end

    entry.release_at = decided_at + longint'(lead);
    entry.decided_at = decided_at;
    entry.lead = lead;
    entry.class_id = int'(decision.class_id);
    entry.fine =
        modulo(16 * longint'(offset) + longint'(decision.pulse.time_stamp[FRAC_W-1:0]), FINE_TURN);
    if (depth >= DEPTH) begin
      bench_fail($sformatf(
                 "decision of edge %0d would be entry %0d of channel %0d", decided_at, depth + 1, ch
                 ));
      return;
    end
    if (entry.release_at - last_release[ch] < longint'(spacing)) begin
      bench_fail($sformatf(
                 "release of channel %0d at %0d is %0d edges after the one before",
                 ch,
                 entry.release_at,
                 entry.release_at - last_release[ch]
                 ));
    end
    if (!recent_ok(ch, decided_at, entry.release_at)) begin
      bench_fail($sformatf(
                 "release of channel %0d at %0d is a half turn past one %0d edges ago",
                 ch,
                 entry.release_at,
                 decided_at - last_release[ch]
                 ));
    end
    if (depth > 0 && modulo(entry.release_at, TURN) < modulo(queue[ch][0].release_at, TURN)) begin
      queue_wraps++;
    end
    queue[ch].push_back(entry);
    last_release[ch] = entry.release_at;
    queued++;
  endfunction

  function automatic void check_strobes();
    logic        [NUM_CLASSES-1:0] lines;
    logic        [NUM_CLASSES-1:0] wanted;
    entry_t                        head;
    bit                            due;
    int unsigned                   strobes;
    int unsigned                   low_leads;
    int unsigned                   high_leads;
    strobes    = 0;
    low_leads  = 0;
    high_leads = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      lines = {saturated[c], pileup[c], neutron[c], gamma[c]};
      due   = 1'b0;
      if (queue[c].size() > 0) begin
        head = queue[c][0];
        if (head.release_at < edge_now) begin
          bench_fail($sformatf("channel %0d: entry of edge %0d left behind", c, head.release_at));
          void'(queue[c].pop_front());
        end else begin
          due = head.release_at == edge_now;
        end
      end
      wanted = due ? NUM_CLASSES'(1 << head.class_id) : '0;
      if ($isunknown(lines) || lines != wanted) begin
        if (due) begin
          fail($sformatf(
               "channel %0d: class lines %b, expected %b for the decision of edge %0d, lead %0d",
               c,
               lines,
               wanted,
               head.decided_at,
               head.lead
               ));
        end else begin
          fail($sformatf("channel %0d: class lines %b with no release due", c, lines));
        end
      end else if (due) begin
        fields_checked++;
        if ($isunknown(fine[c]) || int'(fine[c]) != head.fine) begin
          fail($sformatf(
               "channel %0d: fine field %03h, expected %03h for the decision of edge %0d, lead %0d",
               c,
               fine[c],
               head.fine,
               head.decided_at,
               head.lead
               ));
        end
      end
      if (due) begin
        strobes++;
        released++;
        class_hits[head.class_id]++;
        if (head.lead == SETUP || head.lead == SETUP + 1) low_leads++;
        if (head.lead == LEAD_LIMIT || head.lead == LEAD_LIMIT - 1) high_leads++;
        void'(queue[c].pop_front());
      end
    end
    if (strobes > most_strobes) most_strobes = strobes;
    if (low_leads >= 2) low_pair_edges++;
    if (high_leads >= 2) high_pair_edges++;
    if (low_leads >= 1 && high_leads >= 1) mixed_edges++;
  endfunction

  function automatic void check_late();
    longint lag;
    if (late === 1'b1) begin
      if (late_waiting.size() == 0) begin
        fail("late pulse with no late decision");
      end else begin
        lag = edge_now - late_waiting[0];
        if (late_lag < 0) late_lag = lag;
        check(lag == late_lag, $sformatf(
              "late pulse %0d edges after its decision, earlier %0d", lag, late_lag));
        void'(late_waiting.pop_front());
        late_pulses++;
      end
    end else if (late !== 1'b0) begin
      fail("late pulse unknown");
    end
    while (late_waiting.size() > 0 && edge_now - late_waiting[0] >= LATE_LAG_MAX) begin
      fail($sformatf("no late pulse for the late decision of edge %0d", late_waiting[0]));
      void'(late_waiting.pop_front());
    end
  endfunction

  function automatic void clear_counts();
    decisions           = 0;
    queued              = 0;
    released            = 0;
    lates               = 0;
    late_pulses         = 0;
    fields_checked      = 0;
    queue_wraps         = 0;
    most_strobes        = 0;
    low_pair_edges      = 0;
    high_pair_edges     = 0;
    mixed_edges         = 0;
    late_beside_release = 0;
    late_beside_own     = 0;
    count_reads         = 0;
    cause_reads         = 0;
    latency_changes     = 0;
    for (int i = 0; i < BOUNDARY_COUNT; i++) begin
      wrap_release_hits[i]  = 0;
      wrap_decision_hits[i] = 0;
      for (int depth = 0; depth <= DEPTH; depth++) lead_hits[i][depth] = 0;
    end
    for (int k = 0; k < NUM_CLASSES; k++) class_hits[k] = 0;
  endfunction

  function automatic void reset_reference();
    for (int c = 0; c < CHANNELS; c++) begin
      queue[c].delete();
      last_release[c] = -64'd100_000;
    end
    late_waiting.delete();
    late_lag         = -1;
    last_late_at     = -64'd100_000;
    late_since_clear = 0;
    cause_expected   = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_now = -1;
      if (|{neutron, gamma, pileup, saturated} !== 1'b0) begin
        fail("strobe in reset");
      end
    end else begin
      edge_now++;
      if (int'(cycle) != modulo(edge_now, TURN)) begin
        bench_fail($sformatf("release counter %0d at edge %0d", cycle, edge_now));
      end
      if (decision.valid) begin
        take_decision(edge_now - 1);
      end
      check_strobes();
      check_late();
    end
  end

  initial begin
    #(WATCHDOG_EDGES * 2);
    fail($sformatf("watchdog after %0d edges", WATCHDOG_EDGES));
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // ==========================================================================
  // Decision driver
  // ==========================================================================
  function automatic int between(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Decision record with random fields
  function automatic decision_t random_record();
    logic [$bits(decision_t)-1:0] bits;
    for (int i = 0; i < $bits(decision_t); i += 32) begin
      bits[i+:32] = $urandom;
    end
    return decision_t'(bits);
  endfunction

  function automatic offer_t make_offer(input int ch, input int lead);
    offer_t item;
    item.channel  = ch;
    item.lead     = lead;
    item.class_id = int'($urandom_range(NUM_CLASSES - 1));
    if (chance(10)) begin
      item.offset   = -int'($urandom_range(16));
      item.fraction = 0;
    end else begin
      item.offset   = between(-16, 14);
      item.fraction = int'($urandom_range(15));
    end
    return item;
  endfunction

  function automatic void offer(input longint at_edge, input int ch, input int lead);
    if (at_edge <= edge_now) begin
      bench_fail($sformatf("decision for edge %0d planned at edge %0d", at_edge, edge_now));
    end else if (plan.exists(at_edge)) begin
      bench_fail($sformatf("two decisions planned for edge %0d", at_edge));
    end else begin
      plan[at_edge] = make_offer(ch, lead);
    end
  endfunction

  // A decision of the given lead is legal on the channel now
  function automatic bit can_push(input int ch, input int lead);
    return queue[ch].size() < DEPTH &&
        edge_now + longint'(lead) - last_release[ch] >= longint'(spacing) &&
        recent_ok(ch, edge_now, edge_now + longint'(lead));
  endfunction

  function automatic int random_late();
    case ($urandom_range(
        3
    ))
      0:       return 2;
      1:       return 4096;
      2:       return int'($urandom_range(2));
      default: return between(4096, TURN - 1);
    endcase
  endfunction

  // One random decision of the current edge, in range only where legal
  function automatic void random_offer();
    int ch;
    int lead;
    ch = chance(50) ? hot_channel : int'($urandom_range(CHANNELS - 1));
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: lead = BOUNDARY_LEADS[$urandom_range(BOUNDARY_COUNT-1)];
      4, 5:       lead = LEAD_LIMIT - int'($urandom_range(600));
      6:          lead = between(SETUP, LEAD_LIMIT);
      default:    lead = random_late();
    endcase
    if (!is_late(lead) && !can_push(ch, lead)) begin
      if (chance(50) && can_push(ch, LEAD_LIMIT)) begin
        lead = LEAD_LIMIT - ((can_push(ch, LEAD_LIMIT - 1) && chance(50)) ? 1 : 0);
      end else begin
        lead = random_late();
      end
    end
    plan[edge_now] = make_offer(ch, lead);
  endfunction

  always @(negedge clk) begin
    decision_t value;
    offer_t    item;
    longint    first;
    value       = random_record();
    value.valid = 1'b0;
    if (rst_n) begin
      if (random_rate > 0 && !plan.exists(edge_now) && chance(random_rate)) begin
        random_offer();
      end
      if (plan.first(first) != 0 && first < edge_now) begin
        bench_fail($sformatf("decision of edge %0d not driven", first));
        plan.delete(first);
      end
      if (plan.exists(edge_now)) begin
        item = plan[edge_now];
        plan.delete(edge_now);
        value.valid = 1'b1;
        value.class_id = class_e'(item.class_id);
        value.pulse.channel = CHANNEL_W'(item.channel);
        value.pulse.stamp =
            STAMP_W'(modulo(edge_now + longint'(item.lead) - longint'(latency), TURN));
        value.pulse.cfd_offset = CFD_OFFSET_W'(item.offset);
        value.pulse.time_stamp[FRAC_W-1:0] = FRAC_W'(item.fraction);
      end
    end
    decision = value;
  end

  // ==========================================================================
  // Waits
  // ==========================================================================
  task automatic wait_until(input longint at_edge);
    while (edge_now < at_edge) @(negedge clk);
  endtask

  function automatic bit queues_empty();
    for (int c = 0; c < CHANNELS; c++) begin
      if (queue[c].size() > 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_plan();
    while (plan.num() > 0) @(negedge clk);
  endtask

  task automatic wait_drained();
    wait_plan();
    while (!queues_empty() || late_waiting.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // No late decision within QUIET_EDGES, so the counter and cause are settled
  task automatic wait_quiet();
    wait_plan();
    wait_until(last_late_at + QUIET_EDGES);
  endtask

  // A start edge from which every channel can take a decision of lead R
  function automatic longint clear_start(input longint margin);
    longint start;
    start = edge_now + margin;
    for (int c = 0; c < CHANNELS; c++) begin
      if (last_release[c] + longint'(spacing) - longint'(SETUP) > start) begin
        start = last_release[c] + longint'(spacing) - longint'(SETUP);
      end
    end
    return start;
  endfunction

  // ==========================================================================
  // APB
  // ==========================================================================
  task automatic apb_transfer(input bit write, input int addr, input int unsigned data,
                              output int unsigned rdata, output bit error);
    int waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = write ? data : '0;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < APB_WAIT_MAX);
    rdata = prdata;
    error = pslverr;
    check(pready === 1'b1, $sformatf(
          "APB transfer to 0x%03h not done in %0d cycles", addr, APB_WAIT_MAX));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input int addr, input int unsigned data);
    int unsigned unused;
    bit          error;
    apb_transfer(1'b1, addr, data, unused, error);
    check(!error, $sformatf("write of 0x%08h to 0x%03h refused", data, addr));
  endtask

  task automatic apb_read(input int addr, output int unsigned data);
    bit error;
    apb_transfer(1'b0, addr, 0, data, error);
    check(!error, $sformatf("read of 0x%03h refused", addr));
    if (addr == REG_LATE_COUNT && data != 0) u_drops.sample(DROP_LATE);
    if (addr == REG_IRQ_STATUS && data[IRQ_LATE]) u_irq.sample(IRQ_LATE);
  endtask

  task automatic apb_expect(input int addr, input int unsigned expected, input string what);
    int unsigned data;
    apb_read(addr, data);
    check(data == expected, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================
  // LATE_COUNT and the LATE cause against the late decisions since their
  // last clears, and irq_o with only that cause enabled
  task automatic check_registers(input bit clear_count, input bit clear_cause);
    wait_quiet();
    apb_expect(REG_LATE_COUNT, late_since_clear, "LATE_COUNT");
    apb_expect(REG_IRQ_STATUS, int'(cause_expected) << IRQ_LATE, "IRQ_STATUS");
    check(irq === cause_expected, $sformatf("irq_o %b with the LATE cause %0d", irq, cause_expected
          ));
    count_reads++;
    cause_reads += cause_expected;
    if (clear_cause) begin
      apb_write(REG_IRQ_STATUS, 1 << IRQ_LATE);
      cause_expected = 1'b0;
      repeat (3) @(negedge clk);
      check(irq === 1'b0, "irq_o still high after the LATE cause was cleared");
      apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after its clear");
    end
    if (clear_count) begin
      apb_write(REG_LATE_COUNT, $urandom);
      late_since_clear = 0;
      apb_expect(REG_LATE_COUNT, 0, "LATE_COUNT after its clear");
    end
  endtask

  task automatic run_start();
    apb_write(REG_CTRL, 1);
  endtask

  // L is written with the block idle, between runs
  task automatic set_latency(input int value);
    int unsigned status;
    int          polls;
    wait_drained();
    apb_write(REG_CTRL, 0);
    polls = 0;
    do begin
      apb_read(REG_STATUS, status);
      polls++;
    end while (!status[STATUS_IDLE] && polls < 16);
    check(status[STATUS_IDLE], $sformatf("STATUS 0x%08h not idle with the queues empty", status));
    apb_write(REG_LATENCY, value);
    latency = value;
    spacing = spacing_for(value);
    latency_changes++;
    run_start();
  endtask

  task automatic check_idle();
    int unsigned status;
    wait_drained();
    apb_write(REG_CTRL, 0);
    repeat (4) @(negedge clk);
    apb_read(REG_STATUS, status);
    check(status[STATUS_IDLE], $sformatf("STATUS 0x%08h not idle with the queues empty", status));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  function automatic void shuffle(ref int order[CHANNELS]);
    int other;
    int keep;
    for (int i = 0; i < CHANNELS; i++) order[i] = i;
    for (int i = CHANNELS - 1; i > 0; i--) begin
      other        = int'($urandom_range(i));
      keep         = order[i];
      order[i]     = order[other];
      order[other] = keep;
    end
  endfunction

  // Every boundary lead on every channel, each queue empty
  task automatic test_empty(input int rounds);
    int     order [CHANNELS];
    longint start;
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < BOUNDARY_COUNT; i++) begin
        shuffle(order);
        start = clear_start(longint'(between(8, 600)));
        for (int c = 0; c < CHANNELS; c++) begin
          offer(start + 3 * c, order[c], BOUNDARY_LEADS[i]);
        end
        wait_drained();
        check_registers(round == rounds - 1 && i == 2, i == 4);
      end
    end
  endtask

  // Seven decisions on the channel, then the boundary leads with seven and
  // eight entries queued. A decision of lead R or R + 1 is left out there,
  // because its release would come before the queued ones, and one in range
  // onto eight entries would be the ninth.
  task automatic fill_channel(input int ch, input longint first_edge, input int step,
                              input int final_lead, input int head_gap, input bit head_lates);
    longint final_at;
    longint head_at;
    final_at = first_edge + 10 * longint'(step);
    head_at  = final_at + longint'(head_gap);
    for (int j = 0; j < DEPTH - 1; j++) begin
      offer(first_edge + j * step, ch, int'(head_at + j * spacing - (first_edge + j * step)));
    end
    offer(first_edge + 7 * step, ch, 2);
    offer(first_edge + 8 * step, ch, 4096);
    offer(first_edge + 9 * step, ch, random_late());
    offer(final_at, ch, final_lead);
    offer(final_at + longint'(step), ch, 2);
    offer(final_at + 2 * step, ch, 4096);
    offer(final_at + 3 * step, ch, random_late());
    if (head_lates) begin
      for (longint at = head_at - 2; at <= head_at + 1; at++) begin
        offer(at, ch, chance(50) ? 2 : 4096);
      end
    end
  endtask

  task automatic test_queues(input int rounds);
    int     order      [CHANNELS];
    int     final_lead;
    int     gap_limit;
    longint start;
    longint wrap_at;
    for (int round = 0; round < rounds; round++) begin
      shuffle(order);
      final_lead = (round % 2 == 0) ? LEAD_LIMIT : LEAD_LIMIT - 1;
      gap_limit  = final_lead - DEPTH * spacing;
      start      = clear_start(16);
      if (gap_limit < 400) begin
        bench_fail($sformatf("L %0d spaces the releases too far for eight entries", latency));
        return;
      end

      // One round puts the wrap of the counter inside the queues
      if (round == 1) begin
        wrap_at = (start / TURN_EDGES + 2) * TURN_EDGES;
        start   = wrap_at - 44 - longint'(gap_limit) / 2 - 3 * longint'(spacing);
      end

      // Four channels interleaved: the head released at the edge after the
      // eighth decision, two edges after it, at a random gap and at the
      // largest gap, with late decisions around the later head releases
      fill_channel(order[0], start, 4, final_lead, 1, 1'b0);
      fill_channel(order[1], start + 1, 4, final_lead, 2, 1'b0);
      fill_channel(order[2], start + 2, 4, final_lead, between(200, gap_limit / 2), 1'b1);
      fill_channel(order[3], start + 3, 4, final_lead, gap_limit, 1'b1);
      wait_drained();
      check_registers(round == 2, round % 2 == 1);
    end
  endtask

  // Several channels releasing at one edge at the boundary leads, with late
  // decisions of the same edge beside them
  task automatic test_channels(input int rounds);
    int     order      [CHANNELS];
    longint start;
    longint release_at;
    for (int round = 0; round < rounds; round++) begin
      shuffle(order);

      // Sixteen channels at one edge, leads R to R + 15
      release_at = clear_start(40) + 20;
      for (int i = 0; i < CHANNELS; i++) begin
        offer(shift(release_at, -(SETUP + i)), order[i], SETUP + i);
      end
      offer(release_at - 2, order[0], 2);
      offer(release_at - 1, order[1], 1);
      offer(release_at, order[2], 2);
      offer(release_at + 1, order[3], 4096);
      wait_drained();

      // Sixteen channels at one edge, leads 4,095 down to 4,080
      shuffle(order);
      release_at = clear_start(40) + 4100;
      offer(release_at - 4096, order[15], 4096);
      for (int i = 0; i < CHANNELS; i++) begin
        offer(shift(release_at, i - LEAD_LIMIT), order[i], LEAD_LIMIT - i);
      end
      offer(release_at - 2, order[4], 2);
      offer(release_at, order[5], 4096);
      wait_drained();
      check_registers(1'b0, 1'b1);

      // Leads 3, 4, 4,094 and 4,095 at one edge, the last two onto seven
      // entries, and 2 and 4,096 of that edge dropped
      shuffle(order);
      start      = clear_start(40);
      release_at = start + 40 + 4100;
      if (round % 2 == 1) begin
        release_at = shift((release_at / TURN_EDGES + 1) * TURN_EDGES, round / 2 - 1);
      end
      for (int j = 0; j < DEPTH - 1; j++) begin
        offer(shift(release_at, 4 * j - 40 - LEAD_LIMIT), order[0],
              40 - 4 * j + LEAD_LIMIT - (DEPTH - 1 - j) * spacing);
        offer(shift(release_at, 4 * j - 38 - LEAD_LIMIT), order[1],
              38 - 4 * j + LEAD_LIMIT - (DEPTH - 1 - j) * spacing);
      end
      offer(release_at - 4096, order[2], 4096);
      offer(shift(release_at, -LEAD_LIMIT), order[0], LEAD_LIMIT);
      offer(shift(release_at, 1 - LEAD_LIMIT), order[1], LEAD_LIMIT - 1);
      offer(shift(release_at, 2 - LEAD_LIMIT), order[0], 2);
      offer(shift(release_at, 3 - LEAD_LIMIT), order[1], 4096);
      offer(release_at - 4, order[3], 4);
      offer(release_at - 3, order[4], SETUP);
      offer(release_at - 2, order[5], 2);
      offer(release_at - 1, order[0], 4096);
      offer(release_at, order[1], 2);
      wait_drained();
      check_registers(round == rounds - 1, 1'b1);
    end
  endtask

  // Each boundary lead with the release, then the decision, at the five
  // edges around a wrap of the release counter, one lap for each
  task automatic wrap_laps();
    longint wrap_at;
    int     lead;
    int     ch;
    wrap_at = (clear_start(4200) / TURN_EDGES + 1) * TURN_EDGES;
    for (int i = 0; i < BOUNDARY_COUNT; i++) begin
      lead = BOUNDARY_LEADS[i];
      for (int offset = -2; offset <= 2; offset++) begin
        ch = (i * 5 + offset + 2) % CHANNELS;
        offer(shift(wrap_at, offset - lead), ch, lead);
      end
      wrap_at += TURN_EDGES;
      for (int offset = -2; offset <= 2; offset++) begin
        ch = (i * 5 + offset + 12) % CHANNELS;
        offer(shift(wrap_at, offset), ch, lead);
      end
      wrap_at += TURN_EDGES;
    end
    wait_drained();
    check_registers(1'b1, 1'b1);
  endtask

  // The laps at the L of the run, then at the lowest L
  task automatic test_wrap();
    wrap_laps();
    set_latency(LATENCY_LOWEST);
    wrap_laps();
  endtask

  // Random decisions at every lead, one channel kept busy, for several L
  task automatic test_random(input int rounds, input int edges);
    int values[4];
    values = '{LATENCY_LOWEST, LATENCY_DEFAULT, LEAD_LIMIT, between(LATENCY_LOWEST, LEAD_LIMIT)};
    for (int round = 0; round < rounds; round++) begin
      if (round > 0) set_latency(values[round%4]);
      hot_channel = int'($urandom_range(CHANNELS - 1));
      random_rate = between(20, 80);
      repeat (edges) @(negedge clk);
      random_rate = 0;
      wait_drained();
      check_registers(chance(50), chance(50));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed;
  string       test_name;
  int          rounds;
  int          start_latency;

  function automatic bit hit_all(input int depth);
    for (int i = 0; i < BOUNDARY_COUNT; i++) begin
      if (lead_hits[i][depth] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned hits_at(input int lead, input int depth);
    return lead_hits[boundary_index(lead)][depth];
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "empty";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 0;
    if (!$value$plusargs("latency=%d", start_latency)) start_latency = LATENCY_DEFAULT;
    void'($urandom(seed));
    trace        = $test$plusargs("trace");
    errors       = 0;
    bench_errors = 0;
    edge_now     = -1;
    latency      = LATENCY_DEFAULT;
    spacing      = spacing_for(latency);
    random_rate  = 0;
    hot_channel  = 0;
    clear_counts();
    reset_reference();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;

    // Registers start from random values, so reset needs a falling edge
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Reset values, the LATE cause enabled, and a run started
    apb_expect(REG_LATENCY, LATENCY_DEFAULT, "LATENCY after reset");
    apb_expect(REG_LATENCY_MIN, LATENCY_LOWEST, "LATENCY_MIN after reset");
    apb_expect(REG_LATE_COUNT, 0, "LATE_COUNT after reset");
    apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    apb_write(REG_IRQ_ENABLE, 1 << IRQ_LATE);
    if (start_latency != LATENCY_DEFAULT) begin
      set_latency(start_latency);
    end else begin
      run_start();
    end

    case (test_name)
      "empty":    test_empty((rounds > 0) ? rounds : 2);
      "queues":   test_queues((rounds > 0) ? rounds : 4);
      "channels": test_channels((rounds > 0) ? rounds : 2);
      "wrap":     test_wrap();
      "random":   test_random((rounds > 0) ? rounds : 8, 12000);
      default:    fail($sformatf("unknown test %s", test_name));
    endcase

    // A late decision wrongly queued would release within a turn
    wait_drained();
    wait_until(last_late_at + TURN_EDGES + 8);
    check_registers(1'b0, 1'b0);
    check_idle();

    // What the test reached
    case (test_name)
      "empty": begin
        check(hit_all(0), "a boundary lead missing with the queue empty");
      end
      "queues": begin
        check(hits_at(2, 7) > 0 && hits_at(4096, 7) > 0 && hits_at(4094, 7) > 0 && hits_at(4095, 7
              ) > 0, "a boundary lead missing with seven entries");
        check(hits_at(2, 8) > 0 && hits_at(4096, 8) > 0,
              "a late decision missing with eight entries");
        check(queue_wraps > 0, "no queue held entries on both sides of the wrap");
      end
      "channels": begin
        check(most_strobes == NUM_CHAN, $sformatf("at most %0d strobes at one edge", most_strobes));
        check(low_pair_edges > 0 && high_pair_edges > 0 && mixed_edges > 0,
              "no edge with several channels at the boundary leads");
        check(late_beside_release > 0, "no late decision beside a release");
      end
      "wrap": begin
        for (int i = 0; i < BOUNDARY_COUNT; i++) begin
          check(wrap_release_hits[i] >= 10 && wrap_decision_hits[i] >= 10, $sformatf(
                "lead %0d: %0d releases and %0d decisions at the wrap",
                BOUNDARY_LEADS[i],
                wrap_release_hits[i],
                wrap_decision_hits[i]
                ));
        end
      end
      "random": begin
        check(hit_all(0), "a boundary lead missing with the queue empty");
        check(hits_at(2, 8) > 0 || hits_at(4096, 8) > 0, "no late decision at a full queue");
        check(latency_changes >= 3, "L not changed");
      end
      default: ;
    endcase
    for (int k = 0; k < NUM_CLASSES; k++) begin
      check(class_hits[k] > 0, $sformatf("no strobe of class %0d", k));
    end
    check(late_pulses == lates && lates > 0 && released == queued && queued > 0, $sformatf(
          "%0d late pulses for %0d late decisions, %0d releases for %0d queued",
          late_pulses,
          lates,
          released,
          queued
          ));

    // Summary
    $display("rel %s: last L %0d, %0d decisions, %0d queued and released, %0d late and dropped",
             test_name, latency, decisions, queued, lates);
    $display("rel %s: %0d fine fields compared, late pulse %0d edges after its decision",
             test_name, fields_checked, late_lag);
    for (int i = 0; i < BOUNDARY_COUNT; i++) begin
      $display("rel %s: lead %4d at depth 0..8: %0d %0d %0d %0d %0d %0d %0d %0d %0d", test_name,
               BOUNDARY_LEADS[i], lead_hits[i][0], lead_hits[i][1], lead_hits[i][2],
               lead_hits[i][3], lead_hits[i][4], lead_hits[i][5], lead_hits[i][6], lead_hits[i][7],
               lead_hits[i][8]);
    end
    $display("rel %s: %0d releases and %0d decisions at the wrap, %0d queues across it", test_name,
             wrap_release_hits.sum(), wrap_decision_hits.sum(), queue_wraps);
    $display("rel %s: at most %0d strobes at one edge", test_name, most_strobes);
    $display(
        "rel %s: edges with two strobes of lead R or R + 1 %0d, of 4,094 or 4,095 %0d, both %0d",
        test_name, low_pair_edges, high_pair_edges, mixed_edges);
    $display("rel %s: late decisions beside a release %0d, beside one of their own channel %0d",
             test_name, late_beside_release, late_beside_own);
    $display("rel %s: %0d counter reads, %0d with the cause set, stimulus faults %0d", test_name,
             count_reads, cause_reads, bench_errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
