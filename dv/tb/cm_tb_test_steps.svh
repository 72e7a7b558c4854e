// ============================================================================
// cm_tb_test_steps.svh : common steps of the top-level tests
// ============================================================================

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
