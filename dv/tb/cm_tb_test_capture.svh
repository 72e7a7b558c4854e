// ============================================================================
// cm_tb_test_capture.svh : waveform capture and ring handshake tests
// ============================================================================

  localparam int unsigned WAVE_ADDR           = 32'h0040_0000;
  localparam int          STATUS_WAVE_STOPPED = 5;
  localparam int          IRQ_WAVE_WATERMARK  = 7;
  localparam int          IRQ_WAVE_ERROR      = 8;
  localparam int          IRQ_WAVE_DROP       = 9;

  // Class-to-sink tables: every class to both rings, and every class to the
  // event ring with neutrons and pile-up also captured
  localparam int unsigned SINKS_BOTH_RINGS = 'h6DB;
  localparam int unsigned SINKS_TRAINING   = 'h2D9;

  bit wave_host;
  int wave_host_period;

  // ==========================================================================
  // Common steps
  // ==========================================================================
  task automatic capture_sinks(input int ch, input int unsigned table_bits, input int length);
    cm_tb.u_apb.write(ch_reg(ch, CH_SINKS), table_bits | (int'(length - 1) << 16));
  endtask

  task automatic wave_host_start(input int period);
    wave_host_period = period;
    wave_host        = 1'b1;
    fork
      begin
        while (wave_host) begin
          cycles(wave_host_period);
          if (wave_host) cm_tb.u_wave.consume();
        end
      end
    join_none
  endtask

  task automatic capture_stop(input string label, input bit event_drops, input bit wave_drops);
    host_stop();
    wave_host = 1'b0;
    stop_run(label, event_drops);
    cm_tb.u_wave.check(label, wave_drops);
  endtask

  task automatic capture_begin();
    cm_tb.u_wave.begin_run();
    start_run();
  endtask

  // STATUS.IDLE must stay clear for the given number of cycles
  task automatic idle_clear_for(input int count, input string what);
    int unsigned status;
    longint      start;
    start = cm_tb.edges_total;
    while (cm_tb.edges_total - start < longint'(count)) begin
      read_status(status);
      if (status[STATUS_IDLE]) begin
        tb_error($sformatf("STATUS.IDLE set while %s", what));
        break;
      end
      cycles(8);
    end
  endtask

  task automatic ring_status_wait(input int ring, input int bit_index, input bit level,
                                  input int limit, input string what);
    int unsigned value;
    longint      start;
    start = cm_tb.edges_total;
    forever begin
      cm_tb.u_apb.read_ok(ring + RING_STATUS, value);
      if (value[bit_index] == level) break;
      if (cm_tb.edges_total - start > longint'(limit)) begin
        tb_error($sformatf("%s: RING_STATUS 0x%02h after %0d cycles", what, value, limit));
        break;
      end
      cycles(4);
    end
  endtask

  // Waits until the AXI port offers an AW of the given ID that is not taken
  task automatic aw_waiting_wait(input int id, input int limit, input string what);
    longint start;
    start = cm_tb.edges_total;
    while (!(cm_tb.awvalid === 1'b1 && int'(cm_tb.awid) == id && cm_tb.awready === 1'b0)) begin
      if (cm_tb.edges_total - start > longint'(limit)) begin
        tb_error($sformatf("%s: no AW of ID %0d waiting within %0d cycles", what, id, limit));
        break;
      end
      @(posedge cm_tb.clk);
    end
  endtask

  task automatic capture_figures(input string label, input longint edges, input longint beats);
    $display("CAPTURE %s: %0d requests routed and %0d entries built since reset, %0d written (%0d bytes), %0d missing (FAB_DROP_WAVE %0d, RING_DROPS %0d), %0d windows unfinished at their decision",
             label, cm_tb.u_wave.model_count(0), cm_tb.u_wave.model_count(2),
             cm_tb.u_wave.matched, cm_tb.u_wave.bytes_matched, cm_tb.u_wave.missing,
             cm_tb.u_wave.fab_drops, cm_tb.u_wave.ring_drops, cm_tb.u_wave.model_count(1));
    if (edges > 0) begin
      $display("CAPTURE %s: %0d AXI W beats in %0d cycles of pulses, %0.1f%% of the write channel",
               label, beats, edges, 100.0 * real'(beats) / real'(edges));
    end
  endtask

  // ==========================================================================
  // Training capture at the sustained rate
  // ==========================================================================
  task automatic training_capture(input int microseconds);
    longint start_edges;
    longint start_beats;
    longint edges;
    longint beats;
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_random_model(32);
    safe_latency();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_sinks(ch, SINKS_TRAINING, 64);
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_wave.configure(WAVE_ADDR, 'h80000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 80, 80, 8);
    capture_begin();
    host_start(8000);
    wave_host_start(8000);
    samples(80);
    start_edges = cm_tb.edges_total;
    start_beats = longint'(cm_tb.u_axi.beats);
    pg_set(-1, "rate_cps", 1.0e6);
    cycles(int'(longint'(microseconds) * 53333 / 100));
    pg_set(-1, "rate_cps", 0.0);
    edges = cm_tb.edges_total - start_edges;
    beats = longint'(cm_tb.u_axi.beats) - start_beats;
    samples(600);
    capture_stop("training_capture", 1'b1, 1'b1);
    capture_figures("training_capture", edges, beats);
    if (cm_tb.u_wave.matched == 0) tb_error("training_capture: no waveform entry was written");
  endtask

  // ==========================================================================
  // Window lengths and pre-trigger settings
  // ==========================================================================
  // At T = 1, short gates and L = LATENCY_MIN the decision of a 256-sample
  // window arrives before the window's last sample is taken.
  task automatic capture_windows();
    int          lengths[8] = '{1, 256, 1, 256, 3, 6, 129, 64};
    int          pres[8] = '{0, 16, 16, 0, 8, 0, 16, 4};
    int unsigned minimum;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h00FF);
    for (int ch = 0; ch < 8; ch++) begin
      cm_tb.u_apb.write(ch_reg(ch, CH_GATE0), (4 << 24) | (24 << 16) | (8 << 8) | pres[ch]);
      cm_tb.u_apb.write(ch_reg(ch, CH_GATE1), 'h80000A06);
      capture_sinks(ch, SINKS_BOTH_RINGS, lengths[ch]);
    end
    // Channel 7 with inverted pulses, whose samples are captured as taken
    cm_tb.u_apb.write(ch_reg(7, CH_CTRL), 'h243);
    pg_set(7, "polarity", 1.0);
    pg_set(7, "baseline", 15000.0);
    load_model("model_one_tree.apb");
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    cm_tb.u_apb.write(REG_LATENCY, minimum);
    latency = int'(minimum);
    tb_note($sformatf("capture_windows: LATENCY %0d, T %0d", latency, tree_count));
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_wave.configure(WAVE_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 2);
    capture_begin();
    host_start(6000);
    wave_host_start(6000);
    samples(80);
    // Saturated pulses in rounds 3 and 6, underruns inside the windows of
    // channels 1 and 6 in rounds 4 and 8, and channel 5 at 256 samples from
    // round 7 on
    for (int round = 0; round < 10; round++) begin
      for (int ch = 0; ch < 8; ch++) begin
        fire(ch, 1.0 + prng_range(prng, 0, 150), round % 3 == 0 && round > 0 && ch < 4 ? 20000.0 : amplitude(300, 6000), coin());
      end
      if (round == 4 || round == 8) begin
        samples(200);
        cm_tb.u_adc.inject_underrun(1);
        cm_tb.u_adc.inject_underrun(6);
        samples(600);
      end else begin
        samples(800);
      end
      if (round == 6) capture_sinks(5, SINKS_BOTH_RINGS, 256);
    end
    capture_stop("capture_windows", 1'b0, 1'b0);
    capture_figures("capture_windows", 0, 0);
    if (cm_tb.u_wave.model_count(1) == 0) begin
      tb_error("capture_windows: no window was unfinished when its decision arrived");
    end
    if (cm_tb.u_wave.matched < 80) begin
      tb_error($sformatf("capture_windows: %0d entries written, 80 pulses fired", cm_tb.u_wave.matched));
    end
    tb_note($sformatf("capture_windows: %0d captured samples saturated, %0d repeated",
                      cm_tb.u_wave.saturated_matched, cm_tb.u_wave.repeated_matched));
    if (cm_tb.u_wave.saturated_matched == 0 || cm_tb.u_wave.repeated_matched == 0) begin
      tb_error("capture_windows: no captured sample with a saturation or repeat mark");
    end
  endtask

  // ==========================================================================
  // Window overwritten while waiting
  // ==========================================================================
  // AWREADY is held low while six 256-sample captures are requested. The two
  // staging entries take the first two, and the other four wait until their
  // windows are more than 1,024 samples old, so each is dropped at its start.
  task automatic capture_overwrite();
    int unsigned value;
    int unsigned bursts_before;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    capture_sinks(0, SINKS_BOTH_RINGS, 256);
    capture_sinks(1, SINKS_BOTH_RINGS, 256);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_wave.configure(WAVE_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 2);
    capture_begin();
    host_start(6000);
    wave_host_start(6000);
    samples(80);

    // Flowing port
    fire(0, 1.0, amplitude(500, 5000), coin());
    samples(400);
    fire(1, 1.0, amplitude(500, 5000), coin());
    samples(400 + latency / 2 + 600);

    // Stalled port
    cm_tb.u_axi.aw_credit = 0;
    bursts_before = cm_tb.u_axi.bursts;
    for (int index = 0; index < 6; index++) begin
      fire(index % 2, 1.0, amplitude(500, 5000), coin());
      samples(300);
    end
    cycles(14000 - 6 * 600);
    read_status(value);
    if (value[STATUS_IDLE]) tb_error("capture_overwrite: STATUS.IDLE set with the port stalled");
    if (cm_tb.u_axi.bursts != bursts_before) begin
      tb_error("capture_overwrite: a burst was taken with AWREADY held low");
    end
    cm_tb.u_axi.aw_credit = -1;
    samples(3000);

    capture_stop("capture_overwrite", 1'b0, 1'b1);
    capture_figures("capture_overwrite", 0, 0);
    if (cm_tb.u_wave.fab_drops != 4 || cm_tb.u_wave.ring_drops != 0) begin
      tb_error($sformatf("capture_overwrite: FAB_DROP_WAVE %0d and RING_DROPS %0d, expected 4 and 0",
                         cm_tb.u_wave.fab_drops, cm_tb.u_wave.ring_drops));
    end
    if (cm_tb.u_wave.matched != 4) begin
      tb_error($sformatf("capture_overwrite: %0d entries written, expected the 4 not overwritten",
                         cm_tb.u_wave.matched));
    end

    // Sixteen requests at once behind the stalled port: two are staged, and
    // the rest find the request queue full or wait until overwritten
    enable_channels('1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_sinks(ch, SINKS_BOTH_RINGS, 256);
    safe_latency();
    capture_begin();
    host_start(6000);
    wave_host_start(6000);
    samples(80);
    cm_tb.u_axi.aw_credit = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0 + ch, amplitude(500, 5000), coin());
    cycles(12000);
    cm_tb.u_axi.aw_credit = -1;
    samples(3000);
    capture_stop("capture_overwrite queue full", 1'b1, 1'b1);
    capture_figures("capture_overwrite queue full", 0, 0);
    if (cm_tb.u_wave.matched != 2 || cm_tb.u_wave.fab_drops != 14) begin
      tb_error($sformatf("capture_overwrite queue full: %0d entries written and FAB_DROP_WAVE %0d, expected 2 and 14",
                         cm_tb.u_wave.matched, cm_tb.u_wave.fab_drops));
    end
  endtask

  // ==========================================================================
  // Request wait bound
  // ==========================================================================
  // With the AXI port always ready and 2 PRE + L_min + W within 1,940
  // cycles, no capture may be dropped at its start. Eight 256-sample
  // requests arrive together with PRE = 16 at T = 14, close to that limit,
  // so the last record leaves the engine late and waits behind seven.
  task automatic capture_wait();
    int unsigned minimum;
    int          wait_bound;
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 1.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.write(ch_reg(ch, CH_GATE0), 'h08401010);
      capture_sinks(ch, SINKS_BOTH_RINGS, 256);
    end
    load_random_model(14);
    safe_latency();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    wait_bound = 2 * 256 + 8 * 110 + 20;
    tb_note($sformatf("capture_wait: 2 PRE + L_min + W = %0d cycles", 2 * 16 + int'(minimum) + wait_bound));
    if (2 * 16 + int'(minimum) + wait_bound > 1940) tb_error("capture_wait: settings outside the no-drop condition");
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_wave.configure(WAVE_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 0);
    cm_tb.u_axi.alternation_start();
    capture_begin();
    host_start(4000);
    wave_host_start(4000);
    samples(80);
    for (int round = 0; round < 6; round++) begin
      for (int index = 0; index < 8; index++) begin
        fire(8 * (round % 2) + index, 1.0 + prng_range(prng, 0, 3), amplitude(500, 5000), coin());
      end
      samples(1500);
    end
    capture_stop("capture_wait", 1'b0, 1'b0);
    capture_figures("capture_wait", 0, 0);
    capture_wait_check("capture_wait", 256);
    alternation_report("capture_wait", 0);
  endtask

  // ==========================================================================
  // Waveform ring full
  // ==========================================================================
  task automatic wave_ring_full();
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h000F);
    for (int ch = 0; ch < 4; ch++) capture_sinks(ch, SINKS_BOTH_RINGS, 64);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_wave.configure(WAVE_ADDR, 'h400);
    cm_tb.u_apb.write(RING_WAVE + RING_WMARK, 3 * 144);
    cm_tb.u_apb.write(REG_IRQ_STATUS, 'h1FFF);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 8);
    capture_begin();
    host_start(5000);
    wave_host_start(3000);
    samples(80);
    for (int index = 0; index < 120; index++) begin
      fire(index % 4, 1.0, amplitude(300, 5000), coin());
      samples(prng_range(prng, 60, 90));
    end
    capture_stop("wave_ring_full", 1'b0, 1'b1);
    capture_figures("wave_ring_full", 0, 0);
    if (cm_tb.u_wave.ring_drops == 0) tb_error("wave_ring_full: the waveform ring never filled");
    if (cm_tb.u_wave.matched == 0) tb_error("wave_ring_full: no waveform entry was written");
    expect_irq_bits((1 << IRQ_WAVE_DROP) | (1 << IRQ_WAVE_WATERMARK), "wave_ring_full");
  endtask

  // ==========================================================================
  // Error responses in the middle of a capture
  // ==========================================================================
  task automatic wave_ring_error();
    int unsigned value;
    logic [1:0]  responses[2] = '{2'b10, 2'b11};
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h000F);
    for (int ch = 0; ch < 4; ch++) capture_sinks(ch, SINKS_BOTH_RINGS, 256);
    load_model("model_one_tree.apb");
    safe_latency();

    // Entries of 66 words from 128 bytes below a 4 KB boundary take five
    // bursts each, so burst 12 of a run lies inside its third entry
    cm_tb.u_ring.configure(RING_ADDR, 'h8000);
    cm_tb.u_wave.configure(WAVE_ADDR + 'hF80, 'h8000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 60, 60, 10);

    for (int run = 0; run < 3; run++) begin
      string label;
      label = $sformatf("wave_ring_error run %0d", run);
      // Run 1 also stops the event ring, on its fourth burst
      if (run < 2) cm_tb.u_axi.add_error(1, int'(cm_tb.u_axi.burst_count[1]) + 12, responses[run]);
      if (run == 1) cm_tb.u_axi.add_error(0, int'(cm_tb.u_axi.burst_count[0]) + 3, 2'b10);
      capture_begin();
      host_start(6000);
      wave_host_start(6000);
      samples(80);
      for (int index = 0; index < 12; index++) begin
        fire(index % 4, 1.0, amplitude(300, 5000), coin());
        samples(prng_range(prng, 150, 250));
      end
      if (run < 2) begin
        cm_tb.u_apb.read_ok(RING_WAVE + RING_STATUS, value);
        if (!value[RING_ST_STOPPED]) begin
          tb_error($sformatf("%s: waveform RING_STATUS 0x%02h not STOPPED", label, value));
        end
        if (value[5:4] != responses[run]) begin
          tb_error($sformatf("%s: waveform RING_STATUS error response %0d, expected %0d", label,
                             value[5:4], responses[run]));
        end
        cm_tb.u_apb.read_ok(RING_EVENT + RING_STATUS, value);
        if (run == 0 && (value[RING_ST_STOPPED] || !value[RING_ST_ENABLED])) begin
          tb_error($sformatf("%s: event RING_STATUS 0x%02h, the event ring must keep running",
                             label, value));
        end
        if (run == 1 && !value[RING_ST_STOPPED]) begin
          tb_error($sformatf("%s: event RING_STATUS 0x%02h not STOPPED", label, value));
        end
        cm_tb.u_apb.read_ok(REG_STATUS, value);
        if (!value[STATUS_WAVE_STOPPED]) tb_error($sformatf("%s: STATUS.WAVE_STOPPED clear", label));
        expect_irq_bits(1 << IRQ_WAVE_ERROR, label);
      end
      capture_stop(label, run == 1, run < 2);
      if (run == 1) begin
        if (cm_tb.u_ring.missing == 0) tb_error($sformatf("%s: no event record was dropped", label));
        cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_EVENT_ERROR);
        cm_tb.u_ring.restart();
      end
      if (run < 2) begin
        if (cm_tb.u_wave.ring_drops == 0) tb_error($sformatf("%s: nothing was dropped", label));
        if (cm_tb.u_wave.matched == 0) tb_error($sformatf("%s: nothing was written before the error", label));
        cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_WAVE_ERROR);
        cm_tb.u_wave.restart();
        cm_tb.u_apb.read_ok(RING_WAVE + RING_STATUS, value);
        if (value[RING_ST_STOPPED] || !value[RING_ST_ENABLED]) begin
          tb_error($sformatf("%s: waveform RING_STATUS 0x%02h after the restart", label, value));
        end
        cm_tb.u_apb.read_ok(RING_WAVE + RING_WPTR, value);
        if (value != cm_tb.u_wave.read_ptr) begin
          tb_error($sformatf("%s: waveform RING_WPTR 0x%0h after the restart, RING_RPTR 0x%0h",
                             label, value, cm_tb.u_wave.read_ptr));
        end
      end
    end
    if (cm_tb.u_axi.errors_sent != 3) begin
      tb_error($sformatf("wave_ring_error: %0d error responses sent, 3 planned", cm_tb.u_axi.errors_sent));
    end
  endtask

  // ==========================================================================
  // Waveform ring disabled and enabled again
  // ==========================================================================
  // A disabled ring drops and counts every entry routed to it. A ring
  // disabled in mid-run finishes its accepted bursts, and re-enabling it
  // once it is no longer DRAINING restarts it at the read pointer.
  task automatic wave_ring_disable();
    int unsigned value;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    capture_sinks(0, SINKS_BOTH_RINGS, 128);
    capture_sinks(1, SINKS_BOTH_RINGS, 32);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 8);

    // Never enabled
    capture_begin();
    host_start(6000);
    samples(80);
    for (int index = 0; index < 10; index++) begin
      fire(index % 2, 1.0, amplitude(300, 5000), coin());
      samples(prng_range(prng, 150, 250));
    end
    capture_stop("wave_ring_disable never enabled", 1'b0, 1'b1);
    if (cm_tb.u_wave.ring_drops != 10 || cm_tb.u_wave.fab_drops != 0) begin
      tb_error($sformatf("wave_ring_disable: RING_DROPS %0d and FAB_DROP_WAVE %0d with the ring disabled, expected 10 and 0",
                         cm_tb.u_wave.ring_drops, cm_tb.u_wave.fab_drops));
    end

    // Disabled in mid-run, then enabled again
    cm_tb.u_wave.configure(WAVE_ADDR, 'h10000);
    capture_begin();
    host_start(6000);
    wave_host_start(6000);
    samples(80);
    for (int index = 0; index < 30; index++) begin
      fire(index % 2, 1.0, amplitude(300, 5000), coin());
      samples(prng_range(prng, 100, 200));
      if (index == 9) cm_tb.u_apb.write(RING_WAVE + RING_CTRL, 0);
      if (index == 19) begin
        ring_status_wait(RING_WAVE, RING_ST_DRAINING, 1'b0, 4000, "wave_ring_disable");
        cm_tb.u_apb.read_ok(RING_WAVE + RING_STATUS, value);
        if (value[RING_ST_ENABLED]) tb_error($sformatf("wave_ring_disable: RING_STATUS 0x%02h after ENABLE = 0", value));
        cm_tb.u_wave.consume();
        cm_tb.u_wave.restart();
        cm_tb.u_apb.read_ok(RING_WAVE + RING_WPTR, value);
        if (value != cm_tb.u_wave.read_ptr) begin
          tb_error($sformatf("wave_ring_disable: RING_WPTR 0x%0h after enabling, RING_RPTR 0x%0h", value,
                             cm_tb.u_wave.read_ptr));
        end
      end
    end
    capture_stop("wave_ring_disable", 1'b0, 1'b1);
    capture_figures("wave_ring_disable", 0, 0);
    if (cm_tb.u_wave.ring_drops == 0) tb_error("wave_ring_disable: nothing dropped while disabled");
    if (cm_tb.u_wave.matched < 15) begin
      tb_error($sformatf("wave_ring_disable: %0d entries written of 30", cm_tb.u_wave.matched));
    end
  endtask

  // ==========================================================================
  // Reset with captures in flight
  // ==========================================================================
  task automatic capture_reset();
    for (int pass = 0; pass < 2; pass++) begin
      boot();
      generator_defaults();
      cm_tb.u_adc.set_phase(16'(prng_next(prng)));
      cm_tb.u_adc.start();
      enable_channels(16'h0003);
      capture_sinks(0, SINKS_BOTH_RINGS, 128);
      capture_sinks(1, SINKS_BOTH_RINGS, 128);
      load_model("model_one_tree.apb");
      safe_latency();
      cm_tb.u_ring.configure(RING_ADDR, 'h4000);
      cm_tb.u_wave.configure(WAVE_ADDR, 'h10000);
      cm_tb.u_axi.configure_delays(prng_next(prng), 40, 40, 20);
      capture_begin();
      samples(80);
      if (pass == 0) begin
        longint start;
        pg_set(0, "rate_cps", 2.0e6);
        pg_set(1, "rate_cps", 2.0e6);
        samples(3000);
        start = cm_tb.edges_total;
        while (!(cm_tb.u_axi.beat != 0 && cm_tb.u_axi.aw_queue.size() > 0
                 && cm_tb.u_axi.aw_queue[0].id == 1) && cm_tb.edges_total - start < 20000) begin
          @(posedge cm_tb.clk);
        end
        if (cm_tb.u_axi.beat == 0) tb_error("capture_reset: no waveform burst part way through");
        tb_note($sformatf("reset with %0d waveform bursts accepted, beat %0d of the current one, %0d requests routed",
                          cm_tb.u_axi.burst_count[1], cm_tb.u_axi.beat, cm_tb.u_wave.model_count(0)));
        cm_tb.u_adc.drive_in_reset = 1'b1;
        cm_tb.apply_reset(40);
        cm_tb.u_adc.drive_in_reset = 1'b0;
        pg_set(-1, "rate_cps", 0.0);
      end else begin
        host_start(6000);
        wave_host_start(6000);
        for (int index = 0; index < 30; index++) begin
          fire(index % 2, 1.0, amplitude(300, 5000), coin());
          samples(prng_range(prng, 200, 300));
        end
        capture_stop("capture_reset", 1'b0, 1'b0);
        capture_figures("capture_reset", 0, 0);
      end
    end
  endtask

  // ==========================================================================
  // STATUS.IDLE with a burst waiting for AWREADY
  // ==========================================================================
  task automatic idle_aw_pending();
    int unsigned value;
    int          first;
    longint      start;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 0);

    // Running ring: AW, then W, then B outstanding after RUN is cleared
    start_run();
    samples(80);
    cm_tb.u_axi.aw_credit = 0;
    fire(0, 1.0, 2000.0, 0);
    aw_waiting_wait(0, latency + 4000, "idle_aw_pending");
    cm_tb.u_apb.write(REG_CTRL, 0);
    idle_clear_for(1000, "the last record's AW waits for AWREADY");
    cm_tb.u_axi.hold_response(0, int'(cm_tb.u_axi.burst_count[0]));
    cm_tb.u_axi.aw_credit = -1;
    start = cm_tb.edges_total;
    while (!cm_tb.u_axi.response_held() && cm_tb.edges_total - start < 2000) @(posedge cm_tb.clk);
    if (!cm_tb.u_axi.response_held()) tb_error("idle_aw_pending: the burst's W beats did not complete");
    idle_clear_for(1000, "the last record's B is held back");
    cm_tb.u_axi.release_responses();
    stop_run("idle_aw_pending", 1'b0);

    // Stopped ring: E1 fails while E2's AW waits for AWREADY
    first = int'(cm_tb.u_axi.burst_count[0]);
    cm_tb.u_axi.add_error(0, first, 2'b10);
    cm_tb.u_axi.hold_response(0, first);
    cm_tb.u_axi.aw_credit = 1;
    start_run();
    samples(80);
    fire(0, 1.0, 2000.0, 0);
    fire(1, 4.0, 2500.0, 1);
    start = cm_tb.edges_total;
    while (!cm_tb.u_axi.response_held() && cm_tb.edges_total - start < longint'(latency) + 4000) begin
      @(posedge cm_tb.clk);
    end
    if (!cm_tb.u_axi.response_held()) tb_error("idle_aw_pending: E1's W beats did not complete");
    aw_waiting_wait(0, 2000, "idle_aw_pending stopped");
    cm_tb.u_axi.release_responses();
    cm_tb.u_axi.hold_response(0, first + 1);
    ring_status_wait(RING_EVENT, RING_ST_STOPPED, 1'b1, 2000, "idle_aw_pending stopped");
    cm_tb.u_apb.write(REG_CTRL, 0);
    cm_tb.u_apb.read_ok(RING_EVENT + RING_STATUS, value);
    if (!value[RING_ST_DRAINING]) begin
      tb_error($sformatf("idle_aw_pending: RING_STATUS 0x%02h not DRAINING with E2 accepted", value));
    end
    idle_clear_for(1000, "a stopped ring's accepted burst waits for AWREADY");
    if (int'(cm_tb.u_axi.burst_count[0]) != first + 1) begin
      tb_error("idle_aw_pending: E2's AW was taken while AWREADY was held low");
    end
    cm_tb.u_axi.aw_credit = -1;
    start = cm_tb.edges_total;
    while (!cm_tb.u_axi.response_held() && cm_tb.edges_total - start < 2000) @(posedge cm_tb.clk);
    if (!cm_tb.u_axi.response_held()) tb_error("idle_aw_pending: E2's W beats did not complete");
    idle_clear_for(1000, "a stopped ring's accepted burst waits for its B");
    cm_tb.u_axi.release_responses();
    stop_run("idle_aw_pending stopped", 1'b1);
    if (int'(cm_tb.u_axi.burst_count[0]) != first + 2) begin
      tb_error($sformatf("idle_aw_pending: %0d bursts after E1, expected E2's alone",
                         int'(cm_tb.u_axi.burst_count[0]) - first - 1));
    end
    if (cm_tb.u_ring.missing != 2) begin
      tb_error($sformatf("idle_aw_pending: %0d records missing, expected E1 and E2", cm_tb.u_ring.missing));
    end
    cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_EVENT_ERROR);
    cm_tb.u_ring.restart();
  endtask

  // ==========================================================================
  // Restart refused while an old response is outstanding
  // ==========================================================================
  task automatic restart_old_b();
    int unsigned value;
    int          first;
    longint      start;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 0);
    start_run();
    samples(80);

    // Three records, read, so that the read pointer is not at the base
    for (int index = 0; index < 3; index++) begin
      fire(index % 2, 1.0, amplitude(500, 5000), coin());
      samples(200);
    end
    samples(latency / 2 + 200);
    cm_tb.u_ring.consume();

    // E1 fails, E2's response is held
    first = int'(cm_tb.u_axi.burst_count[0]);
    cm_tb.u_axi.add_error(0, first, 2'b10);
    cm_tb.u_axi.hold_response(0, first + 1);
    fire(0, 1.0, 2000.0, 0);
    fire(1, 4.0, 2500.0, 1);
    start = cm_tb.edges_total;
    while (!(cm_tb.u_axi.response_held() && cm_tb.u_axi.b_queue.size() == 1)
           && cm_tb.edges_total - start < longint'(latency) + 4000) begin
      @(posedge cm_tb.clk);
    end
    if (!cm_tb.u_axi.response_held()) tb_error("restart_old_b: E2's W beats did not complete");
    ring_status_wait(RING_EVENT, RING_ST_STOPPED, 1'b1, 2000, "restart_old_b");
    cm_tb.u_apb.read_ok(RING_EVENT + RING_STATUS, value);
    if (!value[RING_ST_DRAINING] || value[5:4] != 2'b10) begin
      tb_error($sformatf("restart_old_b: RING_STATUS 0x%02h, expected STOPPED, DRAINING and SLVERR", value));
    end

    // Refused while DRAINING, which the testbench knows from the held response
    cm_tb.u_wave.model_draining(0, 1'b1);
    cm_tb.u_apb.write_refused(RING_EVENT + RING_CTRL, 1, 'hF);
    cycles(300);
    cm_tb.u_apb.read_ok(RING_EVENT + RING_STATUS, value);
    if (!value[RING_ST_STOPPED] || !value[RING_ST_DRAINING]) begin
      tb_error($sformatf("restart_old_b: RING_STATUS 0x%02h after the refused restart", value));
    end

    // E2's response returns, then the restart is accepted
    cm_tb.u_axi.release_responses();
    ring_status_wait(RING_EVENT, RING_ST_DRAINING, 1'b0, 2000, "restart_old_b");
    cm_tb.u_wave.model_draining(0, 1'b0);
    cm_tb.u_apb.read_ok(RING_EVENT + RING_WPTR, value);
    if (value != cm_tb.u_ring.read_ptr) begin
      tb_error($sformatf("restart_old_b: RING_WPTR 0x%0h moved past uncommitted entries (RING_RPTR 0x%0h)",
                         value, cm_tb.u_ring.read_ptr));
    end
    cm_tb.u_ring.restart();
    cm_tb.u_apb.read_ok(RING_EVENT + RING_STATUS, value);
    if (value[RING_ST_STOPPED] || !value[RING_ST_ENABLED]) begin
      tb_error($sformatf("restart_old_b: RING_STATUS 0x%02h after the restart", value));
    end
    for (int check = 0; check < 2; check++) begin
      cm_tb.u_apb.read_ok(RING_EVENT + RING_WPTR, value);
      if (value != cm_tb.u_ring.read_ptr) begin
        tb_error($sformatf("restart_old_b: RING_WPTR 0x%0h after the restart, RING_RPTR 0x%0h",
                           value, cm_tb.u_ring.read_ptr));
      end
      cycles(200);
    end

    // Later records land from the read pointer
    for (int index = 0; index < 6; index++) begin
      fire(index % 2, 1.0, amplitude(500, 5000), coin());
      samples(200);
    end
    stop_run("restart_old_b", 1'b1);
    if (cm_tb.u_ring.missing != 2) begin
      tb_error($sformatf("restart_old_b: %0d records missing, expected E1 and E2", cm_tb.u_ring.missing));
    end
    if (cm_tb.u_ring.matched != 9) begin
      tb_error($sformatf("restart_old_b: %0d records matched, expected 9", cm_tb.u_ring.matched));
    end
  endtask

  // ==========================================================================
  // Restart with an entry in delivery
  // ==========================================================================
  localparam int unsigned SINKS_EVENT_ONLY = 'h249;
  localparam int unsigned SINKS_WAVE_ONLY  = 'h492;

  task automatic ring_consume(input bit wave_ring);
    if (wave_ring) cm_tb.u_wave.consume();
    else cm_tb.u_ring.consume();
  endtask

  task automatic ring_read_ptr(input bit wave_ring, output int unsigned value);
    value = wave_ring ? cm_tb.u_wave.read_ptr : cm_tb.u_ring.read_ptr;
  endtask

  // RING_WPTR must equal RING_RPTR at the restart and stay there while no
  // new entry is routed
  task automatic restart_pointer_check(input bit wave_ring, input string label);
    int unsigned ring;
    int unsigned value;
    int unsigned read_ptr;
    ring = wave_ring ? RING_WAVE : RING_EVENT;
    cm_tb.u_apb.read_ok(ring + RING_STATUS, value);
    if (value[RING_ST_STOPPED] || !value[RING_ST_ENABLED]) begin
      tb_error($sformatf("%s: RING_STATUS 0x%02h after the restart", label, value));
    end
    for (int check = 0; check < 3; check++) begin
      cm_tb.u_apb.read_ok(ring + RING_WPTR, value);
      ring_read_ptr(wave_ring, read_ptr);
      if (value != read_ptr) begin
        tb_error($sformatf("%s: RING_WPTR 0x%0h %0d cycles after the restart, RING_RPTR 0x%0h",
                           label, value, 200 * check, read_ptr));
      end
      cycles(200);
    end
  endtask

  // One whole entry is written and read, then the next is interrupted after
  // its first bursts by ENABLE = 0 or by a SLVERR on its first burst, and
  // the ring is restarted as soon as DRAINING clears. Waveform entries of
  // 66 words take bursts of 16, 16, 16, 16 and 2 beats. The event ring sits
  // 40 bytes below a 4 KB boundary, so its second record takes two bursts.
  task automatic restart_case(input bit wave_ring, input bit slave_error);
    string       label;
    int unsigned ring;
    int unsigned value;
    int unsigned read_ptr;
    int unsigned entry_bytes;
    int          id;
    int          first;
    int          taken;
    int          matched;
    int          missing;
    int          drops;
    label       = $sformatf("restart_mid_entry %s ring, %s", wave_ring ? "waveform" : "event",
                            slave_error ? "SLVERR on the first burst" : "ENABLE = 0");
    ring        = wave_ring ? RING_WAVE : RING_EVENT;
    id          = wave_ring ? 1 : 0;
    entry_bytes = wave_ring ? 16 + 8 * 64 : EVENT_BYTES;
    taken       = wave_ring && !slave_error ? 2 : 1;

    // Rings set up afresh
    cm_tb.u_apb.write(RING_EVENT + RING_CTRL, 0);
    cm_tb.u_apb.write(RING_WAVE + RING_CTRL, 0);
    wait_idle_body(20000, $sformatf("%s: rings disabled", label));
    cm_tb.u_ring.configure(32'h0020_0FC8, 'h1000);
    cm_tb.u_wave.configure(WAVE_ADDR, 'h10000);
    for (int ch = 0; ch < 2; ch++) begin
      capture_sinks(ch, wave_ring ? SINKS_WAVE_ONLY : SINKS_EVENT_ONLY, 256);
    end
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 0);
    capture_begin();
    samples(80);

    // Whole entry
    fire(0, 1.0, amplitude(1000, 5000), coin());
    samples(latency / 2 + 800);
    ring_consume(wave_ring);
    ring_read_ptr(wave_ring, read_ptr);
    if (read_ptr != entry_bytes) begin
      tb_error($sformatf("%s: RING_RPTR 0x%0h after the first entry, expected 0x%0h", label,
                         read_ptr, entry_bytes));
    end

    // Interrupted entry
    first = int'(cm_tb.u_axi.burst_count[id]);
    if (slave_error) cm_tb.u_axi.add_error(id, first, 2'b10);
    cm_tb.u_axi.aw_credit = taken;
    fire(1, 1.0, amplitude(1000, 5000), coin());
    aw_waiting_wait(id, latency + 4000, label);
    if (int'(cm_tb.u_axi.burst_count[id]) != first + taken) begin
      tb_error($sformatf("%s: %0d bursts taken before the stall, expected %0d", label,
                         int'(cm_tb.u_axi.burst_count[id]) - first, taken));
    end
    if (slave_error) begin
      ring_status_wait(ring, RING_ST_STOPPED, 1'b1, 2000, label);
    end else begin
      cm_tb.u_apb.write(ring + RING_CTRL, 0);
    end
    cm_tb.u_apb.read_ok(ring + RING_STATUS, value);
    if (!value[RING_ST_DRAINING]) begin
      tb_error($sformatf("%s: RING_STATUS 0x%02h not DRAINING with a burst waiting for AWREADY",
                         label, value));
    end

    // Refused while DRAINING, which the held AWREADY makes certain
    cm_tb.u_wave.model_draining(id, 1'b1);
    cm_tb.u_apb.write_refused(ring + RING_CTRL, 1, 'hF);
    cm_tb.u_wave.model_draining(id, 1'b0);

    // Port released, restart as soon as DRAINING clears
    cm_tb.u_axi.aw_credit = -1;
    ring_status_wait(ring, RING_ST_DRAINING, 1'b0, 4000, label);
    if (!slave_error) ring_consume(wave_ring);
    if (wave_ring) cm_tb.u_wave.restart();
    else cm_tb.u_ring.restart();
    restart_pointer_check(wave_ring, label);
    if (slave_error) cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << (wave_ring ? IRQ_WAVE_ERROR : IRQ_EVENT_ERROR));

    // Later entries land framed from the read pointer
    for (int index = 0; index < 4; index++) begin
      fire(index % 2, 1.0, amplitude(500, 5000), coin());
      samples(400);
    end
    samples(latency / 2 + 400);
    capture_stop(label, !wave_ring, wave_ring);

    // ENABLE = 0 commits the entry in delivery whole; a stop drops it and
    // counts it once
    matched = wave_ring ? int'(cm_tb.u_wave.matched) : int'(cm_tb.u_ring.matched);
    missing = wave_ring ? int'(cm_tb.u_wave.missing) : int'(cm_tb.u_ring.missing);
    drops   = wave_ring ? int'(cm_tb.u_wave.ring_drops) : int'(cm_tb.u_ring.drops_counted);
    if (matched != (slave_error ? 5 : 6) || missing != (slave_error ? 1 : 0) || drops != missing) begin
      tb_error($sformatf("%s: %0d entries written, %0d missing, %0d drops counted, expected %0d, %0d and %0d",
                         label, matched, missing, drops, slave_error ? 5 : 6, slave_error ? 1 : 0,
                         slave_error ? 1 : 0));
    end
  endtask

  task automatic restart_mid_entry();
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    load_model("model_one_tree.apb");
    safe_latency();
    for (int wave_ring = 1; wave_ring >= 0; wave_ring--) begin
      for (int slave_error = 0; slave_error < 2; slave_error++) begin
        restart_case(wave_ring[0], slave_error[0]);
      end
    end
    if (cm_tb.u_axi.errors_sent != 2) begin
      tb_error($sformatf("restart_mid_entry: %0d error responses sent, 2 planned", cm_tb.u_axi.errors_sent));
    end
  endtask

  // ==========================================================================
  // Drain budget with a backlogged event ring
  // ==========================================================================
  // One drain of a staged entry.
  localparam int DRAIN_CYCLES = 110;

  // The first beat of an entry follows the start of its read by at most the
  // drain of the one entry staged ahead of it.
  task automatic capture_wait_check(input string label, input int n_max);
    int     bound;
    longint limit;
    bound = 2 * n_max + 8 * DRAIN_CYCLES + 20 + DRAIN_CYCLES;
    limit = longint'(bound);
    $display("CAPTURE %s: largest wait from record to first beat %0d cycles, bound W_cap + drain = %0d",
             label, cm_tb.u_wave.wait_max, limit);
    if (cm_tb.u_wave.matched > 0 && cm_tb.u_wave.wait_max < 0) begin
      tb_error($sformatf("%s: no first beat seen for a written entry", label));
    end
    if (cm_tb.u_wave.wait_max > limit) begin
      tb_error($sformatf("%s: an entry's first beat came %0d cycles after its record (%s), above %0d",
                         label, cm_tb.u_wave.wait_max, cm_tb.u_wave.wait_max_entry, limit));
    end
  endtask

  task automatic alternation_report(input string label, input int minimum);
    $display("CAPTURE %s: %0d bursts taken while the other ring had an entry part way, %0d alternation faults",
             label, cm_tb.u_axi.alternation_chances, cm_tb.u_axi.alternation_faults);
    if (cm_tb.u_axi.alternation_chances < minimum) begin
      tb_error($sformatf("%s: %0d bursts interleaved with entries in delivery, fewer than %0d, so the event ring was not backlogged",
                         label, cm_tb.u_axi.alternation_chances, minimum));
    end
  endtask

  // Channels 0 to 7 route every record to both rings with N = 256 and pulse
  // together, so eight captures are queued. Channels 8 to 15 pulse with
  // them and also at 8 Mcps into the event ring alone, which keeps it
  // backlogged. L = L_min keeps the effective dead time short. At T = 1,
  // LONG = 16 and PRE = 8 the condition of the request wait holds, so no
  // capture may be dropped.
  task automatic capture_drain_budget();
    int unsigned minimum;
    int          wait_cap;
    string       label;
    label = "capture_drain_budget";
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 1.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.write(ch_reg(ch, CH_GATE0), 'h04100808);
      cm_tb.u_apb.write(ch_reg(ch, CH_GATE1), 'h80000A06);
      capture_sinks(ch, ch < 8 ? SINKS_BOTH_RINGS : SINKS_EVENT_ONLY, 256);
    end
    load_model("model_one_tree.apb");
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    cm_tb.u_apb.write(REG_LATENCY, minimum);
    latency  = int'(minimum);
    wait_cap = 2 * 256 + 8 * DRAIN_CYCLES + 20;
    tb_note($sformatf("%s: 2 PRE + L_min + W_cap = %0d cycles", label, 2 * 8 + int'(minimum) + wait_cap));
    if (2 * 8 + int'(minimum) + wait_cap > 1940) tb_error($sformatf("%s: settings outside the no-drop condition", label));
    cm_tb.u_ring.configure(RING_ADDR, 'h2000);
    cm_tb.u_wave.configure(WAVE_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 0);
    cm_tb.u_axi.alternation_start();
    capture_begin();
    host_start(800);
    wave_host_start(4000);
    samples(80);
    for (int ch = 8; ch < NUM_CHANNELS; ch++) pg_set(ch, "rate_cps", 8.0e6);
    samples(400);
    for (int round = 0; round < 8; round++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0 + prng_range(prng, 0, 3), amplitude(500, 5000), coin());
      samples(1500);
    end
    for (int ch = 8; ch < NUM_CHANNELS; ch++) pg_set(ch, "rate_cps", 0.0);
    samples(600);
    capture_stop(label, 1'b1, 1'b0);
    capture_figures(label, 0, 0);
    if (cm_tb.u_wave.matched != 64) begin
      tb_error($sformatf("%s: %0d entries written, 64 captures requested", label, cm_tb.u_wave.matched));
    end
    tb_note($sformatf("%s: FAB_DROP_EVENT and event RING_DROPS %0d", label, cm_tb.u_ring.drops_counted));
    capture_wait_check(label, 256);
    alternation_report(label, 2 * 64);
  endtask

  // ==========================================================================
  // Capacity at the longest settings
  // ==========================================================================
  // At T = 64, LONG = 255, PRE = 16 and N = 256 records of a sixteen-channel
  // coincidence leave the engine 64 cycles apart. At least 11 of them are
  // served, and at most 5 are dropped, the last in record order, at the head
  // of the queue and counted in FAB_DROP_WAVE.
  task automatic capture_capacity();
    string label;
    int    served;
    int    first_dropped;
    bit    order_broken;
    label = "capture_capacity";
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 1.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.write(ch_reg(ch, CH_GATE0), 'h08FF1010);
      capture_sinks(ch, SINKS_BOTH_RINGS, 256);
    end
    load_random_model(64);
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_wave.configure(WAVE_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 0);
    cm_tb.u_axi.alternation_start();
    for (int round = 0; round < 3; round++) begin
      string round_label;
      round_label = $sformatf("%s round %0d", label, round);
      capture_begin();
      host_start(2000);
      wave_host_start(2000);
      samples(80);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0, amplitude(500, 5000), coin());
      samples(4000);
      capture_stop(round_label, 1'b0, 1'b1);
      capture_figures(round_label, 0, 0);

      // Served requests form a prefix of the record order
      served        = 0;
      first_dropped = -1;
      order_broken  = 1'b0;
      foreach (cm_tb.u_wave.outcomes[index]) begin
        if (cm_tb.u_wave.outcomes[index].written) begin
          served++;
          if (first_dropped >= 0) order_broken = 1'b1;
        end else if (first_dropped < 0) begin
          first_dropped = index;
        end
        tb_note($sformatf("%s: request %0d ch %0d, g %0d samples behind at its record, %s", round_label,
                          index, cm_tb.u_wave.outcomes[index].channel,
                          (cm_tb.u_wave.outcomes[index].decide - cm_tb.u_wave.outcomes[index].gate) / 2,
                          cm_tb.u_wave.outcomes[index].written
                            ? $sformatf("first beat %0d cycles after it",
                                        cm_tb.u_wave.outcomes[index].first_beat - cm_tb.u_wave.outcomes[index].decide)
                            : "dropped"));
      end
      if (cm_tb.u_wave.outcomes.size() != NUM_CHANNELS) begin
        tb_error($sformatf("%s: %0d capture requests in the model, 16 pulses fired", round_label,
                           cm_tb.u_wave.outcomes.size()));
      end
      if (served < 11) begin
        tb_error($sformatf("%s: %0d captures served, expected at least 11", round_label, served));
      end
      if (order_broken) tb_error($sformatf("%s: a capture was served after a dropped one", round_label));
      if (cm_tb.u_wave.fab_drops != NUM_CHANNELS - served || cm_tb.u_wave.ring_drops != 0) begin
        tb_error($sformatf("%s: FAB_DROP_WAVE %0d and RING_DROPS %0d, expected %0d and 0", round_label,
                           cm_tb.u_wave.fab_drops, cm_tb.u_wave.ring_drops, NUM_CHANNELS - served));
      end
      capture_wait_check(round_label, 256);
    end
    alternation_report(label, 0);
  endtask
