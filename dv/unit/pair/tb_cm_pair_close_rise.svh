// ============================================================================
// tb_cm_pair_close_rise.svh : rising edges of pulses that start close together
// ============================================================================

  // ==========================================================================
  // Counts over the groups
  // ==========================================================================
  int unsigned rise_level;
  int unsigned rise_step;
  int unsigned rise_together;
  int unsigned rise_missing;
  int unsigned rise_triples[4];
  int unsigned rise_checked;
  int unsigned rise_pileups;
  int unsigned rise_losses;

  // Dead period of the trigger at sample trigger, whose baseline stays at
  // `baseline` until the channel is ARMED again. Returns its losses, or -1
  // when it reaches RECOVER or runs past sample `last`, which are not
  // followed here.
  function automatic int dead_losses(input int ch, input int trigger, input int baseline,
                                     input int last);
    bit own_pending;
    bit attempt;
    bit waiting;
    int count;
    int losses;
    own_pending = edges_between(ch, trigger - settings[ch].pre, trigger) == 0;
    attempt     = 1'b0;
    waiting     = 1'b0;
    count       = 0;
    losses      = 0;
    for (int n = trigger + 1; n <= last; n++) begin
      bit loss;
      bit below;
      loss  = 1'b0;
      below = sample_code[ch][n] - baseline < settings[ch].rearm;
      if (edge_form(ch, n) != FORM_NONE) begin
        if (own_pending) begin
          own_pending = 1'b0;
        end else begin
          loss = 1'b1;
        end
      end
      losses += int'(loss);

      if (!waiting) begin
        attempt = (attempt || below) && !loss;
        if (n == trigger + int'(dead_time[ch]) - 1) begin
          if (attempt) begin
            return losses;
          end
          waiting = 1'b1;
        end
      end else begin
        count++;
        if (!loss && below) begin
          return losses;
        end
        if (count == settings[ch].rearm_timeout) begin
          return -1;
        end
      end
    end
    return -1;
  endfunction

  function automatic int sample_at_stamp(input int ch, input int stamp, input int low,
                                         input int high);
    for (int n = low; n <= high; n++) begin
      if (int'(sample_port[ch][n] % 8192) == stamp) begin
        return n;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Pulse groups
  // ==========================================================================
  // Amplitudes spread evenly in logarithm from just above THR to near full
  // scale
  function automatic real rise_amplitude();
    real low;
    low = real'(settings[0].threshold + 2);
    return low * $exp($ln(14000.0 / low) * real'($urandom_range(1000)) / 1000.0);
  endfunction

  // Rising edges, losses and pile-up flags of one noise-free group
  task automatic rise_check(input int ch, input int first, input real offsets[3],
                            input int pulses, input int dut_before, input int model_before);
    string where;
    int    low;
    int    high;
    int    expected;
    int    forms    [$];
    int    rise_end;
    where    = $sformatf("close_rise channel %0d, %0d pulses from sample %0d, offsets %.3f %.3f",
                         ch, pulses, first, offsets[1], offsets[pulses-1]);
    low      = first - 10;
    high     = first + 600;
    expected = 0;

    // Edge forms of the later pulses
    if (settings[ch].pileup_threshold > 0) begin
      rise_end = first + int'($floor(offsets[pulses-1])) + settings[ch].deriv_lag + 3;
      for (int n = first; n <= rise_end; n++) begin
        int form;
        form = edge_form(ch, n);
        if (form != FORM_NONE) begin
          forms.push_back(form);
        end
      end
      if (pulses == 3) begin
        rise_triples[forms.size() > 3 ? 3 : forms.size()]++;
      end else if (forms.size() >= 2) begin
        if (forms[1] == FORM_LEVEL) begin
          rise_level++;
        end else begin
          rise_step++;
        end
      end else if (forms.size() == 1) begin
        rise_together++;
      end else begin
        rise_missing++;
      end
    end

    // Each trigger of the group, from the model's records
    for (int i = 0; i < model_notes[ch].size(); i++) begin
      note_t note;
      int    trigger;
      int    gate;
      int    losses;
      bit    pileup;
      bit    seen;
      note    = model_notes[ch][i];
      trigger = sample_at_stamp(ch, note.stamp, low, high);
      if (trigger < 0) begin
        check(1'b0, $sformatf("%s: record stamp %0d outside the group", where, note.stamp));
        continue;
      end

      gate   = trigger - settings[ch].pre;
      pileup = edges_between(ch, gate, gate + settings[ch].long_len - 1) >= 2;
      rise_pileups += int'(pileup);
      check(note.flags[FLAG_PILEUP] == pileup, $sformatf(
            "%s: model pile-up flag %0d at trigger sample %0d, the edges give %0d", where,
            note.flags[FLAG_PILEUP], trigger, pileup));
      seen = 1'b0;
      for (int j = 0; j < dut_notes[ch].size(); j++) begin
        if (dut_notes[ch][j].stamp == note.stamp) begin
          seen = 1'b1;
          check(dut_notes[ch][j].flags[FLAG_PILEUP] == pileup, $sformatf(
                "%s: pile-up flag %0d at trigger sample %0d, the edges give %0d", where,
                dut_notes[ch][j].flags[FLAG_PILEUP], trigger, pileup));
        end
      end
      check(seen, $sformatf("%s: no record of trigger sample %0d", where, trigger));

      losses = dead_losses(ch, trigger, note.baseline, high);
      check(losses >= 0, $sformatf("%s: dead period of trigger sample %0d not followed", where,
                                   trigger));
      expected += losses;
    end

    // Losses of the group
    rise_losses += expected;
    check(dut_counts[ch][1] - dut_before == expected, $sformatf(
          "%s: %0d losses, the edges give %0d", where, dut_counts[ch][1] - dut_before, expected));
    check(cm_model_counter(ch, 1) - model_before == expected, $sformatf(
          "%s: model has %0d losses, the edges give %0d", where,
          cm_model_counter(ch, 1) - model_before, expected));
    rise_checked++;
  endtask

  // Two or three pulses on each channel at once. A sweep of 0 or more gives
  // channel 0 that whole offset and channel 1 its mirror in 0 to LAG + 2.
  task automatic rise_group(input int pulses, input bit noisy, input bit whole, input int sweep);
    int  first       [DRIVEN];
    real offsets     [DRIVEN] [3];
    int  dut_before  [DRIVEN];
    int  model_before[DRIVEN];
    for (int ch = 0; ch < DRIVEN; ch++) begin
      int lag;
      int base;
      lag = settings[ch].deriv_lag;
      pg_set(ch, "noise_rms", noisy ? 2.0 : 0.0);
      dut_notes[ch].delete();
      model_notes[ch].delete();
      dut_before[ch]   = dut_counts[ch][1];
      model_before[ch] = cm_model_counter(ch, 1);
      base             = sample_code[ch].size();
      first[ch]        = base + 24 + $urandom_range(3);
      offsets[ch][0]   = 0.0;
      for (int p = 1; p < 3; p++) begin
        real step;
        if (sweep >= 0) begin
          step = real'(ch == 0 ? sweep : lag + 2 - sweep);
        end else if (whole) begin
          step = real'($urandom_range(lag + 2));
        end else begin
          step = real'($urandom_range(lag + 1)) + fraction();
        end
        offsets[ch][p] = p < pulses ? offsets[ch][p-1] + step : offsets[ch][p-1];
      end
      for (int p = 0; p < pulses; p++) begin
        pg_pulse(ch, real'(first[ch] - base) + offsets[ch][p], rise_amplitude(), $urandom_range(1));
      end
    end

    wait_cycles(1300);

    if (!noisy) begin
      for (int ch = 0; ch < DRIVEN; ch++) begin
        rise_check(ch, first[ch], offsets[ch], pulses, dut_before[ch], model_before[ch]);
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  // Each setting is a run of its own, written while the unit is idle as the
  // register block allows
  task automatic close_rise();
    int lags[4] = '{1, 2, 4, 8};
    for (int l = 0; l < 4; l++) begin
      for (int zero = 0; zero < 2; zero++) begin
        int lag;
        lag = lags[l];
        stop_run();
        @(negedge clk);
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].deriv_lag = lag;
        end
        settings[0].pileup_threshold = zero != 0 ? 0 : 100;
        settings[1].pileup_threshold = $urandom_range(800, 1);
        for (int ch = 0; ch < DRIVEN; ch++) begin
          apply_channel(ch, settings[ch], edge_now);
        end
        apply_dead_times();
        start_run();
        $display("close_rise: LAG %0d, PU_THR %0d and %0d", lag, settings[0].pileup_threshold,
                 settings[1].pileup_threshold);

        for (int sweep = 0; sweep <= lag + 2; sweep++) begin
          repeat (2) rise_group(2, 1'b0, 1'b1, sweep);
        end
        repeat (6) rise_group(2, 1'b0, 1'b0, -1);
        repeat (3) rise_group(2, 1'b1, 1'b1, -1);
        repeat (3) rise_group(2, 1'b1, 1'b0, -1);
        repeat (2) rise_group(3, 1'b0, 1'b1, -1);
        rise_group(3, 1'b1, 1'b0, -1);
      end
    end

    $display(
        "close_rise: second pulses found by d crossing %0d, by e crossing %0d, ran together %0d, no edge %0d",
        rise_level, rise_step, rise_together, rise_missing);
    $display("close_rise: triples with 0, 1, 2 and 3 edges %0d %0d %0d %0d", rise_triples[0],
             rise_triples[1], rise_triples[2], rise_triples[3]);
    $display("close_rise: %0d noise-free groups checked, %0d pile-up records, %0d losses",
             rise_checked, rise_pileups, rise_losses);
  endtask
