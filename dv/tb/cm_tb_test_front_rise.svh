// ============================================================================
// cm_tb_test_front_rise.svh : rising edges on a fall and near PU_THR
// ============================================================================

  // ==========================================================================
  // Driven rises
  // ==========================================================================
  // Channel 0 at its reset settings, one tree, no noise. The codes of every
  // group replace the generator's, RISE_BEFORE samples before t0 to the next
  // group, and a pulse of A codes at t0 adds A p(n - t0) at sample n, rounded.
  localparam int RISE_GROUPS = 6;
  localparam int RISE_GAP    = 1000;
  localparam int RISE_BEFORE = 100;

  function automatic real rise_shape(real t);
    if (t <= 0.0) return 0.0;
    return 0.92 * ($exp(-t / 3.0) - $exp(-t / 0.8)) / 0.62
         + 0.08 * ($exp(-t / 28.0) - $exp(-t / 0.8)) / 0.95;
  endfunction

  function automatic void rise_group(input int first, input int offset, input int second,
                                     ref int group[$]);
    group.delete();
    for (int index = 0; index < RISE_GAP; index++) begin
      real n;
      n = real'(index - RISE_BEFORE);
      group.push_back(1000 + int'(real'(first) * rise_shape(n)
                                  + real'(second) * rise_shape(n - real'(offset))));
    end
  endfunction

  // Six groups of `group`, whose samples from t0 + listed_from on must be
  // `listed`, with the trigger at t0 + trigger_offset. Each group gives one
  // trigger and `losses` counted losses, and its record carries the pile-up
  // flag and class when `pileup` is set.
  task automatic rise_run(input string label, input int group[$], input int listed[$],
                          input int listed_from, input int trigger_offset, input int losses,
                          input bit pileup);
    int unsigned triggers_before;
    int unsigned losses_before;
    int unsigned triggers_seen;
    int unsigned losses_seen;
    int          model_losses;
    int          first_index;
    int          differ;
    int          records;
    int          flagged;
    int          classed;

    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    front_begin();
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels(16'h0001);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    cm_tb.u_ring.keep = 1'b1;
    cm_tb.u_apb.read_ok(ch_reg(0, CH_TRIGGERS), triggers_before);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_LOSSES), losses_before);
    model_losses = int'(cm_model_counter(0, 1));

    // Groups
    port_watch_start();
    start_run();
    samples(200);
    first_index = cm_tb.u_adc.codes[0].size();
    repeat (RISE_GROUPS) foreach (group[index]) cm_tb.u_adc.driven[0].push_back(group[index]);
    samples(RISE_GROUPS * RISE_GAP + 100);
    stop_run(label, 1'b0);

    // Codes sent
    if (cm_tb.u_adc.driven[0].size() != 0) begin
      tb_error($sformatf("%s: %0d driven codes not sent", label, cm_tb.u_adc.driven[0].size()));
    end
    differ = 0;
    for (int number = 0; number < RISE_GROUPS; number++) begin
      int t0;
      t0 = first_index + number * RISE_GAP + RISE_BEFORE;
      foreach (listed[index]) begin
        int at;
        at = t0 + listed_from + index;
        if (at >= cm_tb.u_adc.codes[0].size() || cm_tb.u_adc.codes[0][at] != listed[index]) differ++;
      end
    end
    if (differ != 0) tb_error($sformatf("%s: %0d codes sent differ from the listed ones", label, differ));

    // Counters
    cm_tb.u_apb.read_ok(ch_reg(0, CH_TRIGGERS), triggers_seen);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_LOSSES), losses_seen);
    triggers_seen -= triggers_before;
    losses_seen   -= losses_before;
    model_losses   = int'(cm_model_counter(0, 1)) - model_losses;
    $display("PILEUP %s: CH_TRIGGERS %0d, CH_LOSSES %0d, %0d and %0d expected (model losses %0d)",
             label, triggers_seen, losses_seen, RISE_GROUPS, RISE_GROUPS * losses, model_losses);
    if (triggers_seen != RISE_GROUPS || losses_seen != RISE_GROUPS * losses) begin
      tb_error($sformatf("%s: CH_TRIGGERS %0d and CH_LOSSES %0d, %0d and %0d expected", label,
                         triggers_seen, losses_seen, RISE_GROUPS, RISE_GROUPS * losses));
    end
    if (model_losses != RISE_GROUPS * losses) begin
      tb_error($sformatf("%s: model counts %0d losses, %0d by the rule", label, model_losses,
                         RISE_GROUPS * losses));
    end

    // Strobes
    if (port_strobe_edges[0].size() != RISE_GROUPS) begin
      tb_error($sformatf("%s: %0d decisions on channel 0, %0d expected", label,
                         port_strobe_edges[0].size(), RISE_GROUPS));
    end
    foreach (port_strobe_edges[0][index]) begin
      longint trigger_edge;
      longint wanted;
      int     sample;
      sample = first_index + int'(index) * RISE_GAP + RISE_BEFORE + trigger_offset;
      trigger_edge = port_strobe_edges[0][index] - longint'(latency);
      wanted = cm_tb.u_adc.first_edge[0] + 2 * longint'(sample);
      if (trigger_edge != wanted) begin
        tb_error($sformatf("%s: decision %0d from trigger edge %0d, %0d expected", label, index,
                           trigger_edge, wanted));
      end
      check_trigger_sample(0, trigger_edge, 1000, label);
      if ((port_strobe_classes[0][index] == int'(CLASS_PILEUP)) != pileup) begin
        tb_error($sformatf("%s: decision %0d at edge %0d has class %0d", label, index,
                           port_strobe_edges[0][index], port_strobe_classes[0][index]));
      end
    end

    // Records
    records = 0;
    flagged = 0;
    classed = 0;
    foreach (cm_tb.u_ring.kept[index]) begin
      if (cm_tb.u_ring.entry_channel(cm_tb.u_ring.kept[index]) != 0) continue;
      records++;
      if (cm_tb.u_ring.kept[index][4][22]) flagged++;
      if (cm_tb.u_ring.entry_class(cm_tb.u_ring.kept[index]) == int'(CLASS_PILEUP)) classed++;
    end
    if (records != RISE_GROUPS || flagged != (pileup ? RISE_GROUPS : 0)
        || classed != (pileup ? RISE_GROUPS : 0)) begin
      tb_error($sformatf("%s: %0d records, %0d with the pile-up flag and %0d of the pile-up class, %0d and %0d expected",
                         label, records, flagged, classed, RISE_GROUPS, pileup ? RISE_GROUPS : 0));
    end
  endtask

  // ==========================================================================
  // Pulse on the fall of another
  // ==========================================================================
  // 3,000 codes at t0 and 500 at t0 + 5. The step at t0 + 6 is 108 after
  // -318, while d stays negative, so the second pulse has a rising edge of
  // its own in the dead period of the first (trigger t0 + 1).
  task automatic pileup_on_fall();
    int group[$];
    int listed[$] = {1000, 1000, 3086, 3135, 2754, 2361, 2043, 2151, 1983, 1791, 1632, 1509,
                      1418, 1351, 1300};
    rise_group(3000, 5, 500, group);
    rise_run("pileup_on_fall", group, listed, -1, 1, 1, 1'b1);
  endtask

  // ==========================================================================
  // Rise starting just above PU_THR
  // ==========================================================================
  // 3,000 codes at t0 with 1,003 and 1,102 before the rise. d = 102 at t0
  // (the trigger) is a derivative-crossing edge, and the step of 1,984 after
  // it completes that edge, so each pulse has one edge.
  task automatic one_edge_per_rise();
    int group[$];
    int listed[$] = {1000, 1003, 1102, 3086, 3135, 2754, 2361, 2043, 1804, 1628};
    rise_group(3000, 0, 0, group);
    group[RISE_BEFORE - 1] = 1003;
    group[RISE_BEFORE]     = 1102;
    rise_run("one_edge_per_rise", group, listed, -2, 0, 0, 1'b0);
  endtask
