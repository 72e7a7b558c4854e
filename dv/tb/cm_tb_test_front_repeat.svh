// ============================================================================
// cm_tb_test_front_repeat.svh : underrun repeats inside a rise
// ============================================================================

  // ==========================================================================
  // Repeated sample in a rise
  // ==========================================================================
  // Channel 0 at its reset settings, one tree, noise-free codes. Each group
  // ramps from 1,000 by 200 codes a sample from t0 and then decays, and the
  // ramp sample at t0 + 1 is left out, so the block repeats 1,200 there. The
  // step of 400 at t0 + 2 is no crossing, because e[t0] = 200 is the last
  // step compared. Had the repeat been compared, its step of 0 would make
  // t0 + 2 a second rising edge, counted as a loss.
  localparam int REPEAT_GROUPS = 6;
  localparam int REPEAT_GAP    = 1000;
  localparam int REPEAT_BEFORE = 100;
  localparam int REPEAT_RAMP   = 7;

  task automatic rise_repeat();
    string       label;
    int          group[$];
    int          first_index;
    int          edges;
    int          records;
    int          flagged;
    int          classed;
    int unsigned triggers;
    int unsigned losses;
    int unsigned underruns;

    label = "rise_repeat";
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

    // Ramp and decay
    for (int index = 0; index < REPEAT_GAP; index++) begin
      int from_start;
      from_start = index - REPEAT_BEFORE;
      if (from_start < 0) group.push_back(1000);
      else if (from_start < REPEAT_RAMP) group.push_back(1200 + 200 * from_start);
      else group.push_back(1000 + int'(1400.0 * $exp(-real'(from_start - REPEAT_RAMP + 1) / 40.0)));
    end

    // Groups, each with its underrun
    port_watch_start();
    start_run();
    samples(200);
    first_index = cm_tb.u_adc.codes[0].size();
    repeat (REPEAT_GROUPS) foreach (group[index]) cm_tb.u_adc.driven[0].push_back(group[index]);
    for (int number = 0; number < REPEAT_GROUPS; number++) begin
      int dropped;
      dropped = first_index + number * REPEAT_GAP + REPEAT_BEFORE + 1;
      while (cm_tb.u_adc.codes[0].size() < dropped) cycles(1);
      if (cm_tb.u_adc.codes[0].size() != dropped) begin
        tb_error($sformatf("%s: underrun of sample %0d placed late", label, dropped));
      end
      cm_tb.u_adc.inject_underrun(0);
    end
    samples(REPEAT_GAP + 100);
    stop_run(label, 1'b0);

    // Rising edges of the codes sent, one a group
    work_edges(0);
    edges = 0;
    for (int n = 0; n < edge_samples[0].size(); n++) edges += int'(edge_samples[0][n].rising);
    if (edges != REPEAT_GROUPS) begin
      tb_error($sformatf("%s: the rule finds %0d rising edges in the codes sent, %0d expected", label,
                         edges, REPEAT_GROUPS));
    end
    if (cm_model_counter(0, 10) != REPEAT_GROUPS) begin
      tb_error($sformatf("%s: the model finds %0d samples decided by a left-out repeat, %0d expected",
                         label, cm_model_counter(0, 10), REPEAT_GROUPS));
    end

    // Counters
    cm_tb.u_apb.read_ok(ch_reg(0, CH_TRIGGERS), triggers);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_LOSSES), losses);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_UNDERRUNS), underruns);
    $display("REPEAT %s: CH_TRIGGERS %0d, CH_LOSSES %0d, CH_UNDERRUNS %0d, %0d, 0 and %0d expected",
             label, triggers, losses, underruns, REPEAT_GROUPS, REPEAT_GROUPS);
    if (triggers != REPEAT_GROUPS || losses != 0 || underruns != REPEAT_GROUPS) begin
      tb_error($sformatf("%s: CH_TRIGGERS %0d, CH_LOSSES %0d and CH_UNDERRUNS %0d", label, triggers,
                         losses, underruns));
    end

    // Strobes at the ramp start
    if (port_strobe_edges[0].size() != REPEAT_GROUPS) begin
      tb_error($sformatf("%s: %0d decisions on channel 0, %0d expected", label,
                         port_strobe_edges[0].size(), REPEAT_GROUPS));
    end
    for (int index = 0; index < port_strobe_edges[0].size(); index++) begin
      longint trigger_edge;
      longint wanted;
      int     sample;
      sample       = first_index + index * REPEAT_GAP + REPEAT_BEFORE;
      trigger_edge = port_strobe_edges[0][index] - longint'(latency);
      wanted       = cm_tb.u_adc.first_edge[0] + 2 * longint'(sample);
      if (trigger_edge != wanted) begin
        tb_error($sformatf("%s: decision %0d from trigger edge %0d, %0d expected", label, index,
                           trigger_edge, wanted));
      end
      if (port_strobe_classes[0][index] == int'(CLASS_PILEUP)) begin
        tb_error($sformatf("%s: decision %0d at edge %0d is pile-up", label, index,
                           port_strobe_edges[0][index]));
      end
    end

    // Records without the pile-up flag
    records = 0;
    flagged = 0;
    classed = 0;
    foreach (cm_tb.u_ring.kept[index]) begin
      if (cm_tb.u_ring.entry_channel(cm_tb.u_ring.kept[index]) != 0) continue;
      records++;
      if (cm_tb.u_ring.kept[index][4][22]) flagged++;
      if (cm_tb.u_ring.entry_class(cm_tb.u_ring.kept[index]) == int'(CLASS_PILEUP)) classed++;
    end
    if (records != REPEAT_GROUPS || flagged != 0 || classed != 0) begin
      tb_error($sformatf("%s: %0d records, %0d with the pile-up flag and %0d of the pile-up class",
                         label, records, flagged, classed));
    end
  endtask
