// ============================================================================
// cm_tb_test_front.svh : trigger-state, loss and histogram-race tests
// ============================================================================

  import "DPI-C" function void pg_step(
    input int ch, input real delay_samples, input real height, input real rise_samples);
  import "DPI-C" function longint cm_model_last_decide();

  // ==========================================================================
  // Strobes at the ports
  // ==========================================================================
  // Taken from the ports alone, so that the pulse accounting below does not
  // depend on the model.
  logic   [NUM_CHANNELS-1:0] port_strobes_q [NUM_CLASSES];
  bit                        port_watch;
  longint                    port_strobe_edges[NUM_CHANNELS][$];
  int                        port_strobe_classes[NUM_CHANNELS][$];

  always @(posedge cm_tb.clk) begin
    port_strobes_q[CLASS_GAMMA]     <= cm_tb.decision_gamma;
    port_strobes_q[CLASS_NEUTRON]   <= cm_tb.decision_neutron;
    port_strobes_q[CLASS_PILEUP]    <= cm_tb.decision_pileup;
    port_strobes_q[CLASS_SATURATED] <= cm_tb.decision_saturated;
  end

  initial begin
    forever begin
      @(posedge cm_tb.clk);
      #(AT_CHECK + 1);
      if (port_watch && !tb_in_reset) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (port_strobes_q[c][ch] === 1'b1) begin
              port_strobe_edges[ch].push_back(tb_edge);
              port_strobe_classes[ch].push_back(c);
            end
          end
        end
      end
    end
  end

  task automatic port_watch_start();
    foreach (port_strobe_edges[ch]) port_strobe_edges[ch].delete();
    foreach (port_strobe_classes[ch]) port_strobe_classes[ch].delete();
    port_watch = 1'b1;
  endtask

  // ==========================================================================
  // Generated pulses against triggers and counted losses
  // ==========================================================================
  // Every generated pulse is a trigger, a counted loss, a pulse merged with
  // the pulse before, or a hidden pulse. Triggers and losses come from the
  // model's list, each placed on the first pulse that starts at most
  // ACCOUNT_WINDOW edges before it, and the block's strobes and counters must
  // agree with that list. The other two are judged by the rising-edge rule of
  // the Comrie-PSD Interface Specification, section 5.5, worked forward on the
  // codes sent, over the first ACCOUNT_WINDOW / 2 samples of the pulse and
  // none of the next pulse's. A pulse is neither when a rising edge there is
  // left over after the triggers and losses of the pulses before it.
  //
  // A merged pulse rises together with the pulse before (no step below
  // PU_THR between them), or its step crossing completes the derivative
  // crossing of the pulse before. A hidden pulse starts fewer than
  // ACCOUNT_CLOSE samples after an earlier one, and against that pulse's fall
  // its rise never lifts the step to PU_THR.
  localparam int ACCOUNT_CLOSE  = 8;
  localparam int ACCOUNT_WINDOW = 10;

  typedef struct {
    int pulses;
    int close;
    int triggers;
    int matched;
    int steps;
    int losses;
    int merged;
    int hidden;
    int spurious;
  } account_t;

  // Expected outcome of a directed pulse, by index in the generator's list
  localparam int OUTCOME_FREE    = 0;
  localparam int OUTCOME_TRIGGER = 1;
  localparam int OUTCOME_LOSS    = 2;

  int     outcome_wanted[NUM_CHANNELS][$];
  real    step_starts   [NUM_CHANNELS][$];
  int     pileup_thresholds[NUM_CHANNELS];
  int     deriv_lags[NUM_CHANNELS];
  int     exact_threshold;

  // Trigger sample of a strobe checked on the codes sent, with a flat
  // baseline of `base` (noise-free channels only)
  function automatic void check_trigger_sample(int ch, longint port_edge, int base, string label);
    longint offset;
    longint index;
    offset = port_edge - cm_tb.u_adc.first_edge[ch];
    index  = offset / 2;
    if (offset < 2 || offset % 2 != 0 || index >= longint'(cm_tb.u_adc.codes[ch].size())) begin
      tb_error($sformatf("%s: channel %0d strobe at trigger edge %0d is not on a sample edge",
                         label, ch, port_edge));
      return;
    end
    if (cm_tb.u_adc.codes[ch][index] - base < exact_threshold
        || cm_tb.u_adc.codes[ch][index - 1] - base >= exact_threshold) begin
      tb_error($sformatf("%s: channel %0d trigger edge %0d: codes %0d, %0d do not cross THR %0d there",
                         label, ch, port_edge, cm_tb.u_adc.codes[ch][index - 1],
                         cm_tb.u_adc.codes[ch][index], exact_threshold));
    end
  endfunction

  // ==========================================================================
  // Rising edges on the codes sent
  // ==========================================================================
  typedef struct {
    bit repeated;
    bit rising;
    bit step_high;
    bit step_crossing;
    int completed;
  } edge_sample_t;

  edge_sample_t edge_samples[NUM_CHANNELS][$];

  // Section 5.5 at every generator sample of the channel, with polarity 0 and
  // one PU_THR and LAG for the whole run. The pass starts at the first code
  // logged, as if it were the seed. The log starts before the run, so this
  // holds only while no rising edge falls before the first pulse, which
  // account_channel checks. `completed` is the sample of the edge that a
  // step crossing completes, else -1.
  function automatic void work_edges(int ch);
    int  signal[$];
    int  lag;
    int  threshold;
    bit  deriv_below;
    bit  step_below;
    int  last_edge;
    bit  edge_deriv_below;
    bit  edge_step_below;
    bit  deriv_since;
    bit  step_since;
    bit  deriv_held;

    lag       = deriv_lags[ch];
    threshold = pileup_thresholds[ch];
    edge_samples[ch].delete();

    // A repeated sample holds the code the block took before it
    for (int n = 0; n < cm_tb.u_adc.codes[ch].size(); n++) begin
      if (n > 0 && cm_tb.u_adc.repeats[ch][n]) signal.push_back(signal[n - 1]);
      else signal.push_back(cm_tb.u_adc.codes[ch][n]);
    end

    deriv_below      = 0 < threshold;
    step_below       = 0 < threshold;
    last_edge        = -1;
    edge_deriv_below = 1'b0;
    edge_step_below  = 1'b0;
    deriv_since      = 1'b0;
    step_since       = 1'b0;
    deriv_held       = 1'b0;
    foreach (signal[n]) begin
      edge_sample_t sample;
      int deriv;
      int step;
      bit deriv_high;
      bit deriv_crossing;
      bit deriv_completes;
      bit step_completes;

      sample = '{repeated: cm_tb.u_adc.repeats[ch][n], rising: 1'b0, step_high: 1'b0,
                 step_crossing: 1'b0, completed: -1};
      if (sample.repeated) begin
        edge_samples[ch].push_back(sample);
        continue;
      end

      // Crossings against the last sample compared
      deriv                = signal[n] - signal[n >= lag ? n - lag : 0];
      step                 = signal[n] - signal[n >= 1 ? n - 1 : 0];
      deriv_high           = deriv >= threshold;
      sample.step_high     = step >= threshold;
      deriv_crossing       = deriv_high && deriv_below;
      sample.step_crossing = sample.step_high && step_below;

      // Completion of the last rising edge
      step_completes  = sample.step_crossing && last_edge >= 0 && edge_step_below && !step_since
                        && deriv_held;
      deriv_completes = deriv_crossing && last_edge >= 0 && edge_deriv_below && !deriv_since
                        && n - last_edge <= lag - 1;
      sample.rising   = (sample.step_crossing && !step_completes)
                        || (deriv_crossing && !deriv_completes);
      if (step_completes) sample.completed = last_edge;

      if (sample.rising) begin
        last_edge        = n;
        edge_deriv_below = !deriv_high;
        edge_step_below  = !sample.step_high;
        deriv_since      = 1'b0;
        step_since       = 1'b0;
        deriv_held       = deriv_high;
      end else begin
        deriv_since |= deriv_crossing;
        step_since  |= sample.step_crossing;
        deriv_held  &= deriv_high;
      end
      deriv_below = !deriv_high;
      step_below  = !sample.step_high;
      edge_samples[ch].push_back(sample);
    end
  endfunction

  // A pulse starting at t first reaches generator sample floor(t) + 1
  function automatic int first_sample(real start);
    return $rtoi(start) + 1;
  endfunction

  // Every step compared from the sample after the earlier pulse's first one
  // up to the later pulse's first one is at least PU_THR
  function automatic bit rises_together(int ch, int earlier, int later);
    for (int n = earlier + 1; n <= later; n++) begin
      if (n < 1 || n >= edge_samples[ch].size()) return 1'b0;
      if (!edge_samples[ch][n].repeated && !edge_samples[ch][n].step_high) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit edge_within(int ch, int first, int last);
    for (int n = first; n < last && n < edge_samples[ch].size(); n++) begin
      if (edge_samples[ch][n].rising) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit step_lifted(int ch, int first, int last);
    for (int n = first; n < last && n < edge_samples[ch].size(); n++) begin
      if (edge_samples[ch][n].step_high) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A step crossing in first to last - 1 completes an edge at or after
  // `earlier` and before `first`
  function automatic bit completes_before(int ch, int earlier, int first, int last);
    for (int n = first; n < last && n < edge_samples[ch].size(); n++) begin
      if (edge_samples[ch][n].completed >= earlier && edge_samples[ch][n].completed < first) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Codes with their rising edges (R), step crossings (S) and completions (C)
  function automatic string edge_trace(int ch, int first, int last);
    string text;
    text = "";
    for (int n = first < 0 ? 0 : first; n < last && n < edge_samples[ch].size(); n++) begin
      text = {text, $sformatf(" %0d", cm_tb.u_adc.codes[ch][n])};
      if (edge_samples[ch][n].repeated) text = {text, "r"};
      if (edge_samples[ch][n].rising) text = {text, "R"};
      if (edge_samples[ch][n].step_crossing) text = {text, "S"};
      if (edge_samples[ch][n].completed >= 0) text = {text, "C"};
    end
    return text;
  endfunction

  function automatic real list_sample(int ch, longint edges[$], int index);
    if (index < 0 || index >= edges.size()) return -1.0;
    return real'(edges[index] - cm_tb.u_adc.first_edge[ch]) / 2.0;
  endfunction

  task automatic account_channel(input int ch, input string label, input bit exact,
                                 output account_t account);
    real    starts[$];
    bit     is_step[$];
    int     index_of[$];
    longint triggers[$];
    longint losses[$];
    int     next_trigger;
    int     next_loss;
    int     placed_edge;
    longint port_edge;
    int     kind;
    int unsigned value;

    account = '{default: 0};
    for (int index = 0; index < pg_count(ch); index++) begin
      real start;
      real height;
      void'(pg_truth(ch, index, start, height));
      starts.push_back(start);
      is_step.push_back(1'b0);
      index_of.push_back(index);
    end
    for (int index = 0; index < step_starts[ch].size(); index++) begin
      int at;
      at = 0;
      while (at < starts.size() && starts[at] <= step_starts[ch][index]) at++;
      starts.insert(at, step_starts[ch][index]);
      is_step.insert(at, 1'b1);
      index_of.insert(at, -1);
    end

    // Rule pass, valid only from a quiet start
    work_edges(ch);
    if (starts.size() != 0 && edge_within(ch, 0, first_sample(starts[0]))) begin
      tb_error($sformatf("%s: channel %0d has a rising edge before its first pulse, so the codes sent cannot stand for the run",
                         label, ch));
    end

    // Model list against the block's strobes
    while (cm_model_next_front_event(ch, port_edge, kind) != 0) begin
      if (kind == 0) triggers.push_back(port_edge);
      else losses.push_back(port_edge);
    end
    account.triggers = triggers.size();
    if (port_strobe_edges[ch].size() != triggers.size()) begin
      tb_error($sformatf("%s: channel %0d: %0d strobes, the model lists %0d triggers", label, ch,
                         port_strobe_edges[ch].size(), triggers.size()));
    end else begin
      foreach (triggers[index]) begin
        if (port_strobe_edges[ch][index] - longint'(latency) != triggers[index]) begin
          tb_error($sformatf("%s: channel %0d strobe %0d at edge %0d, model trigger at %0d + L",
                             label, ch, index, port_strobe_edges[ch][index], triggers[index]));
        end
      end
    end

    next_trigger = 0;
    next_loss    = 0;
    placed_edge  = -1;
    foreach (starts[at]) begin
      real edge_start;
      bit  close;
      bit  hit;
      bit  lost;
      bit  own_edge;
      bit  merged;
      bit  hidden;
      int  first;
      int  reach;
      int  last;
      int  unplaced;
      int  wanted;
      edge_start = real'(cm_tb.u_adc.first_edge[ch]) + 2.0 * starts[at];
      close = at > 0 && starts[at] - starts[at - 1] < real'(ACCOUNT_CLOSE);

      // Samples of this pulse up to the next pulse's first one. A trigger or
      // loss placed on an earlier pulse accounts for the first rising edge
      // of that pulse's samples, even where it falls on a later pulse's.
      first = first_sample(starts[at]);
      reach = first + ACCOUNT_WINDOW / 2;
      last  = reach;
      for (int later = at + 1; later < starts.size(); later++) begin
        if (first_sample(starts[later]) > first) begin
          if (first_sample(starts[later]) < last) last = first_sample(starts[later]);
          break;
        end
      end
      unplaced = first > placed_edge ? first : placed_edge + 1;
      own_edge = edge_within(ch, unplaced, last);

      while (next_trigger < triggers.size() && real'(triggers[next_trigger]) < edge_start) begin
        account.spurious++;
        tb_error($sformatf("%s: channel %0d trigger at edge %0d belongs to no generated pulse",
                           label, ch, triggers[next_trigger]));
        next_trigger++;
      end
      while (next_loss < losses.size() && real'(losses[next_loss]) < edge_start) begin
        account.spurious++;
        tb_error($sformatf("%s: channel %0d loss at edge %0d belongs to no generated pulse",
                           label, ch, losses[next_loss]));
        next_loss++;
      end
      hit = next_trigger < triggers.size()
            && real'(triggers[next_trigger]) <= edge_start + ACCOUNT_WINDOW;
      lost = !hit && !is_step[at] && next_loss < losses.size()
             && real'(losses[next_loss]) <= edge_start + ACCOUNT_WINDOW;
      merged = !hit && !lost && !own_edge && at > 0
               && (rises_together(ch, first_sample(starts[at - 1]), first)
                   || completes_before(ch, first_sample(starts[at - 1]), first, last));
      hidden = !hit && !lost && !own_edge && !merged && close && !step_lifted(ch, first, last);
      if (hit && exact) check_trigger_sample(ch, triggers[next_trigger], 1000, label);
      if (is_step[at]) begin
        if (!hit) tb_error($sformatf("%s: channel %0d DC step at sample %0.1f did not trigger",
                                     label, ch, starts[at]));
        else account.steps++;
      end else begin
        account.pulses++;
        if (close) account.close++;
        if (hit) account.matched++;
        else if (lost) account.losses++;
        else if (merged) account.merged++;
        else if (hidden) account.hidden++;
        else begin
          account.spurious++;
          tb_error($sformatf("%s: channel %0d pulse %0d at sample %0.1f is no trigger and no counted loss, and %s",
                             label, ch, index_of[at], starts[at],
                             own_edge ? "has a rising edge of its own" : "is neither merged nor hidden"));
          tb_note($sformatf("%s: channel %0d codes from sample %0d:%s", label, ch, first - 6,
                            edge_trace(ch, first - 6, last + 4)));
          tb_note($sformatf("%s: channel %0d last trigger at sample %0.1f, next trigger at sample %0.1f, next loss at sample %0.1f",
                            label, ch, list_sample(ch, triggers, next_trigger - 1),
                            list_sample(ch, triggers, next_trigger),
                            list_sample(ch, losses, next_loss)));
          if (next_trigger > 0) begin
            int trigger_sample;
            trigger_sample = $rtoi(list_sample(ch, triggers, next_trigger - 1));
            tb_note($sformatf("%s: channel %0d codes from sample %0d:%s", label, ch,
                              trigger_sample - 12, edge_trace(ch, trigger_sample - 12, trigger_sample + 8)));
          end
        end
        wanted = index_of[at] < outcome_wanted[ch].size() ? outcome_wanted[ch][index_of[at]] : OUTCOME_FREE;
        if (wanted == OUTCOME_TRIGGER && !hit) begin
          tb_error($sformatf("%s: channel %0d pulse %0d at sample %0.1f did not trigger", label, ch,
                             index_of[at], starts[at]));
        end
        if (wanted == OUTCOME_LOSS && !lost) begin
          tb_error($sformatf("%s: channel %0d pulse %0d at sample %0.1f is not a counted loss",
                             label, ch, index_of[at], starts[at]));
        end
      end
      if (hit) next_trigger++;
      if (lost) next_loss++;
      if (hit || lost) begin
        for (int n = unplaced; n < reach && n < edge_samples[ch].size(); n++) begin
          if (edge_samples[ch][n].rising) begin
            placed_edge = n;
            break;
          end
        end
      end
    end
    while (next_trigger < triggers.size()) begin
      account.spurious++;
      tb_error($sformatf("%s: channel %0d trigger at edge %0d after every generated pulse", label,
                         ch, triggers[next_trigger]));
      next_trigger++;
    end
    while (next_loss < losses.size()) begin
      account.spurious++;
      tb_error($sformatf("%s: channel %0d loss at edge %0d after every generated pulse", label,
                         ch, losses[next_loss]));
      next_loss++;
    end

    // Counters against the model's list
    cm_tb.u_apb.read_ok(ch_reg(ch, CH_LOSSES), value);
    if (int'(value) != losses.size()) begin
      tb_error($sformatf("%s: channel %0d CH_LOSSES %0d, the model lists %0d losses", label, ch,
                         value, losses.size()));
    end
    cm_tb.u_apb.read_ok(ch_reg(ch, CH_TRIGGERS), value);
    if (int'(value) != account.triggers) begin
      tb_error($sformatf("%s: channel %0d CH_TRIGGERS %0d, the model lists %0d triggers", label,
                         ch, value, account.triggers));
    end
  endtask

  task automatic account_all(input string label, input bit [NUM_CHANNELS-1:0] mask,
                             input bit exact);
    account_t account;
    account_t total;
    total = '{default: 0};
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!mask[ch]) continue;
      account_channel(ch, label, exact, account);
      $display("ACCOUNT %s channel %2d: %0d pulses generated, %0d triggers (%0d on pulses, %0d on steps), %0d losses, %0d merged with the pulse before, %0d hidden, %0d close, %0d unexplained",
               label, ch, account.pulses, account.triggers, account.matched, account.steps,
               account.losses, account.merged, account.hidden, account.close, account.spurious);
      total.pulses   += account.pulses;
      total.triggers += account.triggers;
      total.matched  += account.matched;
      total.steps    += account.steps;
      total.losses   += account.losses;
      total.close    += account.close;
      total.merged   += account.merged;
      total.hidden   += account.hidden;
      total.spurious += account.spurious;
    end
    $display("ACCOUNT %s total: %0d pulses generated = %0d triggered + %0d counted losses + %0d merged with the pulse before + %0d hidden; %0d close pulses, %0d triggers on steps, %0d unexplained",
             label, total.pulses, total.matched, total.losses, total.merged, total.hidden,
             total.close, total.steps, total.spurious);
    if (total.matched + total.losses + total.merged + total.hidden != total.pulses
        || total.spurious != 0) begin
      tb_error($sformatf("%s: %0d pulses but %0d triggered, %0d lost, %0d merged, %0d hidden and %0d unexplained",
                         label, total.pulses, total.matched, total.losses, total.merged,
                         total.hidden, total.spurious));
    end
    if (total.pulses == 0) tb_error($sformatf("%s: no pulse generated", label));
  endtask

  // ==========================================================================
  // Channel set-up
  // ==========================================================================
  task automatic front_channel(input int ch, input int threshold, input int rearm,
                               input int pileup, input int rearm_timeout);
    cm_tb.u_apb.write(ch_reg(ch, CH_TRIGGER), threshold | (rearm << 16));
    cm_tb.u_apb.write(ch_reg(ch, CH_PILEUP), pileup);
    pileup_thresholds[ch] = pileup;
    cm_tb.u_apb.write(ch_reg(ch, CH_DEAD_TIME), rearm_timeout << 16);
  endtask

  task automatic front_begin();
    foreach (outcome_wanted[ch]) outcome_wanted[ch].delete();
    foreach (step_starts[ch]) step_starts[ch].delete();
    foreach (cm_tb.u_adc.codes[ch]) cm_tb.u_adc.codes[ch].delete();
    foreach (cm_tb.u_adc.repeats[ch]) cm_tb.u_adc.repeats[ch].delete();
    cm_tb.u_adc.log_codes = 1'b1;
    foreach (pileup_thresholds[ch]) pileup_thresholds[ch] = 100;
    foreach (deriv_lags[ch]) deriv_lags[ch] = 2;
    exact_threshold = 100;
  endtask

  function automatic void expect_pulse(int ch, real delay, real height, int outcome);
    outcome_wanted[ch].push_back(outcome);
    fire(ch, delay, height, coin());
  endfunction

  // ==========================================================================
  // Baseline step
  // ==========================================================================
  // THR 50, REARM 25 and PU_THR 40, so that the 60-code step is the rising
  // edge of its own trigger. The channel then stays disarmed while the
  // baseline is frozen, and after REARM_TIMEOUT samples it tracks in RECOVER.
  task automatic baseline_step(input int rearm_timeout);
    int    dead;
    int    recover;
    string label;
    label = $sformatf("baseline_step timeout %0d", rearm_timeout);
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 400.0);
    pg_set(-1, "amp_max", 3000.0);
    front_begin();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h000F);
    for (int ch = 0; ch < 4; ch++) front_channel(ch, 50, 25, 40, rearm_timeout);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    port_watch_start();
    start_run();
    host_start(6000);
    samples(80);

    // DT is 64 at T = 1 and L = 1024. The tracker needs PRE + 1 samples and
    // then about 14 more at BASELINE_SHIFT 4 to bring 60 codes below 25.
    dead    = 64;
    recover = dead + rearm_timeout + 9 + 14;
    // Without the time-out the channel never re-arms after the first step
    for (int round = 0; round < (rearm_timeout != 0 ? 2 : 1); round++) begin
      for (int ch = 0; ch < 4; ch++) expect_pulse(ch, 1.0 + 3 * ch, amplitude(400, 3000), OUTCOME_TRIGGER);
      samples(300);

      // The step, then pulses in the dead time, in WAIT_REARM, early in
      // RECOVER and after recovery
      for (int ch = 0; ch < 4; ch++) begin
        real at;
        at = 2.0 + 2 * ch + real'(prng_range(prng, 0, 99)) / 100.0;
        step_starts[ch].push_back(real'(cm_tb.u_adc.codes[ch].size()) + at);
        pg_step(ch, at, 60.0, 1.5);
        expect_pulse(ch, at + 30.0, amplitude(400, 3000), OUTCOME_LOSS);
        expect_pulse(ch, at + dead + rearm_timeout / 2 + 5.0, amplitude(400, 3000), OUTCOME_LOSS);
        if (rearm_timeout != 0) begin
          expect_pulse(ch, at + dead + rearm_timeout + 6.0, amplitude(400, 3000), OUTCOME_LOSS);
          expect_pulse(ch, at + recover + 150.0, amplitude(400, 3000), OUTCOME_TRIGGER);
        end else begin
          expect_pulse(ch, at + dead + 700.0, amplitude(400, 3000), OUTCOME_LOSS);
        end
      end
      samples(recover + 1400);
    end

    host_stop();
    stop_run(label, 1'b0);
    account_all(label, 16'h000F, 1'b0);
  endtask

  // ==========================================================================
  // Losses on a tail
  // ==========================================================================
  // T = 32, so DT = 256 samples. Pulse A at 0 triggers, B at 245 and D at 253
  // fall inside its dead time, C at 262 rides on their tails after the dead
  // time while the trigger is still disarmed, and E at 900 triggers again.
  task automatic tail_losses();
    int unsigned dead;
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    front_begin();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h000F);
    for (int ch = 0; ch < 4; ch++) front_channel(ch, 100, 25, 100, 1024);
    load_random_model(32);
    safe_latency();
    cm_tb.u_apb.read_ok(ch_reg(0, CH_DEAD_TIME_EFF), dead);
    tb_note($sformatf("tail_losses: DT %0d samples", dead));
    if (dead != 256) tb_error($sformatf("tail_losses: CH_DEAD_TIME_EFF %0d, 256 expected at T = 32", dead));
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    port_watch_start();
    start_run();
    host_start(6000);
    samples(80);

    for (int round = 0; round < 3; round++) begin
      for (int ch = 0; ch < 4; ch++) begin
        real at;
        at = 1.0 + 3 * ch + real'(prng_range(prng, 0, 99)) / 100.0;
        expect_pulse(ch, at, amplitude(1000, 3000), OUTCOME_TRIGGER);
        expect_pulse(ch, at + 245.0, amplitude(1500, 3000), OUTCOME_LOSS);
        expect_pulse(ch, at + 253.0, amplitude(1500, 3000), OUTCOME_LOSS);
        expect_pulse(ch, at + 262.0, amplitude(1500, 3000), OUTCOME_LOSS);
        expect_pulse(ch, at + 900.0, amplitude(1000, 3000), OUTCOME_TRIGGER);
      end
      samples(1500);
    end

    host_stop();
    stop_run("tail_losses", 1'b0);
    account_all("tail_losses", 16'h000F, 1'b1);
    for (int ch = 0; ch < 4; ch++) begin
      if (cm_model_counter(ch, 1) != 9 || cm_model_counter(ch, 0) != 6) begin
        tb_error($sformatf("tail_losses: channel %0d model counts %0d triggers and %0d losses, 6 and 9 by the specification",
                           ch, cm_model_counter(ch, 0), cm_model_counter(ch, 1)));
      end
    end
  endtask

  // ==========================================================================
  // Loss accounting at the sustained rate
  // ==========================================================================
  task automatic loss_accounting(input int microseconds);
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 1000.0);
    pg_set(-1, "amp_max", 4000.0);
    front_begin();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_random_model(32);
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    port_watch_start();
    start_run();
    host_start(10000);
    samples(80);
    pg_set(-1, "rate_cps", 1.0e6);
    cycles(int'(longint'(microseconds) * 53333 / 100));
    pg_set(-1, "rate_cps", 0.0);
    samples(400);
    host_stop();
    stop_run("loss_accounting", 1'b0);
    account_all("loss_accounting", '1, 1'b0);
  endtask

  // ==========================================================================
  // Histogram clear against hits in flight
  // ==========================================================================
  // Four identical pulses give four back-to-back hits on one bin. The clear
  // write is started so that it completes one to twelve edges after the last
  // of their decisions, while their updates are still queued. Rounds put the
  // hits on bin 0 and on bin 4095, the two ends of any sweep order, and on
  // bins spread by the pulse heights.
  task automatic hist_bins_expect(input string label, input bit all_zero);
    int unsigned value;
    int          nonzero;
    nonzero = 0;
    for (int bin = 0; bin < 4096; bin++) begin
      cm_tb.u_apb.read_ok(HIST_WINDOW + 4 * bin, value);
      if (value != cm_model_hist_bin(bin)) begin
        tb_error($sformatf("%s: histogram bin %0d is %0d, model %0d", label, bin, value,
                           cm_model_hist_bin(bin)));
      end
      if (value != 0) nonzero++;
    end
    if (all_zero && nonzero != 0) tb_error($sformatf("%s: %0d bins hold hits after the sweep", label, nonzero));
    tb_note($sformatf("%s: %0d bins read, %0d not zero", label, 4096, nonzero));
  endtask

  task automatic hist_wait_sweep(input longint write_edge, input string label);
    int unsigned status;
    do begin
      read_status(status);
      if (tb_edge > write_edge + 4200) begin
        tb_error($sformatf("%s: STATUS.HIST_CLEARING still set at edge %0d, sweep written at %0d",
                           label, tb_edge, write_edge));
        break;
      end
    end while (status[STATUS_HIST_CLEARING]);
  endtask

  task automatic hist_clear_race();
    int          offsets[6] = '{-1, 0, 1, 2, 5, 10};
    int          racing;
    int unsigned drops;
    int unsigned value;
    bit          error;
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels(16'h000F);
    for (int ch = 0; ch < 4; ch++) cm_tb.u_apb.write(ch_reg(ch, CH_SINKS), 'hB6D);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 80, 80, 4);
    start_run();
    host_start(6000);
    samples(80);

    racing = 0;
    for (int round = 0; round < 6; round++) begin
      string  label;
      longint decide;
      longint decide_before;
      longint write_edge;
      label = $sformatf("hist_clear_race round %0d", round);

      // Bin selection, changed only while no hit is in flight
      case (round % 3)
        0: begin
          cm_tb.u_apb.write(REG_HIST_SCORE, 'h7FFFFF);
          cm_tb.u_apb.write(REG_HIST_ENERGY, 'h0FFFFF);
        end
        1: begin
          cm_tb.u_apb.write(REG_HIST_SCORE, 'h800000);
          cm_tb.u_apb.write(REG_HIST_ENERGY, 'h100000);
        end
        default: begin
          cm_tb.u_apb.write(REG_HIST_SCORE, (3 << 24) | 'hFFFF00);
          cm_tb.u_apb.write(REG_HIST_ENERGY, 10 << 24);
        end
      endcase

      // Hits well before the race
      for (int ch = 0; ch < 4; ch++) fire(ch, 1.0 + 40 * ch, amplitude(500, 8000), coin());
      samples(400);

      // Racing hits, then the clear write
      decide_before = cm_model_last_decide();
      for (int ch = 0; ch < 4; ch++) fire(ch, 1.0, round % 3 == 2 ? 1200.0 + 900 * ch : 2500.0, 1);
      while (cm_model_last_decide() == decide_before) cycles(1);
      cycles(16);
      decide = cm_model_last_decide();
      while (tb_edge < decide - 2 + longint'(offsets[round])) cycles(1);
      cm_tb.u_apb.write_known(REG_HIST_CTRL, 1, 'hF, 1'b0, error);
      write_edge = tb_edge;
      if (error) tb_error($sformatf("%s: HIST_CTRL write refused", label));
      if (write_edge <= decide) tb_error($sformatf("%s: clear write at edge %0d, not after the last decision at %0d",
                                                   label, write_edge, decide));
      tb_note($sformatf("%s: last racing decision at edge %0d, clear write completed at %0d (%0d later)",
                        label, decide, write_edge, write_edge - decide));
      racing += 4;
      cm_tb.u_apb.read_ok(REG_STATUS, value);
      if (!value[STATUS_HIST_CLEARING]) tb_error($sformatf("%s: STATUS.HIST_CLEARING clear after the write", label));
      hist_wait_sweep(write_edge, label);

      // No hit from before the sweep is left
      if (round == 0 || round == 5) begin
        hist_bins_expect(label, 1'b1);
      end else begin
        cm_tb.u_apb.read_ok(HIST_WINDOW, value);
        if (value != 0) tb_error($sformatf("%s: bin 0 holds %0d after the sweep", label, value));
        cm_tb.u_apb.read_ok(HIST_WINDOW + 4 * 4095, value);
        if (value != 0) tb_error($sformatf("%s: bin 4095 holds %0d after the sweep", label, value));
      end
    end

    // Hits after the last sweep count normally
    cm_tb.u_apb.write(REG_HIST_SCORE, (3 << 24) | 'hFFFF00);
    cm_tb.u_apb.write(REG_HIST_ENERGY, 10 << 24);
    for (int round = 0; round < 4; round++) begin
      for (int ch = 0; ch < 4; ch++) fire(ch, 1.0, 1500.0 + 700 * round, 0);
      samples(300);
    end

    host_stop();
    stop_run("hist_clear_race", 1'b0);
    hist_bins_expect("hist_clear_race after the sweeps", 1'b0);

    // Racing hits may be dropped instead of counted and cleared (order free)
    cm_tb.u_apb.read_ok(REG_HIST_DROPS, drops);
    if (drops > racing) tb_error($sformatf("hist_clear_race: HIST_DROPS %0d, at most the %0d racing hits",
                                           drops, racing));
    tb_note($sformatf("hist_clear_race: %0d racing hits, %0d dropped by the block, model drops none",
                      racing, drops));
    cm_tb.u_apb.read_ok(REG_FAB_DROP_HIST, value);
    if (value != 0) tb_error($sformatf("hist_clear_race: FAB_DROP_HIST %0d", value));
  endtask
