// ============================================================================
// cm_tb_test_tof_saturation.svh : time-of-flight ages, saturation and reset
// ============================================================================

  // ==========================================================================
  // Stored events past the reach
  // ==========================================================================
  // Slow rises with a late CFD level on channel 0 and an early one on
  // channel 1 put channel 1's crossing some tens of units before channel
  // 0's, so a stop on 1 more than 2,048 edges after a start on 0 still lies
  // inside a window ending at +16,384 units, and slot 1 takes the same pair
  // with the roles swapped. Channel 2 then stops exactly the unit's drop age
  // after a start on 0, and a stop on 1 one turn of the 16-bit time after a
  // start on 0 would fall inside slot 3's window if the start were kept.
  task automatic tof_ages();
    longint difference;
    longint reach;
    longint drop;
    longint alias_flight;
    longint start_edge;
    longint stop_edge;
    longint drop_edge;
    longint alias_edge;
    string  label;
    label = "tof_ages";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    pg_set(-1, "tau_rise", 2.0);
    pg_set(-1, "tau_fast", 6.0);
    pg_set(-1, "slow_gamma", 0.0);
    pg_set(-1, "slow_neutron", 0.0);
    enable_channels(16'h0007);
    cm_tb.u_apb.write(ch_reg(0, CH_GATE1), 'hF000_1810);
    cm_tb.u_apb.write(ch_reg(1, CH_GATE1), 'h1000_1810);
    tof_block_begin("model_one_tree.apb", "", 16'hAAAA, 0, 1'b0);
    tof_calibrate(16'h0007, 2000.0, label);
    if (tof_parity(2) != tof_parity(0)) tb_error($sformatf("%s: channels 0 and 2 strobe on edges of different parity", label));

    // Largest age of the stop that keeps T inside the window
    difference = longint'(tof_std_fine[1]) - longint'(tof_std_fine[0]);
    reach      = (TOF_WINDOW_REACH - 1 - difference) / 8;
    if ((reach & 1) != (longint'(tof_parity(1)) ^ longint'(tof_parity(0)))) reach--;
    drop = longint'(TOF_DROP_AGE);
    tb_note($sformatf("%s: fine fields %0d and %0d, stop %0d edges after the start at T %0d units",
                      label, tof_std_fine[0], tof_std_fine[1], reach, 8 * reach + difference));
    if (reach <= TOF_WINDOW_REACH / 8) begin
      tb_error($sformatf("%s: fine fields %0d and %0d are too close for a pair past the reach", label,
                         tof_std_fine[0], tof_std_fine[1]));
    end

    tof_plan_slot   = '{default: tof_slot_word(0, 1, 'hF, 'hF, 1'b0)};
    tof_plan_window = '{default: 0};
    tof_plan_slot[0]   = tof_slot_word(0, 1, 'hF, 'hF, 1'b1);
    tof_plan_window[0] = tof_window_word(0, 7);
    tof_plan_slot[1]   = tof_slot_word(1, 0, 'hF, 'hF, 1'b1);
    tof_plan_window[1] = tof_window_word(-TOF_WINDOW_REACH, 7);
    tof_plan_slot[2]   = tof_slot_word(0, 2, 'hF, 'hF, 1'b1);
    tof_plan_window[2] = tof_window_word(0, 7);
    tof_plan_slot[3]   = tof_slot_word(0, 1, 'hF, 'hF, 1'b1);
    tof_plan_window[3] = tof_window_word(-1024, 4);
    tof_plan_slot[4]   = tof_slot_word(2, 0, 'hF, 'hF, 1'b1);
    tof_plan_window[4] = tof_window_word(-TOF_WINDOW_REACH, 7);
    tof_phase_begin(label);

    // Past the reach, at the drop age, and one turn of the 16-bit time
    start_edge = tof_align(0, tof_ahead(200));
    stop_edge  = start_edge + reach;
    drop_edge  = tof_align(0, stop_edge + 2400);
    alias_edge = tof_align(0, drop_edge + drop + 2400);
    alias_flight = 8 * (tof_align(1, alias_edge + 8192) - alias_edge) + difference;
    tof_strobe_at(0, start_edge, 2000.0);
    tof_strobe_at(1, stop_edge, 2000.0);
    tof_strobe_at(0, drop_edge, 2000.0);
    tof_strobe_at(2, drop_edge + drop, 2000.0);
    tof_strobe_at(0, alias_edge, 2000.0);
    tof_strobe_at(1, tof_align(1, alias_edge + 8192), 2000.0);
    tb_note($sformatf("%s: starts at edges %0d, %0d and %0d; the last stop at T %0d units, %0d in 16 bits",
                      label, start_edge, drop_edge, alias_edge, alias_flight,
                      longint'($signed(16'(alias_flight)))));
    tof_phase_end(label, tof_align(1, alias_edge + 8192));
    tof_expect_sum(label, 0, 1);
    tof_expect_bin(label, 0, 8 * reach + difference, 1);
    tof_expect_sum(label, 1, 1);
    tof_expect_bin(label, 1, -8 * reach - difference, 1);
    for (int s = 2; s <= 4; s++) tof_expect_sum(label, s, 0);
    stop_run(label, 1'b0);
  endtask

  // ==========================================================================
  // Saturation
  // ==========================================================================
  // A bin is brought close to 2^32 - 1 in the block's bin memory and in the
  // model, because 2^32 pairs would take far longer than any run. The unit
  // must be IDLE.
  task automatic tof_preset(input int s, input int bin, input int unsigned value);
    @(posedge cm_tb.clk);
    #(AT_HOST);
`ifdef GATE_LEVEL
    tb_error("time-of-flight presets need the RTL");
`elsif MACRO_RAMS
    tb_error("time-of-flight presets need the RAM model of the simulation build");
`else
    /* verilator lint_off WIDTH */
    case (s)
      0: cm_tb.u_dut.u_tof.g_slot[0].u_slot.u_bins.u_ram.memory_q[bin] = value;
      1: cm_tb.u_dut.u_tof.g_slot[1].u_slot.u_bins.u_ram.memory_q[bin] = value;
      2: cm_tb.u_dut.u_tof.g_slot[2].u_slot.u_bins.u_ram.memory_q[bin] = value;
      3: cm_tb.u_dut.u_tof.g_slot[3].u_slot.u_bins.u_ram.memory_q[bin] = value;
      4: cm_tb.u_dut.u_tof.g_slot[4].u_slot.u_bins.u_ram.memory_q[bin] = value;
      5: cm_tb.u_dut.u_tof.g_slot[5].u_slot.u_bins.u_ram.memory_q[bin] = value;
      6: cm_tb.u_dut.u_tof.g_slot[6].u_slot.u_bins.u_ram.memory_q[bin] = value;
      default: cm_tb.u_dut.u_tof.g_slot[7].u_slot.u_bins.u_ram.memory_q[bin] = value;
    endcase
    /* verilator lint_on WIDTH */
`endif
    cm_tof_preset(s, bin, value);
  endtask

  // One pair on every slot with channel 0 as start and 1 as stop: start at
  // `edge_k`, stop on the next edge
  task automatic tof_saturation_shot(input longint edge_k);
    tof_strobe_at(0, edge_k, 2000.0);
    tof_strobe_at(1, edge_k + 1, 2000.0);
  endtask

  task automatic tof_saturation();
    int unsigned dead;
    int unsigned value;
    longint      flight;
    longint      edge_k;
    string       label;
    label = "tof_saturation";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    tof_short_pulses();
    enable_channels(16'h000F);
    tof_block_begin("model_one_tree.apb", "", 16'hAAAA, 0, 1'b0);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_DEAD_TIME_EFF), dead);
    tof_calibrate(16'h000F, 2000.0, label);
    flight = 8 + (longint'(tof_std_fine[1]) - longint'(tof_std_fine[0]));

    // Slots 0 to 3 bin the pair in bin 64; slot 3's bin 127 is full and never hit
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_plan_slot[s]   = tof_slot_word(0, 1, 'hF, 'hF, s < 4);
      tof_plan_window[s] = tof_window_word(flight - 64, 0);
    end
    tof_clear(label);
    for (int s = 0; s < TOF_SLOTS; s++) tof_set_slot(s, tof_plan_slot[s], tof_plan_window[s], label);
    tof_own_valid = 1'b0;
    tof_preset(0, 64, TOF_FULL - 2);
    tof_preset(1, 64, TOF_FULL - 7);
    tof_preset(3, 127, TOF_FULL);
    tof_compare({label, " presets"});
    tof_expect_bin(label, 0, flight, longint'(TOF_FULL) - 2);
    tof_expect_bin(label, 3, flight + 63, longint'(TOF_FULL));

    // Two pairs bring slot 0 exactly to 2^32 - 1, which is no saturation
    tof_enable(label);
    edge_k = tof_align(0, tof_ahead(200));
    tof_saturation_shot(edge_k);
    tof_saturation_shot(edge_k + 2 * dead);
    tof_wait_strobes(edge_k + 2 * dead + TOF_SATURATE_EDGES + 8);
    tof_status(label, value);
    if (value[TOF_ST_SATURATED]) tb_error($sformatf("%s: SATURATED set by a bin that reached 2^32 - 1 exactly", label));

    // The third passes it: SATURATED is clear before its stop, either way in
    // the 8 edges from it and set after
    edge_k = tof_align(0, tof_ahead(200));
    tof_saturation_shot(edge_k);
    tof_read_at(REG_TOF_STATUS, edge_k - 8, {label, " before the third pair"}, value);
    if (tof_op_done >= edge_k + 1) tb_error($sformatf("%s: status read ran to edge %0d", label, tof_op_done));
    if (value[TOF_ST_SATURATED]) tb_error($sformatf("%s: SATURATED set before the pair that passes 2^32 - 1", label));
    tof_read_at(REG_TOF_STATUS, edge_k + 2, {label, " within 8 edges of the third pair"}, value);
    tb_note($sformatf("%s: TOF_STATUS 0x%08h over edges %0d to %0d, the stop at %0d", label, value,
                      tof_op_setup, tof_op_done, edge_k + 1));
    tof_read_at(REG_TOF_STATUS, edge_k + 1 + TOF_SATURATE_EDGES, {label, " after the third pair"}, value);
    if (!value[TOF_ST_SATURATED]) begin
      tb_error($sformatf("%s: SATURATED clear in TOF_STATUS read from edge %0d, 8 edges after the stop at %0d",
                         label, tof_op_setup, edge_k + 1));
    end
    edge_k = tof_align(0, tof_ahead(200));
    for (int index = 0; index < 5; index++) tof_saturation_shot(edge_k + 2 * longint'(dead) * index);
    tof_phase_end(label, edge_k + 2 * longint'(dead) * 4 + 1);
    tof_status(label, value);
    if (!value[TOF_ST_SATURATED]) tb_error($sformatf("%s: SATURATED clear at the end", label));
    tof_expect_bin(label, 0, flight, longint'(TOF_FULL));
    tof_expect_bin(label, 1, flight, longint'(TOF_FULL));
    tof_expect_bin(label, 2, flight, 8);
    tof_expect_bin(label, 3, flight, 8);
    tof_expect_bin(label, 3, flight + 63, longint'(TOF_FULL));
    tb_note($sformatf("%s: slot 0 bin 64 0x%08h, slot 1 0x%08h, slot 2 %0d, slot 3 bin 127 0x%08h",
                      label, tof_last[0][64], tof_last[1][64], tof_last[2][64], tof_last[3][127]));

    // A clear zeroes every bin and SATURATED, and counting starts again
    tof_clear({label, " clear"});
    tof_status({label, " clear"}, value);
    if (value != 0) tb_error($sformatf("%s: TOF_STATUS 0x%08h after a clear", label, value));
    tof_own_valid = 1'b1;
    tof_own_clear();
    tof_compare({label, " cleared"});
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum({label, " cleared"}, s, 0);
    tof_enable(label);
    edge_k = tof_align(0, tof_ahead(200));
    tof_saturation_shot(edge_k);
    tof_saturation_shot(edge_k + 2 * dead);
    tof_phase_end({label, " after the clear"}, edge_k + 2 * dead + 1);
    for (int s = 0; s < 4; s++) tof_expect_bin({label, " after the clear"}, s, flight, 2);
    host_stop();
    stop_run(label, 1'b0);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Pairing turned on as soon as the reset sweep ends, before the block is
  // idle, then random pulses on channels 0 to 7
  task automatic tof_reset_pairing(input string label);
    tof_wait_idle(label);
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_set_slot(s, tof_slot_word(s, (s + 3) % 8, 'hF, 'hF, s < 6),
                   tof_window_word(-1024 << (s % 3), 4 + s % 3), label);
    end
    tof_enable(label);
    tb_note($sformatf("%s: pairing from edge %0d", label, tof_pair_first));
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h00FF);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 40, 40, 20);
    tof_start_run(label);
    host_start(6000);
    samples(80);
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 400.0e3);
    cycles(20000);
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 300);
    host_stop();
    stop_run(label, 1'b0);
    tof_disable(label);
    tof_compare(label);
  endtask

  task automatic tof_reset();
    int unsigned value;
    string       label;
    label = "tof_reset";
    tof_active = 1'b1;

    // From the start state of the simulator
    tof_sweep_after_reset({label, " first"});
    tof_reset_pairing({label, " pairing after the first reset"});

    // Reset under traffic while PAIRING
    tof_clear(label);
    tof_enable(label);
    tof_start_run(label);
    for (int ch = 0; ch < 4; ch++) pg_set(ch, "rate_cps", 2.0e6);
    cycles(6000);
    while (cm_tb.u_axi.beat == 0) @(posedge cm_tb.clk);
    tb_note($sformatf("%s: reset at edge %0d while PAIRING, with %0d bursts accepted, beat %0d", label,
                      tb_edge, cm_tb.u_axi.bursts, cm_tb.u_axi.beat));
    cm_tb.u_adc.drive_in_reset = 1'b1;
    cm_tb.apply_reset(40);
    cm_tb.u_adc.drive_in_reset = 1'b0;
    pg_set(-1, "rate_cps", 0.0);
    tof_sweep_after_reset({label, " under traffic"});
    tof_read(REG_TOF_CTRL, {label, " after the reset"}, value);
    if (value != 0) tb_error($sformatf("%s: TOF_CTRL 0x%08h after a reset while PAIRING", label, value));
    tof_compare({label, " after the reset"});
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum({label, " after the reset"}, s, 0);
    tof_reset_pairing({label, " pairing after the reset under traffic"});
  endtask
