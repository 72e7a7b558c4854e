// ============================================================================
// cm_tb.sv : top-level testbench of cm_top
// ============================================================================

`timescale 1ps / 1ps

module cm_tb;

  import cm_pkg::*;
  import cm_tb_pkg::*;

  // ==========================================================================
  // Clock, reset and cycle number
  // ==========================================================================
  logic   clk;
  logic   rst_n;
  longint edges_total;
  longint cycle_budget;
  int     high_edges;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_PERIOD / 2);
      clk = 1'b1;
      #(CLOCK_PERIOD - CLOCK_PERIOD / 2);
      clk = 1'b0;
    end
  end

  // Edge 0 is the third rising edge at which rst_ni is sampled high
  initial begin
    bit sampled;
    high_edges = 0;
    forever begin
      @(posedge clk);
      sampled = rst_n;
      #(AT_EDGE_COUNT);
      edges_total++;
      if (sampled !== 1'b1) high_edges = 0;
      else if (high_edges < 3) high_edges++;
      if (high_edges < 3) begin
        tb_edge     = -1;
        tb_in_reset = 1'b1;
      end else if (tb_in_reset) begin
        tb_edge     = 0;
        tb_in_reset = 1'b0;
      end else begin
        tb_edge++;
      end
    end
  end

  // Model time follows the block once every input of the edge is given
  bit model_running;
  initial begin
    forever begin
      @(posedge clk);
      #(AT_ADVANCE);
      if (model_running && !tb_in_reset) cm_model_advance(tb_edge);
    end
  end

  // Asserted asynchronously between edges, released after an edge
  task automatic apply_reset(input int cycles);
    #(CLOCK_PERIOD / 4);
    rst_n         = 1'b0;
    model_running = 1'b0;
    cm_model_reset();
    tb_reset_shadows();
    u_strobes.clear();
    repeat (cycles) @(posedge clk);
    #(AT_DRIVE);
    rst_n         = 1'b1;
    while (tb_in_reset) begin
      @(posedge clk);
      #(AT_EDGE_COUNT + 1);
    end
    model_running = 1'b1;
  endtask

  // ==========================================================================
  // Block under test
  // ==========================================================================
  logic [NUM_CHANNELS-1:0]               adc_valid;
  logic [NUM_CHANNELS-1:0][SAMPLE_W-1:0] adc_data;
  logic                                  sync;
  logic [NUM_CHANNELS-1:0]               decision_neutron;
  logic [NUM_CHANNELS-1:0]               decision_gamma;
  logic [NUM_CHANNELS-1:0]               decision_pileup;
  logic [NUM_CHANNELS-1:0]               decision_saturated;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic [APB_ADDR_W-1:0]                 paddr;
  logic [APB_DATA_W-1:0]                 pwdata;
  logic [APB_DATA_W/8-1:0]               pstrb;
  logic [2:0]                            pprot;
  logic                                  pready;
  logic [APB_DATA_W-1:0]                 prdata;
  logic                                  pslverr;
  logic [AXI_ID_W-1:0]                   awid;
  logic [AXI_ADDR_W-1:0]                 awaddr;
  logic [AXI_LEN_W-1:0]                  awlen;
  logic [2:0]                            awsize;
  logic [1:0]                            awburst;
  logic                                  awlock;
  logic [3:0]                            awcache;
  logic [2:0]                            awprot;
  logic                                  awvalid;
  logic                                  awready;
  logic [AXI_DATA_W-1:0]                 wdata;
  logic [AXI_STRB_W-1:0]                 wstrb;
  logic                                  wlast;
  logic                                  wvalid;
  logic                                  wready;
  logic [AXI_ID_W-1:0]                   bid;
  logic [1:0]                            bresp;
  logic                                  bvalid;
  logic                                  bready;
  logic                                  irq;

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
      .axi_awready_i       (awready),
      .axi_wdata_o         (wdata),
      .axi_wstrb_o         (wstrb),
      .axi_wlast_o         (wlast),
      .axi_wvalid_o        (wvalid),
      .axi_wready_i        (wready),
      .axi_bid_i           (bid),
      .axi_bresp_i         (bresp),
      .axi_bvalid_i        (bvalid),
      .axi_bready_o        (bready),
      .irq_o               (irq)
  );

  // ==========================================================================
  // Testbench components
  // ==========================================================================
  cm_tb_adc u_adc (
      .clk      (clk),
      .adc_valid(adc_valid),
      .adc_data (adc_data)
  );

  cm_tb_apb u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  cm_tb_axi_mem u_axi (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready)
  );

  cm_tb_strobes u_strobes (
      .clk      (clk),
      .neutron  (decision_neutron),
      .gamma    (decision_gamma),
      .pileup   (decision_pileup),
      .saturated(decision_saturated)
  );

  cm_tb_ring u_ring ();

  cm_tb_wave u_wave ();

  cm_tb_test u_test ();

  cm_tb_cover u_cover ();

  cm_tb_cover_tof u_cover_tof ();

  cm_tb_cover_gain u_cover_gain ();

  // ==========================================================================
  // Quiet outputs in reset
  // ==========================================================================
  logic pready_at_edge;
  logic irq_at_edge;
  always @(posedge clk) begin
    pready_at_edge <= pready;
    irq_at_edge    <= irq;
  end

  initial begin
    forever begin
      @(posedge clk);
      #(AT_CHECK);
      if (tb_in_reset && edges_total > 1) begin
        if (pready_at_edge !== 1'b0) tb_error("pready_o not low during reset");
        if (irq_at_edge !== 1'b0) tb_error("irq_o not low during reset");
      end
    end
  end

  // ==========================================================================
  // Sync input
  // ==========================================================================
  // sync_i rises just after an edge, so it is sampled high at the next one
  task automatic pulse_sync(input int high_cycles);
    @(posedge clk);
    #(AT_DRIVE);
    sync = 1'b1;
    @(posedge clk);
    #(AT_HOST);
    cm_model_sync(tb_edge);
    repeat (high_cycles - 1) @(posedge clk);
    #(AT_DRIVE);
    sync = 1'b0;
  endtask

  // ==========================================================================
  // Run control
  // ==========================================================================
  string  test_name;
  int     seed;

  task automatic finish(input string reason);
    string verdict;
    tb_pulses = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) tb_pulses += pg_count(ch);
    $display("SUMMARY test %s seed %0d: %0d pulses generated, %0d strobes checked, %0d records checked, %0d register reads checked, %0d edges",
             test_name, seed, tb_pulses, tb_strobes_checked, tb_records_checked, tb_reads_checked,
             edges_total);
    $display("SUMMARY AXI: %0d bursts, %0d beats, %0d AW and %0d W stall edges, %0d bursts outstanding at most; APB: %0d writes, %0d reads, %0d wait states at most; ADC: %0d valids",
             u_axi.bursts, u_axi.beats, u_axi.aw_stalls, u_axi.w_stalls, u_axi.max_outstanding,
             u_apb.writes_done, u_apb.reads_done, u_apb.wait_max, u_adc.valids_sent);
    if (reason != "") verdict = reason;
    else if (tb_errors != 0) verdict = $sformatf("%0d errors, first: %s", tb_errors, tb_first_error);
    else if (tb_strobes_checked == 0) verdict = "no strobe was checked";
    else if (tb_records_checked == 0) verdict = "no record was checked";
    else verdict = "";
    if (verdict == "") begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", verdict);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // Cycle budget
  initial begin
    forever begin
      @(posedge clk);
      #(AT_CHECK + 1);
      if (cycle_budget > 0 && edges_total > cycle_budget) begin
        finish($sformatf("cycle budget of %0d edges exceeded", cycle_budget));
      end
    end
  end

  // Deepest feature context queue of pair 0, read by gate_edges. The probe
  // sits here because Verilator cannot order a reference into the design
  // from the test module. The netlist has no such signal, so at gate level
  // (GATE_LEVEL) the depth stays 0.
  int feat_context_deepest[2];

  initial begin
    feat_context_deepest = '{0, 0};
`ifndef GATE_LEVEL
    forever begin
      @(posedge clk);
      for (int ch = 0; ch < 2; ch++) begin
        if (int'(u_dut.g_pair[0].u_pair.u_feat.context_count[ch]) > feat_context_deepest[ch]) begin
          feat_context_deepest[ch] = int'(u_dut.g_pair[0].u_pair.u_feat.context_count[ch]);
        end
      end
    end
`endif
  end

  // Fine fields received by the time-of-flight unit, sampled at each edge as
  // the strobes are. Synthesis keeps the hierarchy of cm_tof, so the netlist
  // has the same port, as one flat vector of the same width.
  logic [NUM_CHANNELS-1:0][FINE_W-1:0] tof_fine_seen;

  always @(posedge clk) tof_fine_seen <= u_dut.u_tof.rel_tof_fine_i;

  // rst_ni starts high and falls before the first edge, so that a reset
  // asserted at time 0 is seen as an edge from a random start state too
  initial begin
    rst_n         = 1'b1;
    sync          = 1'b0;
    model_running = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "one_pair_one_tree";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_budget)) cycle_budget = 0;
    tb_reset_shadows();
    pg_reset(seed);
    cm_model_reset();
    $display("test %s seed %0d", test_name, seed);
    apply_reset(8);
    u_test.run(test_name);
    finish("");
  end

endmodule
