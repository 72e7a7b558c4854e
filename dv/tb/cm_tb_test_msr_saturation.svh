// ============================================================================
// cm_tb_test_msr_saturation.svh : multiplicity analyzer saturation and reset
// ============================================================================

  // ==========================================================================
  // Saturation
  // ==========================================================================
  // A bin or total is brought close to 2^48 - 1 in the block and in the
  // model, because 2^48 triggers would take far longer than any run. The
  // analyzer must be IDLE.
  task automatic msr_preset(input int r, input longint value);
    logic [MSR_VALUE_W-1:0] word;
    word = value[MSR_VALUE_W-1:0];
    @(posedge cm_tb.clk);
    #(AT_HOST);
`ifdef GATE_LEVEL
    tb_error("analyzer presets need the RTL");
`elsif MACRO_RAMS
    tb_error("analyzer presets need the RAM model of the simulation build");
`else
    /* verilator lint_off WIDTH */
    if (r < MSR_R_A) cm_tb.u_dut.u_msr.u_bins_ra.u_ram.memory_q[r] = word;
    else if (r < MSR_R_TRIGGERS) cm_tb.u_dut.u_msr.u_bins_a.u_ram.memory_q[r-MSR_R_A] = word;
    else cm_tb.u_dut.u_msr.u_totals.total_q[r-MSR_R_TRIGGERS] = word;
    /* verilator lint_on WIDTH */
`endif
    cm_msr_preset(r, value);
  endtask

  // Eight strobes 80 edges apart give A = 1 from the second on and R+A = 0;
  // a pair on one edge gives R+A = 1 (P 0, G 64, D 64)
  task automatic msr_train();
    for (int ch = 0; ch < 8; ch++) fire(ch, 1.0 + 40.0 * ch, 2000.0, 0);
    samples(600);
    fire(0, 1.0, 2500.0, 0);
    fire(1, 1.0, 2500.0, 0);
    samples(400);
  endtask

  task automatic msr_saturation();
    int unsigned status;
    int          presets[7] = '{0, 1, MSR_R_A, MSR_R_A + 1, MSR_R_TRIGGERS, MSR_R_RA_SUM, MSR_R_A_SUM};
    longint      margins[7] = '{5, 3, 7, 4, 20, 2, 10};
    boot();
    msr_block_begin("model_one_tree.apb", "", 16'h00FF, 0);
    msr_tally_on = 1'b0;
    msr_setup(0, 64, 64, 2000, 'h000F_FFFF, "msr_saturation");

    // EDGES brought exactly to 2^48 - 1 does not saturate
    msr_preset(MSR_R_EDGES, MSR_FULL - 2000);
    msr_start("msr_saturation EDGES to full");
    msr_compare("msr_saturation EDGES to full");
    msr_status("msr_saturation EDGES to full", status);
    if (msr_last[MSR_R_EDGES] != MSR_FULL) tb_error($sformatf("msr_saturation: EDGES 0x%012h", msr_last[MSR_R_EDGES]));
    if (status[MSR_ST_SATURATED]) tb_error("msr_saturation: SATURATED set by a total that reached 2^48 - 1 exactly");

    // Bins and totals just below full, hit across it
    foreach (presets[index]) msr_preset(presets[index], MSR_FULL - margins[index]);
    msr_compare("msr_saturation presets");
    msr_write(REG_MSR_COUNT_LO, 0, 'hF, MSR_ACCEPT, "msr_saturation");
    msr_start("msr_saturation");
    for (int round = 0; round < 3; round++) msr_train();
    samples(latency / 2 + 200);
    msr_stop("msr_saturation");
    msr_compare("msr_saturation saturated");
    msr_status("msr_saturation saturated", status);
    if (!status[MSR_ST_SATURATED]) tb_error("msr_saturation: SATURATED not set");
    foreach (presets[index]) begin
      tb_note($sformatf("msr_saturation: result %0d preset to 2^48 - 1 - %0d, now 0x%012h", presets[index],
                        margins[index], msr_last[presets[index]]));
    end
    if (msr_last[0] != MSR_FULL || msr_last[MSR_R_TRIGGERS] != MSR_FULL || msr_last[MSR_R_EDGES] != MSR_FULL) begin
      tb_error("msr_saturation: R+A bin 0, TRIGGERS or EDGES not held at 2^48 - 1");
    end

    // A clear zeroes every bin, total and SATURATED, and counting starts again
    msr_clear("msr_saturation clear");
    msr_compare("msr_saturation cleared");
    msr_status("msr_saturation cleared", status);
    if (status[MSR_ST_SATURATED]) tb_error("msr_saturation: SATURATED set after a clear");
    foreach (msr_last[r]) begin
      if (r != MSR_R_START_TS && msr_last[r] != 0) tb_error($sformatf("msr_saturation: result %0d is %0d after a clear", r, msr_last[r]));
    end
    msr_tally_on = 1'b1;
    msr_start("msr_saturation after the clear");
    msr_train();
    samples(latency / 2 + 200);
    msr_stop("msr_saturation after the clear");
    msr_compare("msr_saturation after the clear");
    stop_run("msr_saturation", 1'b0);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic msr_reset_run(input string label, input int pass);
    msr_wait_idle(label);
    msr_setup(8, 64, 2048, 40000, 'h000F_FFFF, label);
    msr_start(label);
    boot();
    if (pass == 0) begin
      msr_block_begin("model_one_tree.apb", "", 16'h00FF, 0);
    end else begin
      generator_defaults();
      cm_tb.u_adc.set_phase(16'(prng_next(prng)));
      cm_tb.u_adc.start();
      enable_channels(16'h00FF);
      load_model("model_one_tree.apb");
      safe_latency();
      cm_tb.u_ring.configure(RING_ADDR, 'h40000);
      cm_tb.u_axi.configure_delays(prng_next(prng), 40, 40, 20);
      start_run();
      samples(80);
    end
    while (tb_edge < msr_run_u - longint'(latency) - 600) begin
      fire(prng_range(prng, 0, 7), 1.0, amplitude(400, 5000), coin());
      if (coin() != 0) fire(prng_range(prng, 0, 7), 1.0 + prng_range(prng, 0, 3), amplitude(400, 5000), coin());
      samples(prng_range(prng, 40, 200));
    end
    msr_compare(label);
    stop_run(label, 1'b0);
  endtask

  task automatic msr_reset();
    // From the start state of the simulator
    msr_sweep_after_reset("msr_reset first");
    msr_reset_run("msr_reset run after the first reset", 0);

    // Reset under traffic while COUNTING
    msr_setup(8, 64, 2048, 0, 'h000F_FFFF, "msr_reset traffic");
    msr_start("msr_reset traffic");
    start_run();
    pg_set(0, "rate_cps", 2.0e6);
    pg_set(1, "rate_cps", 2.0e6);
    msr_wait_edge(msr_run_c0 + 3000);
    while (cm_tb.u_axi.beat == 0) @(posedge cm_tb.clk);
    tb_note($sformatf("msr_reset: reset at edge %0d while COUNTING, with %0d bursts accepted, beat %0d",
                      tb_edge, cm_tb.u_axi.bursts, cm_tb.u_axi.beat));
    cm_tb.u_adc.drive_in_reset = 1'b1;
    cm_tb.apply_reset(40);
    cm_tb.u_adc.drive_in_reset = 1'b0;
    pg_set(-1, "rate_cps", 0.0);
    msr_sweep_after_reset("msr_reset under traffic");
    msr_cause_expect(IRQ_MSR_DONE, 1'b0, "msr_reset under traffic");
    msr_compare("msr_reset after the reset");
    foreach (msr_last[r]) begin
      if (msr_last[r] != 0) tb_error($sformatf("msr_reset: result %0d is %0d after the reset", r, msr_last[r]));
    end
    msr_reset_run("msr_reset run after the reset under traffic", 1);
  endtask
