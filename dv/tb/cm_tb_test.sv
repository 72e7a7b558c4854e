// ============================================================================
// cm_tb_test.sv : top-level test sequences
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_test
  import cm_pkg::*;
  import cm_tb_pkg::*;
();

  // ==========================================================================
  // Test state
  // ==========================================================================
  string       outdir;
  int          seed;
  int unsigned prng;
  int          tree_count;
  int          tree_max;
  int          latency;
  longint      records_total;
  bit          host_polling;
  int          host_period;

  localparam int unsigned RING_ADDR = 32'h0010_0000;

  // ==========================================================================
  // Time
  // ==========================================================================
  task automatic cycles(input int count);
    repeat (count) @(posedge cm_tb.clk);
  endtask

  task automatic samples(input int count);
    cycles(2 * count);
  endtask

  // ==========================================================================
  // Status
  // ==========================================================================
  task automatic read_status(output int unsigned status);
    cm_tb.u_apb.read_status(status);
  endtask

  // Polls STATUS until IDLE, reading the ring meanwhile when the host polls
  task automatic wait_idle_body(input int limit, input string what);
    int unsigned status;
    longint      start;
    longint      last_read;
    start     = cm_tb.edges_total;
    last_read = start;
    forever begin
      read_status(status);
      if (status[STATUS_IDLE]) begin
        cm_model_idle(tb_edge);
        break;
      end
      if (cm_tb.edges_total - start > longint'(limit)) begin
        tb_error($sformatf("STATUS.IDLE not set %0d cycles after %s (STATUS 0x%08h)", limit, what,
                           status));
        break;
      end
      if (host_polling && cm_tb.edges_total - last_read > longint'(host_period)) begin
        cm_tb.u_ring.consume();
        last_read = cm_tb.edges_total;
      end
      cycles(8);
    end
  endtask

  task automatic wait_calc();
    int unsigned status;
    longint      start;
    start = cm_tb.edges_total;
    do begin
      read_status(status);
      if (cm_tb.edges_total - start > 200) begin
        tb_error("STATUS.CALC_BUSY still set 200 cycles after a change");
        break;
      end
    end while (status[STATUS_CALC_BUSY]);
  endtask

  // ==========================================================================
  // Set-up
  // ==========================================================================
  // After reset: the histogram sweep holds IDLE low for 4,096 cycles
  task automatic boot_body();
    wait_idle_body(6000, "reset");
    records_total = 0;
    tree_count    = 1;
    tree_max      = 1;
    latency       = 1024;
  endtask

  task automatic generator_defaults();
    pg_set(-1, "rate_cps", 0.0);
    pg_set(-1, "baseline", 1000.0);
    pg_set(-1, "noise_rms", 2.0);
    pg_set(-1, "amp_min", 300.0);
    pg_set(-1, "amp_max", 5000.0);
    pg_set(-1, "polarity", 0.0);
    pg_set(-1, "neutron_fraction", 0.5);
  endtask

  task automatic enable_channels(input bit [NUM_CHANNELS-1:0] mask);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (mask[ch]) cm_tb.u_apb.write(ch_reg(ch, CH_CTRL), 'h241);
    end
  endtask

  // Model file: one APB write a line, `ADDR DATA` in hex, '#' comments
  task automatic load_model_body(input string name);
    string       path;
    string       line;
    int          file;
    int          count;
    int unsigned addr;
    int unsigned data;
    bit          error;
    path = {"dv/tests/cases/", name};
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("model file %s cannot be opened", path));
      return;
    end
    count = 0;
    while ($fgets(line, file) != 0) begin
      int hash;
      hash = -1;
      for (int index = 0; index < line.len(); index++) begin
        if (line[index] == "#") begin
          hash = index;
          break;
        end
      end
      if (hash >= 0) line = line.substr(0, hash - 1);
      if ($sscanf(line, "%h %h", addr, data) == 2) begin
        // The tree-count limit is raised ahead of a larger tree count
        if (addr == REG_MODEL && int'(data & 'h7F) > tree_max) set_tree_max(int'(data & 'h7F));
        cm_tb.u_apb.write_known(int'(addr), data, 'hF, 1'b1, error);
        if (error) tb_error($sformatf("%s: write 0x%04h <- 0x%08h refused", name, addr, data));
        if (addr == REG_MODEL && !error) tree_count = int'(data & 'h7F);
        count++;
      end
    end
    $fclose(file);
    if (tree_max != tree_count) set_tree_max(tree_count);
    if (count == 0) tb_error($sformatf("model file %s holds no write", path));
    tb_note($sformatf("model %s: %0d writes, T = %0d", name, count, tree_count));
  endtask

  // First random-tree model with at least `trees` trees
  task automatic load_random_model(input int trees);
    int    sizes[6] = '{trees, 8, 16, 32, 48, 64};
    string name;
    for (int index = 0; index < 6; index++) begin
      int file;
      if (sizes[index] < trees) continue;
      name = $sformatf("model_random_T%0d.apb", sizes[index]);
      file = $fopen({"dv/tests/cases/", name}, "r");
      if (file != 0) begin
        $fclose(file);
        load_model(name);
        set_trees(trees);
        return;
      end
    end
    tb_error($sformatf("no random-tree model with %0d or more trees in dv/tests/cases", trees));
  endtask

  // A single-model setup keeps TREE_MAX equal to bank 0's tree count, so
  // L_min and the dead time are those of that tree count
  task automatic set_tree_max(input int trees);
    cm_tb.u_apb.write(REG_TREE_MAX, trees);
    tree_max = trees;
  endtask

  task automatic set_trees(input int trees);
    if (trees > tree_max) set_tree_max(trees);
    cm_tb.u_apb.write(REG_MODEL, trees);
    tree_count = trees;
    if (tree_max != trees) set_tree_max(trees);
  endtask

  function automatic int engine_wait_bound(int trees);
    return 15 * trees + (trees - 1 > 1 ? trees - 1 : 1);
  endfunction

  // LATENCY raised to LATENCY_MIN where the settings need it
  task automatic safe_latency_body();
    int unsigned minimum;
    int unsigned current;
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    cm_tb.u_apb.read_ok(REG_LATENCY, current);
    latency = int'(current);
    if (current < minimum) begin
      cm_tb.u_apb.write(REG_LATENCY, minimum);
      latency = int'(minimum);
    end
    tb_note($sformatf("LATENCY %0d, LATENCY_MIN %0d, T %0d", latency, minimum, tree_count));
  endtask

  task automatic start_run_body();
    cm_tb.u_ring.begin_run();
    cm_tb.u_apb.write(REG_ENGINE_BUSY, 0);
    cm_tb.u_apb.write(REG_WAIT_MAX, 0);
    wait_calc();
    cm_tb.u_apb.write(REG_CTRL, 1);
  endtask

  // ==========================================================================
  // End of a run
  // ==========================================================================
  task automatic stop_run_body(input string label, input bit drops_allowed);
    int unsigned late;
    cm_tb.u_apb.write(REG_CTRL, 0);
    wait_idle_body(latency + 20000, $sformatf("%s: RUN cleared", label));
    cycles(8);
    if (cm_tb.u_strobes.pending() != 0) begin
      tb_error($sformatf("%s: %0d expected strobes still outstanding at IDLE", label,
                         cm_tb.u_strobes.pending()));
    end
    cm_tb.u_ring.check(label, drops_allowed);
    records_total += longint'(cm_tb.u_ring.model_records);
    check_engine(label);
    check_counters(label);
    cm_tb.u_apb.read_ok(REG_LATE_COUNT, late);
    if (late != 0) tb_error($sformatf("%s: LATE_COUNT %0d", label, late));
  endtask

  task automatic check_engine(input string label);
    int unsigned wait_max;
    int unsigned busy;
    int unsigned edges;
    int          bound;
    cm_tb.u_apb.read_ok(REG_WAIT_MAX, wait_max);
    cm_tb.u_apb.read_ok(REG_ENGINE_BUSY, busy);
    cm_tb.u_apb.read_ok(REG_ENGINE_CYCLES, edges);
    bound = engine_wait_bound(tree_max);
    $display("ENGINE %s: T_max %0d, %0d pulses, ENGINE_BUSY %0d, ENGINE_CYCLES %0d, utilization %0.2f%%, WAIT_MAX %0d (model %0d, bound W %0d)",
             label, tree_max, cm_tb.u_ring.model_records, busy, edges,
             edges == 0 ? 0.0 : 100.0 * real'(busy) / real'(edges), wait_max,
             cm_tb.u_ring.wait_max, bound);
    if (wait_max > bound) tb_error($sformatf("%s: WAIT_MAX %0d above W = %0d", label, wait_max, bound));
    if (cm_tb.u_ring.model_records > 0 && longint'(wait_max) != cm_tb.u_ring.wait_max) begin
      tb_error($sformatf("%s: WAIT_MAX %0d, model's largest wait %0d", label, wait_max,
                         cm_tb.u_ring.wait_max));
    end
    // Each pulse occupies the engine for the T_b of its bank
    if (busy != cm_model_engine_busy()) begin
      tb_error($sformatf("%s: ENGINE_BUSY %0d, the model's trees of %0d pulses %0d", label, busy,
                         cm_tb.u_ring.model_records, cm_model_engine_busy()));
    end
    if (edges < busy) tb_error($sformatf("%s: ENGINE_CYCLES %0d below ENGINE_BUSY", label, edges));
  endtask

  // Per-channel counters against the model; every trigger has one decision
  task automatic check_counters(input string label);
    string       names[4] = '{"CH_TRIGGERS", "CH_LOSSES", "CH_OVERRUNS", "CH_UNDERRUNS"};
    int unsigned value;
    int unsigned expected;
    longint      triggers;
    longint      losses;
    triggers = 0;
    losses   = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int which = 0; which < 4; which++) begin
        cm_tb.u_apb.read_ok(ch_reg(ch, CH_TRIGGERS + 4 * which), value);
        expected = cm_model_counter(ch, which);
        if (value != expected) begin
          tb_error($sformatf("%s: channel %0d %s %0d, model %0d", label, ch, names[which], value,
                             expected));
        end
        if (which == 0) triggers += longint'(value);
        if (which == 1) losses += longint'(value);
      end
    end
    if (triggers != records_total) begin
      tb_error($sformatf("%s: %0d triggers but %0d model records", label, triggers, records_total));
    end
    tb_note($sformatf("%s: %0d triggers, %0d dead-time losses", label, triggers, losses));
  endtask

  task automatic expect_irq_bits(input int unsigned bits, input string label);
    int unsigned status;
    cm_tb.u_apb.read_ok(REG_IRQ_STATUS, status);
    if ((status & bits) != bits) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h lacks causes 0x%04h", label, status, bits));
    end
  endtask

  function automatic void fire(int ch, real delay, real amplitude, int neutron);
    pg_pulse(ch, delay, amplitude, neutron);
  endfunction

  function automatic int coin();
    return int'(prng_next(prng) & 1);
  endfunction

  function automatic real amplitude(int low, int high);
    return real'(prng_range(prng, low, high));
  endfunction

  // Host reads the ring in the background at the given period
  task automatic host_start(input int period);
    host_period  = period;
    host_polling = 1'b1;
    fork
      begin
        while (host_polling) begin
          cycles(host_period);
          if (host_polling) cm_tb.u_ring.consume();
        end
      end
    join_none
  endtask

  task automatic host_stop();
    host_polling = 1'b0;
  endtask

  // Ratio log must have lines once the run is over
  task automatic check_log(input string path, input string what);
    int    file;
    int    lines;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("%s %s was not written", what, path));
      return;
    end
    lines = 0;
    while ($fgets(line, file) != 0) lines++;
    $fclose(file);
    if (lines == 0) tb_error($sformatf("%s %s is empty", what, path));
    tb_note($sformatf("%s %s: %0d lines", what, path, lines));
  endtask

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

  // ==========================================================================
  // Job slot
  // ==========================================================================
  // The common steps run in one server process, so that their bodies are not
  // copied into every test.
  localparam int JOB_BOOT      = 0;
  localparam int JOB_STOP      = 1;
  localparam int JOB_LATENCY   = 2;
  localparam int JOB_LOAD      = 3;
  localparam int JOB_START     = 4;

  bit    job_busy;
  bit    job_request;
  bit    job_response;
  int    job_kind;
  string job_text;
  bit    job_flag;

  task automatic job(input int kind, input string text, input bit flag);
    while (job_busy) #(CLOCK_PERIOD);
    job_busy    = 1'b1;
    job_kind    = kind;
    job_text    = text;
    job_flag    = flag;
    job_request = 1'b1;
    wait (job_response);
    job_response = 1'b0;
    job_busy     = 1'b0;
  endtask

  initial begin
    forever begin
      wait (job_request);
      job_request = 1'b0;
      case (job_kind)
        JOB_BOOT:    boot_body();
        JOB_STOP:    stop_run_body(job_text, job_flag);
        JOB_LATENCY: safe_latency_body();
        JOB_LOAD:    load_model_body(job_text);
        default:     start_run_body();
      endcase
      job_response = 1'b1;
    end
  end

  task automatic boot();
    job(JOB_BOOT, "", 1'b0);
  endtask

  task automatic stop_run(input string label, input bit drops_allowed);
    job(JOB_STOP, label, drops_allowed);
  endtask

  task automatic safe_latency();
    job(JOB_LATENCY, "", 1'b0);
  endtask

  task automatic load_model(input string name);
    job(JOB_LOAD, name, 1'b0);
  endtask

  task automatic start_run();
    job(JOB_START, "", 1'b0);
  endtask

  `include "cm_tb_test_front.svh"
  `include "cm_tb_test_capture.svh"
  `include "cm_tb_test_regs.svh"
  `include "cm_tb_test_swap.svh"
  `include "cm_tb_test_bank.svh"
  `include "cm_tb_test_multiclass.svh"
  `include "cm_tb_test_hist.svh"
  `include "cm_tb_test_msr.svh"
  `include "cm_tb_test_tof.svh"
  `include "cm_tb_test_tof_access.svh"
  `include "cm_tb_test_tof_edges.svh"
  `include "cm_tb_test_tof_registers.svh"
  `include "cm_tb_test_tof_saturation.svh"
  `include "cm_tb_test_tof_sustained.svh"
  `include "cm_tb_test_tof_random.svh"
  `include "cm_tb_test_gain_loop.svh"
  `include "cm_tb_test_gain_reference.svh"
  `include "cm_tb_test_gain_track.svh"
  `include "cm_tb_test_gain.svh"
  `include "cm_tb_test_gain_replay.svh"
  `include "cm_tb_test_gain_edges.svh"
  `include "cm_tb_test_gain_modes.svh"
  `include "cm_tb_test_gain_regs.svh"
`ifndef GATE_LEVEL
`ifndef VERILATOR
  `include "cm_tb_test_header.svh"
`endif
`endif

  // ==========================================================================
  // Selection
  // ==========================================================================
  // Every test runs in a process of its own, started by run. The simulator
  // builds each process as one C++ function with its tasks inlined, and the
  // compile time of a function grows much faster than its size, so small
  // processes keep the testbench build short.
  typedef enum int {
    TEST_ONE_PAIR_ONE_TREE,
    TEST_RANDOM_START,
    TEST_ONE_PAIR_TRAINED,
    TEST_ONE_PAIR_RANDOM,
    TEST_BACK_TO_BACK,
    TEST_ALL_CHANNELS_LMIN,
    TEST_SYNC_IN_FLIGHT,
    TEST_SAME_CYCLE_RELEASE,
    TEST_CORNER_PULSES,
    TEST_GATE_EDGES,
    TEST_CONFIG_WHILE_RUNNING,
    TEST_CHANNEL_SELECT,
    TEST_RING_FULL,
    TEST_RING_ERROR,
    TEST_RESET_UNDER_TRAFFIC,
    TEST_WATERMARK,
    TEST_SUSTAINED_RATE,
    TEST_HISTOGRAM,
    TEST_BASELINE_STEP,
    TEST_BASELINE_STEP_NO_TIMEOUT,
    TEST_TAIL_LOSSES,
    TEST_LOSS_ACCOUNTING,
    TEST_HIST_CLEAR_RACE,
    TEST_REGISTER_ACCESS,
    TEST_HISTOGRAM_EDGES,
    TEST_CLASSIFICATION,
    TEST_TRAINING_CAPTURE,
    TEST_CAPTURE_WINDOWS,
    TEST_CAPTURE_OVERWRITE,
    TEST_CAPTURE_WAIT,
    TEST_WAVE_RING_FULL,
    TEST_WAVE_RING_ERROR,
    TEST_WAVE_RING_DISABLE,
    TEST_CAPTURE_RESET,
    TEST_IDLE_AW_PENDING,
    TEST_RESTART_OLD_B,
    TEST_RESTART_MID_ENTRY,
    TEST_CAPTURE_DRAIN_BUDGET,
    TEST_CAPTURE_CAPACITY,
    TEST_BANK_SWAP_SUSTAINED,
    TEST_BANK_SWAP_BOUNDARY,
    TEST_BANK_SWAP_HISTOGRAM,
    TEST_BANK_ACCESS_RULES,
    TEST_MULTICLASS_SUSTAINED,
    TEST_MULTICLASS_REGISTERS,
    TEST_MULTICLASS_DECISIONS,
    TEST_MULTICLASS_DISARM_RACE,
    TEST_HIST_SATURATION,
    TEST_MSR_SUSTAINED,
    TEST_MSR_EDGES,
    TEST_MSR_REGISTERS,
    TEST_MSR_SATURATION,
    TEST_MSR_RESET,
    TEST_TOF_SUSTAINED,
    TEST_TOF_EDGES,
    TEST_TOF_RELEASE_BURST,
    TEST_TOF_REGISTERS,
    TEST_TOF_SATURATION,
    TEST_TOF_RESET,
    TEST_TOF_AGES,
    TEST_TOF_RANDOM,
    TEST_REGISTER_HEADER,
    TEST_GAIN_TRACKING,
    TEST_GAIN_SETTLING,
    TEST_GAIN_EDGES,
    TEST_GAIN_SWAP_ADJACENT,
    TEST_GAIN_REGISTERS,
    TEST_GAIN_RESET,
    TEST_NONE
  } test_e;

  string run_name;
  test_e run_test = TEST_NONE;
  bit    run_done;
  int    run_trees;
  int    run_microseconds;
  int    run_record_target;

  function automatic test_e test_of(string name);
    case (name)
      "one_pair_one_tree":        return TEST_ONE_PAIR_ONE_TREE;
      "random_start":             return TEST_RANDOM_START;
      "one_pair_trained":         return TEST_ONE_PAIR_TRAINED;
      "one_pair_random":          return TEST_ONE_PAIR_RANDOM;
      "back_to_back":             return TEST_BACK_TO_BACK;
      "all_channels_lmin":        return TEST_ALL_CHANNELS_LMIN;
      "sync_in_flight":           return TEST_SYNC_IN_FLIGHT;
      "same_cycle_release":       return TEST_SAME_CYCLE_RELEASE;
      "corner_pulses":            return TEST_CORNER_PULSES;
      "gate_edges":               return TEST_GATE_EDGES;
      "config_while_running":     return TEST_CONFIG_WHILE_RUNNING;
      "channel_select":           return TEST_CHANNEL_SELECT;
      "ring_full":                return TEST_RING_FULL;
      "ring_error":               return TEST_RING_ERROR;
      "reset_under_traffic":      return TEST_RESET_UNDER_TRAFFIC;
      "watermark":                return TEST_WATERMARK;
      "sustained_rate":           return TEST_SUSTAINED_RATE;
      "histogram":                return TEST_HISTOGRAM;
      "baseline_step":            return TEST_BASELINE_STEP;
      "baseline_step_no_timeout": return TEST_BASELINE_STEP_NO_TIMEOUT;
      "tail_losses":              return TEST_TAIL_LOSSES;
      "loss_accounting":          return TEST_LOSS_ACCOUNTING;
      "hist_clear_race":          return TEST_HIST_CLEAR_RACE;
      "register_access":          return TEST_REGISTER_ACCESS;
      "histogram_edges":          return TEST_HISTOGRAM_EDGES;
      "classification":           return TEST_CLASSIFICATION;
      "training_capture":         return TEST_TRAINING_CAPTURE;
      "capture_windows":          return TEST_CAPTURE_WINDOWS;
      "capture_overwrite":        return TEST_CAPTURE_OVERWRITE;
      "capture_wait":             return TEST_CAPTURE_WAIT;
      "wave_ring_full":           return TEST_WAVE_RING_FULL;
      "wave_ring_error":          return TEST_WAVE_RING_ERROR;
      "wave_ring_disable":        return TEST_WAVE_RING_DISABLE;
      "capture_reset":            return TEST_CAPTURE_RESET;
      "idle_aw_pending":          return TEST_IDLE_AW_PENDING;
      "restart_old_b":            return TEST_RESTART_OLD_B;
      "restart_mid_entry":        return TEST_RESTART_MID_ENTRY;
      "capture_drain_budget":     return TEST_CAPTURE_DRAIN_BUDGET;
      "capture_capacity":         return TEST_CAPTURE_CAPACITY;
      "bank_swap_sustained":      return TEST_BANK_SWAP_SUSTAINED;
      "bank_swap_boundary":       return TEST_BANK_SWAP_BOUNDARY;
      "bank_swap_histogram":      return TEST_BANK_SWAP_HISTOGRAM;
      "bank_access_rules":        return TEST_BANK_ACCESS_RULES;
      "multiclass_sustained":     return TEST_MULTICLASS_SUSTAINED;
      "multiclass_registers":     return TEST_MULTICLASS_REGISTERS;
      "multiclass_decisions":     return TEST_MULTICLASS_DECISIONS;
      "multiclass_disarm_race":   return TEST_MULTICLASS_DISARM_RACE;
      "hist_saturation":          return TEST_HIST_SATURATION;
      "msr_sustained":            return TEST_MSR_SUSTAINED;
      "msr_edges":                return TEST_MSR_EDGES;
      "msr_registers":            return TEST_MSR_REGISTERS;
      "msr_saturation":           return TEST_MSR_SATURATION;
      "msr_reset":                return TEST_MSR_RESET;
      "tof_sustained":            return TEST_TOF_SUSTAINED;
      "tof_edges":                return TEST_TOF_EDGES;
      "tof_release_burst":        return TEST_TOF_RELEASE_BURST;
      "tof_registers":            return TEST_TOF_REGISTERS;
      "tof_saturation":           return TEST_TOF_SATURATION;
      "tof_reset":                return TEST_TOF_RESET;
      "tof_ages":                 return TEST_TOF_AGES;
      "tof_random":               return TEST_TOF_RANDOM;
      "register_header":          return TEST_REGISTER_HEADER;
      "gain_tracking":            return TEST_GAIN_TRACKING;
      "gain_settling":            return TEST_GAIN_SETTLING;
      "gain_edges":               return TEST_GAIN_EDGES;
      "gain_swap_adjacent":       return TEST_GAIN_SWAP_ADJACENT;
      "gain_registers":           return TEST_GAIN_REGISTERS;
      "gain_reset":               return TEST_GAIN_RESET;
      default: return TEST_NONE;
    endcase
  endfunction

  task automatic run(input string name);
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("T=%d", run_trees)) run_trees = 0;
    if (!$value$plusargs("us=%d", run_microseconds)) run_microseconds = 300;
    if (!$value$plusargs("records=%d", run_record_target)) run_record_target = 50000;
    prng = 32'h1234_5678 ^ (seed * 32'h9E37_79B9);
    if (cm_tb.cycle_budget == 0) cm_tb.cycle_budget = 600000;
    cm_tb.u_ring.records_log = 0;

    if (test_of(name) == TEST_NONE) begin
      tb_error($sformatf("unknown test %s", name));
      return;
    end
    run_name = name;
    run_done = 1'b0;
    run_test = test_of(name);
    wait (run_done);
  endtask

  initial begin : p_one_pair_one_tree
    wait (run_test == TEST_ONE_PAIR_ONE_TREE || run_test == TEST_RANDOM_START);
    one_pair(run_name, "model_one_tree.apb", 1, 1'b0);
    run_done = 1'b1;
  end

  initial begin : p_one_pair_trained
    wait (run_test == TEST_ONE_PAIR_TRAINED);
    one_pair(run_name, "model_trained.apb", 0, 1'b1);
    run_done = 1'b1;
  end

  initial begin : p_one_pair_random
    wait (run_test == TEST_ONE_PAIR_RANDOM);
    one_pair(run_name, "", run_trees == 0 ? 16 : run_trees, 1'b1);
    run_done = 1'b1;
  end

  initial begin : p_back_to_back
    wait (run_test == TEST_BACK_TO_BACK);
    back_to_back(run_trees == 0 ? 32 : run_trees);
    run_done = 1'b1;
  end

  initial begin : p_all_channels_lmin
    wait (run_test == TEST_ALL_CHANNELS_LMIN);
    all_channels_lmin(run_trees == 0 ? 32 : run_trees);
    run_done = 1'b1;
  end

  initial begin : p_sync_in_flight
    wait (run_test == TEST_SYNC_IN_FLIGHT);
    sync_in_flight();
    run_done = 1'b1;
  end

  initial begin : p_same_cycle_release
    wait (run_test == TEST_SAME_CYCLE_RELEASE);
    same_cycle_release();
    run_done = 1'b1;
  end

  initial begin : p_corner_pulses
    wait (run_test == TEST_CORNER_PULSES);
    corner_pulses();
    run_done = 1'b1;
  end

  initial begin : p_gate_edges
    wait (run_test == TEST_GATE_EDGES);
    gate_edges();
    run_done = 1'b1;
  end

  initial begin : p_config_while_running
    wait (run_test == TEST_CONFIG_WHILE_RUNNING);
    config_while_running();
    run_done = 1'b1;
  end

  initial begin : p_channel_select
    wait (run_test == TEST_CHANNEL_SELECT);
    channel_select();
    run_done = 1'b1;
  end

  initial begin : p_ring_full
    wait (run_test == TEST_RING_FULL);
    ring_full();
    run_done = 1'b1;
  end

  initial begin : p_ring_error
    wait (run_test == TEST_RING_ERROR);
    ring_error();
    run_done = 1'b1;
  end

  initial begin : p_reset_under_traffic
    wait (run_test == TEST_RESET_UNDER_TRAFFIC);
    reset_under_traffic();
    run_done = 1'b1;
  end

  initial begin : p_watermark
    wait (run_test == TEST_WATERMARK);
    watermark();
    run_done = 1'b1;
  end

  initial begin : p_sustained_rate
    wait (run_test == TEST_SUSTAINED_RATE);
    cm_tb.cycle_budget = 200000 + longint'(run_microseconds) * 600;
    sustained_rate(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_histogram
    wait (run_test == TEST_HISTOGRAM);
    histogram();
    run_done = 1'b1;
  end

  initial begin : p_baseline_step
    wait (run_test == TEST_BASELINE_STEP);
    baseline_step(200);
    run_done = 1'b1;
  end

  initial begin : p_baseline_step_no_timeout
    wait (run_test == TEST_BASELINE_STEP_NO_TIMEOUT);
    baseline_step(0);
    run_done = 1'b1;
  end

  initial begin : p_tail_losses
    wait (run_test == TEST_TAIL_LOSSES);
    tail_losses();
    run_done = 1'b1;
  end

  initial begin : p_loss_accounting
    wait (run_test == TEST_LOSS_ACCOUNTING);
    cm_tb.cycle_budget = 200000 + longint'(run_microseconds) * 600;
    loss_accounting(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_hist_clear_race
    wait (run_test == TEST_HIST_CLEAR_RACE);
    hist_clear_race();
    run_done = 1'b1;
  end

  initial begin : p_register_access
    wait (run_test == TEST_REGISTER_ACCESS);
    register_access();
    run_done = 1'b1;
  end

  initial begin : p_histogram_edges
    wait (run_test == TEST_HISTOGRAM_EDGES);
    histogram_edges();
    run_done = 1'b1;
  end

  initial begin : p_classification
    wait (run_test == TEST_CLASSIFICATION);
    cm_tb.cycle_budget = 400000 + longint'(run_record_target) * 120;
    classification(run_record_target);
    run_done = 1'b1;
  end

  initial begin : p_training_capture
    wait (run_test == TEST_TRAINING_CAPTURE);
    cm_tb.cycle_budget = 200000 + longint'(run_microseconds) * 600;
    training_capture(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_capture_windows
    wait (run_test == TEST_CAPTURE_WINDOWS);
    capture_windows();
    run_done = 1'b1;
  end

  initial begin : p_capture_overwrite
    wait (run_test == TEST_CAPTURE_OVERWRITE);
    capture_overwrite();
    run_done = 1'b1;
  end

  initial begin : p_capture_wait
    wait (run_test == TEST_CAPTURE_WAIT);
    capture_wait();
    run_done = 1'b1;
  end

  initial begin : p_wave_ring_full
    wait (run_test == TEST_WAVE_RING_FULL);
    wave_ring_full();
    run_done = 1'b1;
  end

  initial begin : p_wave_ring_error
    wait (run_test == TEST_WAVE_RING_ERROR);
    wave_ring_error();
    run_done = 1'b1;
  end

  initial begin : p_wave_ring_disable
    wait (run_test == TEST_WAVE_RING_DISABLE);
    wave_ring_disable();
    run_done = 1'b1;
  end

  initial begin : p_capture_reset
    wait (run_test == TEST_CAPTURE_RESET);
    capture_reset();
    run_done = 1'b1;
  end

  initial begin : p_idle_aw_pending
    wait (run_test == TEST_IDLE_AW_PENDING);
    idle_aw_pending();
    run_done = 1'b1;
  end

  initial begin : p_restart_old_b
    wait (run_test == TEST_RESTART_OLD_B);
    restart_old_b();
    run_done = 1'b1;
  end

  initial begin : p_restart_mid_entry
    wait (run_test == TEST_RESTART_MID_ENTRY);
    restart_mid_entry();
    run_done = 1'b1;
  end

  initial begin : p_capture_drain_budget
    wait (run_test == TEST_CAPTURE_DRAIN_BUDGET);
    capture_drain_budget();
    run_done = 1'b1;
  end

  initial begin : p_capture_capacity
    wait (run_test == TEST_CAPTURE_CAPACITY);
    capture_capacity();
    run_done = 1'b1;
  end

  initial begin : p_bank_swap_sustained
    wait (run_test == TEST_BANK_SWAP_SUSTAINED);
    cm_tb.cycle_budget = 400000 + longint'(run_microseconds) * 1500;
    bank_swap_sustained(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_bank_swap_boundary
    wait (run_test == TEST_BANK_SWAP_BOUNDARY);
    cm_tb.cycle_budget = 400000;
    bank_swap_boundary();
    run_done = 1'b1;
  end

  initial begin : p_bank_swap_histogram
    wait (run_test == TEST_BANK_SWAP_HISTOGRAM);
    bank_swap_histogram();
    run_done = 1'b1;
  end

  initial begin : p_bank_access_rules
    wait (run_test == TEST_BANK_ACCESS_RULES);
    bank_access_rules();
    run_done = 1'b1;
  end

  initial begin : p_multiclass_sustained
    wait (run_test == TEST_MULTICLASS_SUSTAINED);
    cm_tb.cycle_budget = 400000 + longint'(run_microseconds) * 1500;
    multiclass_sustained(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_multiclass_registers
    wait (run_test == TEST_MULTICLASS_REGISTERS);
    multiclass_registers();
    run_done = 1'b1;
  end

  initial begin : p_multiclass_decisions
    wait (run_test == TEST_MULTICLASS_DECISIONS);
    multiclass_decisions();
    run_done = 1'b1;
  end

  initial begin : p_multiclass_disarm_race
    wait (run_test == TEST_MULTICLASS_DISARM_RACE);
    multiclass_disarm_race();
    run_done = 1'b1;
  end

  initial begin : p_hist_saturation
    wait (run_test == TEST_HIST_SATURATION);
    hist_saturation();
    run_done = 1'b1;
  end

  initial begin : p_msr_sustained
    wait (run_test == TEST_MSR_SUSTAINED);
    msr_sustained_settings();
    cm_tb.cycle_budget = 600000 + 3 * (msr_plus_count + longint'(msr_plus_d) + longint'(msr_plus_g) + 30000);
    msr_sustained();
    run_done = 1'b1;
  end

  initial begin : p_msr_edges
    wait (run_test == TEST_MSR_EDGES);
    msr_edges();
    run_done = 1'b1;
  end

  initial begin : p_msr_registers
    wait (run_test == TEST_MSR_REGISTERS);
    msr_registers();
    run_done = 1'b1;
  end

  initial begin : p_msr_saturation
    wait (run_test == TEST_MSR_SATURATION);
    msr_saturation();
    run_done = 1'b1;
  end

  initial begin : p_msr_reset
    wait (run_test == TEST_MSR_RESET);
    msr_reset();
    run_done = 1'b1;
  end

  initial begin : p_tof_sustained
    wait (run_test == TEST_TOF_SUSTAINED);
    cm_tb.cycle_budget = 300000 + longint'(run_microseconds) * 600;
    tof_sustained(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_tof_edges
    wait (run_test == TEST_TOF_EDGES);
    tof_edges();
    run_done = 1'b1;
  end

  initial begin : p_tof_release_burst
    wait (run_test == TEST_TOF_RELEASE_BURST);
    tof_release_burst();
    run_done = 1'b1;
  end

  initial begin : p_tof_registers
    wait (run_test == TEST_TOF_REGISTERS);
    tof_registers();
    run_done = 1'b1;
  end

  initial begin : p_tof_saturation
    wait (run_test == TEST_TOF_SATURATION);
    tof_saturation();
    run_done = 1'b1;
  end

  initial begin : p_tof_reset
    wait (run_test == TEST_TOF_RESET);
    tof_reset();
    run_done = 1'b1;
  end

  initial begin : p_tof_ages
    wait (run_test == TEST_TOF_AGES);
    tof_ages();
    run_done = 1'b1;
  end

  initial begin : p_tof_random
    int rounds;
    int edges;
    wait (run_test == TEST_TOF_RANDOM);
    if (!$value$plusargs("tof_rounds=%d", rounds)) rounds = 8;
    if (!$value$plusargs("tof_edges=%d", edges)) edges = 24000;
    cm_tb.cycle_budget = 300000 + 2 * longint'(rounds) * (longint'(edges) + 20000);
    tof_random();
    run_done = 1'b1;
  end

  initial begin : p_gain_tracking
    int check_lock;
    wait (run_test == TEST_GAIN_TRACKING);
    if (!$value$plusargs("gain_lock=%d", check_lock)) check_lock = 1;
    cm_tb.cycle_budget = 400000 + longint'(run_microseconds) * 600;
    gain_tracking(run_microseconds, check_lock != 0);
    run_done = 1'b1;
  end

  initial begin : p_gain_settling
    int settle;
    int measure;
    wait (run_test == TEST_GAIN_SETTLING);
    if (!$value$plusargs("settle_us=%d", settle)) settle = 1000;
    if (!$value$plusargs("measure_us=%d", measure)) measure = 2000;
    cm_tb.cycle_budget = 600000 + (longint'(settle) + longint'(measure)) * 600;
    gain_settling(settle, measure);
    run_done = 1'b1;
  end

  initial begin : p_gain_edges
    wait (run_test == TEST_GAIN_EDGES);
    cm_tb.cycle_budget = 1500000;
    gain_edges();
    run_done = 1'b1;
  end

  initial begin : p_gain_swap_adjacent
    wait (run_test == TEST_GAIN_SWAP_ADJACENT);
    cm_tb.cycle_budget = 400000;
    gain_swap_adjacent();
    run_done = 1'b1;
  end

  initial begin : p_gain_registers
    wait (run_test == TEST_GAIN_REGISTERS);
    gain_registers();
    run_done = 1'b1;
  end

  initial begin : p_gain_reset
    wait (run_test == TEST_GAIN_RESET);
    gain_reset();
    run_done = 1'b1;
  end

  // The gate-level file list does not compile the header's C file, so the
  // header test is left out of that build. Verilator makes each step of the
  // test one C++ function of some 30,000 lines, whose compile alone took
  // longer than the model build time-out, so the test runs in the second
  // simulator only.
  initial begin : p_register_header
    wait (run_test == TEST_REGISTER_HEADER);
`ifdef GATE_LEVEL
    tb_error("register_header needs the header's C file, which the gate-level build leaves out");
`elsif VERILATOR
    tb_error("register_header runs in the second simulator only");
`else
    register_header();
`endif
    run_done = 1'b1;
  end

endmodule
