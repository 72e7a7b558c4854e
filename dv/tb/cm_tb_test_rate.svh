// ============================================================================
// cm_tb_test_rate.svh : sustained rate, classification and histogram tests
// ============================================================================

  // ==========================================================================
  // Sustained rate
  // ==========================================================================
  task automatic sustained_rate(input int microseconds);
    int unsigned busy;
    int unsigned edges;
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_random_model(32);
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    start_run();
    host_start(10000);
    samples(80);
    pg_set(-1, "rate_cps", 1.0e6);
    cycles(int'(longint'(microseconds) * 53333 / 100));
    pg_set(-1, "rate_cps", 0.0);
    samples(400);
    host_stop();
    stop_run("sustained_rate", 1'b0);
  endtask

  // ==========================================================================
  // Classification on the trained model
  // ==========================================================================
  // Sixteen channels of Poisson pulses until the ring holds the requested
  // number of records, each also written to the records log for the float
  // agreement check.
  task automatic classification(input int records);
    string record_path;
    record_path = {outdir, "/records.log"};
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    cm_tb.u_ring.records_log = $fopen(record_path, "w");
    enable_channels('1);
    load_model("model_trained.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    start_run();
    host_start(10000);
    samples(80);
    pg_set(-1, "rate_cps", 1.0e6);
    while (cm_model_counter_sum(0) < records) cycles(53333);
    pg_set(-1, "rate_cps", 0.0);
    samples(400);
    host_stop();
    stop_run("classification", 1'b0);
    $fclose(cm_tb.u_ring.records_log);
    cm_tb.u_ring.records_log = 0;
    check_log(record_path, "record log");
  endtask

  function automatic int unsigned cm_model_counter_sum(input int which);
    int unsigned sum = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) sum += cm_model_counter(ch, which);
    return sum;
  endfunction

  // ==========================================================================
  // Histogram
  // ==========================================================================
  task automatic histogram();
    int unsigned value;
    int unsigned expected;
    longint      hits;
    int unsigned fullest;
    int unsigned drops;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels(16'h00FF);
    for (int ch = 0; ch < 8; ch++) cm_tb.u_apb.write(ch_reg(ch, CH_SINKS), 'hB6D);
    cm_tb.u_apb.write(REG_HIST_SCORE, (3 << 24) | ('hFFFF00 & 'hFFFFFF));
    cm_tb.u_apb.write(REG_HIST_ENERGY, 10 << 24);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 80, 80, 4);
    start_run();
    host_start(6000);
    samples(80);

    // Identical pulses on four channels give back-to-back hits on one bin
    for (int round = 0; round < 6; round++) begin
      pg_set(-1, "noise_rms", 0.0);
      for (int ch = 0; ch < 4; ch++) fire(ch, 1.0, 1500.0 + 700 * round, round % 2);
      samples(300);
      pg_set(-1, "noise_rms", 2.0);
      for (int ch = 4; ch < 8; ch++) fire(ch, 1.0 + 7 * ch, amplitude(300, 8000), coin());
      samples(300);
    end

    host_stop();
    stop_run("histogram", 1'b0);
    cm_tb.u_apb.read_ok(REG_FAB_DROP_HIST, drops);
    if (drops != 0) tb_error($sformatf("histogram: FAB_DROP_HIST %0d", drops));
    cm_tb.u_apb.read_ok(REG_HIST_DROPS, drops);
    if (drops != 0) tb_error($sformatf("histogram: HIST_DROPS %0d", drops));

    hits    = 0;
    fullest = 0;
    for (int bin = 0; bin < 4096; bin++) begin
      cm_tb.u_apb.read_ok(HIST_WINDOW + 4 * bin, value);
      expected = cm_model_hist_bin(bin);
      hits += longint'(expected);
      if (expected > fullest) fullest = expected;
      if (value != expected) begin
        tb_error($sformatf("histogram bin %0d (score bin %0d, energy bin %0d): expected %0d, seen %0d",
                           bin, bin / 64, bin % 64, expected, value));
      end
    end
    tb_note($sformatf("histogram: %0d hits in the model's bins, %0d at most in one bin", hits,
                      fullest));
    if (fullest < 4) tb_error("histogram: no bin took the four back-to-back hits");
    if (hits == 0) tb_error("histogram: the model's bins are empty");
    if (hits != records_total) tb_error($sformatf("histogram: %0d hits for %0d records", hits, records_total));
  endtask
