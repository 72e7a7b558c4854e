// ============================================================================
// cm_gain.sv : gain tracking from the gamma Compton edge
// ============================================================================

module cm_gain
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  decision_t                                      tree_gain_decision_i,
    input  logic          [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] regs_gain_base_i,
    input  gain_cfg_t                                      regs_gain_cfg_i,
    input  gain_command_t                                  regs_gain_command_i,
    output logic          [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] gain_all_gain_o,
    output logic          [NUM_CHAN-1:0][GAIN_ACCUM_W-1:0] gain_regs_accum_o,
    output logic          [NUM_CHAN-1:0]                   gain_regs_limit_o,
    output logic                                           gain_regs_busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned CHAN_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;

  // E_c - H and E_c + H hold for any field values
  localparam int unsigned WINDOW_W = FEATURE_W + 2;

  // A + a - K and A - b + K take one bit more than the sum
  localparam int unsigned ADDEND_W = GAIN_WEIGHT_W + 1;
  localparam int unsigned CORRECT_W = GAIN_SUM_W + 1;
  localparam int unsigned BOUND_W = GAIN_VALUE_W + 1;

  localparam logic [GAIN_VALUE_W-1:0] GAIN_MAX = '1;

  typedef logic [GAIN_VALUE_W-1:0] gain_t;
  typedef logic signed [GAIN_ACCUM_W-1:0] accum_t;
  typedef logic signed [ADDEND_W-1:0] addend_t;
  typedef logic signed [CORRECT_W-1:0] correct_t;
  typedef logic signed [WINDOW_W-1:0] window_t;

  if (NUM_CHAN < 2 || NUM_CHAN > NUM_CHANNELS) begin : gen_channel_error
    $error("cm_gain: NUM_CHAN %0d is outside 2 to %0d", NUM_CHAN, NUM_CHANNELS);
  end

  // ==========================================================================
  // Stage 1: windows, addend and bounds
  // ==========================================================================
  // The record is used straight from cm_tree's decision register, loaded at
  // t_d, with no register of its own here. An input register would write G
  // at t_d + 4, one edge too late for a gain load at t_d + 4.
  logic                    record_valid;
  logic    [CHANNEL_W-1:0] record_channel;
  logic    [   CHAN_W-1:0] channel;
  logic                    channel_known;
  logic                    count;
  window_t                 energy;
  window_t                 edge_energy;
  window_t                 low_edge;
  window_t                 high_edge;
  logic                    in_low;
  logic                    in_high;
  logic                    at_or_above_edge;

  assign record_valid = tree_gain_decision_i.valid;
  assign record_channel = tree_gain_decision_i.pulse.channel;
  assign channel = CHAN_W'(record_channel);
  assign channel_known = 32'(record_channel) < NUM_CHAN;

  assign energy = WINDOW_W'($signed(tree_gain_decision_i.pulse.features[FEAT_ENERGY]));
  assign edge_energy = WINDOW_W'(regs_gain_cfg_i.edge_energy);
  assign low_edge = edge_energy - $signed({2'b00, regs_gain_cfg_i.half_width});
  assign high_edge = edge_energy + $signed({2'b00, regs_gain_cfg_i.half_width});

  assign at_or_above_edge = energy >= edge_energy;
  assign in_low = !at_or_above_edge && energy >= low_edge;
  assign in_high = at_or_above_edge && energy < high_edge;

  assign count = record_valid && channel_known && tree_gain_decision_i.class_id == CLASS_GAMMA &&
                 regs_gain_cfg_i.enable[record_channel] && (in_low || in_high);

  // Addend and its K-corrected forms
  correct_t threshold;
  correct_t low_weight;
  correct_t high_weight;
  addend_t  addend;
  correct_t addend_up;
  correct_t addend_down;

  assign threshold = correct_t'({1'b0, regs_gain_cfg_i.threshold});
  assign low_weight = correct_t'({1'b0, regs_gain_cfg_i.low_weight});
  assign high_weight = correct_t'({1'b0, regs_gain_cfg_i.high_weight});

  assign addend      = in_low ? addend_t'({1'b0, regs_gain_cfg_i.low_weight}) :
                                -addend_t'({1'b0, regs_gain_cfg_i.high_weight});
  assign addend_up = in_low ? low_weight - threshold : -high_weight - threshold;
  assign addend_down = in_low ? low_weight + threshold : threshold - high_weight;

  // Bounds of the channel
  logic  [BOUND_W-1:0] base_low;
  logic  [BOUND_W-1:0] base_high;
  gain_t               bound_low;
  gain_t               bound_high;

  assign base_low   = {1'b0, regs_gain_base_i[channel]} - {1'b0, regs_gain_cfg_i.limit};
  assign base_high  = {1'b0, regs_gain_base_i[channel]} + {1'b0, regs_gain_cfg_i.limit};
  assign bound_low  = base_low[GAIN_VALUE_W] ? '0 : base_low[GAIN_VALUE_W-1:0];
  assign bound_high = base_high[GAIN_VALUE_W] ? GAIN_MAX : base_high[GAIN_VALUE_W-1:0];

  logic                  s1_valid_q;
  logic     [CHAN_W-1:0] s1_channel_q;
  addend_t               s1_addend_q;
  correct_t              s1_addend_up_q;
  correct_t              s1_addend_down_q;
  gain_t                 s1_bound_low_q;
  gain_t                 s1_bound_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= count;
    end
  end

  // The stage fields are read only beside their valid bit, so they load at
  // every edge and keep a select off the stage 1 paths
  always_ff @(posedge clk_i) begin
    s1_channel_q     <= channel;
    s1_addend_q      <= addend;
    s1_addend_up_q   <= addend_up;
    s1_addend_down_q <= addend_down;
    s1_bound_low_q   <= bound_low;
    s1_bound_high_q  <= bound_high;
  end

  // ==========================================================================
  // Stage 2: accumulator
  // ==========================================================================
  accum_t   [NUM_CHAN-1:0] accum_q;
  accum_t                  accum;
  accum_t                  sum;
  correct_t                sum_up;
  correct_t                sum_down;
  logic                    step_up;
  logic                    step_down;
  accum_t                  accum_new;

  assign accum     = accum_q[s1_channel_q];
  assign sum       = accum + accum_t'(s1_addend_q);
  assign sum_up    = correct_t'(accum) + s1_addend_up_q;
  assign sum_down  = correct_t'(accum) + s1_addend_down_q;

  assign step_up   = !sum_up[CORRECT_W-1];
  assign step_down = !step_up && (sum_down[CORRECT_W-1] || sum_down == '0);
  assign accum_new = step_up ? accum_t'(sum_up) : step_down ? accum_t'(sum_down) : sum;

  // A command wins over an update, although the idle rule keeps them apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accum_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        if (regs_gain_command_i.reload[ch] || regs_gain_command_i.clear[ch]) begin
          accum_q[ch] <= '0;
        end else if (s1_valid_q && s1_channel_q == CHAN_W'(ch)) begin
          accum_q[ch] <= accum_new;
        end
      end
    end
  end

  logic               s2_valid_q;
  logic               s2_up_q;
  logic               s2_down_q;
  logic  [CHAN_W-1:0] s2_channel_q;
  gain_t              s2_bound_low_q;
  gain_t              s2_bound_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_up_q    <= 1'b0;
      s2_down_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_up_q    <= s1_valid_q && step_up;
      s2_down_q  <= s1_valid_q && step_down;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_channel_q    <= s1_channel_q;
    s2_bound_low_q  <= s1_bound_low_q;
    s2_bound_high_q <= s1_bound_high_q;
  end

  // ==========================================================================
  // Stage 3: gain step and clamp
  // ==========================================================================
  gain_t [NUM_CHAN-1:0] gain_q;
  gain_t                gain;
  logic  [ BOUND_W-1:0] gain_plus;
  logic  [ BOUND_W-1:0] gain_minus;
  logic                 at_high;
  logic                 past_high;
  logic                 at_low;
  logic                 past_low;
  gain_t                gain_up;
  gain_t                gain_down;
  gain_t                gain_new;
  logic                 limit;

  assign gain       = gain_q[s2_channel_q];
  assign gain_plus  = {1'b0, gain} + {1'b0, regs_gain_cfg_i.step};
  assign gain_minus = {1'b0, gain} - {1'b0, regs_gain_cfg_i.step};

  assign at_high    = gain >= s2_bound_high_q;
  assign past_high  = gain_plus > {1'b0, s2_bound_high_q};
  assign at_low     = gain <= s2_bound_low_q;
  assign past_low   = gain_minus[GAIN_VALUE_W] || gain_minus[GAIN_VALUE_W-1:0] < s2_bound_low_q;

  assign gain_up    = at_high ? gain : past_high ? s2_bound_high_q : gain_plus[GAIN_VALUE_W-1:0];
  assign gain_down  = at_low ? gain : past_low ? s2_bound_low_q : gain_minus[GAIN_VALUE_W-1:0];
  assign gain_new   = s2_up_q ? gain_up : gain_down;
  assign limit      = (s2_up_q && (at_high || past_high)) || (s2_down_q && (at_low || past_low));

  logic s3_valid_q;

  // Gains and limit pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q            <= {NUM_CHAN{GAIN_RESET}};
      gain_regs_limit_o <= '0;
      s3_valid_q        <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        if (regs_gain_command_i.reload[ch]) begin
          gain_q[ch] <= regs_gain_base_i[ch];
        end else if ((s2_up_q || s2_down_q) && s2_channel_q == CHAN_W'(ch)) begin
          gain_q[ch] <= gain_new;
        end
        gain_regs_limit_o[ch] <= limit && s2_channel_q == CHAN_W'(ch);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign gain_all_gain_o   = gain_q;
  assign gain_regs_accum_o = accum_q;

  // Busy from the record at the input to the edge after the G write
  assign gain_regs_busy_o  = tree_gain_decision_i.valid || s1_valid_q || s2_valid_q || s3_valid_q;

  // ==========================================================================
  // Fields not used here
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^{
    tree_gain_decision_i.model_class,
    tree_gain_decision_i.bank,
    tree_gain_decision_i.score,
    tree_gain_decision_i.pulse.features[NUM_FEATURES-1:FEAT_ENERGY+1],
    tree_gain_decision_i.pulse.features[FEAT_ENERGY-1:0],
    tree_gain_decision_i.pulse.stamp,
    tree_gain_decision_i.pulse.time_stamp,
    tree_gain_decision_i.pulse.cfd_offset,
    tree_gain_decision_i.pulse.baseline,
    tree_gain_decision_i.pulse.seq
  };

endmodule
