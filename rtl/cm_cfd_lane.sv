// ============================================================================
// cm_cfd_lane.sv : four-step constant-fraction binary search
// ============================================================================

module cm_cfd_lane
  import cm_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  cfd_request_t feat_lane_request_i,
    output cfd_result_t  lane_feat_result_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // The residual is cf P - 16 (16 a + k (b - a)) for the fraction bits found
  // so far. Its extremes over every input fit 27 bits signed.
  localparam int unsigned RESIDUAL_W = 27;
  localparam int unsigned DIFF_W = SIGNED_W + 1;
  localparam int unsigned STEPS = FRAC_W;

  typedef logic signed [RESIDUAL_W-1:0] residual_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  typedef struct packed {
    logic              odd;
    logic [FRAC_W-1:0] fraction;
    residual_t         residual;
    diff_t             diff;
  } step_t;

  // ==========================================================================
  // Step 1: k = 8
  // ==========================================================================
  residual_t level;
  residual_t below;
  residual_t above;
  residual_t first_skip;
  residual_t first_take;
  diff_t     diff_in;
  step_t     first;

  assign level      = RESIDUAL_W'(feat_lane_request_i.level);
  assign below      = RESIDUAL_W'(feat_lane_request_i.below);
  assign above      = RESIDUAL_W'(feat_lane_request_i.above);
  assign diff_in    = DIFF_W'(feat_lane_request_i.above) - DIFF_W'(feat_lane_request_i.below);

  // 256 a + 128 (b - a) = 128 (a + b), one carry chain after a 3:2 row
  assign first_skip = level - (below <<< 8);
  assign first_take = level - (below <<< 7) - (above <<< 7);

  always_comb begin
    first.odd      = feat_lane_request_i.odd;
    first.diff     = diff_in;
    first.fraction = '0;
    if (first_take > 0) begin
      first.fraction[STEPS-1] = 1'b1;
      first.residual          = first_take;
    end else begin
      first.residual = first_skip;
    end
  end

  // ==========================================================================
  // Steps 2 to 4: k bits 2 to 0, one per stage
  // ==========================================================================
  step_t [STEPS-1:0] step_q;
  step_t [STEPS-1:1] step_next;

  for (genvar stage = 1; stage < STEPS; stage++) begin : g_step
    localparam int unsigned BIT = STEPS - 1 - stage;

    step_t     source;
    residual_t weighted;
    residual_t trial;

    assign source   = step_q[stage-1];
    assign weighted = RESIDUAL_W'(source.diff) <<< (BIT + 4);
    assign trial    = source.residual - weighted;

    always_comb begin
      step_next[stage] = source;
      if (trial > 0) begin
        step_next[stage].fraction[BIT] = 1'b1;
        step_next[stage].residual      = trial;
      end
    end
  end

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  logic [STEPS-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STEPS-2:0], feat_lane_request_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (feat_lane_request_i.valid) begin
      step_q[0] <= first;
    end
    for (int unsigned stage = 1; stage < STEPS; stage++) begin
      if (valid_q[stage-1]) begin
        step_q[stage] <= step_next[stage];
      end
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  assign lane_feat_result_o.valid    = valid_q[STEPS-1];
  assign lane_feat_result_o.odd      = step_q[STEPS-1].odd;
  assign lane_feat_result_o.fraction = step_q[STEPS-1].fraction;

  logic unused_last_stage;
  assign unused_last_stage = ^{step_q[STEPS-1].residual, step_q[STEPS-1].diff};

endmodule
