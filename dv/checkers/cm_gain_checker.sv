// ============================================================================
// cm_gain_checker.sv : accumulator, step, command and busy assertions for cm_gain
// ============================================================================

// The checker reads only some fields of the decision record and the settings
/* verilator lint_off UNUSEDSIGNAL */
module cm_gain_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS,
    parameter int unsigned CHAN_W   = $clog2(NUM_CHAN)
) (
    input logic clk_i,
    input logic rst_ni,

    input decision_t                                      tree_gain_decision_i,
    input logic          [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] regs_gain_base_i,
    input gain_cfg_t                                      regs_gain_cfg_i,
    input gain_command_t                                  regs_gain_command_i,
    input logic          [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] gain_all_gain_o,
    input logic          [NUM_CHAN-1:0][GAIN_ACCUM_W-1:0] gain_regs_accum_o,
    input logic          [NUM_CHAN-1:0]                   gain_regs_limit_o,
    input logic                                           gain_regs_busy_o,

    input logic              s1_valid_q,
    input logic [CHAN_W-1:0] s1_channel_q,
    input logic              s2_valid_q,
    input logic              s2_up_q,
    input logic              s2_down_q,
    input logic [CHAN_W-1:0] s2_channel_q,
    input logic              s3_valid_q
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Settings
  // ==========================================================================
  // The register checks keep K from max(a, b) to 32,767 and a, b and S at
  // least 1. The accumulator bound rests on them.
  logic                            settings_legal;
  logic signed [   GAIN_SUM_W-1:0] threshold;
  logic        [GAIN_WEIGHT_W-1:0] weight_max;

  assign weight_max = regs_gain_cfg_i.low_weight > regs_gain_cfg_i.high_weight ?
                      regs_gain_cfg_i.low_weight : regs_gain_cfg_i.high_weight;
  assign threshold = GAIN_SUM_W'(regs_gain_cfg_i.threshold);
  assign settings_legal = regs_gain_cfg_i.low_weight != '0 && regs_gain_cfg_i.high_weight != '0 &&
                          GAIN_THRESHOLD_W'(weight_max) <= regs_gain_cfg_i.threshold &&
                          regs_gain_cfg_i.threshold <= GAIN_THRESHOLD_W'(GAIN_THRESHOLD_MAX);

  // ==========================================================================
  // Pipeline, busy and commands
  // ==========================================================================
  logic [NUM_CHAN-1:0] command;

  assign command = NUM_CHAN'(regs_gain_command_i.reload | regs_gain_command_i.clear);

  // Busy over the record at the input and a counted decision until the edge
  // after its G write
  assert_busy_at_input :
  assert property (tree_gain_decision_i.valid |-> gain_regs_busy_o);

  assert_busy_after_count :
  assert property (s1_valid_q |-> gain_regs_busy_o ##1 gain_regs_busy_o ##1 gain_regs_busy_o);

  assert_step_needs_decision :
  assert property (s2_up_q || s2_down_q |-> s2_valid_q);

  // At most one step per decision: a stage holds one decision, and it steps
  // up or down or not at all
  assert_one_step :
  assert property (!(s2_up_q && s2_down_q));

  // A stage that held a decision at the edge before holds the next stage's
  assert_stage_follows :
  assert property (s2_valid_q == $past(s1_valid_q));

  assert_last_stage_follows :
  assert property (s3_valid_q == $past(s2_valid_q));

  assert_stage_channel :
  assert property (s2_valid_q |-> s2_channel_q == $past(s1_channel_q));

  // The idle rule: a command never meets a decision in the pipeline, that
  // is in stage 0 (the record at the input) or in stages 1 and 2
  assert_no_command_in_flight :
  assert property (command != '0 |-> !tree_gain_decision_i.valid && !s1_valid_q && !s2_valid_q);

  assert_no_command_while_busy :
  assert property (command != '0 |-> !gain_regs_busy_o);

  // ==========================================================================
  // Outputs known after reset
  // ==========================================================================
  assert_outputs_known :
  assert property (!$isunknown(
      {gain_all_gain_o, gain_regs_accum_o, gain_regs_limit_o, gain_regs_busy_o}
  ));

  // ==========================================================================
  // Per channel
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_channel
    logic signed [  GAIN_SUM_W-1:0] accum;
    logic        [GAIN_VALUE_W-1:0] gain;
    logic        [GAIN_VALUE_W-1:0] gain_q;
    logic        [  GAIN_VALUE_W:0] base_low;
    logic        [  GAIN_VALUE_W:0] base_high;
    logic        [GAIN_VALUE_W-1:0] bound_low;
    logic        [GAIN_VALUE_W-1:0] bound_high;
    logic        [GAIN_VALUE_W-1:0] bound_low_q;
    logic        [GAIN_VALUE_W-1:0] bound_high_q;
    logic        [GAIN_VALUE_W-1:0] step_q;
    logic                           update_q;
    logic                           up_q;
    logic                           down_q;
    logic                           reload_q;
    logic                           command_q;
    logic                           legal_q;
    logic                           rise;
    logic                           fall;
    logic        [  GAIN_VALUE_W:0] full_up;
    logic        [  GAIN_VALUE_W:0] full_down;

    assign accum      = GAIN_SUM_W'($signed(gain_regs_accum_o[ch]));
    assign gain       = gain_all_gain_o[ch];
    assign base_low   = {1'b0, regs_gain_base_i[ch]} - {1'b0, regs_gain_cfg_i.limit};
    assign base_high  = {1'b0, regs_gain_base_i[ch]} + {1'b0, regs_gain_cfg_i.limit};
    assign bound_low  = base_low[GAIN_VALUE_W] ? '0 : base_low[GAIN_VALUE_W-1:0];
    assign bound_high = base_high[GAIN_VALUE_W] ? '1 : base_high[GAIN_VALUE_W-1:0];
    assign rise       = gain > gain_q;
    assign fall       = gain < gain_q;
    assign full_up    = {1'b0, gain_q} + {1'b0, step_q};
    assign full_down  = {1'b0, gain_q} - {1'b0, step_q};

    // The state of the edge before: what each stage did to this channel at
    // that edge, and G and the bounds then. G of the edge before is reset
    // with the unit, because a reset between two edges sets G at once.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        update_q  <= 1'b0;
        up_q      <= 1'b0;
        down_q    <= 1'b0;
        reload_q  <= 1'b0;
        command_q <= 1'b0;
        legal_q   <= 1'b0;
        gain_q    <= GAIN_RESET;
      end else begin
        update_q  <= s1_valid_q && s1_channel_q == CHAN_W'(ch) && !command[ch];
        up_q      <= s2_up_q && s2_channel_q == CHAN_W'(ch) && !regs_gain_command_i.reload[ch];
        down_q    <= s2_down_q && s2_channel_q == CHAN_W'(ch) && !regs_gain_command_i.reload[ch];
        reload_q  <= regs_gain_command_i.reload[ch];
        command_q <= command[ch];
        legal_q   <= settings_legal;
        gain_q    <= gain;
      end
    end

    always_ff @(posedge clk_i) begin
      bound_low_q  <= bound_low;
      bound_high_q <= bound_high;
      step_q       <= regs_gain_cfg_i.step;
    end

    // A lies in (-K, K) after every update
    assert_accum_in_range :
    assert property (update_q && legal_q && settings_legal |-> accum > -$signed(
        threshold
    ) && accum < $signed(
        threshold
    ));

    // A command clears A, and a reload loads G with G_0
    assert_command_clears :
    assert property (command_q |-> accum == '0);

    assert_reload_loads :
    assert property (reload_q |-> gain == $past(regs_gain_base_i[ch]));

    // G moves only at a step or a reload, and a step moves it by at most S,
    // in its own direction
    assert_gain_moves_at_step :
    assert property (rise || fall |-> up_q || down_q || reload_q);

    assert_step_direction :
    assert property (up_q |-> !fall);

    assert_step_direction_down :
    assert property (down_q |-> !rise);

    assert_step_size :
    assert property (up_q || down_q |-> (rise ? gain - gain_q : gain_q - gain) <= step_q);

    // A step never passes a bound and never moves G away from [L_G, U_G]
    assert_up_stops_at_bound :
    assert property (up_q && gain_q < bound_high_q |-> gain <= bound_high_q);

    assert_up_held_at_bound :
    assert property (up_q && gain_q >= bound_high_q |-> gain == gain_q);

    assert_down_stops_at_bound :
    assert property (down_q && gain_q > bound_low_q |-> gain >= bound_low_q);

    assert_down_held_at_bound :
    assert property (down_q && gain_q <= bound_low_q |-> gain == gain_q);

    // The limit pulse follows a step cut short or stopped by a bound
    assert_limit_from_step :
    assert property (gain_regs_limit_o[ch] |-> up_q || down_q);

    assert_limit_when_bounded :
    assert property (up_q && (gain_q >= bound_high_q || full_up != {1'b0, gain}) ||
                     down_q && (gain_q <= bound_low_q || full_down != {1'b0, gain}) |->
                     gain_regs_limit_o[ch]);

    assert_no_limit_on_full_step :
    assert property (up_q && gain_q < bound_high_q && full_up <= {1'b0, bound_high_q} ||
                     down_q && gain_q > bound_low_q && !full_down[GAIN_VALUE_W] &&
                     full_down[GAIN_VALUE_W-1:0] >= bound_low_q |->
                     !gain_regs_limit_o[ch]);

    assert_full_step :
    assert property (up_q && gain_q < bound_high_q && full_up <= {1'b0, bound_high_q} ||
                     down_q && gain_q > bound_low_q && !full_down[GAIN_VALUE_W] &&
                     full_down[GAIN_VALUE_W-1:0] >= bound_low_q |->
                     (up_q ? full_up : full_down) == {1'b0, gain});
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cm_gain cm_gain_checker #(
    .NUM_CHAN(NUM_CHAN),
    .CHAN_W  (CHAN_W)
) u_cm_gain_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .tree_gain_decision_i(tree_gain_decision_i),
    .regs_gain_base_i    (regs_gain_base_i),
    .regs_gain_cfg_i     (regs_gain_cfg_i),
    .regs_gain_command_i (regs_gain_command_i),
    .gain_all_gain_o     (gain_all_gain_o),
    .gain_regs_accum_o   (gain_regs_accum_o),
    .gain_regs_limit_o   (gain_regs_limit_o),
    .gain_regs_busy_o    (gain_regs_busy_o),
    .s1_valid_q          (s1_valid_q),
    .s1_channel_q        (s1_channel_q),
    .s2_valid_q          (s2_valid_q),
    .s2_up_q             (s2_up_q),
    .s2_down_q           (s2_down_q),
    .s2_channel_q        (s2_channel_q),
    .s3_valid_q          (s3_valid_q)
);
