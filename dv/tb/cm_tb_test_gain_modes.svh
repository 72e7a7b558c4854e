// ============================================================================
// cm_tb_test_gain_modes.svh : gain tracking modes, writes and a bank swap
// ============================================================================

  // ==========================================================================
  // Idle writes against a full accumulator
  // ==========================================================================
  // One run of `count` pulses on each channel of the mask, all in the low window
  task automatic gain_build(input string label, input bit [NUM_CHANNELS-1:0] mask, input int count);
    gain_start(label);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!mask[ch]) continue;
      for (int index = 0; index < count; index++) begin
        fire(ch, real'(10 + 5 * ch + 30 * index), GAIN_HEIGHT_HIGH, 0);
      end
    end
    samples(30 * count + 100 + latency / 2);
    gain_stop(label);
  endtask

  task automatic gain_expect_cleared(input string label);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) gain_expect_accum(ch, 0, label);
  endtask

  task automatic gain_edges_modes();
    string label;
    int    accum;
    int    frozen_gain;
    int    frozen_accum;
    int    gain_start_value[4];
    gain_channels(16'h021F);
    for (int ch = 0; ch < 5; ch++) gain_gates(ch, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_latency_min();
    gain_set_windows(1 << 19, (1 << 19) - 1);
    gain_set_weights(255, 1, GAIN_K_MAX);
    gain_set(REG_GAIN_STEP, 1 | (GAIN_G_MAX << 16));
    for (int ch = 0; ch < 5; ch++) gain_set_energy(ch, 256, 8, 0);

    // Channel 9 keeps the G and A of the bounds test with tracking off
    label = "gain_edges modes frozen";
    gain_set(REG_GAIN_CTRL, 'h001F);
    gain_live(9, label, frozen_gain, frozen_accum);
    gain_start(label);
    for (int ch = 0; ch < 5; ch++) gain_sequence(ch, "HHHHHHHHHHHH", 10 + 5 * ch, 30);
    gain_sequence(9, "LHLH", 40, 60);
    samples(30 * 12 + 100 + latency / 2);
    gain_stop(label);
    gain_expect_gain(9, frozen_gain, label);
    gain_expect_accum(9, frozen_accum, label);
    for (int ch = 0; ch < 5; ch++) gain_expect_accum(ch, 12 * 255, label);

    // GAIN_STEP keeps every A, GAIN_CTRL clears A only on a rising bit
    label = "gain_edges modes GAIN_STEP";
    gain_set(REG_GAIN_STEP, 2 | (GAIN_G_MAX << 16));
    for (int ch = 0; ch < 5; ch++) gain_expect_accum(ch, 12 * 255, label);
    label = "gain_edges modes GAIN_CTRL";
    gain_set(REG_GAIN_CTRL, 'h000F);
    gain_expect_accum(4, 12 * 255, {label, " off"});
    gain_set(REG_GAIN_CTRL, 'h001F);
    gain_expect_accum(4, 0, {label, " on"});
    gain_expect_accum(3, 12 * 255, {label, " on"});

    // CH_ENERGY loads G and clears A
    label = "gain_edges modes CH_ENERGY";
    gain_set_energy(9, 700, 8, 0);
    gain_expect_gain(9, 700, label);
    gain_expect_accum(9, 0, label);

    label = "gain_edges modes GAIN_EDGE";
    gain_set(REG_GAIN_EDGE, (1 << 19) - 1);
    gain_expect_cleared(label);
    gain_build("gain_edges modes refill", 16'h000F, 12);
    label = "gain_edges modes GAIN_HALF";
    gain_set(REG_GAIN_HALF, (1 << 19) - 2);
    gain_expect_cleared(label);
    gain_build("gain_edges modes refill", 16'h000F, 12);
    label = "gain_edges modes GAIN_WEIGHT";
    gain_set(REG_GAIN_WEIGHT, 200 | (1 << 8));
    gain_expect_cleared(label);

    // A of 30,000 and K lowered to 1,000: the run after it steps every fifth
    // gamma, as from A = 0
    gain_build("gain_edges modes fill to 30,000", 16'h000F, 150);
    for (int ch = 0; ch < 4; ch++) gain_expect_accum(ch, 30000, "gain_edges modes fill");
    label = "gain_edges modes GAIN_THRESHOLD";
    gain_set(REG_GAIN_THRESHOLD, 1000);
    gain_expect_cleared(label);
    for (int ch = 0; ch < 4; ch++) gain_live(ch, label, gain_start_value[ch], accum);
    gain_build("gain_edges modes after K lowered", 16'h000F, 12);
    for (int ch = 0; ch < 4; ch++) begin
      gain_expect_gain(ch, gain_start_value[ch] + 2 * 2, "gain_edges modes after K lowered");
      gain_expect_accum(ch, 400, "gain_edges modes after K lowered");
    end
  endtask

  // ==========================================================================
  // Adjacent decisions across a bank swap
  // ==========================================================================
  // Bank 0 holds 64 trees and bank 1 one tree. Every channel triggers at
  // edge P, so the odd channels hold one edge before the even ones, channel 1
  // starts first after channel 0's calibration pulse and the round robin
  // takes channel 0 last, 960 edges after it held. Channel 0's next trigger,
  // one dead time later on bank 1, issues as soon as it is held.
  task automatic gain_edges_swap();
    string       label;
    int unsigned dead;
    longint      first;
    longint      second;
    int          one;
    int          two;
    label = "gain_edges swap";
    gain_channels('1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) gain_gates(ch, GAIN_GATE0_RESET, GAIN_GATE1_RESET);
    cm_tb.u_apb.write(REG_BANK_SEL, 0);
    load_model("model_random_T64.apb");
    bank_trees[0]      = tree_count;
    gain_bank_trees[0] = tree_count;
    gain_thresholds(GAIN_ALL_GAMMA);
    load_bank(1, "model_random_T1.apb", 1'b0);
    gain_bank_trees[1] = bank_trees[1];
    gain_thresholds(GAIN_ALL_GAMMA);
    cm_tb.u_apb.write(REG_BANK_SEL, 0);
    gain_latency_min();
    cm_tb.u_apb.read_ok(ch_reg(0, CH_DEAD_TIME_EFF), dead);
    tb_note($sformatf("%s: T_b %0d and %0d, L %0d, DT %0d samples", label, gain_bank_trees[0],
                      gain_bank_trees[1], latency, dead));
    gain_set_windows(1 << 19, (1 << 19) - 1);
    gain_set_weights(2, 2, 3);
    gain_set(REG_GAIN_STEP, 16 | (GAIN_G_MAX << 16));
    gain_set_energy(0, 256, 8, 0);
    gain_set(REG_GAIN_CTRL, 'h0001);
    gain_start(label);

    // The calibration pulse leaves A at 2 and the round robin after channel 0
    gain_calibrate(0, GAIN_HEIGHT_HIGH, label);
    samples(300);
    for (int ch = 1; ch < NUM_CHANNELS; ch++) gain_trigger_offset[ch] = gain_trigger_offset[0];
    first  = gain_port_edge(0, tb_edge + 400);
    second = first + 2 * longint'(dead);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) gain_fire_at(ch, first, GAIN_HEIGHT_HIGH);
    arm_swap(first + 600);
    gain_fire_at(0, second, GAIN_HEIGHT_HIGH);
    wait_swap(label);
    gain_wait_until(second + longint'(latency) + 300);
    wait_drained(label);
    gain_stop(label);

    one = gain_find(0, first);
    two = gain_find(0, second);
    if (one < 0 || two < 0) begin
      tb_error($sformatf("%s: no records of channel 0 at triggers %0d and %0d", label, first, second));
      return;
    end
    tb_note($sformatf("%s: channel 0 on banks %0d and %0d, held at %0d and %0d, issued at %0d and %0d, t_d %0d and %0d",
                      label, gain_pulses[one].bank, gain_pulses[two].bank, gain_pulses[one].hold,
                      gain_pulses[two].hold, gain_pulses[one].issue, gain_pulses[two].issue,
                      gain_pulses[one].decide, gain_pulses[two].decide));
    if (gain_pulses[one].bank != 0 || gain_pulses[two].bank != 1) begin
      tb_error($sformatf("%s: the pulses ran on banks %0d and %0d", label, gain_pulses[one].bank,
                         gain_pulses[two].bank));
    end
    if (gain_pulses[two].decide != gain_pulses[one].decide + 1) begin
      tb_error($sformatf("%s: decisions at t_d %0d and %0d are not adjacent", label,
                         gain_pulses[one].decide, gain_pulses[two].decide));
    end
    gain_expect_gain(0, 256 + 2 * 16, label);
    gain_expect_accum(0, 0, label);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic gain_edges();
    gain_test_begin();
    gain_edges_load();
    gain_edges_bounds();
    gain_edges_windows();
    gain_edges_modes();
    gain_edges_swap();
    tb_note($sformatf("gain_edges: %0d energies checked, %0d decisions counted, A at +K %0d and -K %0d times, %0d steps cut short and %0d stopped",
                      gain_energies_checked, gain_counted, gain_at_plus_k, gain_at_minus_k,
                      gain_cut, gain_stopped));
    if (gain_cut == 0 || gain_stopped == 0) tb_error("gain_edges: no step cut short or stopped");
  endtask
