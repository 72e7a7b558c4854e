// ============================================================================
// tb_cm_gain_scoreboard.svh : bench loop and edge-by-edge model comparison
// ============================================================================

  // ==========================================================================
  // Bench loop
  // ==========================================================================
  function automatic void shadow_reset();
    for (int c = 0; c < CHANNELS; c++) begin
      shadow_gain[c]  = RESET_GAIN;
      shadow_accum[c] = 0;
    end
  endfunction

  function automatic int larger(input int x, input int y);
    return (x > y) ? x : y;
  endfunction

  function automatic int smaller(input int x, input int y);
    return (x < y) ? x : y;
  endfunction

  // Returns the limit flag of one decision, and counts what it did
  function automatic bit shadow_decide(input int ch, input int class_id, input int energy,
                                       input longint at_edge);
    int edge_energy;
    int half;
    int threshold;
    int sum;
    int step;
    int bound_low;
    int bound_high;
    int value;
    bit limit_flag;
    bit outside;
    edge_energy = int'($signed(shadow_cfg.edge_energy));
    half        = int'(shadow_cfg.half_width);
    threshold   = int'(shadow_cfg.threshold);
    step        = int'(shadow_cfg.step);

    // Counted gammas and their window
    if (class_id != int'(CLASS_GAMMA) || !shadow_cfg.enable[ch]) begin
      return 1'b0;
    end
    if (energy >= edge_energy - half && energy < edge_energy) begin
      sum = shadow_accum[ch] + int'(shadow_cfg.low_weight);
    end else if (energy >= edge_energy && energy < edge_energy + half) begin
      sum = shadow_accum[ch] - int'(shadow_cfg.high_weight);
    end else begin
      return 1'b0;
    end
    counted++;
    if (sum == threshold || sum == -threshold) begin
      exact_threshold++;
    end

    // Accumulator and step
    limit_flag = 1'b0;
    value      = shadow_gain[ch];
    bound_low  = larger(shadow_base[ch] - int'(shadow_cfg.limit), 0);
    bound_high = smaller(shadow_base[ch] + int'(shadow_cfg.limit), VALUE_MAX);
    outside    = value < bound_low || value > bound_high;
    if (sum >= threshold) begin
      shadow_accum[ch] = sum - threshold;
      steps_up++;
      if (value < bound_high) begin
        limit_flag = value + step > bound_high;
        value      = smaller(value + step, bound_high);
        limits_cut += limit_flag;
      end else begin
        limit_flag = 1'b1;
        limits_stopped++;
      end
    end else if (sum <= -threshold) begin
      shadow_accum[ch] = sum + threshold;
      steps_down++;
      if (value > bound_low) begin
        limit_flag = value - step < bound_low;
        value      = larger(value - step, bound_low);
        limits_cut += limit_flag;
      end else begin
        limit_flag = 1'b1;
        limits_stopped++;
      end
    end else begin
      shadow_accum[ch] = sum;
      return 1'b0;
    end

    // Counts of the step
    outside_steps += outside;
    if (last_step_at[ch] == at_edge - 1) begin
      adjacent_steps++;
    end
    last_step_at[ch] = at_edge;
    shadow_gain[ch]  = value;
    limit_events += limit_flag;
    return limit_flag;
  endfunction

  function automatic void shadow_command(input int reload, input int clear);
    for (int c = 0; c < CHANNELS; c++) begin
      if (reload[c]) begin
        shadow_gain[c]  = shadow_base[c];
        shadow_accum[c] = 0;
      end
      if (clear[c]) begin
        shadow_accum[c] = 0;
      end
    end
  endfunction

  // ==========================================================================
  // Model
  // ==========================================================================
  function automatic void send_config(input gain_cfg_t value);
    cm_gain_unit_config(int'(value.enable), int'($signed(value.edge_energy)),
                        int'(value.half_width), int'(value.low_weight), int'(value.high_weight),
                        int'(value.threshold), int'(value.step), int'(value.limit));
    shadow_cfg = value;
    seen_cfg   = value;
  endfunction

  function automatic void send_base(input int ch, input int value);
    cm_gain_unit_base(ch, value);
    shadow_base[ch] = value;
    seen_base[ch]   = value;
  endfunction

  // Model state of every channel against the bench's, taken as expected
  function automatic void refresh_expected();
    int model_gain;
    int model_accum;
    for (int c = 0; c < CHANNELS; c++) begin
      cm_gain_unit_state(c, model_gain, model_accum);
      if (model_gain != shadow_gain[c] || model_accum != shadow_accum[c]) begin
        model_fail($sformatf(
                   "channel %0d G %0d A %0d, bench G %0d A %0d",
                   c,
                   model_gain,
                   model_accum,
                   shadow_gain[c],
                   shadow_accum[c]
                   ));
      end
      expected_gain[c]  = model_gain;
      expected_accum[c] = model_accum;
    end
  endfunction

  function automatic void enter_reset();
    cm_gain_unit_reset();
    send_config(cfg);
    for (int c = 0; c < CHANNELS; c++) begin
      send_base(c, int'(base[c]));
      last_at[c]      = -1;
      last_step_at[c] = -8;
    end
    shadow_reset();
    for (int i = 0; i < int'(RING); i++) begin
      ring[i].at = -1;
    end
    previous_at = -8;
    refresh_expected();
    for (int c = 0; c < CHANNELS; c++) begin
      check(expected_gain[c] == RESET_GAIN && expected_accum[c] == 0, $sformatf(
            "model reset leaves channel %0d at G %0d A %0d", c, expected_gain[c], expected_accum[c]
            ));
    end
  endfunction

  function automatic int ring_slot(input longint at_edge);
    int slot;
    if (at_edge < 0) begin
      return -1;
    end
    slot = int'(at_edge % RING);
    return (ring[slot].at == at_edge) ? slot : -1;
  endfunction

  // A gamma of an enabled channel in one of the windows, the only decision
  // that changes A or G
  function automatic bit counts_for_loop(input int ch, input int class_id, input int energy);
    int edge_energy;
    int half;
    edge_energy = int'($signed(shadow_cfg.edge_energy));
    half        = int'(shadow_cfg.half_width);
    return class_id == int'(CLASS_GAMMA) && shadow_cfg.enable[ch] &&
        energy >= edge_energy - half && energy < edge_energy + half;
  endfunction

  // Some decision is still in the pipeline at edge at_edge
  function automatic bit in_flight(input longint at_edge);
    for (longint t = at_edge - BUSY_LAST; t <= at_edge - BUSY_FIRST; t++) begin
      if (ring_slot(t) >= 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Busy at edge at_edge: any record at the input, and a counted decision
  // until the edge after its gain write. A decision that changes nothing
  // leaves the pipeline after the input stage.
  function automatic bit busy_at(input longint at_edge);
    int slot;
    if (ring_slot(at_edge - BUSY_FIRST) >= 0) begin
      return 1'b1;
    end
    for (longint t = at_edge - BUSY_LAST; t < at_edge - BUSY_FIRST; t++) begin
      slot = ring_slot(t);
      if (slot >= 0 && ring[slot].counts) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One decision into the model and the bench loop
  function automatic void apply_decision(input int slot);
    int model_limit;
    int model_gain;
    int model_accum;
    bit bench_limit;
    int ch;
    ch          = ring[slot].channel;
    model_limit = cm_gain_unit_decision(ch, ring[slot].class_id, ring[slot].energy);
    cm_gain_unit_state(ch, model_gain, model_accum);
    bench_limit = shadow_decide(ch, ring[slot].class_id, ring[slot].energy, ring[slot].at);
    if (model_limit != int'(bench_limit) || model_gain != shadow_gain[ch] ||
        model_accum != shadow_accum[ch]) begin
      model_fail($sformatf(
                 "decision of edge %0d on channel %0d (class %0d, energy %0d): G %0d A %0d limit %0d, bench G %0d A %0d limit %0d, %s",
                 ring[slot].at,
                 ch,
                 ring[slot].class_id,
                 ring[slot].energy,
                 model_gain,
                 model_accum,
                 model_limit,
                 shadow_gain[ch],
                 shadow_accum[ch],
                 bench_limit,
                 cfg_text(
                     shadow_cfg
                 )
                 ));
    end
    expected_accum[ch] = model_accum;
    ring[slot].gain    = model_gain;
    ring[slot].limit   = model_limit != 0;
  endfunction

  // Settings of the edge, into the model when they change
  function automatic void track_settings(input longint at_edge, input bit running);
    if (cfg != seen_cfg) begin
      if (running && in_flight(at_edge)) begin
        bench_fail($sformatf("settings changed at edge %0d with a decision in flight", at_edge));
      end
      send_config(cfg);
      configs++;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (int'(base[c]) != seen_base[c]) begin
        if (running && in_flight(at_edge)) begin
          bench_fail($sformatf(
                     "G_0 of channel %0d changed at edge %0d with a decision in flight", c, at_edge
                     ));
        end
        send_base(c, int'(base[c]));
      end
    end
  endfunction

  // ==========================================================================
  // Edge by edge comparison
  // ==========================================================================
  function automatic void model_edge(input longint at_edge);
    logic   [NUM_CHAN-1:0] limit_expected;
    bit                    busy_expected;
    int                    slot;
    longint                decision_at;
    int                    seen_gain;
    int                    seen_accum;
    int                    reload;
    int                    clear;
    int                    model_gain;
    int                    model_accum;

    // Record of the edge
    if (decision.valid && at_edge >= SAMPLE_LAG) begin
      decision_at         = at_edge - SAMPLE_LAG;
      slot                = int'(decision_at % RING);
      ring[slot].at       = decision_at;
      ring[slot].channel  = int'(decision.pulse.channel);
      ring[slot].class_id = int'(decision.class_id);
      ring[slot].energy   = int'($signed(decision.pulse.features[FEAT_ENERGY]));
      ring[slot].gain     = 0;
      ring[slot].limit    = 1'b0;
      ring[slot].counts   = counts_for_loop(ring[slot].channel, ring[slot].class_id,
                                            ring[slot].energy);
      if (previous_at == decision_at - 1 && previous_channel == ring[slot].channel) begin
        adjacent_same++;
      end
      previous_at                     = decision_at;
      previous_channel                = ring[slot].channel;
      last_at[ring[slot].channel]     = decision_at;
      last_class[ring[slot].channel]  = ring[slot].class_id;
      last_energy[ring[slot].channel] = ring[slot].energy;
      decisions++;
    end

    // A of the decision due at this edge, then G and the limit pulse
    slot = ring_slot(at_edge - ACCUM_LAG);
    if (slot >= 0) begin
      apply_decision(slot);
    end
    slot = ring_slot(at_edge - GAIN_LAG);
    if (slot >= 0) begin
      expected_gain[ring[slot].channel] = ring[slot].gain;
    end
    limit_expected = '0;
    slot           = ring_slot(at_edge - LIMIT_LAG);
    if (slot >= 0 && ring[slot].limit) begin
      limit_expected[ring[slot].channel] = 1'b1;
    end
    busy_expected = busy_at(at_edge);

    // Outputs of the edge
    if (trace) begin
      $display(
          "edge %0d: decision %0d ch %0d class %0d energy %0d, busy %0d, limit %04h, ch %0d G %0d A %0d",
          at_edge, decision.valid, decision.pulse.channel, decision.class_id, int'($signed
          (decision.pulse.features[FEAT_ENERGY])), busy, limit, previous_channel,
          (previous_channel >= 0) ? int'(gain[previous_channel]) : 0,
          (previous_channel >= 0) ? int'($signed(accum[previous_channel])) : 0);
    end
    if ($isunknown({gain, accum, limit, busy})) begin
      fail($sformatf("unknown output bits: G %h A %h limit %b busy %b", gain, accum, limit, busy));
    end
    for (int c = 0; c < CHANNELS; c++) begin
      seen_gain  = int'(gain[c]);
      seen_accum = int'($signed(accum[c]));
      if (seen_gain != expected_gain[c]) begin
        gain_mismatches++;
        fail($sformatf(
             "channel %0d: G expected %0d, seen %0d (%s)",
             c,
             expected_gain[c],
             seen_gain,
             last_text(
                 c
             )
             ));
      end
      if (seen_accum != expected_accum[c]) begin
        accum_mismatches++;
        fail($sformatf(
             "channel %0d: A expected %0d, seen %0d (%s)",
             c,
             expected_accum[c],
             seen_accum,
             last_text(
                 c
             )
             ));
      end
      if (limit[c] !== limit_expected[c]) begin
        limit_mismatches++;
        fail($sformatf(
             "channel %0d: limit pulse expected %0d, seen %0d (%s)",
             c,
             limit_expected[c],
             limit[c],
             last_text(
                 c
             )
             ));
      end
      comparisons += 3;
    end
    if (busy !== busy_expected) begin
      busy_mismatches++;
      fail($sformatf(
           "busy expected %0d, seen %0d (last decision t_d %0d)", busy_expected, busy, previous_at
           ));
    end
    comparisons++;
    if (busy_expected) begin
      busy_high++;
    end else begin
      busy_low++;
    end

    // Settings and commands of the edge
    track_settings(at_edge, 1'b1);
    reload = int'(command.reload);
    clear  = int'(command.clear);
    if (reload != 0 || clear != 0) begin
      if (in_flight(at_edge)) begin
        bench_fail($sformatf("command at edge %0d with a decision in the pipeline", at_edge));
      end
      for (int c = 0; c < CHANNELS; c++) begin
        cm_gain_unit_state(c, model_gain, model_accum);
        if ((reload[c] || clear[c]) && (model_accum >= 1000 || model_accum <= -1000)) begin
          far_clears++;
        end
      end
      cm_gain_unit_command(reload, clear);
      shadow_command(reload, clear);
      refresh_expected();
      commands++;
    end
  endfunction

  always @(negedge rst_n) begin
    if (in_flight(edge_count + 1)) begin
      flight_resets++;
    end
    enter_reset();
  end

  // Busy may follow a record at the input while reset holds, because it
  // covers the record combinationally and the pipeline behind it is empty
  function automatic bit reset_outputs();
    return !$isunknown({gain, accum, limit, busy}) && gain == {NUM_CHAN{GAIN_VALUE_W'(RESET_GAIN)}}
        && accum == '0 && limit == '0 && (!busy || decision.valid);
  endfunction

  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      if (!reset_outputs()) begin
        fail($sformatf("in reset: G %h A %h limit %b busy %b", gain, accum, limit, busy));
      end
      track_settings(edge_count, 1'b0);
    end else begin
      model_edge(edge_count);
    end
  end

  initial begin
    #(WATCHDOG_CYCLES * 2);
    fail($sformatf("watchdog after %0d cycles", WATCHDOG_CYCLES));
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
