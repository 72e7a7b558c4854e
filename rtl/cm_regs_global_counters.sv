// ============================================================================
// cm_regs_global_counters.sv : engine, release, fabric and histogram counters
// ============================================================================

module cm_regs_global_counters
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Global register access, offset in words
    input  logic [           5:0] offset_i,
    input  logic                  commit_i,
    output logic                  hit_o,
    output logic [APB_DATA_W-1:0] rdata_o,

    // Events
    input engine_stat_t arb_regs_stat_i,
    input logic         rel_regs_late_i,
    input logic         fab_regs_drop_event_i,
    input logic         fab_regs_drop_wave_i,
    input logic         fab_regs_drop_hist_i,
    input logic         hist_regs_drop_i
);

  // ==========================================================================
  // Register offsets, in words
  // ==========================================================================
  typedef enum logic [5:0] {
    C_ENGINE_BUSY    = 6'd14,
    C_ENGINE_CYCLES  = 6'd15,
    C_WAIT_MAX       = 6'd16,
    C_LATE_COUNT     = 6'd17,
    C_FAB_DROP_EVENT = 6'd18,
    C_FAB_DROP_WAVE  = 6'd19,
    C_FAB_DROP_HIST  = 6'd20,
    C_HIST_DROPS     = 6'd24
  } counter_reg_e;

  localparam int unsigned WAIT_W = 16;

  counter_reg_e offset;
  assign offset = counter_reg_e'(offset_i);

  always_comb begin
    unique case (offset)
      C_ENGINE_BUSY, C_ENGINE_CYCLES, C_WAIT_MAX, C_LATE_COUNT, C_FAB_DROP_EVENT,
      C_FAB_DROP_WAVE, C_FAB_DROP_HIST, C_HIST_DROPS:
      hit_o = 1'b1;
      default: hit_o = 1'b0;
    endcase
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [COUNTER_W-1:0] engine_busy;
  logic [COUNTER_W-1:0] engine_cycles;
  logic [COUNTER_W-1:0] late_count;
  logic [COUNTER_W-1:0] fab_drop_event;
  logic [COUNTER_W-1:0] fab_drop_wave;
  logic [COUNTER_W-1:0] fab_drop_hist;
  logic [COUNTER_W-1:0] hist_drops;
  logic [   WAIT_W-1:0] wait_max_q;
  logic                 engine_clear;

  assign engine_clear = commit_i && ((offset == C_ENGINE_BUSY) || (offset == C_ENGINE_CYCLES));

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_engine_busy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(engine_clear),
      .count_i(arb_regs_stat_i.issue),
      .value_o(engine_busy)
  );

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_engine_cycles (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(engine_clear),
      .count_i(1'b1),
      .value_o(engine_cycles)
  );

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_late_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == C_LATE_COUNT)),
      .count_i(rel_regs_late_i),
      .value_o(late_count)
  );

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_fab_drop_event (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == C_FAB_DROP_EVENT)),
      .count_i(fab_regs_drop_event_i),
      .value_o(fab_drop_event)
  );

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_fab_drop_wave (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == C_FAB_DROP_WAVE)),
      .count_i(fab_regs_drop_wave_i),
      .value_o(fab_drop_wave)
  );

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_fab_drop_hist (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == C_FAB_DROP_HIST)),
      .count_i(fab_regs_drop_hist_i),
      .value_o(fab_drop_hist)
  );

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_hist_drops (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == C_HIST_DROPS)),
      .count_i(hist_regs_drop_i),
      .value_o(hist_drops)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_max_q <= '0;
    end else if (commit_i && (offset == C_WAIT_MAX)) begin
      wait_max_q <= '0;
    end else if (arb_regs_stat_i.grant && (arb_regs_stat_i.wait_cycles > wait_max_q)) begin
      wait_max_q <= arb_regs_stat_i.wait_cycles;
    end
  end

  // ==========================================================================
  // Read back
  // ==========================================================================
  always_comb begin
    rdata_o = '0;
    unique case (offset)
      C_ENGINE_BUSY:    rdata_o = engine_busy;
      C_ENGINE_CYCLES:  rdata_o = engine_cycles;
      C_WAIT_MAX:       rdata_o[WAIT_W-1:0] = wait_max_q;
      C_LATE_COUNT:     rdata_o = late_count;
      C_FAB_DROP_EVENT: rdata_o = fab_drop_event;
      C_FAB_DROP_WAVE:  rdata_o = fab_drop_wave;
      C_FAB_DROP_HIST:  rdata_o = fab_drop_hist;
      C_HIST_DROPS:     rdata_o = hist_drops;
      default:          ;
    endcase
  end

endmodule
