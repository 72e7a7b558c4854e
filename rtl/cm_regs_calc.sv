// ============================================================================
// cm_regs_calc.sv : smallest safe latency and effective dead times
// ============================================================================

module cm_regs_calc
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     start_i,
    input  logic [TREE_COUNT_W-1:0]                  tree_max_i,
    input  logic [   LATENCY_W-1:0]                  latency_i,
    input  logic [    NUM_CHAN-1:0]                  enable_i,
    input  logic [    NUM_CHAN-1:0][     GATE_W-1:0] long_i,
    input  logic [    NUM_CHAN-1:0][            4:0] pre_i,
    input  logic [    NUM_CHAN-1:0][DEAD_TIME_W-1:0] dead_time_i,
    output logic                                     busy_o,
    output logic [     LATENCY_W:0]                  latency_min_o,
    output logic [    NUM_CHAN-1:0][DEAD_TIME_W-1:0] dead_time_eff_o
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam int unsigned CHAN_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;
  localparam int unsigned WAIT_W = 11;
  localparam int unsigned HOLD_W = 11;
  localparam int unsigned LMIN_W = LATENCY_W + 1;

  // L_min = A + F + W + (T - 1 + ENGINE_DEPTH) + R at T = T_max, so
  // everything but F, W and T folds into one constant
  localparam int unsigned LMIN_FIXED = AGE_MAX + ENGINE_DEPTH - 1 + RELEASE_SETUP;
  localparam int unsigned HOLD_FIXED = FEATURE_BASE;

  // Reset settings: T_max = 1, L = 1024, LONG = 64, DEAD_TIME = 0, none enabled
  localparam int unsigned WAIT_RESET = 15 * 1 + 1;
  localparam int unsigned LMIN_RESET = WAIT_RESET + 1 + LMIN_FIXED;
  localparam int unsigned DT_RESET = 64;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  typedef enum logic [2:0] {
    CALC_IDLE,
    CALC_GLOBAL,
    CALC_FLOOR,
    CALC_CHANNELS,
    CALC_DRAIN,
    CALC_SUM
  } calc_state_e;

  calc_state_e              state_q;
  logic        [CHAN_W-1:0] channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CALC_IDLE;
    end else if (start_i) begin
      state_q <= CALC_GLOBAL;
    end else begin
      unique case (state_q)
        CALC_GLOBAL: state_q <= CALC_FLOOR;
        CALC_FLOOR:  state_q <= CALC_CHANNELS;
        CALC_CHANNELS: begin
          if (channel_q == CHAN_W'(NUM_CHAN - 1)) begin
            state_q <= CALC_DRAIN;
          end
        end
        CALC_DRAIN:  state_q <= CALC_SUM;
        CALC_SUM:    state_q <= CALC_IDLE;
        default:     state_q <= CALC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q <= '0;
    end else if (state_q == CALC_FLOOR) begin
      channel_q <= '0;
    end else if (state_q == CALC_CHANNELS) begin
      channel_q <= channel_q + 1'b1;
    end
  end

  assign busy_o = (state_q != CALC_IDLE);

  // ==========================================================================
  // Global terms
  // ==========================================================================
  // W = 15 T + max(T - 1, 1), ceil((W + 1) / 2) and ceil(L / 16)
  logic [     WAIT_W-1:0] wait_q;
  logic [DEAD_TIME_W-1:0] sixteenth_q;
  logic [DEAD_TIME_W-1:0] floor_q;
  logic [     WAIT_W-1:0] wait_tail;
  logic [DEAD_TIME_W-1:0] half_wait;

  assign wait_tail = (tree_max_i > TREE_COUNT_W'(2)) ? WAIT_W'(tree_max_i - 1'b1) : WAIT_W'(1);
  assign half_wait = DEAD_TIME_W'((wait_q + WAIT_W'(2)) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= WAIT_W'(WAIT_RESET);
      sixteenth_q <= '0;
    end else if (state_q == CALC_GLOBAL) begin
      wait_q      <= (WAIT_W'(tree_max_i) << 4) - WAIT_W'(tree_max_i) + wait_tail;
      sixteenth_q <= DEAD_TIME_W'((LMIN_W'(latency_i) + LMIN_W'(15)) >> 4);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
    end else if (state_q == CALC_FLOOR) begin
      floor_q <= (half_wait > sixteenth_q) ? half_wait : sixteenth_q;
    end
  end

  // ==========================================================================
  // Channel terms
  // ==========================================================================
  // One channel is picked per cycle and worked on in the next
  logic                                    pick_valid_q;
  logic [     CHAN_W-1:0]                  pick_channel_q;
  logic                                    pick_enable_q;
  logic [     GATE_W-1:0]                  pick_long_q;
  logic [            4:0]                  pick_pre_q;
  logic [DEAD_TIME_W-1:0]                  pick_dead_time_q;
  logic [     HOLD_W-1:0]                  hold_max_q;
  logic [     HOLD_W-1:0]                  hold;
  logic [DEAD_TIME_W-1:0]                  dead_time_eff;
  logic [   NUM_CHAN-1:0][DEAD_TIME_W-1:0] dead_time_eff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= (state_q == CALC_CHANNELS) && !start_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_channel_q   <= '0;
      pick_enable_q    <= 1'b0;
      pick_long_q      <= '0;
      pick_pre_q       <= '0;
      pick_dead_time_q <= '0;
    end else if (state_q == CALC_CHANNELS) begin
      pick_channel_q   <= channel_q;
      pick_enable_q    <= enable_i[channel_q];
      pick_long_q      <= long_i[channel_q];
      pick_pre_q       <= pre_i[channel_q];
      pick_dead_time_q <= dead_time_i[channel_q];
    end
  end

  // F(ch) = 2 (LONG - PRE) + 102 is at least 72 for any register values
  assign hold = ((HOLD_W'(pick_long_q) - HOLD_W'(pick_pre_q)) << 1) + HOLD_W'(HOLD_FIXED);

  always_comb begin
    dead_time_eff = floor_q;
    if (DEAD_TIME_W'(pick_long_q) > dead_time_eff) begin
      dead_time_eff = DEAD_TIME_W'(pick_long_q);
    end
    if (pick_dead_time_q > dead_time_eff) begin
      dead_time_eff = pick_dead_time_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_max_q <= '0;
    end else if (state_q == CALC_FLOOR) begin
      hold_max_q <= '0;
    end else if (pick_valid_q && pick_enable_q && (hold > hold_max_q)) begin
      hold_max_q <= hold;
    end
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_dead_time
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dead_time_eff_q[c] <= DEAD_TIME_W'(DT_RESET);
      end else if (pick_valid_q && (pick_channel_q == CHAN_W'(c))) begin
        dead_time_eff_q[c] <= dead_time_eff;
      end
    end
  end

  assign dead_time_eff_o = dead_time_eff_q;

  // ==========================================================================
  // Sum
  // ==========================================================================
  logic [LMIN_W-1:0] latency_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_min_q <= LMIN_W'(LMIN_RESET);
    end else if (state_q == CALC_SUM) begin
      latency_min_q <= LMIN_W'(hold_max_q) + LMIN_W'(wait_q) + LMIN_W'(tree_max_i) +
                       LMIN_W'(LMIN_FIXED);
    end
  end

  assign latency_min_o = latency_min_q;

endmodule
