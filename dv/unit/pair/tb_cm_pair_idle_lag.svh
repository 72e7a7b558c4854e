// ============================================================================
// tb_cm_pair_idle_lag.svh : DERIV_LAG written while idle during a pulse
// ============================================================================

  // ==========================================================================
  // Sweep
  // ==========================================================================
  localparam int IDLE_LAG_OFFSETS = 14;
  localparam int IDLE_LAG_OLD = 1;
  localparam int IDLE_LAG_NEW = 8;
  localparam int IDLE_LAG_BASE = 1000;
  localparam real IDLE_LAG_AMPLITUDE = 3000.0;
  localparam int IDLE_LAG_LEAD = 40;
  localparam int IDLE_LAG_LENGTH = 260;
  localparam int IDLE_LAG_RESTORE = 240;
  localparam int IDLE_LAG_BY_HAND = 3;

  localparam int TAKES_OLD = 0;
  localparam int TAKES_NEW = 1;
  localparam int TAKES_EITHER = 2;

  int unsigned idle_lag_checked;
  bit          idle_lag_open;
  longint      idle_lag_edges  [DRIVEN][$];
  longint      idle_lag_latency;

  always @(posedge clk) begin
    if (idle_lag_open && u_front.update2 && u_front.rising) begin
      idle_lag_edges[int'(u_front.ch2)].push_back(edge_now);
    end
  end

  // Value that a sample with slot edge slot takes from a write completing
  // at edge done
  function automatic int idle_lag_takes(input longint slot, input longint done);
    if (done < slot) begin
      return TAKES_NEW;
    end
    if (done <= slot + 2) begin
      return TAKES_EITHER;
    end
    return TAKES_OLD;
  endfunction

  function automatic string idle_lag_text(input int edges[$]);
    string text;
    text = "";
    foreach (edges[i]) begin
      text = {text, i > 0 ? ", " : "", $sformatf("%0d", edges[i])};
    end
    return text.len() > 0 ? text : "none";
  endfunction

  function automatic bit idle_lag_same(input int left[$], input int right[$]);
    if (left.size() != right.size()) begin
      return 1'b0;
    end
    foreach (left[i]) begin
      if (left[i] != right[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Rule over one block
  // ==========================================================================
  typedef struct {
    int     history[LAG_MAX];
    longint slot;
    bit     slope_high;
    bit     step_high;
    bit     edge_seen;
    longint edge_slot;
    bit     edge_d_low;
    bit     edge_e_low;
    bit     d_between;
    bit     e_between;
    bit     d_held;
    int     lag;
  } idle_lag_rule_t;

  // Rising edges of the block, as sample numbers from its first rising
  // sample, with sample i taking lags[i]. The rule state of the driven stream
  // is put aside and restored, so the running rule is left as it was. The
  // lead-in is flat for more than LAG_MAX samples, so starting from a seed at
  // its first sample gives the edges that the running stream has.
  function automatic void idle_lag_replay(input int ch, input int codes[$], input int lags[$],
                                          ref int edges[$]);
    idle_lag_rule_t saved;
    for (int i = 0; i < LAG_MAX; i++) begin
      saved.history[i] = rule_history[ch][i];
    end
    saved.slot       = rule_slot[ch];
    saved.slope_high = rule_slope_high[ch];
    saved.step_high  = rule_step_high[ch];
    saved.edge_seen  = rule_edge_seen[ch];
    saved.edge_slot  = rule_edge_slot[ch];
    saved.edge_d_low = rule_edge_d_low[ch];
    saved.edge_e_low = rule_edge_e_low[ch];
    saved.d_between  = rule_d_between[ch];
    saved.e_between  = rule_e_between[ch];
    saved.d_held     = rule_d_held[ch];
    saved.lag        = settings[ch].deriv_lag;

    edges.delete();
    foreach (codes[i]) begin
      settings[ch].deriv_lag = lags[i];
      if (rule_step(ch, codes[i], 1'b0, i == 0) > FORM_NONE) begin
        edges.push_back(i - IDLE_LAG_LEAD);
      end
    end

    for (int i = 0; i < LAG_MAX; i++) begin
      rule_history[ch][i] = saved.history[i];
    end
    rule_slot[ch]          = saved.slot;
    rule_slope_high[ch]    = saved.slope_high;
    rule_step_high[ch]     = saved.step_high;
    rule_edge_seen[ch]     = saved.edge_seen;
    rule_edge_slot[ch]     = saved.edge_slot;
    rule_edge_d_low[ch]    = saved.edge_d_low;
    rule_edge_e_low[ch]    = saved.edge_e_low;
    rule_d_between[ch]     = saved.d_between;
    rule_e_between[ch]     = saved.e_between;
    rule_d_held[ch]        = saved.d_held;
    settings[ch].deriv_lag = saved.lag;
  endfunction

  // ==========================================================================
  // One pulse of one channel
  // ==========================================================================
  // The block is a flat lead-in, the generator's gamma shape of 3,000 codes
  // and a flat tail. Sample 0 is the first rising sample (3,086) at slot edge
  // s, and the CH_CTRL write of LAG 8 completes at s + offset. LAG goes back
  // to 1 on the flat tail, where d is 0 with either value.
  task automatic idle_lag_pulse(input int ch, input int offset);
    int     codes    [$];
    int     lags     [$];
    int     free     [$];
    int     outcome  [4][$];
    int     seen     [$];
    int     found    [$];
    int     counts_before[COUNTER_KINDS];
    int     model_before [COUNTER_KINDS];
    int     base;
    int     first;
    int     matched;
    bit     count_allowed;
    longint slot;
    longint done;
    longint restore;
    string  where;
    string  allowed;
    where = $sformatf("idle_lag offset %0d channel %0d", offset, ch);

    // Stimulus
    for (int i = 0; i < IDLE_LAG_LENGTH; i++) begin
      codes.push_back(int'(real'(IDLE_LAG_BASE) + IDLE_LAG_AMPLITUDE *
                           group_shape(real'(i - IDLE_LAG_LEAD + 1))));
    end
    check(codes[IDLE_LAG_LEAD-1] == 1000 && codes[IDLE_LAG_LEAD] == 3086 &&
            codes[IDLE_LAG_LEAD+1] == 3135 && codes[IDLE_LAG_LEAD+2] == 2754 &&
            codes[IDLE_LAG_LEAD+3] == 2361, $sformatf(
          "%s: pulse starts %0d, %0d, %0d, %0d, %0d", where, codes[IDLE_LAG_LEAD-1],
          codes[IDLE_LAG_LEAD], codes[IDLE_LAG_LEAD+1], codes[IDLE_LAG_LEAD+2],
          codes[IDLE_LAG_LEAD+3]));
    for (int i = IDLE_LAG_RESTORE - int'(LAG_MAX); i < IDLE_LAG_LENGTH; i++) begin
      check(codes[i] == IDLE_LAG_BASE, $sformatf("%s: tail sample %0d is %0d", where, i,
                                                 codes[i]));
    end

    // Plan the block and its two writes
    @(negedge clk);
    check(planned_code[ch].size() == 0, $sformatf("%s: planned over another block", where));
    for (int kind = 0; kind < COUNTER_KINDS; kind++) begin
      counts_before[kind] = dut_counts[ch][kind];
      model_before[kind]  = cm_model_counter(ch, kind);
    end
    idle_lag_edges[ch].delete();
    base  = sample_code[ch].size();
    first = base + IDLE_LAG_LEAD;
    foreach (codes[i]) begin
      planned_code[ch].push_back(codes[i]);
      planned_gap[ch].push_back(2);
    end
    slot    = slot_edge(ch, first);
    done    = slot + longint'(offset);
    restore = slot_edge(ch, base + IDLE_LAG_RESTORE);

    wait_edge(done);
    @(negedge clk);
    settings[ch].deriv_lag = IDLE_LAG_NEW;
    apply_channel(ch, settings[ch], done);

    wait_edge(restore);
    @(negedge clk);
    settings[ch].deriv_lag = IDLE_LAG_OLD;
    apply_channel(ch, settings[ch], restore);

    while (sample_code[ch].size() < base + IDLE_LAG_LENGTH) begin
      @(posedge clk);
    end
    wait_cycles(20);
    check(port_slot(ch, sample_port[ch][first]) == slot, $sformatf(
          "%s: first rising sample at slot edge %0d, planned at %0d", where,
          port_slot(ch, sample_port[ch][first]), slot));
    foreach (codes[i]) begin
      check(sample_code[ch][base+i] == codes[i] &&
              (i == 0 || sample_port[ch][base+i] == sample_port[ch][base+i-1] + 2), $sformatf(
            "%s: block sample %0d driven as %0d at edge %0d", where, i, sample_code[ch][base+i],
            sample_port[ch][base+i]));
    end

    // Outcomes that the rule allows
    foreach (codes[i]) begin
      if (idle_lag_takes(port_slot(ch, sample_port[ch][base+i]), done) == TAKES_EITHER) begin
        free.push_back(i);
      end
    end
    check(free.size() == (offset % 2 == 0 ? 2 : 1), $sformatf(
          "%s: %0d order-free samples", where, free.size()));
    for (int mask = 0; mask < (1 << free.size()); mask++) begin
      lags.delete();
      foreach (codes[i]) begin
        case (idle_lag_takes(port_slot(ch, sample_port[ch][base+i]), done))
          TAKES_NEW: lags.push_back(IDLE_LAG_NEW);
          TAKES_OLD: lags.push_back(IDLE_LAG_OLD);
          default: lags.push_back(mask[i-free[0]] ? IDLE_LAG_NEW : IDLE_LAG_OLD);
        endcase
      end
      idle_lag_replay(ch, codes, lags, found);
      outcome[mask] = found;
    end

    // The write completing at s + 3, worked out by hand. Sample 1 (3,135 at
    // s + 2) is the only order-free one. With LAG 1, d = 49 is below PU_THR
    // and sample 2 (2,754, LAG 8, d = 1,754) is a derivative crossing and a
    // rising edge. With LAG 8, d = 2,135 and sample 2 crosses nothing.
    if (offset == IDLE_LAG_BY_HAND) begin
      int with_old[$] = '{0, 2};
      int with_new[$] = '{0};
      check(idle_lag_takes(slot, done) == TAKES_OLD &&
              idle_lag_takes(slot + 2, done) == TAKES_EITHER &&
              idle_lag_takes(slot + 4, done) == TAKES_NEW, $sformatf(
            "%s: samples 0, 1 and 2 do not take the old, either and the new LAG", where));
      check(codes[IDLE_LAG_LEAD+1] - codes[IDLE_LAG_LEAD] == 49 &&
              codes[IDLE_LAG_LEAD+1] - codes[IDLE_LAG_LEAD+1-IDLE_LAG_NEW] == 2135 &&
              codes[IDLE_LAG_LEAD+2] - codes[IDLE_LAG_LEAD+2-IDLE_LAG_NEW] == 1754, $sformatf(
            "%s: d of samples 1 and 2 differ from 49 or 2,135 and 1,754", where));
      check(free.size() == 1 && free[0] == IDLE_LAG_LEAD + 1 &&
              idle_lag_same(outcome[0], with_old) && idle_lag_same(outcome[1], with_new),
            $sformatf("%s: the rule gives edges at %s with LAG 1 and %s with LAG 8, expected 0, 2 and 0",
                      where, idle_lag_text(outcome[0]), idle_lag_text(outcome[1])));
    end

    // The design's edges, as sample numbers. The lag from a slot edge to the
    // design's edge flag is taken from the first pulse and must hold for all.
    if (idle_lag_latency < 0 && idle_lag_edges[ch].size() > 0) begin
      idle_lag_latency = idle_lag_edges[ch][0] - slot;
      $display("idle_lag: rising edges flagged %0d edges after their slot edge", idle_lag_latency);
    end
    for (int i = 0; i < idle_lag_edges[ch].size(); i++) begin
      longint after;
      after = idle_lag_edges[ch][i] - slot - idle_lag_latency;
      check(after % 2 == 0, $sformatf("%s: rising edge at edge %0d is off the channel's slots",
                                      where, idle_lag_edges[ch][i]));
      seen.push_back(int'(after / 2));
    end

    // Checks
    allowed       = "";
    matched       = -1;
    count_allowed = 1'b0;
    for (int mask = 0; mask < (1 << free.size()); mask++) begin
      allowed = {allowed, mask > 0 ? " or " : "", idle_lag_text(outcome[mask])};
      count_allowed |= seen.size() == outcome[mask].size();
      if (matched < 0 && idle_lag_same(seen, outcome[mask])) begin
        matched = mask;
      end
    end
    $display("%s: rising edges at samples %s, the rule allows %s", where, idle_lag_text(seen),
             allowed);
    check(count_allowed, $sformatf("%s: %0d rising edges, the rule allows the counts of %s", where,
                                   seen.size(), allowed));
    check(matched >= 0, $sformatf("%s: rising edges at samples %s, the rule allows %s", where,
                                  idle_lag_text(seen), allowed));
    for (int kind = 0; kind < 2; kind++) begin
      check(dut_counts[ch][kind] == counts_before[kind] &&
              cm_model_counter(ch, kind) == model_before[kind], $sformatf(
            "%s: counter %0d (triggers, losses) moved while idle, design %0d and model %0d", where,
            kind, dut_counts[ch][kind] - counts_before[kind],
            cm_model_counter(ch, kind) - model_before[kind]));
    end
    idle_lag_checked++;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  // One pulse in a run at LAG 1, then the run is stopped and every offset of
  // the write is swept on both channels while idle. The next run's seed
  // clears the edge state, so two pulses of that run must trigger on each
  // channel without a loss and match the model.
  task automatic idle_lag();
    int triggers[DRIVEN];
    int losses  [DRIVEN];
    int model_triggers[DRIVEN];
    int model_losses  [DRIVEN];

    idle_lag_latency = -1;
    single_pulses(1, 300, 3000);
    stop_run();
    idle_lag_open = 1'b1;
    for (int offset = 0; offset < IDLE_LAG_OFFSETS; offset++) begin
      fork
        idle_lag_pulse(0, offset);
        idle_lag_pulse(1, offset);
      join
    end
    idle_lag_open = 1'b0;
    check(idle_lag_checked == DRIVEN * IDLE_LAG_OFFSETS, $sformatf(
          "idle_lag: %0d of %0d pulses checked", idle_lag_checked, DRIVEN * IDLE_LAG_OFFSETS));

    // Next run
    for (int ch = 0; ch < DRIVEN; ch++) begin
      triggers[ch]       = dut_counts[ch][0];
      losses[ch]         = dut_counts[ch][1];
      model_triggers[ch] = cm_model_counter(ch, 0);
      model_losses[ch]   = cm_model_counter(ch, 1);
    end
    start_run();
    single_pulses(2, 300, 3000);
    for (int ch = 0; ch < DRIVEN; ch++) begin
      triggers[ch]       = dut_counts[ch][0] - triggers[ch];
      losses[ch]         = dut_counts[ch][1] - losses[ch];
      model_triggers[ch] = cm_model_counter(ch, 0) - model_triggers[ch];
      model_losses[ch]   = cm_model_counter(ch, 1) - model_losses[ch];
      $display("idle_lag next run, channel %0d: %0d triggers and %0d losses", ch, triggers[ch],
               losses[ch]);
      check(triggers[ch] == 2 && losses[ch] == 0 && model_triggers[ch] == 2 &&
              model_losses[ch] == 0, $sformatf(
            "idle_lag next run, channel %0d: %0d triggers and %0d losses (model %0d and %0d), 2 and 0 expected",
            ch, triggers[ch], losses[ch], model_triggers[ch], model_losses[ch]));
    end
  endtask
