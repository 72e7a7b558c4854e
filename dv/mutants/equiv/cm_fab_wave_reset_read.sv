// ============================================================================
// cm_fab_wave_reset_read.sv : no capture serve in or just after reset
// ============================================================================

module cm_fab_wave_reset_read
  import cm_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input decision_t                      tree_fab_decision_i,
    input logic                           fab_wave_route_i,
    input channel_cfg_vec_t               regs_fab_channel_i,
    input logic         [  STAMP_W-1:0]   time_fab_cycle_i,
    input pair_sample_t [NUM_PAIRS-1:0]   adc_fab_sample_i,
    input wbuf_data_t   [NUM_PAIRS-1:0]   wbuf_fab_data_i,
    input logic                           stage_wave_room_i
);
  logic out_of_reset_q;
  logic started = 1'b0;

  // Reset in the first cycle
  always_ff @(posedge clk_i) started <= 1'b1;

  cm_fab_wave u_wave (
      .clk_i, .rst_ni, .tree_fab_decision_i, .fab_wave_route_i, .regs_fab_channel_i,
      .time_fab_cycle_i, .adc_fab_sample_i, .fab_wbuf_read_o(), .wbuf_fab_data_i,
      .stage_wave_room_i, .wave_stage_start_o(), .wave_stage_header_o(),
      .wave_stage_write_o(), .wave_stage_index_o(), .wave_stage_data_o(), .wave_stage_done_o(),
      .wave_regs_drop_o(), .wave_busy_o()
  );

  // Low exactly while a reset value is held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_of_reset_q <= 1'b0;
    else         out_of_reset_q <= 1'b1;
  end

  // No head settles while complete_6_q holds its reset value
  always_comb begin
    if (!started) assume (!rst_ni);
    if (!out_of_reset_q) assert (!u_wave.settled);
  end
endmodule
