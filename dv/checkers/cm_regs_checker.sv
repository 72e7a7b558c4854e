// ============================================================================
// cm_regs_checker.sv : APB4, window, bank, analyzer, time-of-flight and gain assertions
// ============================================================================

module cm_regs_checker
  import cm_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic                  pready_o,
    input logic [APB_DATA_W-1:0] prdata_o,
    input logic                  pslverr_o,
    input logic                  model_valid,
    input logic                  hist_read_valid,
    input logic                  idle_q,
    input logic                  calc_start,
    input logic                  calc_busy,
    input logic                  irq_o,

    // Model banks
    input logic                                              model_bank,
    input logic                                              bank_select,
    input logic         [   NUM_BANKS-1:0][             1:0] bank_code,
    input logic                                              active,
    input logic                                              draining,
    input logic         [     STAMP_W-1:0]                   swap_stamp,
    input logic                                              arm,
    input logic                                              arm_read,
    input logic                                              fire,
    input logic                                              drained,
    input logic                                              drained_cause,
    input logic         [        TS_W-1:0]                   swap_time,
    input logic         [        TS_W-1:0]                   ts,
    input logic         [     STAMP_W-1:0]                   cycle,
    input logic         [   LATENCY_W-1:0]                   latency,
    input logic         [TREE_COUNT_W-1:0]                   tree_max,
    input logic         [   NUM_BANKS-1:0][TREE_COUNT_W-1:0] tree_count,
    input base_scores_t [   NUM_BANKS-1:0]                   base_score,
    input logic         [   NUM_BANKS-1:0][ MODEL_CLASS_W:0] class_count,
    input class_map_t   [   NUM_BANKS-1:0]                   class_map,

    // Multiplicity analyzer
    input msr_read_t    msr_read,
    input msr_rdata_t   msr_rdata,
    input msr_command_t msr_command,
    input logic         msr_busy,
    input logic         msr_done_event,
    input logic         msr_done_cause,

    // Time of flight
    input tof_read_t    tof_read,
    input tof_rdata_t   tof_rdata,
    input tof_cfg_t     tof_cfg,
    input tof_command_t tof_command,
    input logic         tof_busy,
    input logic         run,

    // Gain tracking
    input gain_cfg_t                                          gain_cfg,
    input gain_command_t                                      gain_command,
    input channel_mask_t                                      gain_limit_flags,
    input channel_mask_t                                      gain_limit_pulse,
    input logic          [NUM_CHANNELS-1:0][GAIN_VALUE_W-1:0] gain_live_gain,
    input logic          [NUM_CHANNELS-1:0][GAIN_ACCUM_W-1:0] gain_live_accum,
    input logic                                               gain_limit_cause
);

  localparam int unsigned TRANSFER_BOUND = 64;
  localparam int unsigned CALC_BOUND = 40;
  localparam logic [1:0] STANDBY = 2'd0;
  localparam logic [1:0] ACTIVE = 2'd1;
  localparam logic [1:0] DRAINING = 2'd2;
  localparam int unsigned CLASS_COUNT_W = MODEL_CLASS_W + 1;

  typedef struct packed {
    logic [TREE_COUNT_W-1:0]  tree_count;
    base_scores_t             base_score;
    logic [CLASS_COUNT_W-1:0] class_count;
    class_map_t               class_map;
  } page_t;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is sampled on the clock to see the outputs quiet in reset. The first edge of a reset is
  // skipped, since flops reset by a low level at power-up settle only there.
  /* verilator lint_off SYNCASYNCNET */
  assert_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_ni ##1 !rst_ni |-> !pready_o && !irq_o);

  assert_bank_reset :
  assert property (disable iff (1'b0) !rst_ni ##1 !rst_ni |-> !active && !draining && !arm);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Master duties
  // ==========================================================================
  assert_setup_then_access :
  assert property (psel_i && !penable_i |=> psel_i && penable_i);

  assert_access_held :
  assert property (psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  // ==========================================================================
  // Slave responses
  // ==========================================================================
  assert_ready_in_access :
  assert property (pready_o |-> psel_i && penable_i);

  assert_error_with_ready :
  assert property (pslverr_o |-> pready_o);

  assert_read_data_known :
  assert property (pready_o && !pwrite_i |-> !$isunknown(prdata_o));

  assert_outputs_known :
  assert property (!$isunknown(
      {pready_o, pslverr_o, irq_o, model_valid, hist_read_valid, msr_read.valid, msr_command}
  ));

  assert_tof_outputs_known :
  assert property (!$isunknown({tof_read.valid, tof_command, tof_cfg}));

  int unsigned transfer_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_wait <= 0;
    end else if (psel_i && penable_i && !pready_o) begin
      transfer_wait <= transfer_wait + 1;
    end else begin
      transfer_wait <= 0;
    end
  end

  assert_transfer_bound :
  assert property (transfer_wait < TRANSFER_BOUND);

  // ==========================================================================
  // Window requests
  // ==========================================================================
  assert_model_one_cycle :
  assert property (model_valid |=> !model_valid);

  assert_model_selected_bank :
  assert property (model_valid |-> model_bank == bank_select);

  assert_model_standby_bank :
  assert property (model_valid && !idle_q |-> bank_code[model_bank] == STANDBY);

  assert_model_in_transfer :
  assert property (model_valid |-> psel_i && penable_i);

  assert_hist_one_cycle :
  assert property (hist_read_valid |=> !hist_read_valid);

  assert_hist_in_read :
  assert property (hist_read_valid |-> psel_i && penable_i && !pwrite_i);

  // ==========================================================================
  // Analyzer window
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:0] MSR_WINDOW = APB_ADDR_W'('h0800);

  logic msr_outstanding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msr_outstanding <= 1'b0;
    end else if (msr_read.valid && !msr_rdata.valid) begin
      msr_outstanding <= 1'b1;
    end else if (msr_rdata.valid) begin
      msr_outstanding <= 1'b0;
    end
  end

  assert_msr_read_one_cycle :
  assert property (msr_read.valid |=> !msr_read.valid);

  assert_msr_read_low_word :
  assert property (msr_read.valid |-> psel_i && penable_i && !pwrite_i &&
                   paddr_i == MSR_WINDOW + APB_ADDR_W'(8 * msr_read.result));

  assert_msr_read_result :
  assert property (msr_read.valid |-> msr_read.result < MSR_RESULT_W'(MSR_RESULTS));

  assert_msr_read_single :
  assert property (msr_read.valid |-> !msr_outstanding);

  assert_msr_response_requested :
  assert property (msr_rdata.valid |-> msr_outstanding || msr_read.valid);

  assert_msr_response_returned :
  assert property (msr_rdata.valid |=> pready_o && !pslverr_o && prdata_o == $past(
      msr_rdata.data[APB_DATA_W-1:0]
  ));

  // ==========================================================================
  // Analyzer commands
  // ==========================================================================
  // The status beside a command pulse shows the state of the write's
  // completion edge, which no command can have changed since its check
  assert_msr_one_command :
  assert property ($onehot0(msr_command));

  assert_msr_command_one_cycle :
  assert property (|msr_command |=> !(|msr_command));

  assert_msr_no_command_while_busy :
  assert property (msr_command.start || msr_command.clear |-> !msr_busy);

  assert_msr_done_cause :
  assert property (msr_done_event |=> msr_done_cause);

  // ==========================================================================
  // Time-of-flight window
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:0] TOF_WINDOW = APB_ADDR_W'('h1000);
  localparam int unsigned TOF_SLOT_STRIDE = 'h200;

  logic tof_outstanding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tof_outstanding <= 1'b0;
    end else if (tof_read.valid && !tof_rdata.valid) begin
      tof_outstanding <= 1'b1;
    end else if (tof_rdata.valid) begin
      tof_outstanding <= 1'b0;
    end
  end

  assert_tof_read_one_cycle :
  assert property (tof_read.valid |=> !tof_read.valid);

  assert_tof_read_address :
  assert property (tof_read.valid |-> psel_i && penable_i && !pwrite_i &&
                   paddr_i == TOF_WINDOW + APB_ADDR_W'(TOF_SLOT_STRIDE * tof_read.slot) +
                   APB_ADDR_W'(4 * tof_read.bin));

  assert_tof_read_single :
  assert property (tof_read.valid |-> !tof_outstanding);

  assert_tof_response_requested :
  assert property (tof_rdata.valid |-> tof_outstanding || tof_read.valid);

  assert_tof_response_returned :
  assert property (tof_rdata.valid |=> pready_o && !pslverr_o && prdata_o == $past(tof_rdata.data));

  // ==========================================================================
  // Time-of-flight configuration and commands
  // ==========================================================================
  // The status of a cycle shows the state of the edge that starts it, so a
  // change or a command at edge x is compared with the state of edge x - 1
  assert_tof_slots_stable_while_busy :
  assert property (tof_busy |=> $stable(tof_cfg.slot));

  assert_tof_no_clear_while_busy :
  assert property (tof_command.clear |-> !tof_busy && !tof_cfg.enable);

  assert_tof_enable_from_idle :
  assert property ($rose(tof_cfg.enable) |-> !tof_busy);

  assert_tof_one_command :
  assert property ($onehot0(tof_command));

  assert_tof_command_one_cycle :
  assert property (|tof_command |=> !(|tof_command));

  assert_tof_run_start :
  assert property (tof_command.run_start == $rose(run));

  // A clear that the write's completion edge x gives is seen by the unit at
  // x + 1 and no other edge. Status reads and refusals take the state at one
  // edge of their transfer, so they cannot tell a clear that acts an edge
  // early, and only this check holds the sweep to x + 1 to x + 136.
  localparam logic [APB_ADDR_W-1:0] TOF_CTRL = APB_ADDR_W'('h0300);

  logic tof_clear_written;
  logic tof_clear_written_q;

  assign tof_clear_written = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o &&
                             paddr_i == TOF_CTRL && pstrb_i[0] && pwdata_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tof_clear_written_q <= 1'b0;
    end else begin
      tof_clear_written_q <= tof_clear_written;
    end
  end

  assert_tof_clear_edge :
  assert property (tof_command.clear == tof_clear_written_q);

  // Both window ends within reach and the two channels apart, in every slot
  for (genvar s = 0; s < TOF_SLOTS; s++) begin : g_tof_slot
    int window_start;
    int window_end;

    assign window_start = int'(tof_cfg.slot[s].window_start);
    assign window_end   = window_start + (int'(TOF_BINS) << tof_cfg.slot[s].width_shift);

    assert_tof_window_in_reach :
    assert property (window_start >= -int'(TOF_REACH) && window_end <= int'(TOF_REACH));

    assert_tof_channels_differ :
    assert property (tof_cfg.slot[s].start_channel != tof_cfg.slot[s].stop_channel);
  end

  // ==========================================================================
  // Gain tracking settings and commands
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:0] GAIN_CTRL = APB_ADDR_W'('h0180);
  localparam logic [APB_ADDR_W-1:0] GAIN_EDGE = APB_ADDR_W'('h0184);
  localparam logic [APB_ADDR_W-1:0] GAIN_THRESHOLD = APB_ADDR_W'('h0190);
  localparam logic [APB_ADDR_W-1:0] GAIN_LIMIT = APB_ADDR_W'('h0198);
  localparam logic [APB_ADDR_W-1:0] GAIN_LIVE = APB_ADDR_W'('h01C0);
  localparam logic [APB_ADDR_W-1:0] CHANNEL_BASE = APB_ADDR_W'('h0400);
  localparam logic [APB_ADDR_W-1:0] CH_ENERGY = APB_ADDR_W'('h0020);
  localparam int unsigned CHANNEL_STRIDE = 'h40;
  localparam int ENERGY_MIN = -(2 ** (FEATURE_W - 1));
  localparam int ENERGY_MAX = 2 ** (FEATURE_W - 1) - 1;

  // Values of the edge before, kept in flops for the edge comparisons below
  gain_cfg_t     gain_cfg_q;
  channel_mask_t gain_limit_flags_q;
  channel_mask_t gain_limit_pulse_q;

  always_ff @(posedge clk_i) begin
    gain_cfg_q         <= gain_cfg;
    gain_limit_flags_q <= gain_limit_flags;
    gain_limit_pulse_q <= gain_limit_pulse;
  end

  // A setting changes at the completion edge of a write checked one edge
  // before, and both edges are idle
  assert_gain_settings_stable_while_busy :
  assert property (gain_cfg != gain_cfg_q |-> $past(idle_q) && $past(idle_q, 2));

  assert_gain_command_while_idle :
  assert property (gain_command != '0 |-> idle_q);

  assert_gain_command_one_cycle :
  assert property (gain_command != '0 |=> gain_command == '0);

  assert_gain_outputs_known :
  assert property (!$isunknown({gain_cfg, gain_command}));

  // Every accepted write, decoded here from the bus, and its command at the
  // edge after its completion
  logic          gain_written;
  logic          gain_settings_written;
  logic          gain_ctrl_written;
  channel_mask_t gain_energy_written;
  channel_mask_t gain_clear_written;
  logic          gain_settings_written_q;
  logic          gain_ctrl_written_q;
  channel_mask_t gain_energy_written_q;
  channel_mask_t gain_clear_written_q;

  assign gain_written = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o;
  assign gain_settings_written = gain_written && paddr_i >= GAIN_EDGE && paddr_i <= GAIN_THRESHOLD;
  assign gain_ctrl_written = gain_written && paddr_i == GAIN_CTRL;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      gain_energy_written[c] = gain_written &&
          paddr_i == CHANNEL_BASE + APB_ADDR_W'(CHANNEL_STRIDE * c) + CH_ENERGY;
    end
    gain_clear_written = '0;
    if (gain_written && paddr_i == GAIN_LIMIT) begin
      gain_clear_written = pwdata_i[NUM_CHANNELS-1:0] & {{8{pstrb_i[1]}}, {8{pstrb_i[0]}}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_settings_written_q <= 1'b0;
      gain_ctrl_written_q     <= 1'b0;
      gain_energy_written_q   <= '0;
      gain_clear_written_q    <= '0;
    end else begin
      gain_settings_written_q <= gain_settings_written;
      gain_ctrl_written_q     <= gain_ctrl_written;
      gain_energy_written_q   <= gain_energy_written;
      gain_clear_written_q    <= gain_clear_written;
    end
  end

  channel_mask_t gain_enable_rise;
  channel_mask_t gain_clear_expected;
  channel_mask_t gain_flags_fell;
  channel_mask_t gain_flags_rose;

  assign gain_enable_rise = gain_cfg.enable & ~gain_cfg_q.enable;
  assign gain_clear_expected = gain_settings_written_q ? '1 :
                               (gain_ctrl_written_q ? gain_enable_rise : '0);
  assign gain_flags_fell = gain_limit_flags_q & ~gain_limit_flags;
  assign gain_flags_rose = gain_limit_flags & ~gain_limit_flags_q;

  assert_gain_reload_edge :
  assert property (gain_command.reload == gain_energy_written_q);

  assert_gain_clear_edge :
  assert property (gain_command.clear == gain_clear_expected);

  assert_gain_refused_write_changes_nothing :
  assert property (pready_o && pslverr_o |=> gain_cfg == gain_cfg_q && gain_command == '0 &&
                   gain_flags_fell == '0);

  // Every setting inside the ranges that the write refusals keep
  int gain_window_low;
  int gain_window_high;

  assign gain_window_low  = int'(gain_cfg.edge_energy) - int'(gain_cfg.half_width);
  assign gain_window_high = int'(gain_cfg.edge_energy) + int'(gain_cfg.half_width);

  assert_gain_settings_in_range :
  assert property (gain_window_low >= ENERGY_MIN && gain_window_high <= ENERGY_MAX &&
                   gain_cfg.half_width != '0 && gain_cfg.low_weight != '0 &&
                   gain_cfg.high_weight != '0 &&
                   GAIN_THRESHOLD_W'(gain_cfg.low_weight) <= gain_cfg.threshold &&
                   GAIN_THRESHOLD_W'(gain_cfg.high_weight) <= gain_cfg.threshold &&
                   gain_cfg.threshold <= GAIN_THRESHOLD_W'(GAIN_THRESHOLD_MAX) &&
                   gain_cfg.step != '0);

  // ==========================================================================
  // Gain limit flags
  // ==========================================================================
  // A pulse at the clearing edge leaves its flag set
  assert_gain_limit_set_by_pulse :
  assert property ((gain_flags_rose & ~gain_limit_pulse_q) == '0);

  assert_gain_limit_pulse_sets :
  assert property ((gain_limit_pulse_q & ~gain_limit_flags) == '0);

  assert_gain_limit_cleared_by_write :
  assert property ((gain_flags_fell & ~gain_clear_written_q) == '0);

  assert_gain_limit_clear_acts :
  assert property ((gain_limit_flags & gain_clear_written_q & ~gain_limit_pulse_q) == '0);

  assert_gain_limit_cause :
  assert property (gain_limit_pulse != '0 |=> gain_limit_cause);

  // ==========================================================================
  // Gain reads
  // ==========================================================================
  // A read returns the word that the unit's ports and the flags held
  // GAIN_READ_LAG edges before its completion edge
  localparam int unsigned GAIN_READ_LAG = 2;

  logic          [ NUM_CHANNELS-1:0][  APB_DATA_W-1:0]                 gain_live_word;
  logic          [GAIN_READ_LAG-1:0][NUM_CHANNELS-1:0][APB_DATA_W-1:0] gain_live_history_q;
  channel_mask_t [GAIN_READ_LAG-1:0]                                   gain_limit_history_q;
  logic                                                                gain_read;
  logic                                                                gain_live_read;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      gain_live_word[c] = {gain_live_accum[c], gain_live_gain[c]};
    end
  end

  always_ff @(posedge clk_i) begin
    gain_live_history_q[0]  <= gain_live_word;
    gain_limit_history_q[0] <= gain_limit_flags;
    for (int k = 1; k < GAIN_READ_LAG; k++) begin
      gain_live_history_q[k]  <= gain_live_history_q[k-1];
      gain_limit_history_q[k] <= gain_limit_history_q[k-1];
    end
  end

  assign gain_read = psel_i && penable_i && pready_o && !pwrite_i && !pslverr_o;
  assign gain_live_read = gain_read && paddr_i >= GAIN_LIVE &&
                          paddr_i < GAIN_LIVE + APB_ADDR_W'(4 * NUM_CHANNELS);

  assert_gain_live_read :
  assert property (gain_live_read |->
                   prdata_o == gain_live_history_q[GAIN_READ_LAG-1][paddr_i[2+:CHANNEL_W]]);

  assert_gain_limit_read :
  assert property (gain_read && paddr_i == GAIN_LIMIT |->
                   prdata_o == APB_DATA_W'(gain_limit_history_q[GAIN_READ_LAG-1]));

  // ==========================================================================
  // Latency computation
  // ==========================================================================
  // Counted from the latest write that restarts it
  int unsigned calc_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_length <= 0;
    end else if (calc_start) begin
      calc_length <= 0;
    end else if (calc_busy) begin
      calc_length <= calc_length + 1;
    end else begin
      calc_length <= 0;
    end
  end

  assert_calc_bound :
  assert property (calc_length <= CALC_BOUND);

  // ==========================================================================
  // Bank states
  // ==========================================================================
  assert_one_bank_active :
  assert property ((bank_code[0] == ACTIVE) != (bank_code[1] == ACTIVE));

  assert_bank_codes :
  assert property (bank_code[0] != 2'd3 && bank_code[1] != 2'd3);

  assert_draining_only_inactive :
  assert property (bank_code[active] == ACTIVE &&
                   bank_code[!active] == (draining ? DRAINING : STANDBY));

  assert_tree_counts_in_limit :
  assert property (tree_max != '0 && tree_max <= TREE_COUNT_W'(MAX_TREES) &&
                   tree_count[0] != '0 && tree_count[0] <= tree_max &&
                   tree_count[1] != '0 && tree_count[1] <= tree_max);

  // No class count outside 1 to 4 and no model class mapped to saturated
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_classes
    logic map_saturated;

    always_comb begin
      map_saturated = 1'b0;
      for (int k = 0; k < MODEL_CLASSES; k++) begin
        map_saturated |= class_map[b][k] == CLASS_SATURATED;
      end
    end

    assert_class_count_in_range :
    assert property (class_count[b] != '0 && class_count[b] <= CLASS_COUNT_W'(MODEL_CLASSES));

    assert_class_map_not_saturated :
    assert property (!map_saturated);
  end

  // ==========================================================================
  // Swap edge
  // ==========================================================================
  // The swap edge is recomputed here with a full 48-bit subtraction. A match
  // within two edges of an earlier one is flushed by that one's swap.
  logic [TS_W-1:0] ts_difference;
  logic            armed_match;
  logic            armed_match_q;
  logic            armed_match_qq;
  logic            leading_match;

  assign ts_difference = ts - swap_time;
  assign armed_match   = arm && !ts_difference[TS_W-1];
  assign leading_match = armed_match && !armed_match_q && !armed_match_qq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_match_q  <= 1'b0;
      armed_match_qq <= 1'b0;
    end else begin
      armed_match_q  <= armed_match;
      armed_match_qq <= armed_match_q;
    end
  end

  assert_swap_at_first_match :
  assert property (leading_match |-> ##3 $changed(active));

  assert_swap_only_after_match :
  assert property ($changed(active) |-> $past(leading_match, 3));

  assert_swap_starts_drain :
  assert property ($changed(active) |-> $rose(draining) && !arm_read && $past(arm_read));

  assert_swap_stamp :
  assert property ($rose(draining) |-> swap_stamp == cycle - STAMP_W'(SWAP_DELAY));

  assert_no_swap_while_draining :
  assert property (fire |-> !draining);

  assert_swap_time_stable :
  assert property (arm_read |-> $stable(swap_time));

  assert_arm_only_standby :
  assert property ($rose(arm) |-> bank_code[!active] == STANDBY);

  // ==========================================================================
  // Drain
  // ==========================================================================
  // Counted from the first draining edge against the latency taken at the swap
  logic        [LATENCY_W-1:0] drain_latency;
  int unsigned                 drain_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_latency <= '0;
    end else if (fire) begin
      drain_latency <= latency;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_length <= 0;
    end else if (draining) begin
      drain_length <= drain_length + 1;
    end else begin
      drain_length <= 0;
    end
  end

  assert_drain_bound :
  assert property (draining |-> drain_length < int'(drain_latency));

  logic drain_full;

  assign drain_full = (drain_length + 1 == int'(drain_latency));

  assert_drain_full_or_idle :
  assert property ($fell(draining) |-> $past(drain_full || idle_q));

  assert_drain_ends_on_idle :
  assert property (draining && idle_q |=> !draining);

  assert_drained_at_drain_end :
  assert property ($fell(draining) |-> $past(drained));

  assert_drained_ends_drain :
  assert property (drained |-> draining ##1 !draining && drained_cause);

  // ==========================================================================
  // Model page
  // ==========================================================================
  // A page register that changes while running belonged to a standby bank
  // with no swap armed at the writing edge
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_page
    page_t page;
    page_t page_q;
    logic  page_writable_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        page_writable_q <= 1'b1;
      end else begin
        page_writable_q <= idle_q || (bank_code[b] == STANDBY && !arm_read);
      end
    end

    // The previous page is kept here because Verilator's $changed of a net
    // assigned in a generate block never updates its sampled history
    always_ff @(posedge clk_i) begin
      page_q <= page;
    end

    assign page = {tree_count[b], base_score[b], class_count[b], class_map[b]};

    assert_page_write_standby :
    assert property (page != page_q |-> page_writable_q);
  end

endmodule

bind cm_regs cm_regs_checker u_cm_regs_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pready_o        (pready_o),
    .prdata_o        (prdata_o),
    .pslverr_o       (pslverr_o),
    .model_valid     (regs_tree_model_o.valid),
    .hist_read_valid (regs_hist_read_o.valid),
    .idle_q          (idle),
    .calc_start      (calc_start),
    .calc_busy       (calc_busy),
    .irq_o           (irq_o),
    .model_bank      (regs_tree_model_o.bank),
    .bank_select     (u_bank.select_q),
    .bank_code       ({u_bank.code[1], u_bank.code[0]}),
    .active          (u_bank.active_q),
    .draining        (u_bank.draining_q),
    .swap_stamp      (u_bank.swap_stamp_q),
    .arm             (u_bank.arm_q),
    .arm_read        (u_bank.arm_read),
    .fire            (u_bank.fire),
    .drained         (u_bank.drained_o),
    .drained_cause   (u_global.irq_status_q[13]),
    .swap_time       (u_bank.swap_time_q),
    .ts              (time_regs_ts_i),
    .cycle           (time_regs_cycle_i),
    .latency         (latency),
    .tree_max        (u_bank.tree_max_q),
    .tree_count      (u_bank.tree_count_q),
    .base_score      (u_bank.base_score_q),
    .class_count     (u_bank.class_count_q),
    .class_map       (u_bank.class_map_q),
    .msr_read        (regs_msr_read_o),
    .msr_rdata       (msr_regs_rdata_i),
    .msr_command     (regs_msr_command_o),
    .msr_busy        (msr_regs_status_i.busy),
    .msr_done_event  (msr_regs_status_i.done_event),
    .msr_done_cause  (u_global.irq_status_q[14]),
    .tof_read        (regs_tof_read_o),
    .tof_rdata       (tof_regs_rdata_i),
    .tof_cfg         (regs_tof_cfg_o),
    .tof_command     (regs_tof_command_o),
    .tof_busy        (tof_regs_status_i.busy),
    .run             (run),
    .gain_cfg        (regs_gain_cfg_o),
    .gain_command    (regs_gain_command_o),
    .gain_limit_flags(u_gain.limit_q),
    .gain_limit_pulse(gain_regs_limit_i),
    .gain_live_gain  (gain_regs_gain_i),
    .gain_live_accum (gain_regs_accum_i),
    .gain_limit_cause(u_global.irq_status_q[15])
);
