// ============================================================================
// cm_tb_test_hist.svh : histogram bin saturation test
// ============================================================================

  // ==========================================================================
  // Bin preset
  // ==========================================================================
  // A bin is brought close to full by writing its word in the RAM model and in
  // the reference model, because 2^24 hits would take far longer than any run.
  // The checker keeps a shadow of every bin and is preset too, so that its
  // update and read assertions stay armed on that bin. The block must be quiet.
  localparam int unsigned BIN_FULL = (1 << HIST_BIN_W) - 1;

  task automatic hist_preset(input int bin, input int unsigned count);
`ifdef GATE_LEVEL
    tb_error("histogram presets need the RTL");
`elsif MACRO_RAMS
    tb_error("histogram presets need the RAM model of the simulation build");
`else
    cm_tb.u_dut.u_hist.u_bins.memory_q[bin] = HIST_BIN_W'(count);
    cm_tb.u_dut.u_hist.u_cm_hist_checker.shadow_count[bin] = HIST_BIN_W'(count);
`endif
    cm_model_hist_preset(bin, count);
  endtask

  // ==========================================================================
  // Saturation
  // ==========================================================================
  // Six coincident pulses at T = 1 decide on consecutive edges, so their hits
  // are taken in consecutive slots. Channels 0, 1, 3 and 4 hit the bin under
  // test and channels 2 and 5 the next energy bin, which gives forwarded
  // updates on the same bin and updates of another bin in between. The bin
  // selection places both heights near the middle of their bins.
  localparam real         SATURATION_HEIGHT = 3000.0;
  localparam real         NEIGHBOUR_HEIGHT  = 3070.0;
  localparam int unsigned SATURATION_SCORE  = (3 << 24) | 'hFF_FBF0;
  localparam int unsigned SATURATION_ENERGY = (8 << 24) | 58;
  localparam int          SATURATION_MARGIN = 3;
  localparam int          SATURATION_BURSTS = 3;

  function automatic bit saturation_neighbour(int ch);
    return ch % 3 == 2;
  endfunction

  task automatic saturation_burst();
    for (int ch = 0; ch < 6; ch++) begin
      fire(ch, 1.0, saturation_neighbour(ch) ? NEIGHBOUR_HEIGHT : SATURATION_HEIGHT, 0);
    end
    samples(300);
  endtask

  function automatic int record_bin(int index, int unsigned score_reg, int unsigned energy_reg);
    longint score;
    longint energy;
    int     axis[2];
    score   = longint'($signed(cm_tb.u_ring.records[index].entry[0][47:24]));
    energy  = longint'($signed(cm_tb.u_ring.records[index].entry[4][20:0]));
    axis[0] = clamp_bin(score - longint'($signed(score_reg[23:0])), int'(score_reg[28:24]));
    axis[1] = clamp_bin(energy - longint'($signed(energy_reg[20:0])), int'(energy_reg[28:24]));
    foreach (axis[a]) axis[a] = axis[a] < 0 ? 0 : (axis[a] > 63 ? 63 : axis[a]);
    return 64 * axis[0] + axis[1];
  endfunction

  task automatic hist_saturation();
    int unsigned score_reg;
    int unsigned energy_reg;
    int unsigned value;
    int          target;
    int          neighbour;
    int          others;
    int          target_hits;
    int          after_full;
    int          adjacent;
    int          split;
    longint      preset_edge;
    score_reg  = SATURATION_SCORE;
    energy_reg = SATURATION_ENERGY;
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels(16'h003F);
    for (int ch = 0; ch < 6; ch++) cm_tb.u_apb.write(ch_reg(ch, CH_SINKS), 'hB6D);
    cm_tb.u_apb.write(REG_HIST_SCORE, score_reg);
    cm_tb.u_apb.write(REG_HIST_ENERGY, energy_reg);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 80, 80, 4);
    start_run();
    host_start(6000);
    samples(80);

    // First burst finds the bin under test
    saturation_burst();
    target    = -1;
    neighbour = -1;
    others    = 0;
    for (int bin = 0; bin < 4096; bin++) begin
      value = cm_model_hist_bin(bin);
      if (value == 4) target = bin;
      else if (value == 2) neighbour = bin;
      else others += int'(value);
    end
    if (target < 0 || neighbour != target + 1 || others != 0) begin
      tb_error($sformatf("hist_saturation: first burst gave bin %0d 4 hits, bin %0d 2 hits and %0d hits elsewhere",
                         target, neighbour, others));
      if (target < 0) target = 0;
    end
    tb_note($sformatf("hist_saturation: bin %0d (score bin %0d, energy bin %0d) under test, bin %0d beside it",
                      target, target / 64, target % 64, neighbour));

    // Preset just below full, then hit across it
    hist_preset(target, BIN_FULL - SATURATION_MARGIN);
    preset_edge = tb_edge;
    cm_tb.u_apb.read_expect(HIST_WINDOW + 4 * target, BIN_FULL - SATURATION_MARGIN, "preset bin");
    for (int burst = 0; burst < SATURATION_BURSTS; burst++) begin
      saturation_burst();
      cm_tb.u_apb.read_expect(HIST_WINDOW + 4 * target, BIN_FULL, "saturated bin");
    end

    host_stop();
    stop_run("hist_saturation", 1'b0);
    cm_tb.u_apb.read_ok(REG_FAB_DROP_HIST, value);
    if (value != 0) tb_error($sformatf("hist_saturation: FAB_DROP_HIST %0d", value));
    cm_tb.u_apb.read_ok(REG_HIST_DROPS, value);
    if (value != 0) tb_error($sformatf("hist_saturation: HIST_DROPS %0d", value));
    hist_bins_expect("hist_saturation saturated", 1'b0);

    // Hits of the preset bin in engine order, and the patterns they formed
    target_hits = 0;
    adjacent    = 0;
    split       = 0;
    for (int index = 0; index < cm_tb.u_ring.records.size(); index++) begin
      longint issue;
      issue = cm_tb.u_ring.records[index].edge_issue;
      if (issue <= preset_edge || record_bin(index, score_reg, energy_reg) != target) continue;
      target_hits++;
      if (index + 1 < cm_tb.u_ring.records.size() &&
          cm_tb.u_ring.records[index+1].edge_issue - issue <= 2 &&
          record_bin(index + 1, score_reg, energy_reg) == target) begin
        adjacent++;
      end
      if (index + 2 < cm_tb.u_ring.records.size() &&
          cm_tb.u_ring.records[index+2].edge_issue - issue <= 4 &&
          record_bin(index + 1, score_reg, energy_reg) != target &&
          record_bin(index + 2, score_reg, energy_reg) == target) begin
        split++;
      end
    end
    after_full = target_hits - SATURATION_MARGIN;
    tb_note($sformatf("hist_saturation: %0d hits after the preset, %0d of them on a full bin, %0d back to back, %0d with another bin between",
                      target_hits, after_full, adjacent, split));
    if (after_full < 2) tb_error("hist_saturation: fewer than two hits on the full bin");
    if (adjacent == 0) tb_error("hist_saturation: no back-to-back hits on the bin");
    if (split == 0) tb_error("hist_saturation: no hit of another bin between two hits on the bin");

    // A clear empties the full bin, which then counts from 0
    edge_clear("hist_saturation clear");
    cm_tb.u_apb.read_expect(HIST_WINDOW + 4 * target, 0, "cleared bin");
    hist_bins_expect("hist_saturation cleared", 1'b1);
    start_run();
    host_start(6000);
    samples(80);
    saturation_burst();
    host_stop();
    stop_run("hist_saturation after the clear", 1'b0);
    cm_tb.u_apb.read_expect(HIST_WINDOW + 4 * target, 4, "bin after the clear");
    hist_bins_expect("hist_saturation after the clear", 1'b0);
  endtask
