// ============================================================================
// cm_regs_gain.sv : gain tracking registers, flags and commands
// ============================================================================

module cm_regs_gain
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Gain register access, offset in words from 0x0180
    input  logic          [           4:0] offset_i,
    input  logic                           commit_i,
    input  logic          [APB_DATA_W-1:0] wdata_i,
    input  channel_mask_t                  set_i,
    output logic                           hit_o,
    output logic          [APB_DATA_W-1:0] rdata_o,
    output logic                           read_only_o,
    output logic                           idle_only_o,
    output logic                           refuse_o,

    // Accepted CH_ENERGY writes, one bit per channel, at their completion edge
    input channel_mask_t energy_commit_i,

    // Gain tracking unit
    input  logic          [NUM_CHANNELS-1:0][GAIN_VALUE_W-1:0] gain_i,
    input  logic          [NUM_CHANNELS-1:0][GAIN_ACCUM_W-1:0] accum_i,
    input  channel_mask_t                                      limit_i,
    output gain_cfg_t                                          cfg_o,
    output gain_command_t                                      command_o
);

  // ==========================================================================
  // Register offsets, in words
  // ==========================================================================
  typedef enum logic [4:0] {
    G_CTRL      = 5'd0,
    G_EDGE      = 5'd1,
    G_HALF      = 5'd2,
    G_WEIGHT    = 5'd3,
    G_THRESHOLD = 5'd4,
    G_STEP      = 5'd5,
    G_LIMIT     = 5'd6
  } gain_reg_e;

  // GAIN_LIVE of channel c at word LIVE_FIRST + c
  localparam logic [4:0] LIVE_FIRST = 5'd16;

  // Field positions
  localparam int unsigned HIGH_LSB = 8;
  localparam int unsigned LIMIT_LSB = 16;
  localparam int unsigned ACCUM_LSB = 16;

  // Window ends, E_c and H with room for their sum and difference
  localparam int unsigned WINDOW_W = FEATURE_W + 2;
  localparam logic signed [WINDOW_W-1:0] ENERGY_MIN = WINDOW_W'(-(2 ** (FEATURE_W - 1)));
  localparam logic signed [WINDOW_W-1:0] ENERGY_MAX = WINDOW_W'(2 ** (FEATURE_W - 1) - 1);

  gain_reg_e                 offset;
  logic                      in_live;
  logic      [CHANNEL_W-1:0] live_channel;

  assign offset       = gain_reg_e'(offset_i);
  assign in_live      = offset_i >= LIVE_FIRST;
  assign live_channel = offset_i[CHANNEL_W-1:0];

  always_comb begin
    unique case (offset)
      G_CTRL, G_EDGE, G_HALF, G_WEIGHT, G_THRESHOLD, G_STEP, G_LIMIT: hit_o = 1'b1;
      default: hit_o = in_live;
    endcase
  end

  // ==========================================================================
  // Loop settings
  // ==========================================================================
  gain_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '{
          enable: '0,
          edge_energy: GAIN_EDGE_RESET,
          half_width: GAIN_HALF_RESET,
          low_weight: GAIN_WEIGHT_RESET,
          high_weight: GAIN_WEIGHT_RESET,
          threshold: GAIN_THRESHOLD_RESET,
          step: GAIN_STEP_RESET,
          limit: GAIN_STEP_LIMIT_RESET
      };
    end else if (commit_i) begin
      unique case (offset)
        G_CTRL:      cfg_q.enable <= wdata_i[NUM_CHANNELS-1:0];
        G_EDGE:      cfg_q.edge_energy <= wdata_i[FEATURE_W-1:0];
        G_HALF:      cfg_q.half_width <= wdata_i[FEATURE_W-1:0];
        G_WEIGHT: begin
          cfg_q.low_weight  <= wdata_i[GAIN_WEIGHT_W-1:0];
          cfg_q.high_weight <= wdata_i[HIGH_LSB+:GAIN_WEIGHT_W];
        end
        G_THRESHOLD: cfg_q.threshold <= wdata_i[GAIN_THRESHOLD_W-1:0];
        G_STEP: begin
          cfg_q.step  <= wdata_i[GAIN_VALUE_W-1:0];
          cfg_q.limit <= wdata_i[LIMIT_LSB+:GAIN_VALUE_W];
        end
        default:     ;
      endcase
    end
  end

  assign cfg_o = cfg_q;

  // ==========================================================================
  // Limit flags
  // ==========================================================================
  // A limit pulse at the clearing edge wins over the clear
  channel_mask_t limit_q;
  channel_mask_t limit_clear;

  assign limit_clear = (commit_i && (offset == G_LIMIT)) ? set_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else begin
      limit_q <= (limit_q & ~limit_clear) | limit_i;
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================
  // A write of E_c, H, a, b or K clears every accumulator, and enabling a
  // channel clears its own
  logic          settings_commit;
  logic          ctrl_commit;
  channel_mask_t enable_rise;
  channel_mask_t clear_mask;
  gain_command_t command_q;

  assign settings_commit = commit_i && ((offset == G_EDGE) || (offset == G_HALF) ||
                                        (offset == G_WEIGHT) || (offset == G_THRESHOLD));
  assign ctrl_commit = commit_i && (offset == G_CTRL);
  assign enable_rise = wdata_i[NUM_CHANNELS-1:0] & ~cfg_q.enable;

  always_comb begin
    clear_mask = '0;
    if (settings_commit) begin
      clear_mask = '1;
    end else if (ctrl_commit) begin
      clear_mask = enable_rise;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_q <= '0;
    end else begin
      command_q <= '{reload: energy_commit_i, clear: clear_mask};
    end
  end

  assign command_o = command_q;

  // ==========================================================================
  // Read back
  // ==========================================================================
  logic [APB_DATA_W-1:0] live_word;

  always_comb begin
    live_word = '0;
    live_word[GAIN_VALUE_W-1:0] = gain_i[live_channel];
    live_word[ACCUM_LSB+:GAIN_ACCUM_W] = accum_i[live_channel];
  end

  always_comb begin
    rdata_o = '0;
    if (in_live) begin
      rdata_o = live_word;
    end else begin
      unique case (offset)
        G_CTRL:      rdata_o[NUM_CHANNELS-1:0] = cfg_q.enable;
        G_EDGE:      rdata_o[FEATURE_W-1:0] = cfg_q.edge_energy;
        G_HALF:      rdata_o[FEATURE_W-1:0] = cfg_q.half_width;
        G_WEIGHT: begin
          rdata_o[GAIN_WEIGHT_W-1:0]       = cfg_q.low_weight;
          rdata_o[HIGH_LSB+:GAIN_WEIGHT_W] = cfg_q.high_weight;
        end
        G_THRESHOLD: rdata_o[GAIN_THRESHOLD_W-1:0] = cfg_q.threshold;
        G_STEP: begin
          rdata_o[GAIN_VALUE_W-1:0]        = cfg_q.step;
          rdata_o[LIMIT_LSB+:GAIN_VALUE_W] = cfg_q.limit;
        end
        G_LIMIT:     rdata_o[NUM_CHANNELS-1:0] = limit_q;
        default:     ;
      endcase
    end
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  // Checked on the merged word against the current values of the other
  // registers. E_c and H share one pair of window adders.
  logic signed [       FEATURE_W-1:0] new_edge;
  logic        [       FEATURE_W-1:0] new_half;
  logic        [   GAIN_WEIGHT_W-1:0] new_low;
  logic        [   GAIN_WEIGHT_W-1:0] new_high;
  logic        [GAIN_THRESHOLD_W-1:0] new_threshold;
  logic        [    GAIN_VALUE_W-1:0] new_step;
  logic signed [        WINDOW_W-1:0] window_edge;
  logic signed [        WINDOW_W-1:0] window_half;
  logic signed [        WINDOW_W-1:0] window_low;
  logic signed [        WINDOW_W-1:0] window_high;
  logic                               window_refuse;
  logic                               weight_refuse;
  logic                               threshold_refuse;

  assign new_edge = wdata_i[FEATURE_W-1:0];
  assign new_half = wdata_i[FEATURE_W-1:0];
  assign new_low = wdata_i[GAIN_WEIGHT_W-1:0];
  assign new_high = wdata_i[HIGH_LSB+:GAIN_WEIGHT_W];
  assign new_threshold = wdata_i[GAIN_THRESHOLD_W-1:0];
  assign new_step = wdata_i[GAIN_VALUE_W-1:0];

  assign window_edge = WINDOW_W'((offset == G_EDGE) ? new_edge : cfg_q.edge_energy);
  assign window_half = $signed(WINDOW_W'((offset == G_HALF) ? new_half : cfg_q.half_width));
  assign window_low = window_edge - window_half;
  assign window_high = window_edge + window_half;
  assign window_refuse = (window_low < ENERGY_MIN) || (window_high > ENERGY_MAX);

  assign weight_refuse = (new_low == '0) || (new_high == '0) ||
                         (GAIN_THRESHOLD_W'(new_low) > cfg_q.threshold) ||
                         (GAIN_THRESHOLD_W'(new_high) > cfg_q.threshold);
  assign threshold_refuse = (new_threshold < GAIN_THRESHOLD_W'(cfg_q.low_weight)) ||
                            (new_threshold < GAIN_THRESHOLD_W'(cfg_q.high_weight)) ||
                            (new_threshold > GAIN_THRESHOLD_W'(GAIN_THRESHOLD_MAX));

  always_comb begin
    read_only_o = in_live;
    idle_only_o = 1'b0;
    refuse_o    = 1'b0;
    if (!in_live) begin
      unique case (offset)
        G_CTRL:  idle_only_o = 1'b1;
        G_EDGE: begin
          idle_only_o = 1'b1;
          refuse_o    = window_refuse;
        end
        G_HALF: begin
          idle_only_o = 1'b1;
          refuse_o    = (new_half == '0) || window_refuse;
        end
        G_WEIGHT: begin
          idle_only_o = 1'b1;
          refuse_o    = weight_refuse;
        end
        G_THRESHOLD: begin
          idle_only_o = 1'b1;
          refuse_o    = threshold_refuse;
        end
        G_STEP: begin
          idle_only_o = 1'b1;
          refuse_o    = (new_step == '0);
        end
        default: ;
      endcase
    end
  end

endmodule
