// ============================================================================
// cm_tb_test_engine.svh : channel pair, engine, release and corner pulse tests
// ============================================================================

  // ==========================================================================
  // One channel pair
  // ==========================================================================
  task automatic one_pair(input string label, input string model, input int trees,
                          input bit ratios);
    string ratio_path;
    string record_path;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    if (ratios) begin
      ratio_path = {outdir, "/ratios.log"};
      record_path = {outdir, "/records.log"};
      cm_model_ratio_log(ratio_path);
      cm_tb.u_ring.records_log = $fopen(record_path, "w");
    end
    enable_channels(16'h0003);
    if (model == "") load_random_model(trees);
    else load_model(model);
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 60, 60, 12);
    start_run();
    host_start(6000);
    samples(80);

    // Single pulses
    for (int index = 0; index < 24; index++) begin
      fire(index % 2, 1.0, amplitude(250, 6000), coin());
      samples(prng_range(prng, 150, 260));
    end

    // Both channels close together
    for (int index = 0; index < 16; index++) begin
      int offset;
      offset = prng_range(prng, 0, 6);
      fire(0, 1.0, amplitude(250, 6000), coin());
      fire(1, 1.0 + offset, amplitude(250, 6000), coin());
      samples(prng_range(prng, 200, 300));
    end

    // Random arrivals
    if (ratios) begin
      pg_set(0, "rate_cps", 150.0e3);
      pg_set(1, "rate_cps", 150.0e3);
      samples(40000);
      pg_set(-1, "rate_cps", 0.0);
      samples(400);
    end

    host_stop();
    stop_run(label, 1'b0);

    if (ratios) begin
      cm_model_ratio_log("");
      $fclose(cm_tb.u_ring.records_log);
      cm_tb.u_ring.records_log = 0;
      check_log(ratio_path, "ratio log");
      check_log(record_path, "record log");
    end
  endtask

  // ==========================================================================
  // Engine back to back
  // ==========================================================================
  task automatic back_to_back(input int trees);
    int spacing;
    int dead;
    int order[NUM_CHANNELS];
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_random_model(trees);
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 2);
    start_run();
    host_start(8000);
    samples(80);

    // Triggers T cycles apart keep the engine issuing every cycle
    spacing = (trees + 1) / 2;
    dead = (engine_wait_bound(trees) + 2) / 2;
    if (dead < 64) dead = 64;
    if ((latency + 15) / 16 > dead) dead = (latency + 15) / 16;
    foreach (order[ch]) order[ch] = ch;
    for (int round = 0; round < 6; round++) begin
      for (int index = NUM_CHANNELS - 1; index > 0; index--) begin
        int other;
        int swap;
        other = prng_range(prng, 0, index);
        swap = order[index];
        order[index] = order[other];
        order[other] = swap;
      end
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        fire(order[index], 1.0 + index * spacing, amplitude(300, 6000), coin());
      end
      samples(NUM_CHANNELS * spacing + dead + 120);
    end

    host_stop();
    // At T below 8 records leave the engine faster than 40-byte entries
    // reach the bus, so the event queue may drop; each drop must be counted.
    stop_run($sformatf("back_to_back_T%0d", trees), trees < 8);
  endtask

  // ==========================================================================
  // Sixteen channels at L = LATENCY_MIN
  // ==========================================================================
  task automatic all_channels_lmin(input int trees);
    int unsigned minimum;
    int          expected;
    int          dead;
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels('1);
    load_random_model(trees);
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    expected = 2 + (2 * (64 - 8) + 102) + engine_wait_bound(trees) + (trees - 1 + 28) + 3;
    tb_note($sformatf("LATENCY_MIN %0d, from the specification's parts %0d", minimum, expected));
    if (minimum != expected) tb_error($sformatf("LATENCY_MIN %0d, expected %0d", minimum, expected));
    cm_tb.u_apb.write_refused(REG_LATENCY, minimum - 1, 'hF);
    cm_tb.u_apb.write(REG_LATENCY, minimum);
    cm_tb.u_apb.read_expect(REG_LATENCY, minimum, "LATENCY");
    latency = int'(minimum);
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 2);
    start_run();
    host_start(8000);
    samples(80);

    dead = (engine_wait_bound(trees) + 2) / 2;
    if (dead < 64) dead = 64;
    for (int round = 0; round < 5; round++) begin
      real height;
      height = amplitude(400, 6000);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0, height, coin());
      samples(dead + 200);
    end

    host_stop();
    stop_run("all_channels_lmin", trees < 8);
  endtask

  // ==========================================================================
  // Sync loads with pulses in flight
  // ==========================================================================
  task automatic sync_in_flight();
    longint value;
    boot();
    generator_defaults();
    pg_set(3, "tau_rise", 4.0);
    cm_tb.u_adc.set_phase(16'h0005);
    cm_tb.u_adc.start();
    enable_channels(16'h000F);
    cm_tb.u_apb.write(ch_reg(2, CH_GATE1), 'h04001810);
    cm_tb.u_apb.write(ch_reg(3, CH_GATE1), 'hF0001810);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);

    // Near the wrap, so that later pulses carry times on both sides of it
    value = 64'h1_0000_0000_0000 - 3000;
    cm_tb.u_apb.write(REG_SYNC_LO, value[31:0]);
    cm_tb.u_apb.write(REG_SYNC_HI, 32'(value[47:32]));
    start_run();
    host_start(6000);
    samples(80);

    for (int index = 0; index < 40; index++) begin
      int ch;
      real height;
      ch = index % 4;
      height = (index % 3 == 0) ? amplitude(110, 220) : amplitude(300, 9000);
      fire(ch, 1.0, height, coin());
      if (index % 8 == 3) begin
        samples(20);
        cm_tb.pulse_sync(3);
        samples(prng_range(prng, 100, 160));
      end else begin
        samples(prng_range(prng, 110, 180));
      end
      if (index == 20) begin
        value = 64'h1_0000_0000_0000 - 700;
        cm_tb.u_apb.write(REG_SYNC_LO, value[31:0]);
      end
    end

    host_stop();
    stop_run("sync_in_flight", 1'b0);

    // Times on both sides of the wrap; boot alone takes more than 2,500 cycles
    tb_note($sformatf("sync_in_flight: %0d record times just below 2^48, %0d just past the wrap, %0d early CFD crossings",
                      cm_tb.u_ring.times_before_wrap, cm_tb.u_ring.times_after_wrap,
                      cm_tb.u_ring.flag_count[FLAG_CFD_EARLY]));
    if (cm_tb.u_ring.times_before_wrap == 0 || cm_tb.u_ring.times_after_wrap == 0) begin
      tb_error("sync_in_flight: no record times on both sides of the timestamp wrap");
    end

    // Crossings before and after the trigger sample, whose record times the
    // scoreboard has compared with the model
    tb_note($sformatf("sync_in_flight: %0d CFD crossings at or before the trigger sample, %0d after it",
                      cm_model_counter_sum(4), cm_model_counter_sum(5)));
    if (cm_model_counter_sum(4) == 0 || cm_model_counter_sum(5) == 0) begin
      tb_error("sync_in_flight: CFD crossings not seen on both sides of the trigger sample");
    end
  endtask

  // ==========================================================================
  // Releases on one edge
  // ==========================================================================
  task automatic same_cycle_release();
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels(16'h00FF);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 80, 80, 4);
    start_run();
    host_start(6000);
    samples(80);

    for (int round = 0; round < 8; round++) begin
      int first;
      int count;
      first = prng_range(prng, 0, 4);
      count = prng_range(prng, 2, 4);
      for (int ch = first; ch < first + count; ch++) fire(ch, 1.0, 2000.0 + 500 * round, coin());
      samples(300);
    end

    host_stop();
    stop_run("same_cycle_release", 1'b0);
    if (cm_tb.u_strobes.multi_edges == 0) tb_error("no edge carried two or more strobes");
    tb_note($sformatf("%0d edges carried two or more strobes", cm_tb.u_strobes.multi_edges));
  endtask

  // ==========================================================================
  // Corner pulses
  // ==========================================================================
  task automatic corner_pulses();
    boot();
    generator_defaults();
    pg_set(4, "undershoot", 1.0);
    pg_set(5, "wander_amp", 150.0);
    pg_set(5, "wander_period", 3000.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h00FF);
    cm_tb.u_apb.write(ch_reg(1, CH_DEAD_TIME), 100);
    cm_tb.u_apb.write(ch_reg(2, CH_GATE0), 'h10FF2010);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    start_run();
    host_start(6000);
    samples(80);

    for (int round = 0; round < 4; round++) begin
      // Pile-up inside the long gate
      fire(0, 1.0, amplitude(1000, 4000), coin());
      fire(0, 1.0 + 12 + 10 * round, amplitude(800, 3000), coin());

      // Second pulse just before the end of a 100-sample dead time
      fire(1, 1.0, amplitude(1500, 4000), coin());
      fire(1, 1.0 + 96 + round, amplitude(1500, 4000), coin());

      // Longest gate, largest pre-trigger, second pulse at the end of the dead time
      fire(2, 1.0, amplitude(1500, 4000), coin());
      fire(2, 1.0 + 254 + round, amplitude(1500, 4000), coin());

      // Saturated pulse
      fire(3, 1.0, 20000.0, coin());

      // Small pulse on the undershoot of a large one
      fire(4, 1.0, 9000.0, coin());
      fire(4, 1.0 + 70 + 6 * round, amplitude(130, 250), coin());

      // Baseline wander
      fire(5, 1.0, amplitude(300, 4000), coin());

      // Overrun and underrun, once quiet and once inside a pulse
      fire(6, 1.0, amplitude(500, 4000), coin());
      fire(7, 1.0, amplitude(500, 4000), coin());
      samples(20);
      cm_tb.u_adc.inject_overrun(6);
      cm_tb.u_adc.inject_underrun(7);
      samples(200);
      cm_tb.u_adc.inject_overrun(6);
      cm_tb.u_adc.inject_underrun(7);
      samples(400);

      // Third pulse with the baseline after the lost one
      fire(1, 1.0, amplitude(800, 3000), coin());
      samples(300);
    end

    host_stop();
    stop_run("corner_pulses", 1'b0);
    expect_irq_bits((1 << IRQ_OVERRUN) | (1 << IRQ_UNDERRUN) | (1 << IRQ_LOSS), "corner_pulses");
    if (cm_tb.u_strobes.per_class[CLASS_PILEUP] == 0) tb_error("corner_pulses: no pile-up decision");
    if (cm_tb.u_strobes.per_class[CLASS_SATURATED] == 0) tb_error("corner_pulses: no saturated decision");
    if (cm_model_counter(1, 1) == 0) tb_error("corner_pulses: no dead-time loss on channel 1");
    if (cm_model_counter(6, 2) == 0) tb_error("corner_pulses: no overrun counted on channel 6");
    if (cm_model_counter(7, 3) == 0) tb_error("corner_pulses: no underrun counted on channel 7");
    tb_note($sformatf("corner_pulses: %0d records with a negative tail, %0d with an underrun",
                      cm_tb.u_ring.flag_count[FLAG_NEG_TAIL], cm_tb.u_ring.flag_count[FLAG_UNDERRUN]));
    if (cm_tb.u_ring.flag_count[FLAG_NEG_TAIL] == 0) tb_error("corner_pulses: no negative tail");
  endtask

  // ==========================================================================
  // Gate edges and the deepest context queue
  // ==========================================================================
  // Pair 0 runs the shortest gates at T = 1 and L = LATENCY_MIN with
  // triggers exactly DT samples apart on both channels, which fills the
  // context queues. Every channel keeps LONG - PRE at 4, so DT is 10 on pair
  // 0. Pair 1 takes gates whose sums and tails start or end at the first or
  // the last gate sample.
  task automatic gate_edges();
    int unsigned dead[4];
    int unsigned minimum;
    int          deepest[2];
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    pg_set(-1, "tau_rise", 0.3);
    pg_set(-1, "tau_fast", 1.2);
    pg_set(-1, "slow_gamma", 0.0);
    pg_set(-1, "slow_neutron", 0.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h000F);

    // CH_GATE0 holds PRE, SHORT, LONG and PEAK_WINDOW, CH_GATE1 TAIL1, TAIL2,
    // SUM_SHIFT and CFD_FRACTION
    cm_tb.u_apb.write(ch_reg(0, CH_GATE0), 'h01040400);
    cm_tb.u_apb.write(ch_reg(0, CH_GATE1), 'h80000100);
    cm_tb.u_apb.write(ch_reg(1, CH_GATE0), 'h01010100);
    cm_tb.u_apb.write(ch_reg(1, CH_GATE1), 'h80000000);
    cm_tb.u_apb.write(ch_reg(2, CH_GATE0), 'h01141410);
    cm_tb.u_apb.write(ch_reg(2, CH_GATE1), 'h80011013);
    cm_tb.u_apb.write(ch_reg(3, CH_GATE0), 'h0410090C);
    cm_tb.u_apb.write(ch_reg(3, CH_GATE1), 'h80020F01);
    load_model("model_one_tree.apb");
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    cm_tb.u_apb.write(REG_LATENCY, minimum);
    latency = int'(minimum);
    wait_calc();
    tb_note($sformatf("gate_edges: LATENCY %0d", latency));
    for (int ch = 0; ch < 4; ch++) begin
      cm_tb.u_apb.read_ok(ch_reg(ch, CH_DEAD_TIME_EFF), dead[ch]);
      tb_note($sformatf("gate_edges: channel %0d DT %0d", ch, dead[ch]));
    end
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 2);
    start_run();
    host_start(8000);
    samples(80);

    for (int round = 0; round < 3; round++) begin
      real offset;
      offset = real'(prng_range(prng, 0, 99)) / 100.0;
      for (int index = 0; index < 8; index++) begin
        fire(0, 1.0 + index * real'(dead[0]), 2000.0, coin());
        fire(1, 1.0 + offset + index * real'(dead[1]), 1500.0, coin());
        fire(2, 1.0 + index * real'(dead[2]), amplitude(300, 6000), coin());
        fire(3, 1.0 + offset + index * real'(dead[3]), amplitude(300, 6000), coin());
      end
      samples(8 * int'(dead[3]) + 300);
    end
    host_stop();
    deepest = cm_tb.feat_context_deepest;
    // At T = 1 records leave the engine faster than the event ring takes them
    stop_run("gate_edges", 1'b1);
    tb_note($sformatf("gate_edges: deepest context queues %0d and %0d", deepest[0], deepest[1]));
    if (deepest[0] < 4 || deepest[1] < 4) begin
      tb_error($sformatf("gate_edges: context queues reached only %0d and %0d", deepest[0],
                         deepest[1]));
    end
  endtask
