// ============================================================================
// cm_tb_test_front_idle_random.svh : random channel settings written while idle
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam bit [NUM_CHANNELS-1:0] IDLE_MASK        = 16'h420F;
  localparam int                    IDLE_RATE_CPS    = 300000;
  localparam int                    IDLE_LAG_WRITES  = 2;
  localparam int                    IDLE_OFFSET_LOW  = -2;
  localparam int                    IDLE_OFFSET_HIGH = 15;
  localparam int                    IDLE_WINDOW_LAST = 13;
  localparam int                    IDLE_BASELINE    = 1000;

  localparam int IDLE_OFFSETS = IDLE_OFFSET_HIGH - IDLE_OFFSET_LOW + 1;

  typedef struct {
    int          ch;
    int          offset;
    int unsigned data;
    int          target;
    bit          lag_only;
  } idle_write_t;

  // Values written last, where the draws depend on them
  int unsigned idle_ctrl     [NUM_CHANNELS];
  int unsigned idle_dead     [NUM_CHANNELS];
  int unsigned idle_gate0    [NUM_CHANNELS];

  // Counters and ring state when the gap starts
  int unsigned idle_counters [NUM_CHANNELS][4];
  int unsigned idle_write_ptr;
  int unsigned idle_bursts;
  int          idle_strobes;

  // Completion edge of each DERIV_LAG change against the first sample of
  // the pulse it was timed into
  int          idle_lag_hits [IDLE_OFFSETS];
  int          idle_writes;
  int          idle_lag_changes;
  int          idle_polarity_flips;
  int          idle_apb_lead;

  // ==========================================================================
  // Draws
  // ==========================================================================
  function automatic int idle_other_lag(int lag);
    return 1 + (lag - 1 + prng_range(prng, 1, 7)) % 8;
  endfunction

  function automatic int idle_max(int a, int b);
    return a > b ? a : b;
  endfunction

  // Shadows of the settings, from the reset values and enable_channels
  function automatic void idle_shadow_reset();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      idle_ctrl[ch]  = 'h241;
      idle_dead[ch]  = 'h0400_0000;
      idle_gate0[ch] = 'h0840_1008;
    end
  endfunction

  // One gap's writes for one channel: every front-end setting once, and
  // further writes that change DERIV_LAG alone. LONG stays above the tails
  // of CH_GATE1 (16 and 24 at reset) and DEAD_TIME at or above LONG.
  function automatic void idle_draw(int ch, ref idle_write_t writes[$]);
    int unsigned ctrl;
    int          pre;
    int          peak;
    int          long_len;
    int          short_len;
    int          threshold;
    int          rearm;
    int          dead;
    int          timeout;
    int          polarity;
    int          lag;

    polarity = int'(idle_ctrl[ch][1]);
    if (prng_range(prng, 0, 2) == 0) polarity ^= 1;
    lag  = idle_other_lag(int'(idle_ctrl[ch][11:8]));
    ctrl = 1 | (polarity << 1) | (prng_range(prng, 0, 12) << 4) | (lag << 8);
    writes.push_back('{ch: ch, offset: CH_CTRL, data: ctrl, target: 0, lag_only: 1'b0});
    repeat (IDLE_LAG_WRITES) begin
      writes.push_back('{ch: ch, offset: CH_CTRL, data: 0, target: 0, lag_only: 1'b1});
    end

    threshold = prng_range(prng, 40, 600);
    rearm     = prng_range(prng, idle_max(8, threshold / 8), threshold);
    writes.push_back('{ch: ch, offset: CH_TRIGGER, data: threshold | (rearm << 16), target: 0,
                       lag_only: 1'b0});
    writes.push_back('{ch: ch, offset: CH_PILEUP, data: prng_range(prng, 20, 600), target: 0,
                       lag_only: 1'b0});

    pre       = prng_range(prng, 0, 16);
    peak      = prng_range(prng, 1, 16);
    long_len  = prng_range(prng, idle_max(25, pre + peak), 160);
    short_len = prng_range(prng, 1, long_len);
    dead      = prng_range(prng, long_len, long_len + 150);
    timeout   = prng_range(prng, 0, 3) == 0 ? 0 : prng_range(prng, 8, 1000);
    writes.push_back('{ch: ch, offset: CH_GATE0,
                       data: pre | (short_len << 8) | (long_len << 16) | (peak << 24), target: 0,
                       lag_only: 1'b0});
    writes.push_back('{ch: ch, offset: CH_DEAD_TIME, data: dead | (timeout << 16), target: 0,
                       lag_only: 1'b0});
  endfunction

  // Random order, with the GATE0 and DEAD_TIME writes of a channel swapped
  // where the first of them would leave DEAD_TIME below LONG
  function automatic void idle_order(ref idle_write_t writes[$]);
    for (int index = writes.size() - 1; index > 0; index--) begin
      int          other;
      idle_write_t held;
      other         = prng_range(prng, 0, index);
      held          = writes[index];
      writes[index] = writes[other];
      writes[other] = held;
    end

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int gate_at;
      int dead_at;
      int long_new;
      int dead_new;
      gate_at = -1;
      dead_at = -1;
      foreach (writes[index]) begin
        if (writes[index].ch != ch) continue;
        if (writes[index].offset == CH_GATE0) gate_at = index;
        if (writes[index].offset == CH_DEAD_TIME) dead_at = index;
      end
      if (gate_at < 0 || dead_at < 0) continue;
      long_new = int'(writes[gate_at].data[23:16]);
      dead_new = int'(writes[dead_at].data[11:0]);
      if ((gate_at < dead_at && long_new > int'(idle_dead[ch][11:0]))
          || (dead_at < gate_at && dead_new < int'(idle_gate0[ch][23:16]))) begin
        idle_write_t held;
        held            = writes[gate_at];
        writes[gate_at] = writes[dead_at];
        writes[dead_at] = held;
      end
    end
  endfunction

  // Every CH_CTRL write of the gap gets its own offset from the first
  // sample of its pulse, so that the offsets cycle through the window
  function automatic void idle_targets(ref idle_write_t writes[$]);
    int offsets[$];
    int next;
    next = 0;
    foreach (writes[index]) begin
      if (writes[index].offset != CH_CTRL) begin
        writes[index].target = prng_range(prng, IDLE_OFFSET_LOW, IDLE_OFFSET_HIGH);
        continue;
      end
      if (next == offsets.size()) begin
        offsets.delete();
        for (int offset = IDLE_OFFSET_LOW; offset <= IDLE_OFFSET_HIGH; offset++) offsets.push_back(offset);
        for (int at = offsets.size() - 1; at > 0; at--) begin
          int other;
          int held;
          other          = prng_range(prng, 0, at);
          held           = offsets[at];
          offsets[at]    = offsets[other];
          offsets[other] = held;
        end
        next = 0;
      end
      writes[index].target = offsets[next];
      next++;
    end
  endfunction

  // ==========================================================================
  // Timed write
  // ==========================================================================
  task automatic idle_edge();
    @(posedge cm_tb.clk);
    #(AT_HOST);
  endtask

  // A pulse is sent on the channel and the write is started so that it
  // completes `target` edges after the port edge of the pulse's first sample
  task automatic idle_timed_write(input idle_write_t write, input string label);
    real         start;
    real         height;
    longint      first_port;
    longint      issue;
    longint      done;
    int unsigned data;
    int          offset;
    bit          error;

    fire(write.ch, 6.0 + real'(prng_range(prng, 0, 99)) / 100.0, amplitude(300, 5000), coin());
    void'(pg_truth(write.ch, pg_count(write.ch) - 1, start, height));
    first_port = cm_tb.u_adc.first_edge[write.ch] + 2 * longint'(first_sample(start));

    data = write.data;
    if (write.lag_only) begin
      data = idle_ctrl[write.ch];
      data[11:8] = 4'(idle_other_lag(int'(data[11:8])));
    end

    while (tb_edge + longint'(idle_apb_lead) < first_port + longint'(write.target)) idle_edge();
    issue = tb_edge;
    cm_tb.u_apb.write_known(ch_reg(write.ch, write.offset), data, 'hF, 1'b1, error);
    done          = tb_edge;
    idle_apb_lead = int'(done - issue);
    idle_writes++;
    if (error) begin
      tb_error($sformatf("%s: channel %0d write 0x%02h <- 0x%08h refused while idle", label, write.ch,
                         write.offset, data));
      return;
    end

    if (write.offset == CH_DEAD_TIME) idle_dead[write.ch] = data;
    if (write.offset == CH_GATE0) idle_gate0[write.ch] = data;
    if (write.offset == CH_CTRL) begin
      offset = int'(done - first_port);
      if (data[11:8] != idle_ctrl[write.ch][11:8]) begin
        tb_note($sformatf("%s: channel %0d DERIV_LAG %0d to %0d, completed %0d edges after the port edge %0d of the first sample of a %0.0f-code pulse",
                          label, write.ch, idle_ctrl[write.ch][11:8], data[11:8], offset,
                          first_port, height));
        idle_lag_changes++;
        if (offset >= IDLE_OFFSET_LOW && offset <= IDLE_OFFSET_HIGH) begin
          idle_lag_hits[offset - IDLE_OFFSET_LOW]++;
        end
      end

      // The generator turns with POLARITY, so that s keeps its baseline
      if (data[1] != idle_ctrl[write.ch][1]) begin
        idle_polarity_flips++;
        pg_set(write.ch, "polarity", real'(data[1]));
        pg_set(write.ch, "baseline", data[1] ? real'(16383 - IDLE_BASELINE) : real'(IDLE_BASELINE));
      end
      idle_ctrl[write.ch] = data;
    end
  endtask

  // ==========================================================================
  // Idle checks
  // ==========================================================================
  function automatic int idle_strobe_count();
    int count;
    count = 0;
    foreach (port_strobe_edges[ch]) count += port_strobe_edges[ch].size();
    return count;
  endfunction

  task automatic idle_snapshot(input string label);
    int unsigned status;
    read_status(status);
    if (!status[STATUS_IDLE] || status[STATUS_RUN]) begin
      tb_error($sformatf("%s: STATUS 0x%08h at the start of the gap, IDLE without RUN expected", label,
                         status));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!IDLE_MASK[ch]) continue;
      for (int which = 0; which < 4; which++) begin
        cm_tb.u_apb.read_ok(ch_reg(ch, CH_TRIGGERS + 4 * which), idle_counters[ch][which]);
      end
    end
    cm_tb.u_apb.read_ok(RING_EVENT + RING_WPTR, idle_write_ptr);
    cm_tb.u_apb.write(REG_IRQ_STATUS, '1);
    idle_bursts  = cm_tb.u_axi.bursts;
    idle_strobes = idle_strobe_count();
  endtask

  // Nothing counted, raised, strobed or written to the ring since the snapshot
  task automatic idle_expect_quiet(input string label);
    string       names[4] = '{"CH_TRIGGERS", "CH_LOSSES", "CH_OVERRUNS", "CH_UNDERRUNS"};
    int unsigned status;
    int unsigned value;
    int unsigned causes;

    read_status(status);
    if (!status[STATUS_IDLE] || status[STATUS_RUN]) begin
      tb_error($sformatf("%s: STATUS 0x%08h at the end of the gap, IDLE without RUN expected", label,
                         status));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!IDLE_MASK[ch]) continue;
      for (int which = 0; which < 4; which++) begin
        cm_tb.u_apb.read_ok(ch_reg(ch, CH_TRIGGERS + 4 * which), value);
        if (value != idle_counters[ch][which]) begin
          tb_error($sformatf("%s: channel %0d %s moved from %0d to %0d while idle", label, ch,
                             names[which], idle_counters[ch][which], value));
        end
      end
    end

    causes = (1 << IRQ_CFG_ERROR) | (1 << IRQ_OVERRUN) | (1 << IRQ_UNDERRUN) | (1 << IRQ_LATE)
             | (1 << IRQ_EVENT_DROP) | (1 << IRQ_FAB_DROP) | (1 << IRQ_LOSS);
    cm_tb.u_apb.read_ok(REG_IRQ_STATUS, value);
    if ((value & causes) != 0) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h raised while idle", label, value));
    end

    cm_tb.u_apb.read_ok(RING_EVENT + RING_WPTR, value);
    if (value != idle_write_ptr || cm_tb.u_axi.bursts != idle_bursts) begin
      tb_error($sformatf("%s: RING_WPTR 0x%0h to 0x%0h and %0d AXI bursts while idle", label,
                         idle_write_ptr, value, cm_tb.u_axi.bursts - idle_bursts));
    end
    if (idle_strobe_count() != idle_strobes) begin
      tb_error($sformatf("%s: %0d decision strobes while idle", label,
                         idle_strobe_count() - idle_strobes));
    end
  endtask

  // ==========================================================================
  // Gap between runs
  // ==========================================================================
  task automatic idle_gap(input string label);
    idle_write_t writes[$];
    int          written;

    idle_snapshot(label);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (IDLE_MASK[ch]) idle_draw(ch, writes);
    end
    idle_order(writes);
    idle_targets(writes);

    written = idle_writes;
    foreach (writes[index]) begin
      samples(prng_range(prng, 0, 40));
      idle_timed_write(writes[index], label);
    end
    samples(300);

    idle_expect_quiet(label);
    tb_note($sformatf("%s: %0d writes while idle, all settings of %0d channels", label,
                      idle_writes - written, $countones(IDLE_MASK)));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic idle_settings_random(input int runs, input int run_samples);
    string label;
    string missing;

    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(IDLE_MASK);
    idle_shadow_reset();
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    port_watch_start();
    foreach (idle_lag_hits[index]) idle_lag_hits[index] = 0;
    idle_writes         = 0;
    idle_lag_changes    = 0;
    idle_polarity_flips = 0;
    idle_apb_lead       = 3;

    // Pulses arrive through runs and gaps alike
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (IDLE_MASK[ch]) pg_set(ch, "rate_cps", real'(IDLE_RATE_CPS));
    end
    samples(200);

    for (int run = 0; run < runs; run++) begin
      label = $sformatf("idle_settings_random run %0d", run);
      idle_gap($sformatf("idle_settings_random gap %0d", run));
      safe_latency();
      start_run();
      samples(run_samples);
      stop_run(label, 1'b0);
    end
    pg_set(-1, "rate_cps", 0.0);

    // Every offset of the order-free edges and the edges after them
    missing = "";
    for (int offset = 0; offset <= IDLE_WINDOW_LAST; offset++) begin
      if (idle_lag_hits[offset - IDLE_OFFSET_LOW] == 0) missing = {missing, $sformatf(" %0d", offset)};
    end
    begin
      string hits;
      hits = "";
      foreach (idle_lag_hits[index]) begin
        hits = {hits, $sformatf(" %0d:%0d", index + IDLE_OFFSET_LOW, idle_lag_hits[index])};
      end
      $display("IDLE idle_settings_random: %0d runs, %0d writes while idle, %0d DERIV_LAG changes, %0d POLARITY changes; DERIV_LAG changes by completion edge after the pulse's first sample:%s",
               runs, idle_writes, idle_lag_changes, idle_polarity_flips, hits);
    end
    if (missing != "") begin
      tb_error($sformatf("idle_settings_random: no DERIV_LAG change completed at offsets%s", missing));
    end
  endtask
