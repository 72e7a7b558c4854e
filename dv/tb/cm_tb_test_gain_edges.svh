// ============================================================================
// cm_tb_test_gain_edges.svh : gain tracking edge cases at the top level
// ============================================================================

  // PRE 2, SHORT 4, LONG 8, PEAK_WINDOW 4 and TAIL1 3, TAIL2 5, SUM_SHIFT 0
  localparam int unsigned GAIN_GATE0_SHORT = 'h0408_0402;
  localparam int unsigned GAIN_GATE1_SHORT = 'h8000_0503;
  localparam int unsigned GAIN_GATE0_LONG  = 'h04FF_0402;
  localparam int unsigned GAIN_GATE0_RESET = 'h0840_1008;
  localparam int unsigned GAIN_GATE1_RESET = 'h8000_1810;

  localparam real GAIN_HEIGHT_HIGH = 2000.0;
  localparam real GAIN_HEIGHT_LOW  = 500.0;

  // Long sum of a GAIN_HEIGHT_HIGH pulse through the short gates
  int gain_long_reference;

  // ==========================================================================
  // Pulse streams
  // ==========================================================================
  // Pulses of a channel from `start` samples ahead, `spacing` samples apart;
  // 'L' is a low and 'H' a high pulse
  task automatic gain_sequence(input int ch, input string pattern, input int start,
                               input int spacing);
    for (int index = 0; index < pattern.len(); index++) begin
      fire(ch, real'(start + index * spacing),
           pattern[index] == "L" ? GAIN_HEIGHT_LOW : GAIN_HEIGHT_HIGH, 0);
    end
  endtask

  // Model files write the thresholds, so these follow every load
  task automatic gain_thresholds(input int unsigned value);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) cm_tb.u_apb.write(ch_reg(ch, CH_SCORE_THRESHOLD), value);
  endtask

  task automatic gain_expect_accum(input int ch, input int accum, input string what);
    int gain;
    int seen;
    gain_live(ch, what, gain, seen);
    if (seen != accum) tb_error($sformatf("%s: channel %0d A %0d, planned %0d", what, ch, seen, accum));
  endtask

  task automatic gain_expect_gain(input int ch, input int gain, input string what);
    int seen;
    int accum;
    gain_live(ch, what, seen, accum);
    if (seen != gain) tb_error($sformatf("%s: channel %0d G %0d, planned %0d", what, ch, seen, gain));
  endtask

  function automatic int gain_records_of(int ch, int class_id);
    int count;
    count = 0;
    foreach (gain_pulses[index]) begin
      if (gain_pulses[index].channel == ch && gain_pulses[index].class_id == class_id) count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Gain load around a step
  // ==========================================================================
  // K = a = 1, so every gamma of channel 2 steps G up by S. The second pulse
  // of each pair loads its gain at t_d + G_1 - 1, t_d + G_1 and t_d + G_1 + 1
  // of the first. t_d - t_h is odd with an idle engine at T = 1, so the
  // middle case has channel 4 hold on the same edge and win the engine first.
  task automatic gain_edges_load();
    string  label;
    int     gain_start_value[3];
    longint first   [3];
    longint second  [3];
    int     accum;
    label = "gain_edges load";
    gain_channels(16'h0014);
    gain_gates(2, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_gates(4, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    load_model("model_one_tree.apb");
    gain_bank_trees[0] = tree_count;
    gain_thresholds(GAIN_ALL_GAMMA);
    gain_latency_min();
    gain_set_windows(1 << 19, (1 << 19) - 1);
    gain_set_weights(1, 1, 1);
    gain_set(REG_GAIN_STEP, 256 | (GAIN_G_MAX << 16));
    gain_set_energy(2, 256, 8, 0);
    gain_set(REG_GAIN_CTRL, 1 << 2);
    gain_start(label);
    gain_calibrate(4, GAIN_HEIGHT_HIGH, label);
    gain_calibrate(2, GAIN_HEIGHT_HIGH, label);

    for (int index = 0; index < 3; index++) begin
      longint offset;
      longint hold;
      longint decide;
      bit     blocked;
      offset  = longint'(index) - 1;
      blocked = offset == 0;
      gain_live(2, label, gain_start_value[index], accum);
      first[index] = gain_port_edge(2, tb_edge + 200);
      hold         = gain_hold_edge(2, first[index]);
      decide       = hold + 1 + longint'(blocked) + longint'(gain_bank_trees[0]) - 1 + GAIN_DECIDE_EDGES;
      second[index] = first[index] + decide + GAIN_UPDATE_EDGES + offset + GAIN_LOAD_EDGES - hold;
      if (((second[index] - first[index]) & 1) != 0) begin
        tb_error($sformatf("%s: load at t_d + %0d needs a trigger on the other phase", label,
                           GAIN_UPDATE_EDGES + offset));
      end
      gain_fire_at(2, first[index], GAIN_HEIGHT_HIGH);
      if (blocked) gain_fire_at(4, first[index], GAIN_HEIGHT_HIGH);
      gain_fire_at(2, second[index], GAIN_HEIGHT_HIGH);
      gain_wait_until(second[index] + longint'(latency) + 200);
    end
    gain_stop(label);

    foreach (first[index]) begin
      int     one;
      int     two;
      longint load;
      int     gain;
      one = gain_find(2, first[index]);
      two = gain_find(2, second[index]);
      if (one < 0 || two < 0) begin
        tb_error($sformatf("%s: no records of the triggers at %0d and %0d", label, first[index],
                           second[index]));
        continue;
      end
      load = gain_pulses[two].hold - GAIN_LOAD_EDGES;
      if (load - gain_pulses[one].decide != GAIN_UPDATE_EDGES + longint'(index) - 1) begin
        tb_error($sformatf("%s: second pulse loads at t_d + %0d, planned t_d + %0d", label,
                           load - gain_pulses[one].decide, GAIN_UPDATE_EDGES + longint'(index) - 1));
      end
      gain = index == 0 ? gain_start_value[index] : gain_start_value[index] + 256;
      if (gain_pulses[one].energy != gain_energy_of(2, gain_pulses[one].long_sum, gain_start_value[index])
          || gain_pulses[two].energy != gain_energy_of(2, gain_pulses[two].long_sum, gain)) begin
        tb_error($sformatf("%s: energies %0d and %0d at load t_d + %0d, G read %0d before the pair",
                           label, gain_pulses[one].energy, gain_pulses[two].energy,
                           load - gain_pulses[one].decide, gain_start_value[index]));
      end
      tb_note($sformatf("%s: load at t_d + %0d, G %0d then %0d, energies %0d and %0d", label,
                        load - gain_pulses[one].decide, gain_start_value[index], gain,
                        gain_pulses[one].energy, gain_pulses[two].energy));
    end
    for (int index = 0; index < 2; index++) begin
      if (gain_start_value[index + 1] != gain_start_value[index] + 512) begin
        tb_error($sformatf("%s: G %0d after the pair read at %0d before it", label,
                           gain_start_value[index + 1], gain_start_value[index]));
      end
    end
    gain_long_reference = 0;
    foreach (gain_pulses[index]) begin
      if (gain_pulses[index].channel == 4) gain_long_reference = gain_pulses[index].long_sum;
    end
    tb_note($sformatf("%s: long sum of a pulse of height %0.0f is %0d", label, GAIN_HEIGHT_HIGH,
                      gain_long_reference));
    if (gain_long_reference < 1000 || gain_long_reference > 30000) begin
      tb_error($sformatf("%s: long sum %0d outside the range the later placements need", label,
                         gain_long_reference));
      gain_long_reference = 4000;
    end
  endtask

  // ==========================================================================
  // Accumulator at +-K, bounds and a lowered M
  // ==========================================================================
  // Windows of 0.6 L_ref +- 0.55 L_ref, where L_ref is the long sum of a high
  // pulse: a low pulse falls in the low window and a high one in the high
  // window for any G / 2^ENERGY_SHIFT between 0.9 and 1.06. Channels with
  // G_0 of 0 or an ENERGY_SHIFT of 31 take their energy from the offset alone.
  task automatic gain_edges_bounds();
    string label;
    int    centre;
    int    half;
    int    low_energy;
    int    high_energy;
    centre      = gain_long_reference * 6 / 10;
    half        = gain_long_reference * 55 / 100;
    low_energy  = centre - half / 2;
    high_energy = centre + half / 2;
    gain_channels(16'h07EB);
    for (int ch = 0; ch < 11; ch++) gain_gates(ch, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_latency_min();
    gain_set_windows(centre, half);
    gain_set_weights(5, 3, 5);

    // M = 200: sequences through +K and -K, and channels 9 and 10 moved far
    label = "gain_edges bounds M 200";
    gain_set(REG_GAIN_STEP, 16 | (200 << 16));
    gain_set_energy(0, 30000, 15, 0);
    gain_set_energy(9, 1000, 10, 0);
    gain_set_energy(10, 1000, 10, 0);
    gain_set(REG_GAIN_CTRL, 'h0601);
    gain_start(label);
    gain_sequence(0, "LHLHHLHHLLHHHHH", 10, 40);
    gain_sequence(9, "LLLLL", 13, 40);
    gain_sequence(10, "HHHHHHHHH", 16, 40);
    samples(40 * 16 + latency / 2 + 100);
    gain_stop(label);
    if (gain_at_plus_k == 0 || gain_at_minus_k == 0) begin
      tb_error($sformatf("%s: A reached +K %0d and -K %0d times", label, gain_at_plus_k,
                         gain_at_minus_k));
    end
    gain_expect_gain(9, 1080, label);
    gain_expect_gain(10, 920, label);

    // M = 3 and S = 2: steps cut short and stopped at both bounds. The
    // GAIN_STEP write keeps every A.
    label = "gain_edges bounds M 3";
    gain_set(REG_GAIN_STEP, 2 | (3 << 16));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) gain_expect(gain_live_addr(ch), {label, ": A kept by GAIN_STEP"});
    gain_set(REG_GAIN_LIMIT, 'hFFFF);
    gain_irq_clear();
    gain_set_energy(1, 1000, 10, 0);
    gain_set_energy(3, 1000, 10, 0);
    gain_set_energy(5, 0, 8, high_energy);
    gain_set_energy(6, GAIN_G_MAX, 31, low_energy);
    gain_set_energy(7, GAIN_G_MAX - 1, 31, low_energy);
    gain_set(REG_GAIN_CTRL, 'h00EA);
    gain_start(label);
    gain_sequence(1, "LLL", 10, 40);
    gain_sequence(3, "HHHHHH", 13, 40);
    gain_sequence(5, "HHHHHH", 16, 40);
    gain_sequence(6, "LLL", 19, 40);
    gain_sequence(7, "LL", 22, 40);
    samples(40 * 7 + latency / 2 + 100);
    gain_stop(label);
    gain_expect_gain(1, 1003, label);
    gain_expect_gain(3, 997, label);
    gain_expect_gain(5, 0, label);
    gain_expect_gain(6, GAIN_G_MAX, label);
    gain_expect_gain(7, GAIN_G_MAX, label);
    gain_cause_expect(IRQ_GAIN_LIMIT, 1'b1, label);
    begin
      int unsigned value;
      gain_read(REG_GAIN_LIMIT, label, value);
      if ((value & 'h00EA) != 'h00EA) tb_error($sformatf("%s: GAIN_LIMIT 0x%04h", label, value));
    end

    // M = 0: G_0 = 0 stepped both ways, and G of channels 9 and 10 outside
    // the new range [1000, 1000] stepped both ways
    label = "gain_edges bounds M 0";
    gain_set(REG_GAIN_STEP, 16 | (0 << 16));
    gain_set(REG_GAIN_LIMIT, 'hFFFF);
    gain_irq_clear();
    gain_set_energy(8, 0, 8, low_energy);
    gain_set(REG_GAIN_CTRL, 'h0720);
    gain_start(label);
    gain_sequence(5, "HHH", 10, 40);
    gain_sequence(8, "LLL", 13, 40);
    gain_sequence(9, "LHH", 16, 40);
    gain_sequence(10, "LHH", 19, 40);
    samples(40 * 6 + latency / 2 + 100);
    gain_stop(label);
    gain_expect_gain(5, 0, label);
    gain_expect_gain(8, 0, label);
    gain_expect_gain(9, 1064, label);
    gain_expect_gain(10, 936, label);
    tb_note($sformatf("gain_edges bounds: A at +K %0d times and at -K %0d times, %0d steps cut short, %0d stopped",
                      gain_at_plus_k, gain_at_minus_k, gain_cut, gain_stopped));
  endtask

  // ==========================================================================
  // Window ends, range ends and the classes that count
  // ==========================================================================
  task automatic gain_edges_windows();
    string label;
    int    ends[6];
    int    planned[6];
    int    gain;
    int    offset;

    // Energies from the offset alone at each window end; channels 6, 7 and 8
    // take neutron, pile-up and saturated decisions in the low window
    label = "gain_edges window ends";
    gain_channels(16'h01FF);
    for (int ch = 0; ch < 7; ch++) gain_gates(ch, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_gates(7, GAIN_GATE0_RESET, GAIN_GATE1_RESET);
    gain_gates(8, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    cm_tb.u_apb.write(ch_reg(6, CH_SCORE_THRESHOLD), GAIN_ALL_NEUTRON);
    gain_latency_min();
    gain_set_windows(4096, 1024);
    gain_set_weights(1, 2, 1000);
    ends    = '{4096 - 1024 - 1, 4096 - 1024, 4096 - 1, 4096, 4096 + 1024 - 1, 4096 + 1024};
    planned = '{0, 3, 3, -6, -6, 0};
    for (int ch = 0; ch < 6; ch++) gain_set_energy(ch, 256, 31, ends[ch]);
    for (int ch = 6; ch < 9; ch++) gain_set_energy(ch, 256, 31, 3500);
    gain_set(REG_GAIN_CTRL, 'h01FF);
    gain_start(label);
    for (int ch = 0; ch < 7; ch++) gain_sequence(ch, "HHH", 10 + 3 * ch, 40);
    for (int index = 0; index < 3; index++) begin
      fire(7, real'(10 + 200 * index), 2000.0, 0);
      fire(7, real'(30 + 200 * index), 1500.0, 0);
      fire(8, real'(12 + 200 * index), 20000.0, 0);
    end
    samples(700 + latency / 2);
    gain_stop(label);
    for (int ch = 0; ch < 6; ch++) gain_expect_accum(ch, planned[ch], $sformatf("%s, energy %0d", label, ends[ch]));
    for (int ch = 6; ch < 9; ch++) gain_expect_accum(ch, 0, label);
    if (gain_records_of(6, int'(CLASS_NEUTRON)) != 3) tb_error($sformatf("%s: channel 6 has %0d neutron records", label, gain_records_of(6, int'(CLASS_NEUTRON))));
    if (gain_records_of(7, int'(CLASS_PILEUP)) == 0) tb_error($sformatf("%s: no pile-up record on channel 7", label));
    if (gain_records_of(8, int'(CLASS_SATURATED)) == 0) tb_error($sformatf("%s: no saturated record on channel 8", label));
    if (gain_records_of(7, int'(CLASS_GAMMA)) + gain_records_of(8, int'(CLASS_GAMMA)) != 0) begin
      tb_error($sformatf("%s: gamma records on the pile-up or saturated channel", label));
    end
    cm_tb.u_apb.write(ch_reg(6, CH_SCORE_THRESHOLD), GAIN_ALL_GAMMA);

    // Four model classes mapped neutron, pile-up, neutron, gamma. Model class
    // 3 has the largest score, so channel 9 decides gamma through the map and
    // channel 10, whose margin passes its threshold, decides neutron.
    label = "gain_edges class map";
    cm_tb.u_apb.write(REG_BASE_SCORE_3, 100);
    cm_tb.u_apb.write(REG_CLASSES, ('b00_01_10_01 << 8) | 4);
    cm_tb.u_apb.write(ch_reg(10, CH_SCORE_THRESHOLD), GAIN_ALL_NEUTRON);
    gain_channels(16'h0600);
    gain_gates(9, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_gates(10, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_latency_min();
    gain_set_energy(9, 256, 31, 3500);
    gain_set_energy(10, 256, 31, 3500);
    gain_set(REG_GAIN_CTRL, 'h0600);
    gain_start(label);
    gain_sequence(9, "HHH", 10, 40);
    gain_sequence(10, "HHH", 13, 40);
    samples(200 + latency / 2);
    gain_stop(label);
    gain_expect_accum(9, 3, label);
    gain_expect_accum(10, 0, label);
    foreach (gain_pulses[index]) begin
      if (gain_pulses[index].channel == 9 && (gain_pulses[index].class_id != int'(CLASS_GAMMA) || gain_pulses[index].model_class != 3)) begin
        tb_error($sformatf("%s: channel 9 record of class %0d, model class %0d", label,
                           gain_pulses[index].class_id, gain_pulses[index].model_class));
      end
    end
    cm_tb.u_apb.write(REG_CLASSES, CLASSES_RESET);
    cm_tb.u_apb.write(REG_BASE_SCORE_3, 0);
    cm_tb.u_apb.write(ch_reg(10, CH_SCORE_THRESHOLD), GAIN_ALL_GAMMA);

    // Low window against -2^20: a negative long sum of a pulse on its own
    // undershoot, times 65,535, saturates at -2^20
    label = "gain_edges range low";
    pg_set(11, "tau_slow", 8.0);
    pg_set(11, "undershoot", 3.0);
    gain_channels(16'h1800);
    gain_gates(11, GAIN_GATE0_LONG, GAIN_GATE1_SHORT);
    gain_gates(12, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_latency_min();
    gain_set(REG_GAIN_STEP, 1 | (0 << 16));
    gain_set_windows(GAIN_ENERGY_LOW + 1024, 1024);
    gain_set_energy(11, GAIN_G_MAX, 0, 0);
    gain_set_energy(12, 0, 0, -32768);
    gain_set(REG_GAIN_CTRL, 'h1800);
    gain_start(label);
    fire(11, 10.0, 2000.0, 0);
    fire(11, 1200.0, 2000.0, 0);
    gain_sequence(12, "HH", 13, 40);
    samples(1500 + latency / 2);
    gain_stop(label);
    gain_expect_accum(11, 2, label);
    gain_expect_accum(12, 0, label);
    foreach (gain_pulses[index]) begin
      if (gain_pulses[index].channel == 11 && (gain_pulses[index].energy != GAIN_ENERGY_LOW || gain_pulses[index].long_sum >= 0)) begin
        tb_error($sformatf("%s: channel 11 record with long %0d and energy %0d, a negative long and -2^20 planned",
                           label, gain_pulses[index].long_sum, gain_pulses[index].energy));
      end
    end
    pg_set(11, "undershoot", 0.0);

    // High window against 2^20 - 1: a saturated energy just past its end, and
    // energies of 2^20 - 2 and 2^20 - 1 placed by GAIN and ENERGY_OFFSET
    label = "gain_edges range high";
    gain_channels(16'hE000);
    for (int ch = 13; ch < 16; ch++) gain_gates(ch, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_latency_min();
    gain_set_windows(GAIN_ENERGY_HIGH - 1024, 1024);
    gain    = (GAIN_ENERGY_HIGH - 1) / gain_long_reference;
    offset  = GAIN_ENERGY_HIGH - 1 - gain * gain_long_reference;
    gain_set_energy(13, GAIN_G_MAX, 0, 0);
    gain_set_energy(14, gain, 0, offset);
    gain_set_energy(15, gain, 0, offset + 1);
    gain_set(REG_GAIN_CTRL, 'hE000);
    gain_start(label);
    for (int ch = 13; ch < 16; ch++) gain_sequence(ch, "HH", 10 + 3 * ch, 40);
    samples(200 + latency / 2);
    gain_stop(label);
    gain_expect_accum(13, 0, label);
    gain_expect_accum(14, -4, label);
    gain_expect_accum(15, 0, label);
    foreach (gain_pulses[index]) begin
      int ch;
      int wanted;
      ch     = gain_pulses[index].channel;
      wanted = ch == 14 ? GAIN_ENERGY_HIGH - 1 : GAIN_ENERGY_HIGH;
      if (gain_pulses[index].energy != wanted) begin
        tb_error($sformatf("%s: channel %0d record with energy %0d, %0d planned", label, ch,
                           gain_pulses[index].energy, wanted));
      end
    end
  endtask
