// ============================================================================
// cm_gain_ref_checker.sv : gain loop reference assertions for cm_gain
// ============================================================================

// The checker reads the energy, channel and class of a decision, and the low
// bits of the masks
/* verilator lint_off UNUSEDSIGNAL */
module cm_gain_ref_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS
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
    input logic                                           gain_regs_busy_o
);

  localparam int unsigned CHAN_W = $clog2(NUM_CHAN);
  localparam int unsigned ENERGY_W = FEATURE_W + 2;
  localparam int unsigned WIDE_W = GAIN_VALUE_W + 2;

  // Lags of the outputs behind the edge t_d of a decision. The decision
  // register of the engine is loaded at t_d, so the checker samples the
  // valid one edge later, and each output lags that edge by its stages.
  localparam int unsigned SAMPLE_LAG = 1;
  localparam int unsigned ACCUM_LAG = 3;
  localparam int unsigned GAIN_LAG = 4;
  localparam int unsigned LIMIT_LAG = 4;
  localparam int unsigned ACCUM_STAGES = ACCUM_LAG - SAMPLE_LAG;
  localparam int unsigned GAIN_STAGES = GAIN_LAG - SAMPLE_LAG;
  localparam int unsigned LIMIT_STAGES = LIMIT_LAG - SAMPLE_LAG;

  localparam logic signed [WIDE_W-1:0] GAIN_TOP = WIDE_W'((1 << GAIN_VALUE_W) - 1);
  localparam logic signed [ENERGY_W-1:0] ENERGY_MIN = -ENERGY_W'(1 << (FEATURE_W - 1));
  localparam logic signed [ENERGY_W-1:0] ENERGY_MAX = ENERGY_W'((1 << (FEATURE_W - 1)) - 1);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Counted decision
  // ==========================================================================
  logic                       presented;
  logic        [  CHAN_W-1:0] channel;
  logic signed [ENERGY_W-1:0] energy;
  logic signed [ENERGY_W-1:0] window_low;
  logic signed [ENERGY_W-1:0] window_edge;
  logic signed [ENERGY_W-1:0] window_high;
  logic        [NUM_CHAN-1:0] enable;
  logic                       counted;
  logic                       in_low;
  logic                       in_high;
  logic signed [  WIDE_W-1:0] threshold;
  logic signed [  WIDE_W-1:0] step;
  logic signed [  WIDE_W-1:0] limit;

  assign presented   = tree_gain_decision_i.valid;
  assign channel     = CHAN_W'(tree_gain_decision_i.pulse.channel);
  assign energy      = ENERGY_W'($signed(tree_gain_decision_i.pulse.features[FEAT_ENERGY]));
  assign window_edge = ENERGY_W'($signed(regs_gain_cfg_i.edge_energy));
  assign window_low  = window_edge - $signed({2'b00, regs_gain_cfg_i.half_width});
  assign window_high = window_edge + $signed({2'b00, regs_gain_cfg_i.half_width});
  assign enable      = regs_gain_cfg_i.enable[NUM_CHAN-1:0];
  assign counted     = presented && tree_gain_decision_i.class_id == CLASS_GAMMA && enable[channel];
  assign in_low      = counted && energy >= window_low && energy < window_edge;
  assign in_high     = counted && energy >= window_edge && energy < window_high;
  assign threshold   = $signed(WIDE_W'(regs_gain_cfg_i.threshold));
  assign step        = $signed(WIDE_W'(regs_gain_cfg_i.step));
  assign limit       = $signed(WIDE_W'(regs_gain_cfg_i.limit));

  // ==========================================================================
  // Decisions in flight
  // ==========================================================================
  // Busy is high at the edge that samples a decision. It must stay high to
  // the edge after the gain write of every decision that can change A or G,
  // and may drop earlier for one that cannot.
  logic [GAIN_STAGES-1:0] presented_q;
  logic [GAIN_STAGES-1:0] windowed_q;
  logic                   flight;
  logic                   updating;

  assign flight   = presented_q != '0;
  assign updating = windowed_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q <= '0;
      windowed_q  <= '0;
    end else begin
      presented_q <= {presented_q[GAIN_STAGES-2:0], presented};
      windowed_q  <= {windowed_q[GAIN_STAGES-2:0], in_low || in_high};
    end
  end

  // ==========================================================================
  // Reference of each channel
  // ==========================================================================
  // A and G change at the edge that samples a decision of the channel or a
  // command. The lag stages follow them by one edge each, and a command,
  // which comes only while nothing is in flight, sets every stage at once.
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_channel
    logic        [GAIN_ACCUM_W-1:0]                   accum_q;
    logic        [GAIN_VALUE_W-1:0]                   gain_q;
    logic        [ACCUM_STAGES-2:0][GAIN_ACCUM_W-1:0] accum_lag_q;
    logic        [ GAIN_STAGES-2:0][GAIN_VALUE_W-1:0] gain_lag_q;
    logic        [LIMIT_STAGES-1:0]                   limit_lag_q;
    logic signed [      WIDE_W-1:0]                   sum;
    logic signed [      WIDE_W-1:0]                   accum_next;
    logic signed [      WIDE_W-1:0]                   gain_now;
    logic signed [      WIDE_W-1:0]                   gain_next;
    logic signed [      WIDE_W-1:0]                   lower;
    logic signed [      WIDE_W-1:0]                   upper;
    logic                                             mine;
    logic                                             up;
    logic                                             down;
    logic                                             stopped;
    logic                                             reload;
    logic                                             clear;

    assign mine   = presented && channel == CHAN_W'(ch);
    assign reload = regs_gain_command_i.reload[ch];
    assign clear  = regs_gain_command_i.clear[ch] || reload;

    // Window sum and K correction
    always_comb begin
      sum = WIDE_W'($signed(accum_q));
      if (mine && in_low) sum = sum + $signed(WIDE_W'(regs_gain_cfg_i.low_weight));
      if (mine && in_high) sum = sum - $signed(WIDE_W'(regs_gain_cfg_i.high_weight));
      up         = mine && (in_low || in_high) && sum >= threshold;
      down       = mine && (in_low || in_high) && sum <= -threshold;
      accum_next = up ? sum - threshold : down ? sum + threshold : sum;
    end

    // Bounds and step
    always_comb begin
      lower     = $signed(WIDE_W'(regs_gain_base_i[ch])) - limit;
      upper     = $signed(WIDE_W'(regs_gain_base_i[ch])) + limit;
      lower     = lower < 0 ? '0 : lower;
      upper     = upper > GAIN_TOP ? GAIN_TOP : upper;
      gain_now  = $signed(WIDE_W'(gain_q));
      gain_next = gain_now;
      stopped   = 1'b0;
      if (up && gain_now >= upper) begin
        stopped = 1'b1;
      end else if (up) begin
        gain_next = gain_now + step;
        stopped   = gain_next > upper;
        if (stopped) gain_next = upper;
      end
      if (down && gain_now <= lower) begin
        stopped = 1'b1;
      end else if (down) begin
        gain_next = gain_now - step;
        stopped   = gain_next < lower;
        if (stopped) gain_next = lower;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        accum_q     <= '0;
        gain_q      <= GAIN_RESET;
        accum_lag_q <= '0;
        gain_lag_q  <= {(GAIN_STAGES - 1) {GAIN_RESET}};
        limit_lag_q <= '0;
      end else begin
        accum_q     <= clear ? '0 : GAIN_ACCUM_W'(accum_next);
        gain_q      <= reload ? regs_gain_base_i[ch] : GAIN_VALUE_W'(gain_next);
        limit_lag_q <= {limit_lag_q[LIMIT_STAGES-2:0], stopped};
        for (int stage = 0; stage < ACCUM_STAGES - 1; stage++) begin
          accum_lag_q[stage] <= clear ? '0 : stage == 0 ? accum_q : accum_lag_q[stage-1];
        end
        for (int stage = 0; stage < GAIN_STAGES - 1; stage++) begin
          gain_lag_q[stage] <= reload ? regs_gain_base_i[ch] : stage == 0 ? gain_q : gain_lag_q[stage-1];
        end
      end
    end

    // ========================================================================
    // Outputs against the reference
    // ========================================================================
    assert_accum_lag :
    assert property (gain_regs_accum_o[ch] == accum_lag_q[ACCUM_STAGES-2]);

    assert_gain_lag :
    assert property (gain_all_gain_o[ch] == gain_lag_q[GAIN_STAGES-2]);

    assert_limit_pulse :
    assert property (stopped |-> ##(LIMIT_STAGES) gain_regs_limit_o[ch]);

    assert_limit_only :
    assert property (gain_regs_limit_o[ch] == limit_lag_q[LIMIT_STAGES-1]);

    cover_step_up :
    cover property (up && gain_now < upper);

    cover_step_down :
    cover property (down && gain_now > lower);

    cover_limit :
    cover property (gain_regs_limit_o[ch]);
  end

  assert_busy_update :
  assert property (presented || updating |-> gain_regs_busy_o);

  assert_busy_flight :
  assert property (gain_regs_busy_o |-> presented || flight);

  // ==========================================================================
  // Inputs
  // ==========================================================================
  // The registers keep the settings in range and change them, G_0 and the
  // commands only while the loop is idle
  assert_settings_range :
  assert property (regs_gain_cfg_i.half_width != '0 && window_low >= ENERGY_MIN &&
                   window_high <= ENERGY_MAX && regs_gain_cfg_i.low_weight != '0 &&
                   regs_gain_cfg_i.high_weight != '0 &&
                   regs_gain_cfg_i.threshold >= GAIN_THRESHOLD_W'(regs_gain_cfg_i.low_weight) &&
                   regs_gain_cfg_i.threshold >= GAIN_THRESHOLD_W'(regs_gain_cfg_i.high_weight) &&
                   regs_gain_cfg_i.threshold <= GAIN_THRESHOLD_W'(GAIN_THRESHOLD_MAX) &&
                   regs_gain_cfg_i.step != '0);

  assert_settings_stable :
  assert property (presented || flight |-> $stable(regs_gain_cfg_i) && $stable(regs_gain_base_i));

  assert_command_idle :
  assert property (regs_gain_command_i != '0 |-> !gain_regs_busy_o && !presented);

  assert_channel_range :
  assert property (presented |-> 32'(tree_gain_decision_i.pulse.channel) < NUM_CHAN);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cm_gain cm_gain_ref_checker #(
    .NUM_CHAN(NUM_CHAN)
) u_cm_gain_ref_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .tree_gain_decision_i(tree_gain_decision_i),
    .regs_gain_base_i    (regs_gain_base_i),
    .regs_gain_cfg_i     (regs_gain_cfg_i),
    .regs_gain_command_i (regs_gain_command_i),
    .gain_all_gain_o     (gain_all_gain_o),
    .gain_regs_accum_o   (gain_regs_accum_o),
    .gain_regs_limit_o   (gain_regs_limit_o),
    .gain_regs_busy_o    (gain_regs_busy_o)
);
