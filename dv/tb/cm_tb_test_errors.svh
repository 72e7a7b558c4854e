// ============================================================================
// cm_tb_test_errors.svh : refused configuration, ring stress and reset under traffic
// ============================================================================

  // ==========================================================================
  // Configuration refused while running
  // ==========================================================================
  task automatic reset_values();
    int unsigned ring_regs[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int unsigned channel_regs[16] = '{'h00000240, 'h3FFF0000, 'h00320064, 'h00000064, 'h04000000, 64,
                                      'h08401008, 'h80001810, 'h00080100, 0, 0, 'h003F0249,
                                      0, 0, 0, 0};
    cm_tb.u_apb.read_expect(REG_ID, 'h43505344, "ID");
    cm_tb.u_apb.read_expect(REG_VERSION, 'h00060000, "VERSION");
    cm_tb.u_apb.read_expect(REG_CTRL, 0, "CTRL");
    cm_tb.u_apb.read_expect(REG_STATUS, 1 << STATUS_IDLE, "STATUS after the reset sweep");
    cm_tb.u_apb.read_expect(REG_LATENCY, 1024, "LATENCY");
    cm_tb.u_apb.read_expect(REG_LATENCY_MIN, 49, "LATENCY_MIN");
    cm_tb.u_apb.read_expect(REG_MODEL, 1, "MODEL");
    cm_tb.u_apb.read_expect(REG_BASE_SCORE, 0, "BASE_SCORE");
    cm_tb.u_apb.read_expect(REG_SYNC_LO, 0, "SYNC_LO");
    cm_tb.u_apb.read_expect(REG_SYNC_HI, 0, "SYNC_HI");
    cm_tb.u_apb.read_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    cm_tb.u_apb.read_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    cm_tb.u_apb.read_expect(REG_ENGINE_BUSY, 0, "ENGINE_BUSY");
    cm_tb.u_apb.read_expect(REG_WAIT_MAX, 0, "WAIT_MAX");
    cm_tb.u_apb.read_expect(REG_LATE_COUNT, 0, "LATE_COUNT");
    cm_tb.u_apb.read_expect(REG_FAB_DROP_EVENT, 0, "FAB_DROP_EVENT");
    cm_tb.u_apb.read_expect(REG_FAB_DROP_WAVE, 0, "FAB_DROP_WAVE");
    cm_tb.u_apb.read_expect(REG_FAB_DROP_HIST, 0, "FAB_DROP_HIST");
    cm_tb.u_apb.read_expect(REG_HIST_CTRL, 0, "HIST_CTRL after the reset sweep");
    cm_tb.u_apb.read_expect(REG_HIST_SCORE, 0, "HIST_SCORE");
    cm_tb.u_apb.read_expect(REG_HIST_ENERGY, 0, "HIST_ENERGY");
    cm_tb.u_apb.read_expect(REG_HIST_DROPS, 0, "HIST_DROPS");
    cm_tb.u_apb.read_expect(REG_TREE_MAX, 1, "TREE_MAX");
    cm_tb.u_apb.read_expect(REG_BANK_SEL, 0, "BANK_SEL");
    cm_tb.u_apb.read_expect(REG_SWAP_CTRL, 0, "SWAP_CTRL");
    cm_tb.u_apb.read_expect(REG_SWAP_LO, 0, "SWAP_LO");
    cm_tb.u_apb.read_expect(REG_SWAP_HI, 0, "SWAP_HI");
    cm_tb.u_apb.read_expect(REG_BANK_STATUS, 'h10, "BANK_STATUS");
    for (int ring = 0; ring < 2; ring++) begin
      for (int index = 0; index < 8; index++) begin
        cm_tb.u_apb.read_expect(RING_EVENT + 'h40 * ring + 4 * index, ring_regs[index],
                                $sformatf("ring %0d register +0x%02h", ring, 4 * index));
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int index = 0; index < 16; index++) begin
        cm_tb.u_apb.read_expect(ch_reg(ch, 4 * index), channel_regs[index],
                                $sformatf("channel %0d register +0x%02h", ch, 4 * index));
      end
    end
  endtask

  task automatic refused_accesses();
    int unsigned unmapped[6] = '{'h008C, 'h019C, 'h021C, 'h0C28, 'h8000 + 'hFC, 'h8000 + 'h180};
    // Unmapped reads and writes
    foreach (unmapped[index]) begin
      cm_tb.u_apb.read_error_expect(int'(unmapped[index]), 1'b1);
      cm_tb.u_apb.write_refused(int'(unmapped[index]), 0, 'hF);
    end

    // Read-only register, fields out of range, partial model write
    cm_tb.u_apb.write_refused(REG_ID, 0, 'hF);
    cm_tb.u_apb.write_refused(REG_MODEL, 0, 'hF);
    cm_tb.u_apb.write_refused(REG_MODEL, 65, 'hF);
    cm_tb.u_apb.write_refused(ch_reg(0, CH_GATE0), 'h08401011, 'hF);
    cm_tb.u_apb.write_refused(MODEL_WINDOW, 0, 'h3);
    cm_tb.u_apb.write_refused(MODEL_WINDOW + MODEL_LEAF_OFFSET, 0, 'h1);
    cm_tb.u_apb.write_refused(RING_EVENT + RING_CTRL, 1, 'hF);

    // A ring shrunk below its read pointer must not be enabled
    cm_tb.u_apb.write(RING_EVENT + RING_SIZE, 'h1000);
    cm_tb.u_apb.write(RING_EVENT + RING_RPTR, 'h200);
    cm_tb.u_apb.write(RING_EVENT + RING_SIZE, 'h100);
    cm_tb.u_apb.write_refused(RING_EVENT + RING_CTRL, 1, 'hF);
    cm_tb.u_apb.write(RING_EVENT + RING_RPTR, 'h0);
    cm_tb.u_apb.write(RING_EVENT + RING_SIZE, 'h0);
  endtask

  // A channel write reaches its own channel only, then one pulse on channel 0
  task automatic channel_select();
    boot();
    cm_tb.u_apb.write(ch_reg(5, CH_SCORE_THRESHOLD), 'h1234);
    for (int ch = 4; ch <= 6; ch++) begin
      cm_tb.u_apb.read_expect(ch_reg(ch, CH_SCORE_THRESHOLD), ch == 5 ? 'h1234 : 0,
                              $sformatf("channel %0d score threshold", ch));
    end
    cm_tb.u_apb.write(ch_reg(5, CH_SCORE_THRESHOLD), 0);

    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0001);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h1000);
    start_run();
    samples(80);
    fire(0, 1.0, 2000.0, 0);
    samples(200 + latency / 2);
    stop_run("channel_select", 1'b0);
  endtask

  task automatic config_while_running();
    int unsigned status;
    boot();
    reset_values();
    refused_accesses();

    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    cm_tb.u_apb.write(REG_IRQ_STATUS, 'h1FFF);
    start_run();
    samples(80);

    // Running: every timing or classification write refused
    for (int index = 0; index < 6; index++) begin
      fire(index % 2, 1.0, amplitude(400, 5000), coin());
      samples(30);
      case (index)
        0: cm_tb.u_apb.write_refused(ch_reg(0, CH_GATE0), 'h08401008, 'hF);
        1: cm_tb.u_apb.write_refused(MODEL_WINDOW, 0, 'hF);
        2: cm_tb.u_apb.write_refused(ch_reg(1, CH_TRIGGER), 'h00320064, 'hF);
        3: cm_tb.u_apb.write_refused(REG_LATENCY, 2000, 'hF);
        4: cm_tb.u_apb.write_refused(REG_MODEL, 1, 'hF);
        default: cm_tb.u_apb.write_refused(ch_reg(0, CH_SCORE_THRESHOLD), 5, 'hF);
      endcase
      cm_tb.u_apb.read_error_expect(MODEL_WINDOW + 4, 1'b0);
      samples(200);
    end
    expect_irq_bits(1 << IRQ_CFG_ERROR, "refused write while running");
    cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_CFG_ERROR);

    // Writable at any time
    cm_tb.u_apb.write(ch_reg(0, CH_SINKS), CH_SINKS_RESET);
    cm_tb.u_apb.write(RING_EVENT + RING_WMARK, 0);
    cm_tb.u_apb.write(REG_IRQ_ENABLE, 0);

    // Draining: RUN clear with pulses still in flight
    fire(0, 1.0, amplitude(400, 5000), coin());
    fire(1, 3.0, amplitude(400, 5000), coin());
    samples(40);
    cm_tb.u_apb.write(REG_CTRL, 0);
    read_status(status);
    if (status[STATUS_IDLE]) tb_error("STATUS.IDLE set with pulses in flight after RUN cleared");
    cm_tb.u_apb.write_refused(ch_reg(0, CH_GATE0), 'h08401008, 'hF);
    cm_tb.u_apb.write_refused(MODEL_WINDOW + MODEL_LEAF_OFFSET, 0, 'hF);
    cm_tb.u_apb.write_refused(ch_reg(1, CH_DEAD_TIME), 10, 'hF);
    expect_irq_bits(1 << IRQ_CFG_ERROR, "refused write while draining");

    stop_run("config_while_running", 1'b0);

    // Idle again: the same writes are accepted
    cm_tb.u_apb.write(ch_reg(0, CH_GATE0), 'h08401008);
    cm_tb.u_apb.write(ch_reg(1, CH_DEAD_TIME), 0);
  endtask

  // ==========================================================================
  // Event ring stress
  // ==========================================================================
  task automatic ring_full();
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h000F);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h100);
    cm_tb.u_axi.configure_delays(prng_next(prng), 50, 50, 10);
    start_run();
    host_start(5000);
    samples(80);
    for (int index = 0; index < 120; index++) begin
      fire(index % 4, 1.0, amplitude(300, 5000), coin());
      samples(prng_range(prng, 60, 90));
    end
    host_stop();
    stop_run("ring_full", 1'b1);
    if (cm_tb.u_ring.missing == 0) tb_error("ring_full: the ring never filled");
    expect_irq_bits(1 << IRQ_EVENT_DROP, "ring_full");
  endtask

  task automatic ring_error();
    int unsigned base;
    int unsigned value;
    logic [1:0]  responses[2] = '{2'b10, 2'b11};
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    load_model("model_one_tree.apb");
    safe_latency();

    // The first entry straddles a 4 KB boundary, so it takes two bursts
    base = 32'h0020_0FF0;
    cm_tb.u_ring.configure(base, 'h1000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);

    for (int run = 0; run < 3; run++) begin
      string label;
      label = $sformatf("ring_error run %0d", run);
      if (run < 2) cm_tb.u_axi.inject_error(0, int'(cm_tb.u_axi.burst_count[0]) + 1, responses[run]);
      else cm_tb.u_axi.inject_error(-1, -1, 2'b00);
      start_run();
      samples(80);
      for (int index = 0; index < 12; index++) begin
        fire(index % 2, 1.0, amplitude(300, 5000), coin());
        samples(prng_range(prng, 120, 200));
      end
      if (run < 2) begin
        cm_tb.u_apb.read_ok(RING_EVENT + RING_STATUS, value);
        if (!value[RING_ST_STOPPED]) tb_error($sformatf("%s: RING_STATUS 0x%02h not STOPPED", label, value));
        if (value[5:4] != responses[run]) begin
          tb_error($sformatf("%s: RING_STATUS error response %0d, expected %0d", label, value[5:4],
                             responses[run]));
        end
        cm_tb.u_apb.read_ok(REG_STATUS, value);
        if (!value[STATUS_EVENT_STOPPED]) tb_error($sformatf("%s: STATUS.EVENT_STOPPED clear", label));
        expect_irq_bits(1 << IRQ_EVENT_ERROR, label);
      end
      stop_run(label, run < 2);
      if (run < 2) begin
        if (cm_tb.u_ring.missing == 0) tb_error($sformatf("%s: nothing was dropped", label));
        cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_EVENT_ERROR);
        cm_tb.u_ring.restart();
        cm_tb.u_apb.read_ok(RING_EVENT + RING_STATUS, value);
        if (value[RING_ST_STOPPED] || !value[RING_ST_ENABLED]) begin
          tb_error($sformatf("%s: RING_STATUS 0x%02h after the restart", label, value));
        end
        cm_tb.u_apb.read_ok(RING_EVENT + RING_WPTR, value);
        if (value != cm_tb.u_ring.read_ptr) begin
          tb_error($sformatf("%s: RING_WPTR 0x%0h after the restart, RING_RPTR 0x%0h", label, value,
                             cm_tb.u_ring.read_ptr));
        end
      end
    end
    ring_error_draining();
    if (cm_tb.u_axi.errors_sent != 3) tb_error($sformatf("ring_error: %0d error responses sent, 3 planned",
                                                        cm_tb.u_axi.errors_sent));
  endtask

  // A stopped ring with a response still held back keeps STATUS.IDLE low
  task automatic ring_error_draining();
    string       label;
    int unsigned value;
    int          wait_edges;
    label = "ring_error draining";

    // Every response is held until released below
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 1_000_000_000);
    cm_tb.u_axi.inject_error(0, int'(cm_tb.u_axi.burst_count[0]), 2'b10);
    start_run();
    samples(80);
    fire(0, 1.0, 2000.0, 0);
    fire(1, 1.0, 2500.0, 1);
    wait_edges = 0;
    while (cm_tb.u_axi.b_queue.size() < 2 && wait_edges < 20000) begin
      @(posedge cm_tb.clk);
      wait_edges++;
    end
    if (cm_tb.u_axi.b_queue.size() < 2) tb_error($sformatf("%s: fewer than two bursts written", label));
    cm_tb.u_apb.write(REG_CTRL, 0);

    // Release the error response only, and wait for the last strobe
    foreach (cm_tb.u_axi.b_queue[index]) cm_tb.u_axi.b_queue[index].due = 2_000_000_000;
    cm_tb.u_axi.b_queue[0].due = 0;
    wait_edges = 0;
    do begin
      cycles(8);
      wait_edges += 8;
      cm_tb.u_apb.read_ok(RING_EVENT + RING_STATUS, value);
    end while (!value[RING_ST_STOPPED] && wait_edges < 20000);
    cycles(latency + 1000);
    cm_tb.u_apb.read_ok(RING_EVENT + RING_STATUS, value);
    if (!value[RING_ST_STOPPED] || !value[RING_ST_DRAINING]) begin
      tb_error($sformatf("%s: RING_STATUS 0x%02h not STOPPED and DRAINING", label, value));
    end
    read_status(value);
    if (value[STATUS_IDLE]) tb_error($sformatf("%s: STATUS.IDLE set with a response outstanding", label));

    foreach (cm_tb.u_axi.b_queue[index]) cm_tb.u_axi.b_queue[index].due = 0;
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 0);
    stop_run(label, 1'b1);
    cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_EVENT_ERROR);
    cm_tb.u_ring.restart();
  endtask

  task automatic reset_under_traffic();
    for (int pass = 0; pass < 2; pass++) begin
      boot();
      generator_defaults();
      cm_tb.u_adc.set_phase(16'(prng_next(prng)));
      cm_tb.u_adc.start();
      enable_channels(16'h0003);
      load_model("model_one_tree.apb");
      safe_latency();
      cm_tb.u_ring.configure(RING_ADDR, 'h4000);
      cm_tb.u_axi.configure_delays(prng_next(prng), 40, 40, 20);
      start_run();
      samples(80);
      if (pass == 0) begin
        // Traffic until a burst is part way through, then reset
        pg_set(0, "rate_cps", 2.0e6);
        pg_set(1, "rate_cps", 2.0e6);
        samples(3000);
        while (cm_tb.u_axi.beat == 0) @(posedge cm_tb.clk);
        tb_note($sformatf("reset with %0d bursts accepted, beat %0d of the current one",
                          cm_tb.u_axi.bursts, cm_tb.u_axi.beat));
        cm_tb.u_adc.drive_in_reset = 1'b1;
        cm_tb.apply_reset(40);
        cm_tb.u_adc.drive_in_reset = 1'b0;
        pg_set(-1, "rate_cps", 0.0);
      end else begin
        host_start(6000);
        for (int index = 0; index < 30; index++) begin
          fire(index % 2, 1.0, amplitude(300, 5000), coin());
          samples(prng_range(prng, 120, 200));
        end
        host_stop();
        stop_run("reset_under_traffic", 1'b0);
      end
    end
  endtask

  task automatic watermark();
    int unsigned value;
    longint      start;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h1000);
    cm_tb.u_apb.write(RING_EVENT + RING_WMARK, 3 * EVENT_BYTES);
    cm_tb.u_apb.write(REG_IRQ_ENABLE, 1 << IRQ_EVENT_WATERMARK);
    cm_tb.u_axi.configure_delays(prng_next(prng), 80, 80, 4);
    start_run();
    samples(80);

    // Two records stay below the mark
    fire(0, 1.0, 2000.0, 0);
    fire(1, 60.0, 2500.0, 1);
    samples(200 + latency / 2);
    cm_tb.u_apb.read_ok(RING_EVENT + RING_WPTR, value);
    if (value != 2 * EVENT_BYTES) tb_error($sformatf("watermark: RING_WPTR %0d after two records", value));
    if (cm_tb.irq !== 1'b0) tb_error("watermark: irq_o high below the mark");

    // The third reaches it
    fire(0, 1.0, 3000.0, 1);
    start = cm_tb.edges_total;
    while (cm_tb.irq !== 1'b1 && cm_tb.edges_total - start < 4000) @(posedge cm_tb.clk);
    if (cm_tb.irq !== 1'b1) tb_error("watermark: irq_o not raised at the mark");
    expect_irq_bits(1 << IRQ_EVENT_WATERMARK, "watermark");

    // Host reads the ring, then clears the cause
    cm_tb.u_ring.consume();
    cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_EVENT_WATERMARK);
    cycles(3);
    if (cm_tb.irq !== 1'b0) tb_error("watermark: irq_o still high after the cause was cleared");
    cm_tb.u_apb.read_ok(REG_IRQ_STATUS, value);
    if (value[IRQ_EVENT_WATERMARK]) tb_error("watermark: cause still set after clearing");
    stop_run("watermark", 1'b0);
  endtask
