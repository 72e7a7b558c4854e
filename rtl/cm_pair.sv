// ============================================================================
// cm_pair.sv : one channel pair datapath for layout
// ============================================================================

module cm_pair
  import cm_pkg::*;
#(
    parameter int unsigned PAIR = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input pair_sample_t                                adc_pair_sample_i,
    input global_cfg_t                                 regs_pair_global_i,
    input channel_cfg_t [        1:0]                  regs_pair_channel_i,
    input logic         [        1:0][DEAD_TIME_W-1:0] regs_front_dead_time_i,
    input logic         [STAMP_W-1:0]                  time_pair_cycle_i,
    input ts_hist_t                                    time_front_ts_i,

    output cfd_request_t          feat_time_cfd_o,
    input  cfd_result_t           time_feat_cfd_i,
    input  wbuf_read_t            fab_wbuf_read_i,
    output wbuf_data_t            wbuf_fab_data_o,
    output feature_record_t       feat_arb_record_o,
    output logic            [1:0] front_regs_trigger_o,
    output logic            [1:0] front_regs_loss_o,
    output logic                  front_regs_busy_o,
    output logic                  feat_regs_busy_o
);

  trigger_t  front_feat_trigger;
  gate_end_t front_feat_gate_end;
  readback_t wbuf_feat_readback;

  cm_front #(
      .PAIR(PAIR)
  ) u_front (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .adc_front_sample_i    (adc_pair_sample_i),
      .regs_front_global_i   (regs_pair_global_i),
      .regs_front_channel_i  (regs_pair_channel_i),
      .regs_front_dead_time_i(regs_front_dead_time_i),
      .time_front_cycle_i    (time_pair_cycle_i),
      .time_front_ts_i       (time_front_ts_i),
      .front_feat_trigger_o  (front_feat_trigger),
      .front_feat_gate_end_o (front_feat_gate_end),
      .front_regs_trigger_o  (front_regs_trigger_o),
      .front_regs_loss_o     (front_regs_loss_o),
      .front_regs_busy_o     (front_regs_busy_o)
  );

  cm_wbuf u_wbuf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .adc_wbuf_sample_i   (adc_pair_sample_i),
      .wbuf_feat_readback_o(wbuf_feat_readback),
      .fab_wbuf_read_i     (fab_wbuf_read_i),
      .wbuf_fab_data_o     (wbuf_fab_data_o)
  );

  cm_feat #(
      .PAIR(PAIR)
  ) u_feat (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .front_feat_trigger_i (front_feat_trigger),
      .front_feat_gate_end_i(front_feat_gate_end),
      .wbuf_feat_readback_i (wbuf_feat_readback),
      .regs_feat_channel_i  (regs_pair_channel_i),
      .feat_time_cfd_o      (feat_time_cfd_o),
      .time_feat_cfd_i      (time_feat_cfd_i),
      .time_feat_cycle_i    (time_pair_cycle_i),
      .feat_arb_record_o    (feat_arb_record_o),
      .feat_regs_busy_o     (feat_regs_busy_o)
  );

endmodule
