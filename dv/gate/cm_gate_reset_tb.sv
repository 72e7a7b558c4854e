// ============================================================================
// cm_gate_reset_tb.sv : netlist reset from unknown state
// ============================================================================

module cm_gate_reset_tb;
  import cm_pkg::*;

  localparam realtime HalfPeriod = 0.9375ns;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned IdleCycles = 512;
  localparam int unsigned ApbTimeout = 64;
  localparam logic [APB_ADDR_W-1:0] RegId = 'h000;

  logic                                         clk;
  logic                                         rst_n;
  logic        [NUM_CHANNELS-1:0]               adc_valid;
  logic        [NUM_CHANNELS-1:0][SAMPLE_W-1:0] adc_data;
  logic                                         sync;
  logic        [NUM_CHANNELS-1:0]               decision_neutron;
  logic        [NUM_CHANNELS-1:0]               decision_gamma;
  logic        [NUM_CHANNELS-1:0]               decision_pileup;
  logic        [NUM_CHANNELS-1:0]               decision_saturated;
  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  logic        [  APB_ADDR_W-1:0]               paddr;
  logic        [  APB_DATA_W-1:0]               pwdata;
  logic        [APB_DATA_W/8-1:0]               pstrb;
  logic        [             2:0]               pprot;
  logic                                         pready;
  logic        [  APB_DATA_W-1:0]               prdata;
  logic                                         pslverr;
  logic        [    AXI_ID_W-1:0]               awid;
  logic        [  AXI_ADDR_W-1:0]               awaddr;
  logic        [   AXI_LEN_W-1:0]               awlen;
  logic        [             2:0]               awsize;
  logic        [             1:0]               awburst;
  logic                                         awlock;
  logic        [             3:0]               awcache;
  logic        [             2:0]               awprot;
  logic                                         awvalid;
  logic        [  AXI_DATA_W-1:0]               wdata;
  logic        [  AXI_STRB_W-1:0]               wstrb;
  logic                                         wlast;
  logic                                         wvalid;
  logic                                         bready;
  logic                                         irq;
  int unsigned                                  errors;

  cm_top u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .adc_valid_i         (adc_valid),
      .adc_data_i          (adc_data),
      .sync_i              (sync),
      .decision_neutron_o  (decision_neutron),
      .decision_gamma_o    (decision_gamma),
      .decision_pileup_o   (decision_pileup),
      .decision_saturated_o(decision_saturated),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (pstrb),
      .pprot_i             (pprot),
      .pready_o            (pready),
      .prdata_o            (prdata),
      .pslverr_o           (pslverr),
      .axi_awid_o          (awid),
      .axi_awaddr_o        (awaddr),
      .axi_awlen_o         (awlen),
      .axi_awsize_o        (awsize),
      .axi_awburst_o       (awburst),
      .axi_awlock_o        (awlock),
      .axi_awcache_o       (awcache),
      .axi_awprot_o        (awprot),
      .axi_awvalid_o       (awvalid),
      .axi_awready_i       (1'b0),
      .axi_wdata_o         (wdata),
      .axi_wstrb_o         (wstrb),
      .axi_wlast_o         (wlast),
      .axi_wvalid_o        (wvalid),
      .axi_wready_i        (1'b0),
      .axi_bid_i           ('0),
      .axi_bresp_i         ('0),
      .axi_bvalid_i        (1'b0),
      .axi_bready_o        (bready),
      .irq_o               (irq)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // ==========================================================================
  // Output checks
  // ==========================================================================
  function automatic logic [4*NUM_CHANNELS+5:0] controls();
    return {
      decision_neutron,
      decision_gamma,
      decision_pileup,
      decision_saturated,
      awvalid,
      wvalid,
      bready,
      irq,
      pready,
      pslverr
    };
  endfunction

  task automatic check_known(string phase);
    if ($isunknown(controls())) begin
      errors++;
      $error(
          "%s: control outputs unknown: strobes %b %b %b %b awvalid %b wvalid %b bready %b irq %b pready %b pslverr %b",
          phase, decision_neutron, decision_gamma, decision_pileup, decision_saturated, awvalid,
          wvalid, bready, irq, pready, pslverr);
    end
  endtask

  task automatic check_reset_values(string phase);
    check_known(phase);
    if (controls() !== '0) begin
      errors++;
      $error("%s: a control output is high in reset", phase);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned waited;

    errors    = 0;
    rst_n     = 1'b0;
    adc_valid = '0;
    adc_data  = '0;
    sync      = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;

    // Reset asserted from time zero
    repeat (ResetCycles) begin
      @(negedge clk);
      check_reset_values("in reset");
    end

    // Release and idle
    rst_n = 1'b1;
    repeat (IdleCycles) begin
      @(negedge clk);
      check_known("after reset");
    end

    // One register read
    psel  = 1'b1;
    paddr = RegId;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    do begin
      @(posedge clk);
      #(HalfPeriod / 2);
      check_known("register read");
      waited++;
    end while (pready !== 1'b1 && waited < ApbTimeout);
    if (pready !== 1'b1 || pslverr !== 1'b0 || $isunknown(prdata)) begin
      errors++;
      $error("read of ID: pready %b pslverr %b prdata %h after %0d cycles", pready, pslverr,
             prdata, waited);
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (16) begin
      @(negedge clk);
      check_known("after read");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
