// ============================================================================
// cm_top.sv : Comrie-PSD sixteen-channel core
// ============================================================================

module cm_top
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ADC sample inputs
    input logic [NUM_CHANNELS-1:0]               adc_valid_i,
    input logic [NUM_CHANNELS-1:0][SAMPLE_W-1:0] adc_data_i,
    input logic                                  sync_i,

    // Decision strobes
    output logic [NUM_CHANNELS-1:0] decision_neutron_o,
    output logic [NUM_CHANNELS-1:0] decision_gamma_o,
    output logic [NUM_CHANNELS-1:0] decision_pileup_o,
    output logic [NUM_CHANNELS-1:0] decision_saturated_o,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,

    // AXI4 write master
    output logic [  AXI_ID_W-1:0] axi_awid_o,
    output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] axi_awlen_o,
    output logic [           2:0] axi_awsize_o,
    output logic [           1:0] axi_awburst_o,
    output logic                  axi_awlock_o,
    output logic [           3:0] axi_awcache_o,
    output logic [           2:0] axi_awprot_o,
    output logic                  axi_awvalid_o,
    input  logic                  axi_awready_i,
    output logic [AXI_DATA_W-1:0] axi_wdata_o,
    output logic [AXI_STRB_W-1:0] axi_wstrb_o,
    output logic                  axi_wlast_o,
    output logic                  axi_wvalid_o,
    input  logic                  axi_wready_i,
    input  logic [  AXI_ID_W-1:0] axi_bid_i,
    input  logic [           1:0] axi_bresp_i,
    input  logic                  axi_bvalid_i,
    output logic                  axi_bready_o,

    output logic irq_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n;

  cm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // Configuration and status
  // ==========================================================================
  global_cfg_t                                           regs_all_global;
  channel_cfg_vec_t                                      regs_all_channel;
  logic             [NUM_CHANNELS-1:0][ DEAD_TIME_W-1:0] regs_front_dead_time;
  ring_cfg_t                                             regs_dma_event_ring;
  ring_cfg_t                                             regs_dma_wave_ring;
  logic             [             1:0]                   regs_dma_restart;
  hist_cfg_t                                             regs_hist_cfg;
  logic                                                  regs_hist_clear;
  logic                                                  regs_fab_hist_bank;
  bank_state_t                                           regs_arb_bank;
  hist_read_t                                            regs_hist_read;
  hist_rdata_t                                           hist_regs_rdata;
  logic                                                  hist_regs_clearing;
  logic                                                  hist_regs_drop;
  model_access_t                                         regs_tree_model;
  logic                                                  tree_regs_model_ready;
  logic             [  APB_DATA_W-1:0]                   tree_regs_model_rdata;
  msr_cfg_t                                              regs_msr_cfg;
  msr_command_t                                          regs_msr_command;
  msr_read_t                                             regs_msr_read;
  msr_rdata_t                                            msr_regs_rdata;
  msr_status_t                                           msr_regs_status;
  tof_cfg_t                                              regs_tof_cfg;
  tof_command_t                                          regs_tof_command;
  tof_read_t                                             regs_tof_read;
  tof_rdata_t                                            tof_regs_rdata;
  tof_status_t                                           tof_regs_status;
  gain_cfg_t                                             regs_gain_cfg;
  gain_command_t                                         regs_gain_command;

  channel_mask_t                                         adc_regs_overrun;
  channel_mask_t                                         adc_regs_underrun;
  channel_mask_t                                         front_regs_trigger;
  channel_mask_t                                         front_regs_loss;
  logic             [   NUM_PAIRS-1:0]                   front_regs_busy;
  logic             [   NUM_PAIRS-1:0]                   feat_regs_busy;
  logic                                                  arb_regs_busy;
  engine_stat_t                                          arb_regs_stat;
  logic                                                  tree_regs_busy;
  logic                                                  rel_regs_busy;
  logic                                                  rel_regs_late;
  logic                                                  fab_regs_busy;
  logic                                                  fab_regs_drop_event;
  logic                                                  fab_regs_drop_wave;
  logic                                                  fab_regs_drop_hist;
  ring_status_t                                          dma_regs_event_status;
  ring_status_t                                          dma_regs_wave_status;
  ring_event_t                                           dma_regs_event_event;
  ring_event_t                                           dma_regs_wave_event;
  logic                                                  dma_regs_busy;
  logic             [NUM_CHANNELS-1:0][GAIN_VALUE_W-1:0] gain_all_gain;
  logic             [NUM_CHANNELS-1:0][GAIN_ACCUM_W-1:0] gain_regs_accum;
  channel_mask_t                                         gain_regs_limit;
  logic                                                  gain_regs_busy;

  // ==========================================================================
  // Time base
  // ==========================================================================
  logic             [     STAMP_W-1:0]                   time_all_cycle;
  logic             [        TS_W-1:0]                   time_all_ts;
  ts_hist_t                                              time_front_ts;
  cfd_request_t     [   NUM_PAIRS-1:0]                   feat_time_cfd;
  cfd_result_t      [   NUM_PAIRS-1:0]                   time_feat_cfd;

  cm_time u_time (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .sync_i            (sync_i),
      .regs_time_global_i(regs_all_global),
      .time_all_cycle_o  (time_all_cycle),
      .time_all_ts_o     (time_all_ts),
      .time_front_ts_o   (time_front_ts),
      .feat_time_cfd_i   (feat_time_cfd),
      .time_feat_cfd_o   (time_feat_cfd)
  );

  // ==========================================================================
  // Sample capture
  // ==========================================================================
  pair_sample_t [NUM_PAIRS-1:0] adc_pair_sample;

  cm_adc u_adc (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .adc_valid_i        (adc_valid_i),
      .adc_data_i         (adc_data_i),
      .regs_adc_global_i  (regs_all_global),
      .regs_adc_channel_i (regs_all_channel),
      .time_adc_cycle_i   (time_all_cycle),
      .adc_pair_sample_o  (adc_pair_sample),
      .adc_regs_overrun_o (adc_regs_overrun),
      .adc_regs_underrun_o(adc_regs_underrun)
  );

  // ==========================================================================
  // Pair datapaths
  // ==========================================================================
  feature_record_t  [NUM_PAIRS-1:0] feat_arb_record;
  wbuf_read_t       [NUM_PAIRS-1:0] fab_wbuf_read;
  wbuf_data_t       [NUM_PAIRS-1:0] wbuf_fab_data;
  channel_cfg_vec_t                 regs_pair_channel;

  // The energy multipliers take the live gains in place of CH_ENERGY.GAIN
  always_comb begin
    regs_pair_channel = regs_all_channel;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      regs_pair_channel[c].energy_gain = gain_all_gain[c];
    end
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    cm_pair #(
        .PAIR(p)
    ) u_pair (
        .clk_i                 (clk_i),
        .rst_ni                (rst_n),
        .adc_pair_sample_i     (adc_pair_sample[p]),
        .regs_pair_global_i    (regs_all_global),
        .regs_pair_channel_i   (regs_pair_channel[2*p+1:2*p]),
        .regs_front_dead_time_i(regs_front_dead_time[2*p+1:2*p]),
        .time_pair_cycle_i     (time_all_cycle),
        .time_front_ts_i       (time_front_ts),
        .feat_time_cfd_o       (feat_time_cfd[p]),
        .time_feat_cfd_i       (time_feat_cfd[p]),
        .fab_wbuf_read_i       (fab_wbuf_read[p]),
        .wbuf_fab_data_o       (wbuf_fab_data[p]),
        .feat_arb_record_o     (feat_arb_record[p]),
        .front_regs_trigger_o  (front_regs_trigger[2*p+1:2*p]),
        .front_regs_loss_o     (front_regs_loss[2*p+1:2*p]),
        .front_regs_busy_o     (front_regs_busy[p]),
        .feat_regs_busy_o      (feat_regs_busy[p])
    );
  end

  // ==========================================================================
  // Tree engine
  // ==========================================================================
  tree_issue_t arb_tree_issue;
  decision_t   tree_all_decision;

  cm_arb #(
      .NUM_CHAN(NUM_CHANNELS)
  ) u_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .feat_arb_record_i(feat_arb_record),
      .regs_arb_global_i(regs_all_global),
      .regs_arb_bank_i  (regs_arb_bank),
      .arb_tree_issue_o (arb_tree_issue),
      .arb_regs_stat_o  (arb_regs_stat),
      .arb_regs_busy_o  (arb_regs_busy)
  );

  cm_tree #(
      .NUM_CHAN(NUM_CHANNELS)
  ) u_tree (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .arb_tree_issue_i       (arb_tree_issue),
      .regs_tree_global_i     (regs_all_global),
      .regs_tree_channel_i    (regs_all_channel),
      .regs_tree_model_i      (regs_tree_model),
      .tree_regs_model_ready_o(tree_regs_model_ready),
      .tree_regs_model_rdata_o(tree_regs_model_rdata),
      .tree_all_decision_o    (tree_all_decision),
      .tree_regs_busy_o       (tree_regs_busy)
  );

  // ==========================================================================
  // Release
  // ==========================================================================
  logic [NUM_CHANNELS-1:0][FINE_W-1:0] rel_tof_fine;

  cm_rel #(
      .NUM_CHAN(NUM_CHANNELS)
  ) u_rel (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tree_rel_decision_i(tree_all_decision),
      .regs_rel_global_i  (regs_all_global),
      .time_rel_cycle_i   (time_all_cycle),
      .rel_out_neutron_o  (decision_neutron_o),
      .rel_out_gamma_o    (decision_gamma_o),
      .rel_out_pileup_o   (decision_pileup_o),
      .rel_out_saturated_o(decision_saturated_o),
      .rel_tof_fine_o     (rel_tof_fine),
      .rel_regs_late_o    (rel_regs_late),
      .rel_regs_busy_o    (rel_regs_busy)
  );

  // ==========================================================================
  // Record fabric
  // ==========================================================================
  decision_t  fab_dma_event;
  logic       dma_fab_event_ready;
  wave_word_t fab_dma_wave;
  logic       dma_fab_wave_ready;
  hist_hit_t  fab_hist_hit;
  logic       hist_fab_ready;

  cm_fab u_fab (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .tree_fab_decision_i  (tree_all_decision),
      .regs_fab_channel_i   (regs_all_channel),
      .regs_fab_hist_bank_i (regs_fab_hist_bank),
      .time_fab_cycle_i     (time_all_cycle),
      .adc_fab_sample_i     (adc_pair_sample),
      .fab_dma_event_o      (fab_dma_event),
      .dma_fab_event_ready_i(dma_fab_event_ready),
      .fab_dma_wave_o       (fab_dma_wave),
      .dma_fab_wave_ready_i (dma_fab_wave_ready),
      .fab_wbuf_read_o      (fab_wbuf_read),
      .wbuf_fab_data_i      (wbuf_fab_data),
      .fab_hist_hit_o       (fab_hist_hit),
      .hist_fab_ready_i     (hist_fab_ready),
      .fab_regs_drop_event_o(fab_regs_drop_event),
      .fab_regs_drop_wave_o (fab_regs_drop_wave),
      .fab_regs_drop_hist_o (fab_regs_drop_hist),
      .fab_regs_busy_o      (fab_regs_busy)
  );

  // ==========================================================================
  // Histogram
  // ==========================================================================
  cm_hist u_hist (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .fab_hist_hit_i      (fab_hist_hit),
      .hist_fab_ready_o    (hist_fab_ready),
      .regs_hist_cfg_i     (regs_hist_cfg),
      .regs_hist_clear_i   (regs_hist_clear),
      .regs_hist_read_i    (regs_hist_read),
      .hist_regs_rdata_o   (hist_regs_rdata),
      .hist_regs_clearing_o(hist_regs_clearing),
      .hist_regs_drop_o    (hist_regs_drop)
  );

  // ==========================================================================
  // Multiplicity analyzer
  // ==========================================================================
  cm_msr u_msr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .rel_msr_neutron_i  (decision_neutron_o),
      .rel_msr_gamma_i    (decision_gamma_o),
      .rel_msr_pileup_i   (decision_pileup_o),
      .rel_msr_saturated_i(decision_saturated_o),
      .time_msr_ts_i      (time_all_ts),
      .regs_msr_cfg_i     (regs_msr_cfg),
      .regs_msr_command_i (regs_msr_command),
      .regs_msr_read_i    (regs_msr_read),
      .msr_regs_rdata_o   (msr_regs_rdata),
      .msr_regs_status_o  (msr_regs_status)
  );

  // ==========================================================================
  // Time of flight
  // ==========================================================================
  cm_tof #(
      .NUM_CHAN(NUM_CHANNELS)
  ) u_tof (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .rel_tof_neutron_i  (decision_neutron_o),
      .rel_tof_gamma_i    (decision_gamma_o),
      .rel_tof_pileup_i   (decision_pileup_o),
      .rel_tof_saturated_i(decision_saturated_o),
      .rel_tof_fine_i     (rel_tof_fine),
      .time_tof_cycle_i   (time_all_cycle),
      .regs_tof_cfg_i     (regs_tof_cfg),
      .regs_tof_command_i (regs_tof_command),
      .regs_tof_read_i    (regs_tof_read),
      .tof_regs_rdata_o   (tof_regs_rdata),
      .tof_regs_status_o  (tof_regs_status)
  );

  // ==========================================================================
  // Gain tracking
  // ==========================================================================
  logic [NUM_CHANNELS-1:0][GAIN_VALUE_W-1:0] regs_gain_base;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_gain_base
    assign regs_gain_base[c] = regs_all_channel[c].energy_gain;
  end

  cm_gain #(
      .NUM_CHAN(NUM_CHANNELS)
  ) u_gain (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .tree_gain_decision_i(tree_all_decision),
      .regs_gain_base_i    (regs_gain_base),
      .regs_gain_cfg_i     (regs_gain_cfg),
      .regs_gain_command_i (regs_gain_command),
      .gain_all_gain_o     (gain_all_gain),
      .gain_regs_accum_o   (gain_regs_accum),
      .gain_regs_limit_o   (gain_regs_limit),
      .gain_regs_busy_o    (gain_regs_busy)
  );

  // ==========================================================================
  // DMA
  // ==========================================================================
  cm_dma u_dma (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .fab_dma_event_i        (fab_dma_event),
      .dma_fab_event_ready_o  (dma_fab_event_ready),
      .fab_dma_wave_i         (fab_dma_wave),
      .dma_fab_wave_ready_o   (dma_fab_wave_ready),
      .regs_dma_event_ring_i  (regs_dma_event_ring),
      .regs_dma_wave_ring_i   (regs_dma_wave_ring),
      .regs_dma_restart_i     (regs_dma_restart),
      .dma_regs_event_status_o(dma_regs_event_status),
      .dma_regs_wave_status_o (dma_regs_wave_status),
      .dma_regs_event_event_o (dma_regs_event_event),
      .dma_regs_wave_event_o  (dma_regs_wave_event),
      .dma_regs_busy_o        (dma_regs_busy),
      .axi_awid_o             (axi_awid_o),
      .axi_awaddr_o           (axi_awaddr_o),
      .axi_awlen_o            (axi_awlen_o),
      .axi_awsize_o           (axi_awsize_o),
      .axi_awburst_o          (axi_awburst_o),
      .axi_awlock_o           (axi_awlock_o),
      .axi_awcache_o          (axi_awcache_o),
      .axi_awprot_o           (axi_awprot_o),
      .axi_awvalid_o          (axi_awvalid_o),
      .axi_awready_i          (axi_awready_i),
      .axi_wdata_o            (axi_wdata_o),
      .axi_wstrb_o            (axi_wstrb_o),
      .axi_wlast_o            (axi_wlast_o),
      .axi_wvalid_o           (axi_wvalid_o),
      .axi_wready_i           (axi_wready_i),
      .axi_bid_i              (axi_bid_i),
      .axi_bresp_i            (axi_bresp_i),
      .axi_bvalid_i           (axi_bvalid_i),
      .axi_bready_o           (axi_bready_o)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  cm_regs u_regs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .paddr_i                (paddr_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pprot_i                (pprot_i),
      .pready_o               (pready_o),
      .prdata_o               (prdata_o),
      .pslverr_o              (pslverr_o),
      .regs_all_global_o      (regs_all_global),
      .regs_all_channel_o     (regs_all_channel),
      .regs_front_dead_time_o (regs_front_dead_time),
      .regs_dma_event_ring_o  (regs_dma_event_ring),
      .regs_dma_wave_ring_o   (regs_dma_wave_ring),
      .regs_dma_restart_o     (regs_dma_restart),
      .regs_hist_cfg_o        (regs_hist_cfg),
      .regs_hist_clear_o      (regs_hist_clear),
      .regs_fab_hist_bank_o   (regs_fab_hist_bank),
      .regs_arb_bank_o        (regs_arb_bank),
      .regs_hist_read_o       (regs_hist_read),
      .hist_regs_rdata_i      (hist_regs_rdata),
      .hist_regs_clearing_i   (hist_regs_clearing),
      .hist_regs_drop_i       (hist_regs_drop),
      .regs_tree_model_o      (regs_tree_model),
      .tree_regs_model_ready_i(tree_regs_model_ready),
      .tree_regs_model_rdata_i(tree_regs_model_rdata),
      .regs_msr_read_o        (regs_msr_read),
      .msr_regs_rdata_i       (msr_regs_rdata),
      .regs_msr_cfg_o         (regs_msr_cfg),
      .regs_msr_command_o     (regs_msr_command),
      .msr_regs_status_i      (msr_regs_status),
      .regs_tof_read_o        (regs_tof_read),
      .tof_regs_rdata_i       (tof_regs_rdata),
      .regs_tof_cfg_o         (regs_tof_cfg),
      .regs_tof_command_o     (regs_tof_command),
      .tof_regs_status_i      (tof_regs_status),
      .regs_gain_cfg_o        (regs_gain_cfg),
      .regs_gain_command_o    (regs_gain_command),
      .gain_regs_gain_i       (gain_all_gain),
      .gain_regs_accum_i      (gain_regs_accum),
      .gain_regs_limit_i      (gain_regs_limit),
      .gain_regs_busy_i       (gain_regs_busy),
      .time_regs_ts_i         (time_all_ts),
      .time_regs_cycle_i      (time_all_cycle),
      .adc_regs_overrun_i     (adc_regs_overrun),
      .adc_regs_underrun_i    (adc_regs_underrun),
      .front_regs_trigger_i   (front_regs_trigger),
      .front_regs_loss_i      (front_regs_loss),
      .front_regs_busy_i      (front_regs_busy),
      .feat_regs_busy_i       (feat_regs_busy),
      .arb_regs_busy_i        (arb_regs_busy),
      .arb_regs_stat_i        (arb_regs_stat),
      .tree_regs_busy_i       (tree_regs_busy),
      .rel_regs_busy_i        (rel_regs_busy),
      .rel_regs_late_i        (rel_regs_late),
      .fab_regs_busy_i        (fab_regs_busy),
      .fab_regs_drop_event_i  (fab_regs_drop_event),
      .fab_regs_drop_wave_i   (fab_regs_drop_wave),
      .fab_regs_drop_hist_i   (fab_regs_drop_hist),
      .dma_regs_event_status_i(dma_regs_event_status),
      .dma_regs_wave_status_i (dma_regs_wave_status),
      .dma_regs_event_event_i (dma_regs_event_event),
      .dma_regs_wave_event_i  (dma_regs_wave_event),
      .dma_regs_busy_i        (dma_regs_busy),
      .irq_o                  (irq_o)
  );

endmodule
