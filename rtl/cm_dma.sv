// ============================================================================
// cm_dma.sv : event and waveform ring writers on one AXI4 port
// ============================================================================

module cm_dma
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input  decision_t  fab_dma_event_i,
    output logic       dma_fab_event_ready_o,
    input  wave_word_t fab_dma_wave_i,
    output logic       dma_fab_wave_ready_o,

    // Ring configuration and status
    input  ring_cfg_t          regs_dma_event_ring_i,
    input  ring_cfg_t          regs_dma_wave_ring_i,
    input  logic         [1:0] regs_dma_restart_i,
    output ring_status_t       dma_regs_event_status_o,
    output ring_status_t       dma_regs_wave_status_o,
    output ring_event_t        dma_regs_event_event_o,
    output ring_event_t        dma_regs_wave_event_o,
    output logic               dma_regs_busy_o,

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
    output logic                  axi_bready_o
);

  // ==========================================================================
  // Ring indices and sizes
  // ==========================================================================
  localparam int unsigned NUM_RINGS = 2;
  localparam int unsigned RING_EVENT = 0;
  localparam int unsigned RING_WAVE = 1;
  localparam int unsigned BEAT_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned EVENT_DATA_DEPTH = 16;
  localparam int unsigned WAVE_DATA_DEPTH = 32;
  localparam int unsigned OUTSTANDING = 8;

  // ==========================================================================
  // Event record formatting
  // ==========================================================================
  wave_word_t format_ring_word;
  logic       ring_format_ready;

  cm_dma_format u_format (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .fab_dma_event_i      (fab_dma_event_i),
      .dma_fab_event_ready_o(dma_fab_event_ready_o),
      .format_ring_word_o   (format_ring_word),
      .ring_format_ready_i  (ring_format_ready)
  );

  // ==========================================================================
  // Ring writers
  // ==========================================================================
  logic [NUM_RINGS-1:0]                 ring_axi_aw_valid;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_axi_aw_addr;
  logic [NUM_RINGS-1:0][    BEAT_W-1:0] ring_axi_aw_len;
  logic [NUM_RINGS-1:0]                 axi_ring_aw_take;
  logic [NUM_RINGS-1:0]                 ring_axi_deliver;
  logic [NUM_RINGS-1:0]                 ring_axi_w_valid;
  logic [NUM_RINGS-1:0][AXI_DATA_W-1:0] ring_axi_w_data;
  logic [NUM_RINGS-1:0]                 axi_ring_w_take;
  logic [NUM_RINGS-1:0]                 axi_ring_b_valid;
  logic [          1:0]                 axi_ring_b_resp;

  cm_dma_ring #(
      .DATA_DEPTH (EVENT_DATA_DEPTH),
      .OUTSTANDING(OUTSTANDING)
  ) u_event_ring (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .regs_ring_cfg_i    (regs_dma_event_ring_i),
      .regs_ring_restart_i(regs_dma_restart_i[RING_EVENT]),
      .ring_regs_status_o (dma_regs_event_status_o),
      .ring_regs_event_o  (dma_regs_event_event_o),
      .src_ring_word_i    (format_ring_word),
      .ring_src_ready_o   (ring_format_ready),
      .ring_axi_aw_valid_o(ring_axi_aw_valid[RING_EVENT]),
      .ring_axi_aw_addr_o (ring_axi_aw_addr[RING_EVENT]),
      .ring_axi_aw_len_o  (ring_axi_aw_len[RING_EVENT]),
      .axi_ring_aw_take_i (axi_ring_aw_take[RING_EVENT]),
      .ring_axi_deliver_o (ring_axi_deliver[RING_EVENT]),
      .ring_axi_w_valid_o (ring_axi_w_valid[RING_EVENT]),
      .ring_axi_w_data_o  (ring_axi_w_data[RING_EVENT]),
      .axi_ring_w_take_i  (axi_ring_w_take[RING_EVENT]),
      .axi_ring_b_valid_i (axi_ring_b_valid[RING_EVENT]),
      .axi_ring_b_resp_i  (axi_ring_b_resp)
  );

  // The waveform ring takes entries as words with the length on the first
  // word, the same stream the event ring gets from its formatter.
  cm_dma_ring #(
      .DATA_DEPTH (WAVE_DATA_DEPTH),
      .OUTSTANDING(OUTSTANDING)
  ) u_wave_ring (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .regs_ring_cfg_i    (regs_dma_wave_ring_i),
      .regs_ring_restart_i(regs_dma_restart_i[RING_WAVE]),
      .ring_regs_status_o (dma_regs_wave_status_o),
      .ring_regs_event_o  (dma_regs_wave_event_o),
      .src_ring_word_i    (fab_dma_wave_i),
      .ring_src_ready_o   (dma_fab_wave_ready_o),
      .ring_axi_aw_valid_o(ring_axi_aw_valid[RING_WAVE]),
      .ring_axi_aw_addr_o (ring_axi_aw_addr[RING_WAVE]),
      .ring_axi_aw_len_o  (ring_axi_aw_len[RING_WAVE]),
      .axi_ring_aw_take_i (axi_ring_aw_take[RING_WAVE]),
      .ring_axi_deliver_o (ring_axi_deliver[RING_WAVE]),
      .ring_axi_w_valid_o (ring_axi_w_valid[RING_WAVE]),
      .ring_axi_w_data_o  (ring_axi_w_data[RING_WAVE]),
      .axi_ring_w_take_i  (axi_ring_w_take[RING_WAVE]),
      .axi_ring_b_valid_i (axi_ring_b_valid[RING_WAVE]),
      .axi_ring_b_resp_i  (axi_ring_b_resp)
  );

  assign dma_regs_busy_o = dma_regs_event_status_o.busy || dma_regs_wave_status_o.busy;

  // ==========================================================================
  // AXI port
  // ==========================================================================
  cm_dma_axi #(
      .NUM_RINGS  (NUM_RINGS),
      .ORDER_DEPTH(NUM_RINGS * OUTSTANDING)
  ) u_axi (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ring_axi_aw_valid_i(ring_axi_aw_valid),
      .ring_axi_aw_addr_i (ring_axi_aw_addr),
      .ring_axi_aw_len_i  (ring_axi_aw_len),
      .axi_ring_aw_take_o (axi_ring_aw_take),
      .ring_axi_deliver_i (ring_axi_deliver),
      .ring_axi_w_valid_i (ring_axi_w_valid),
      .ring_axi_w_data_i  (ring_axi_w_data),
      .axi_ring_w_take_o  (axi_ring_w_take),
      .axi_ring_b_valid_o (axi_ring_b_valid),
      .axi_ring_b_resp_o  (axi_ring_b_resp),
      .axi_awid_o         (axi_awid_o),
      .axi_awaddr_o       (axi_awaddr_o),
      .axi_awlen_o        (axi_awlen_o),
      .axi_awsize_o       (axi_awsize_o),
      .axi_awburst_o      (axi_awburst_o),
      .axi_awlock_o       (axi_awlock_o),
      .axi_awcache_o      (axi_awcache_o),
      .axi_awprot_o       (axi_awprot_o),
      .axi_awvalid_o      (axi_awvalid_o),
      .axi_awready_i      (axi_awready_i),
      .axi_wdata_o        (axi_wdata_o),
      .axi_wstrb_o        (axi_wstrb_o),
      .axi_wlast_o        (axi_wlast_o),
      .axi_wvalid_o       (axi_wvalid_o),
      .axi_wready_i       (axi_wready_i),
      .axi_bid_i          (axi_bid_i),
      .axi_bresp_i        (axi_bresp_i),
      .axi_bvalid_i       (axi_bvalid_i),
      .axi_bready_o       (axi_bready_o)
  );

endmodule
