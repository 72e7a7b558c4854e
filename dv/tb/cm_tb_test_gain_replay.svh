// ============================================================================
// cm_tb_test_gain_replay.svh : gain tracking record replay and state checks
// ============================================================================

  // ==========================================================================
  // Records of a run
  // ==========================================================================
  typedef struct {
    int     channel;
    int     class_id;
    int     model_class;
    int     bank;
    int     flags;
    int     energy;
    int     long_sum;
    longint trigger;
    longint hold;
    longint issue;
    longint decide;
  } gain_pulse_t;

  gain_pulse_t gain_pulses[$];

  function automatic int gain_sat21(longint value);
    if (value < longint'(GAIN_ENERGY_LOW)) return GAIN_ENERGY_LOW;
    if (value > longint'(GAIN_ENERGY_HIGH)) return GAIN_ENERGY_HIGH;
    return int'(value);
  endfunction

  // Feature 6 by section 6, computed in the testbench
  function automatic int gain_energy_of(int ch, int long_sum, int gain);
    longint product;
    product = longint'(long_sum) * longint'(gain);
    return gain_sat21((product >>> gain_shift[ch]) + longint'(gain_offset[ch]));
  endfunction

  // Records of the last run in issue order, with t_d by section 9.2
  function automatic void gain_collect();
    gain_pulses.delete();
    foreach (cm_tb.u_ring.records[index]) begin
      gain_pulse_t pulse;
      logic [63:0] word0;
      word0             = cm_tb.u_ring.records[index].entry[0];
      pulse.channel     = int'(word0[3:0]);
      pulse.class_id    = int'(word0[5:4]);
      pulse.bank        = int'(word0[6]);
      pulse.model_class = int'(word0[62:61]);
      pulse.long_sum    = int'($signed(cm_tb.u_ring.records[index].entry[2][41:21]));
      pulse.energy      = int'($signed(cm_tb.u_ring.records[index].entry[4][20:0]));
      pulse.flags       = int'(cm_tb.u_ring.records[index].entry[4][41:21]);
      pulse.hold        = cm_tb.u_ring.records[index].edge_hold;
      pulse.issue       = cm_tb.u_ring.records[index].edge_issue;
      pulse.decide      = pulse.issue + longint'(gain_bank_trees[pulse.bank]) - 1 + GAIN_DECIDE_EDGES;
      pulse.trigger     = trigger_edge(pulse.issue, int'(word0[60:48]));
      gain_pulses.push_back(pulse);
    end
  endfunction

  function automatic int gain_find(int ch, longint trigger);
    foreach (gain_pulses[index]) begin
      if (gain_pulses[index].channel == ch && gain_pulses[index].trigger == trigger) return index;
    end
    return -1;
  endfunction

  // One decision through the loop of section 20.1
  function automatic void gain_decide(gain_pulse_t pulse);
    int ch;
    int sum;
    int upper;
    int lower;
    int direction;
    ch = pulse.channel;
    if (pulse.class_id != int'(CLASS_GAMMA) || !gain_enable[ch]) return;
    if (pulse.energy >= gain_edge - gain_half && pulse.energy < gain_edge) begin
      sum = gain_accum[ch] + gain_low;
    end else if (pulse.energy >= gain_edge && pulse.energy < gain_edge + gain_half) begin
      sum = gain_accum[ch] - gain_high;
    end else begin
      return;
    end
    gain_counted++;
    if (sum == gain_threshold) gain_at_plus_k++;
    if (sum == -gain_threshold) gain_at_minus_k++;
    direction = 0;
    if (sum >= gain_threshold) begin
      gain_accum[ch] = sum - gain_threshold;
      direction      = 1;
    end else if (sum <= -gain_threshold) begin
      gain_accum[ch] = sum + gain_threshold;
      direction      = -1;
    end else begin
      gain_accum[ch] = sum;
    end
    if (direction == 0) return;

    upper = gain_base[ch] + gain_limit_m > GAIN_G_MAX ? GAIN_G_MAX : gain_base[ch] + gain_limit_m;
    lower = gain_base[ch] - gain_limit_m < 0 ? 0 : gain_base[ch] - gain_limit_m;
    gain_last_decide[ch]    = pulse.decide;
    gain_last_direction[ch] = direction;
    if (direction > 0) begin
      gain_ups[ch]++;
      if (gain_value[ch] < upper) begin
        if (gain_value[ch] + gain_step > upper) begin
          gain_flags[ch] = 1'b1;
          gain_cause     = 1'b1;
          gain_cut++;
        end
        gain_value[ch] = gain_value[ch] + gain_step > upper ? upper : gain_value[ch] + gain_step;
      end else begin
        gain_flags[ch] = 1'b1;
        gain_cause     = 1'b1;
        gain_stopped++;
      end
    end else begin
      gain_downs[ch]++;
      if (gain_value[ch] > lower) begin
        if (gain_value[ch] - gain_step < lower) begin
          gain_flags[ch] = 1'b1;
          gain_cause     = 1'b1;
          gain_cut++;
        end
        gain_value[ch] = gain_value[ch] - gain_step < lower ? lower : gain_value[ch] - gain_step;
      end else begin
        gain_flags[ch] = 1'b1;
        gain_cause     = 1'b1;
        gain_stopped++;
      end
    end
  endfunction

  // Replays the run's decisions in t_d order. Each pulse's energy is checked
  // against the G of its channel at its load edge t_h - G_2, that is after
  // every decision with t_d + G_1 at or before that edge.
  task automatic gain_replay(input string label);
    int     by_decide[$];
    int     by_load[$];
    int     next;
    int     wrong;
    longint previous;
    gain_collect();
    foreach (gain_pulses[index]) begin
      int place;
      place = by_decide.size();
      while (place > 0 && gain_pulses[by_decide[place-1]].decide > gain_pulses[index].decide) place--;
      by_decide.insert(place, index);
      place = by_load.size();
      while (place > 0 && gain_pulses[by_load[place-1]].hold > gain_pulses[index].hold) place--;
      by_load.insert(place, index);
    end
    previous = -1;
    foreach (by_decide[index]) begin
      if (gain_pulses[by_decide[index]].decide == previous) begin
        tb_error($sformatf("%s: two decisions presented at edge %0d", label, previous));
      end
      previous = gain_pulses[by_decide[index]].decide;
    end

    next  = 0;
    wrong = 0;
    foreach (by_load[index]) begin
      gain_pulse_t pulse;
      longint      load;
      int          expected;
      pulse = gain_pulses[by_load[index]];
      load  = pulse.hold - GAIN_LOAD_EDGES;
      while (next < by_decide.size()
             && gain_pulses[by_decide[next]].decide + GAIN_UPDATE_EDGES <= load) begin
        gain_decide(gain_pulses[by_decide[next]]);
        next++;
      end
      expected = gain_energy_of(pulse.channel, pulse.long_sum, gain_value[pulse.channel]);
      gain_energies_checked++;
      if (pulse.energy != expected) begin
        wrong++;
        if (wrong <= 10) begin
          tb_error($sformatf("%s: channel %0d pulse held at %0d has energy %0d, long %0d with G %0d gives %0d",
                             label, pulse.channel, pulse.hold, pulse.energy, pulse.long_sum,
                             gain_value[pulse.channel], expected));
        end
      end
    end
    while (next < by_decide.size()) begin
      gain_decide(gain_pulses[by_decide[next]]);
      next++;
    end
    tb_note($sformatf("%s: %0d records replayed, %0d energies differ, %0d decisions counted so far",
                      label, gain_pulses.size(), wrong, gain_counted));
  endtask

  // Every live gain, accumulator, limit bit and step count against the
  // replay and the model, with the block idle
  task automatic gain_check_state(input string label);
    int     gain;
    int     accum;
    int     flag;
    int     up;
    int     down;
    longint decide;
    int     direction;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gain_expect(gain_live_addr(ch), $sformatf("%s: GAIN_LIVE of channel %0d", label, ch));
      cm_model_gain_state(ch, gain, accum, flag);
      if (gain != gain_value[ch] || accum != gain_accum[ch] || flag != int'(gain_flags[ch])) begin
        tb_error($sformatf("%s: channel %0d model holds G %0d, A %0d, flag %0d; replay %0d, %0d, %0d",
                           label, ch, gain, accum, flag, gain_value[ch], gain_accum[ch],
                           gain_flags[ch]));
      end
      cm_model_gain_step_count(ch, up, down);
      if (up != gain_ups[ch] || down != gain_downs[ch]) begin
        tb_error($sformatf("%s: channel %0d model counts %0d up and %0d down steps, replay %0d and %0d",
                           label, ch, up, down, gain_ups[ch], gain_downs[ch]));
      end
      cm_model_gain_last_step(ch, decide, direction);
      if (decide != gain_last_decide[ch] || direction != gain_last_direction[ch]) begin
        tb_error($sformatf("%s: channel %0d model's last step at t_d %0d direction %0d, replay %0d, %0d",
                           label, ch, decide, direction, gain_last_decide[ch],
                           gain_last_direction[ch]));
      end
    end
    gain_expect(REG_GAIN_LIMIT, {label, ": GAIN_LIMIT"});
    if (gain_cause) gain_cause_expect(IRQ_GAIN_LIMIT, 1'b1, label);
  endtask

  // Run end with the replay and the state checks
  task automatic gain_stop(input string label);
    stop_run(label, 1'b0);
    gain_replay(label);
    gain_check_state(label);
  endtask

  task automatic gain_start(input string label);
    start_run();
    samples(80);
  endtask

  task automatic gain_test_begin();
    boot();
    gain_shadow_reset();
    swap_reset();
    generator_defaults();
    tof_short_pulses();
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    gain_counted          = 0;
    gain_at_plus_k        = 0;
    gain_at_minus_k       = 0;
    gain_cut              = 0;
    gain_stopped          = 0;
    gain_energies_checked = 0;
  endtask
