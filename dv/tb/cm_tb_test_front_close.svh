// ============================================================================
// cm_tb_test_front_close.svh : re-arm timeout writes and close pulse pairs
// ============================================================================

  // ==========================================================================
  // Re-arm timeout written during a wait
  // ==========================================================================
  // Channel 0 alone, one tree, DT = 64. A DC step of 3,000 codes triggers
  // once and then holds the channel in WAIT_REARM, where sample n_t + 63 + c
  // is the c-th WAIT_REARM sample. The new REARM_TIMEOUT needs IDLE, so RUN is
  // cleared first, and the next run starts from START again. The end of the
  // wait is therefore seen only by the front-end checker, and the ports show
  // the triggers, losses and records around it.
  localparam int     MIDWAIT_STEP    = 3000;
  localparam longint MIDWAIT_DEAD    = 64;
  localparam longint MIDWAIT_OLD     = 1500;
  localparam int     MIDWAIT_LOWERED = 100;
  localparam longint MIDWAIT_RAISED  = 4000;

  function automatic longint midwait_count(longint trigger_edge, longint at_edge);
    return (at_edge - trigger_edge) / 2 - (MIDWAIT_DEAD - 1);
  endfunction

  // Waits for the strobe of the channel's next trigger and gives its port edge
  task automatic midwait_trigger(input int strobes_before, input string label,
                                 output longint trigger_edge);
    longint limit;
    limit = tb_edge + 4000;
    while (port_strobe_edges[0].size() <= strobes_before && tb_edge < limit) cycles(8);
    if (port_strobe_edges[0].size() <= strobes_before) begin
      tb_error($sformatf("%s: no strobe within 4000 edges of the step", label));
      trigger_edge = tb_edge;
      return;
    end
    trigger_edge = port_strobe_edges[0][strobes_before] - longint'(latency);
  endtask

  // RUN cleared at `count`, IDLE awaited, REARM_TIMEOUT written and read back
  task automatic midwait_write(input longint trigger_edge, input int count, input int timeout,
                               input string label);
    longint written;
    while (midwait_count(trigger_edge, tb_edge) < longint'(count)) cycles(1);
    cm_tb.u_apb.write(REG_CTRL, 0);
    wait_idle_body(6000, $sformatf("%s: RUN cleared", label));
    cm_tb.u_apb.write(ch_reg(0, CH_DEAD_TIME), timeout << 16);
    written = tb_edge;
    cm_tb.u_apb.read_expect(ch_reg(0, CH_DEAD_TIME), timeout << 16,
                            $sformatf("%s: CH_DEAD_TIME read back", label));
    tb_note($sformatf("%s: REARM_TIMEOUT %0d written at edge %0d, WAIT_REARM count %0d",
                      label, timeout, written, midwait_count(trigger_edge, written)));

    // The write must land inside the wait and before the old count ends it
    if (midwait_count(trigger_edge, written) < 200
        || midwait_count(trigger_edge, written) > MIDWAIT_OLD - 50) begin
      tb_error($sformatf("%s: write at WAIT_REARM count %0d, outside 200 .. %0d", label,
                         midwait_count(trigger_edge, written), MIDWAIT_OLD - 50));
    end
  endtask

  task automatic midwait_expect(input string label, input int triggers, input int strobes);
    int unsigned value;
    cm_tb.u_apb.read_expect(ch_reg(0, CH_TRIGGERS), triggers, $sformatf("%s: CH_TRIGGERS", label));
    cm_tb.u_apb.read_expect(ch_reg(0, CH_LOSSES), 0, $sformatf("%s: CH_LOSSES", label));
    if (port_strobe_edges[0].size() != strobes) begin
      tb_error($sformatf("%s: %0d strobes on channel 0, %0d expected", label,
                         port_strobe_edges[0].size(), strobes));
    end
    if (cm_tb.u_ring.model_records != strobes || cm_tb.u_ring.matched != strobes) begin
      tb_error($sformatf("%s: %0d model records, %0d matched in the ring, %0d expected", label,
                         cm_tb.u_ring.model_records, cm_tb.u_ring.matched, strobes));
    end
    for (int ch = 1; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.read_ok(ch_reg(ch, CH_TRIGGERS), value);
      if (value != 0) tb_error($sformatf("%s: channel %0d CH_TRIGGERS %0d", label, ch, value));
    end
  endtask

  task automatic rearm_timeout_midwait();
    longint trigger_edge;
    string  label;
    boot();
    generator_defaults();
    front_begin();
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels(16'h0001);
    cm_tb.u_apb.write(ch_reg(0, CH_DEAD_TIME), int'(MIDWAIT_OLD) << 16);
    cm_tb.u_apb.read_expect(ch_reg(0, CH_DEAD_TIME), 'h05DC0000, "CH_DEAD_TIME before the run");
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);

    // Lowered below the count: the wait goes on
    label = "rearm_timeout_midwait lowered";
    port_watch_start();
    start_run();
    cycles(400);
    pg_step(0, 2.0, real'(MIDWAIT_STEP), 1.0);
    midwait_trigger(0, label, trigger_edge);
    midwait_write(trigger_edge, 1200, MIDWAIT_LOWERED, label);
    cycles(2500);
    stop_run(label, 1'b0);
    midwait_expect(label, 1, 1);

    // Next run with the step removed: a pulse triggers normally
    label = "rearm_timeout_midwait raised";
    pg_step(0, 2.0, -real'(MIDWAIT_STEP), 1.0);
    samples(100);
    cm_tb.u_apb.write(ch_reg(0, CH_DEAD_TIME), int'(MIDWAIT_OLD) << 16);
    port_watch_start();
    start_run();
    samples(80);
    fire(0, 2.0, 2000.0, 0);
    samples(300);
    midwait_trigger(0, label, trigger_edge);

    // Raised above the count: the wait goes on past the old count
    pg_step(0, 2.0, real'(MIDWAIT_STEP), 1.0);
    midwait_trigger(1, label, trigger_edge);
    midwait_write(trigger_edge, 1300, int'(MIDWAIT_RAISED), label);
    while (midwait_count(trigger_edge, tb_edge) < MIDWAIT_RAISED + 200) cycles(16);
    stop_run(label, 1'b0);
    midwait_expect(label, 3, 2);
  endtask

  // ==========================================================================
  // Close pulse pairs
  // ==========================================================================
  // DERIV_LAG 4, PU_THR 100, no noise. Each pulse rises by 1,470 codes in its
  // first sample, so the lagged derivative of the first stays above PU_THR
  // for four samples. Offset 1 adds its step while the step before is still
  // above PU_THR (one edge), offsets 2 and 3 are found by the step rule and
  // offset 5 by the derivative. Each pair then gives one trigger, and one
  // counted loss when it has two edges, and the first pulse's record is
  // pile-up.
  task automatic pileup_close_pair();
    int offsets[4] = '{2, 1, 3, 5};
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    pg_set(-1, "tau_rise", 0.8);
    pg_set(-1, "tau_fast", 3.0);
    pg_set(-1, "tau_slow", 28.0);
    pg_set(-1, "slow_gamma", 0.08);
    pg_set(-1, "slow_neutron", 0.08);
    front_begin();
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    cm_tb.u_apb.write(ch_reg(0, CH_CTRL), 'h441);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    cm_tb.u_ring.keep = 1'b1;

    foreach (offsets[phase]) begin
      string       label;
      int unsigned triggers_before;
      int unsigned losses_before;
      int unsigned triggers;
      int unsigned losses;
      int          model_losses;
      int          edges;
      int          flagged;
      int          records;
      edges = offsets[phase] == 1 ? 1 : 2;
      label = $sformatf("pileup_close_pair offset %0d", offsets[phase]);
      cm_tb.u_apb.read_ok(ch_reg(0, CH_TRIGGERS), triggers_before);
      cm_tb.u_apb.read_ok(ch_reg(0, CH_LOSSES), losses_before);
      model_losses = int'(cm_model_counter(0, 1));

      port_watch_start();
      start_run();
      samples(200);
      for (int pair = 0; pair < 6; pair++) begin
        fire(0, 2.0, 1500.0, 0);
        fire(0, 2.0 + real'(offsets[phase]), 1500.0, 0);
        samples(2000);
      end
      stop_run(label, 1'b0);

      // Counts from the rule
      cm_tb.u_apb.read_ok(ch_reg(0, CH_TRIGGERS), triggers);
      cm_tb.u_apb.read_ok(ch_reg(0, CH_LOSSES), losses);
      triggers -= triggers_before;
      losses   -= losses_before;
      model_losses = int'(cm_model_counter(0, 1)) - model_losses;
      $display("PILEUP %s: CH_TRIGGERS %0d + CH_LOSSES %0d = %0d, %0d expected (model losses %0d)",
               label, triggers, losses, triggers + losses, 6 * edges, model_losses);
      if (triggers != 6 || losses != 6 * (edges - 1)) begin
        tb_error($sformatf("%s: %0d triggers and %0d losses, 6 and %0d expected", label, triggers,
                           losses, 6 * (edges - 1)));
      end
      if (model_losses != 6 * (edges - 1)) begin
        tb_error($sformatf("%s: model counts %0d losses, %0d by the rule", label, model_losses,
                           6 * (edges - 1)));
      end

      // Strobes and records
      if (port_strobe_edges[0].size() != 6) begin
        tb_error($sformatf("%s: %0d decisions on channel 0, 6 expected", label,
                           port_strobe_edges[0].size()));
      end
      foreach (port_strobe_edges[0][index]) begin
        check_trigger_sample(0, port_strobe_edges[0][index] - longint'(latency), 1000, label);
        if ((port_strobe_classes[0][index] == int'(CLASS_PILEUP)) != (edges == 2)) begin
          tb_error($sformatf("%s: decision %0d at edge %0d has class %0d", label, index,
                             port_strobe_edges[0][index], port_strobe_classes[0][index]));
        end
      end
      flagged = 0;
      records = 0;
      foreach (cm_tb.u_ring.kept[index]) begin
        if (cm_tb.u_ring.entry_channel(cm_tb.u_ring.kept[index]) != 0) continue;
        records++;
        if (cm_tb.u_ring.kept[index][4][22]) flagged++;
        if ((cm_tb.u_ring.entry_class(cm_tb.u_ring.kept[index]) == int'(CLASS_PILEUP)) != (edges == 2)) begin
          tb_error($sformatf("%s: record %s", label, cm_tb.u_ring.describe(cm_tb.u_ring.kept[index])));
        end
      end
      if (records != 6 || flagged != (edges == 2 ? 6 : 0)) begin
        tb_error($sformatf("%s: %0d records, %0d with the pile-up flag, 6 and %0d expected", label,
                           records, flagged, edges == 2 ? 6 : 0));
      end
    end
  endtask
