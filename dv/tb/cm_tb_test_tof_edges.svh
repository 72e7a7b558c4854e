// ============================================================================
// cm_tb_test_tof_edges.svh : time-of-flight edges and release bursts
// ============================================================================

  // ==========================================================================
  // Window ends and bin edges
  // ==========================================================================
  // One start on channel 0 and one stop on channel 1 per phase, and eight
  // windows placed around its T. With stop - start = T the pair lies on the
  // planned edge of each window.
  task automatic tof_window_phase(input string label, input longint distance);
    longint start_edge;
    longint stop_edge;
    longint flight;
    longint planned[TOF_SLOTS];
    int     shifts[TOF_SLOTS];
    longint lows[TOF_SLOTS];
    flight = 8 * distance + (longint'(tof_std_fine[1]) - longint'(tof_std_fine[0]));
    if (flight > 0) begin
      // T0 positive, the upper end of a W = 7 window, bin edges at W = 3
      shifts = '{0, 0, 0, 0, 7, 7, 3, 3};
      lows   = '{flight, flight + 1, flight - 127, flight - 128, flight - 16383, flight - 16384,
                 flight - 8 * 50, flight - 8 * 50 + 1};
      planned = '{1, 0, 1, 0, 1, 0, 1, 1};
    end else begin
      // T0 negative, the lower end of a W = 7 window, bin edges at W = 5
      shifts = '{7, 7, 0, 0, 0, 0, 5, 5};
      lows   = '{flight, flight + 1, flight, flight + 1, flight - 127, flight - 128,
                 flight - 32 * 77, flight - 32 * 77 + 1};
      planned = '{1, 0, 1, 0, 1, 0, 1, 1};
    end
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_plan_slot[s]   = tof_slot_word(0, 1, 'hF, 'hF, 1'b1);
      tof_plan_window[s] = tof_window_word(lows[s], shifts[s]);
    end
    tof_phase_begin(label);
    start_edge = tof_align(0, tof_ahead(200) + (distance < 0 ? -distance : 0));
    stop_edge  = start_edge + distance;
    if ((stop_edge & 1) != longint'(tof_parity(1))) tb_error($sformatf("%s: stop edge %0d has the other parity", label, stop_edge));
    tb_note($sformatf("%s: start at edge %0d, stop at %0d, T %0d units", label, start_edge, stop_edge, flight));
    tof_strobe_at(0, start_edge, 2000.0);
    tof_strobe_at(1, stop_edge, 2000.0);
    tof_phase_end(label, start_edge > stop_edge ? start_edge : stop_edge);
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_expect_sum(label, s, planned[s]);
      tof_expect_bin(label, s, flight, planned[s]);
    end
  endtask

  // ==========================================================================
  // Same-edge pairs
  // ==========================================================================
  // Channels 8, 10 and 12 take different CFD fractions, so pairs on one edge
  // have T of either sign. Channel 6 also strobes one dead time before, and
  // that event pairs with nothing.
  task automatic tof_same_edge(input string label, input longint dead);
    longint edge_k;
    int     starts[TOF_SLOTS] = '{2, 8, 8, 10, 12, 8, 2, 6};
    int     stops[TOF_SLOTS]  = '{4, 6, 10, 8, 10, 12, 6, 2};
    int     shifts[TOF_SLOTS] = '{0, 0, 0, 0, 1, 2, 0, 0};
    bit     signs[2];
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_plan_slot[s]   = tof_slot_word(starts[s], stops[s], 'hF, 'hF, 1'b1);
      tof_plan_window[s] = tof_window_word(-(longint'(64) << shifts[s]), shifts[s]);
    end
    tof_phase_begin(label);
    edge_k = tof_align(2, tof_ahead(200) + 2 * dead);
    tof_strobe_at(6, edge_k - 2 * dead, 2000.0);
    for (int ch = 2; ch <= 12; ch += 2) tof_strobe_at(ch, edge_k, 2000.0);
    tof_phase_end(label, edge_k);
    signs = '{1'b0, 1'b0};
    for (int s = 0; s < TOF_SLOTS; s++) begin
      longint flight;
      flight = longint'(tof_std_fine[stops[s]]) - longint'(tof_std_fine[starts[s]]);
      if (flight > 0) signs[0] = 1'b1;
      if (flight < 0) signs[1] = 1'b1;
      tof_expect_sum(label, s, 1);
      tof_expect_bin(label, s, flight, 1);
    end
    if (!signs[0] || !signs[1]) tb_error($sformatf("%s: same-edge pairs of one sign only", label));
  endtask

  // ==========================================================================
  // Class masks and a disabled slot
  // ==========================================================================
  // Channel 4 takes a saturated pulse on the start edge
  task automatic tof_class_masks(input string label);
    longint start_edge;
    longint stop_edge;
    int     standard;
    int     fine;
    int     class_id;
    longint edge_k;
    int     counts[TOF_SLOTS] = '{1, 0, 0, 0, 0, 1, 0, 1};
    standard = 1 << tof_std_class[0];
    tof_plan_slot[0] = tof_slot_word(0, 1, standard, 1 << tof_std_class[1], 1'b1);
    tof_plan_slot[1] = tof_slot_word(0, 1, 'hF & ~standard, 'hF, 1'b1);
    tof_plan_slot[2] = tof_slot_word(0, 1, 'hF, 'hF & ~(1 << tof_std_class[1]), 1'b1);
    tof_plan_slot[3] = tof_slot_word(0, 1, 'hF, 'hF, 1'b0);
    tof_plan_slot[4] = tof_slot_word(0, 1, 0, 0, 1'b1);
    tof_plan_slot[5] = tof_slot_word(4, 1, 1 << CLASS_SATURATED, 'hF, 1'b1);
    tof_plan_slot[6] = tof_slot_word(4, 1, 'h7, 'hF, 1'b1);
    tof_plan_slot[7] = tof_slot_word(1, 0, 'hF, 'hF, 1'b1);
    for (int s = 0; s < TOF_SLOTS; s++) tof_plan_window[s] = tof_window_word(-1024, 4);
    tof_phase_begin(label);
    start_edge = tof_align(0, tof_ahead(200));
    stop_edge  = start_edge + 25;
    tof_strobe_at(0, start_edge, 2000.0);
    tof_strobe_at(1, stop_edge, 2000.0);
    tof_strobe_at(4, tof_align(4, start_edge), 20000.0);
    tof_phase_end(label, stop_edge + 4);
    if (tof_event_on(4, start_edge - 8, class_id, fine, edge_k) != 0) begin
      tb_note($sformatf("%s: channel 4 strobes class %0d at edge %0d", label, class_id, edge_k));
    end
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum(label, s, longint'(counts[s]));
    tof_expect_bin(label, 0, 8 * 25 + (longint'(tof_std_fine[1]) - longint'(tof_std_fine[0])), 1);
    tof_expect_bin(label, 7, -8 * 25 + (longint'(tof_std_fine[0]) - longint'(tof_std_fine[1])), 1);
  endtask

  // ==========================================================================
  // The exactly-once bound
  // ==========================================================================
  // E = 8 (2 DT - 1) - S. Windows end just inside and just beyond +-E. A start
  // with a second start one dead time later and a stop on the next edge gives
  // the pair of finding 26 of the Comrie-PSD Design Review, which must not be
  // counted; the mirror image does the same for stops.
  task automatic tof_bound(input string label, input longint dead, input longint spread);
    longint bound;
    longint base;
    longint gap;
    longint gap_back;
    longint difference;
    longint edge_k;
    bound      = 8 * (2 * dead - 1) - spread;
    difference = (longint'(tof_std_fine[1]) - longint'(tof_std_fine[0]));
    gap        = (bound - 1 - difference) / 8;
    gap_back   = (bound - 1 + difference) / 8;
    if ((gap & 1) == 0) gap--;
    if ((gap_back & 1) == 0) gap_back--;
    tb_note($sformatf("%s: DT %0d, S %0d, E %0d units; single pairs at T %0d and %0d", label, dead,
                      spread, bound, 8 * gap + difference, -8 * gap_back + difference));
    for (int s = 0; s < TOF_SLOTS; s++) tof_plan_slot[s] = tof_slot_word(0, 1, 'hF, 'hF, 1'b1);
    tof_plan_slot[7]   = tof_slot_word(1, 0, 'hF, 'hF, 1'b1);
    tof_plan_window[0] = tof_window_word(bound - 1024, 3);
    tof_plan_window[1] = tof_window_word(bound + 1 - 1024, 3);
    tof_plan_window[2] = tof_window_word(-bound + 1, 3);
    tof_plan_window[3] = tof_window_word(-bound, 3);
    tof_plan_window[4] = tof_window_word(-256, 4);
    tof_plan_window[5] = tof_window_word(-1792, 4);
    tof_plan_window[6] = tof_window_word(-8192, 7);
    tof_plan_window[7] = tof_window_word(bound - 1024, 3);
    tof_phase_begin(label);

    // Single pairs at T just inside the bound, either sign
    base = tof_align(0, tof_ahead(200));
    tof_strobe_at(0, base, 2000.0);
    tof_strobe_at(1, base + gap, 2000.0);
    edge_k = base + 2400;
    tof_strobe_at(1, edge_k + 1, 2000.0);
    tof_strobe_at(0, edge_k + 1 + gap_back, 2000.0);

    // Start, start one dead time later, stop on the next edge
    edge_k += 2400;
    tof_strobe_at(0, edge_k, 2000.0);
    tof_strobe_at(0, edge_k + 2 * dead, 2000.0);
    tof_strobe_at(1, edge_k + 2 * dead + 1, 2000.0);

    // Stop, stop one dead time later, start on the next edge
    edge_k += 2400;
    tof_strobe_at(1, edge_k + 1, 2000.0);
    tof_strobe_at(1, edge_k + 1 + 2 * dead, 2000.0);
    tof_strobe_at(0, edge_k + 2 + 2 * dead, 2000.0);
    tof_phase_end(label, edge_k + 2 + 2 * dead);

    // The earlier start and the stop are 2 DT + 1 edges apart, inside the
    // wide windows of slots 4 and 6 but beyond the bound
    tof_expect_bin(label, 4, 8 * (2 * dead + 1) + difference, 0);
    tof_expect_bin(label, 5, -8 * (2 * dead + 1) + difference, 0);
    tof_expect_bin(label, 4, 8 + difference, 1);
    tof_expect_bin(label, 4, -8 + difference, 1);
    tof_expect_bin(label, 0, 8 * gap + difference, 1);
    tof_expect_bin(label, 2, -8 * gap_back + difference, 1);
    tof_expect_sum(label, 6, 4);
  endtask

  // ==========================================================================
  // ENABLE's exact edges
  // ==========================================================================
  // ENABLE = 1 completes at x and ENABLE = 0 at y. Strobes at x are not
  // events and at x + 1 are; strobes at y are events and at y + 1 are not.
  // Twelve channels take one role each, eight of them strobing on edges of
  // the parity of x and four on the others.
  task automatic tof_enable_edges(input string label);
    int     same[$];
    int     other[$];
    int     counts[TOF_SLOTS] = '{0, 1, 0, 1, 1, 0, 1, 0};
    longint x;
    longint y;
    longint write_latency;
    int     unused;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (tof_parity(ch) == 0) same.push_back(ch);
      else other.push_back(ch);
    end

    // Slots 0 to 3 around x, 4 to 7 around y
    tof_plan_slot[0] = tof_slot_word(same[0], same[1], 'hF, 'hF, 1'b1);
    tof_plan_slot[1] = tof_slot_word(other[0], same[1], 'hF, 'hF, 1'b1);
    tof_plan_slot[2] = tof_slot_word(same[3], same[2], 'hF, 'hF, 1'b1);
    tof_plan_slot[3] = tof_slot_word(same[3], other[1], 'hF, 'hF, 1'b1);
    tof_plan_slot[4] = tof_slot_word(same[4], same[5], 'hF, 'hF, 1'b1);
    tof_plan_slot[5] = tof_slot_word(same[4], other[2], 'hF, 'hF, 1'b1);
    tof_plan_slot[6] = tof_slot_word(same[7], same[6], 'hF, 'hF, 1'b1);
    tof_plan_slot[7] = tof_slot_word(other[3], same[6], 'hF, 'hF, 1'b1);
    for (int s = 0; s < TOF_SLOTS; s++) tof_plan_window[s] = tof_window_word(-1024, 4);
    tof_clear(label);
    for (int s = 0; s < TOF_SLOTS; s++) tof_set_slot(s, tof_plan_slot[s], tof_plan_window[s], label);

    // Write latency of TOF_CTRL, from a write that changes nothing
    tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, {label, ": ENABLE 0 while IDLE"});
    write_latency = tof_op_done - tof_op_setup;
    x = tof_ahead(400);
    if ((x & 1) != 0) x++;
    y = x + 300;

    tof_strobe_at(same[0], x, 2000.0);
    tof_strobe_at(other[0], x + 1, 2000.0);
    tof_strobe_at(same[1], x + 40, 2000.0);
    tof_strobe_at(same[2], x, 2000.0);
    tof_strobe_at(other[1], x + 1, 2000.0);
    tof_strobe_at(same[3], x + 60, 2000.0);
    tof_strobe_at(same[4], y - 40, 2000.0);
    tof_strobe_at(same[5], y, 2000.0);
    tof_strobe_at(other[2], y + 1, 2000.0);
    tof_strobe_at(same[6], y - 50, 2000.0);
    tof_strobe_at(same[7], y, 2000.0);
    tof_strobe_at(other[3], y + 1, 2000.0);

    tof_write_at(REG_TOF_CTRL, TOF_ENABLE, x - write_latency, TOF_ACCEPT, {label, ": ENABLE at x"});
    if (tof_op_done != x) tb_error($sformatf("%s: ENABLE completed at edge %0d, planned %0d", label, tof_op_done, x));
    tof_write_at(REG_TOF_CTRL, 0, y - write_latency, TOF_ACCEPT, {label, ": ENABLE 0 at y"});
    if (tof_op_done != y) tb_error($sformatf("%s: ENABLE 0 completed at edge %0d, planned %0d", label, tof_op_done, y));
    tof_wait_strobes(y + 1);
    tof_compare(label);
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum(label, s, longint'(counts[s]));
    tb_note($sformatf("%s: ENABLE at edge %0d, cleared at %0d, write latency %0d", label, x, y, write_latency));
  endtask

  // ==========================================================================
  // Traffic across a bank swap and a sync load
  // ==========================================================================
  // Random pulses on channels 0 to 7 paired both ways round by slots 0 to 6.
  // The model follows the new bank's classes, and the testbench's own count,
  // made on cycle numbers, shows that the sync load moves no T. Slot 7 takes
  // one pair of channels 8 and 9 whose triggers lie on either side of the
  // edge at which TS is loaded.
  task automatic tof_traffic_phase(input string label);
    longint flight;
    longint load_edge;
    longint start_edge;
    flight = 8 * 41 + (longint'(tof_std_fine[9]) - longint'(tof_std_fine[8]));
    for (int s = 0; s < TOF_SLOTS; s++) begin
      int start;
      int stop;
      start = s < 4 ? 2 * s : 2 * (s - 4) + 1;
      stop  = s < 4 ? 2 * s + 1 : 2 * (s - 4);
      tof_plan_slot[s]   = tof_slot_word(start, stop, 'hF, 'hF, 1'b1);
      tof_plan_window[s] = tof_window_word(s % 2 == 0 ? -4096 : -1024, s % 2 == 0 ? 6 : 4);
    end
    tof_plan_slot[7]   = tof_slot_word(8, 9, 'hF, 'hF, 1'b1);
    tof_plan_window[7] = tof_window_word(flight - 64, 0);
    tof_phase_begin(label);
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 400.0e3);
    cycles(6000);
    arm_swap(tb_edge + SWAP_MARGIN);
    wait_swap(label);
    wait_drained(label);
    cycles(3000);
    cm_tb.u_apb.write(REG_SYNC_LO, 'h7654_3210);
    cm_tb.u_apb.write(REG_SYNC_HI, 'h0000_00FE);

    // sync_i is sampled high two edges after the call and TS loaded four
    // edges later
    @(posedge cm_tb.clk);
    #(AT_HOST);
    load_edge  = tb_edge + 400 + 2 + 4;
    start_edge = load_edge - 20;
    if ((start_edge - longint'(cm_tb.u_adc.phase[8])) % 2 != 0) start_edge--;
    tof_fire_at(8, start_edge, 2000.0, 0.0);
    tof_fire_at(9, start_edge + 41, 2000.0, 0.0);
    while (tb_edge < load_edge - 6) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
    cm_tb.pulse_sync(3);
    tb_note($sformatf("%s: TS loaded at edge %0d, triggers of the pair at %0d and %0d (T %0d units)",
                      label, load_edge, start_edge, start_edge + 41, flight));
    cycles(6000);
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 300);
    tof_phase_end(label, tb_edge);
    tof_expect_sum(label, 7, 1);
    tof_expect_bin(label, 7, flight, 1);
  endtask

  // ==========================================================================
  // Pairing across two runs with L changed between them
  // ==========================================================================
  // Finding 23 of the Comrie-PSD Design Review: a start released at the end of
  // a run at L = 4,095 and a stop early in the next run at L = 400 would pair
  // inside a W = 7 window. The run start between them empties the stored
  // events. The stop must come within 2,048 edges of the start, or the pair
  // would fall outside every window anyway.
  task automatic tof_two_runs(input string label);
    longint start_edge;
    longint stop_edge;
    longint run_edge;
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_plan_slot[s]   = tof_slot_word(s < 2 ? s : 2, s < 2 ? 1 - s : 3, 'hF, 'hF, s < 4);
      tof_plan_window[s] = tof_window_word(s == 1 ? -16384 : 0, 7);
    end
    stop_run({label, " first run"}, 1'b0);
    cm_tb.u_apb.write(REG_LATENCY, 4095);
    latency = 4095;
    wait_calc();
    tof_phase_begin(label);
    tof_start_run({label, " run at L 4095"});
    samples(80);

    // A start, also the stop of slot 1, at the end of the run at L 4095
    start_edge = tof_align(0, tof_ahead(200));
    tof_strobe_at(0, start_edge, 2000.0);
    cycles(400);
    stop_run({label, " run at L 4095"}, 1'b0);
    cm_tb.u_apb.write(REG_LATENCY, 400);
    latency = 400;
    wait_calc();
    tof_start_run({label, " run at L 400"});
    run_edge = tof_op_done;

    // Early in the next run: a start for slot 1, a stop for slot 0 and a pair
    // on slot 2
    stop_edge = tof_align(1, tb_edge + longint'(latency) + 100);
    tof_strobe_at(1, stop_edge, 2000.0);
    tof_strobe_at(0, tof_align(0, stop_edge + 20), 2000.0);
    tof_strobe_at(2, tof_align(2, stop_edge + 40), 2000.0);
    tof_strobe_at(3, tof_align(3, stop_edge + 65), 2000.0);
    tb_note($sformatf("%s: start released at edge %0d, run started at %0d, stop at %0d (%0d edges later)",
                      label, start_edge, run_edge, stop_edge, stop_edge - start_edge));
    if (stop_edge - start_edge > 2048) begin
      tb_error($sformatf("%s: the stop comes %0d edges after the start, too late to test the run start",
                         label, stop_edge - start_edge));
    end
    tof_phase_end(label, stop_edge + 70);
    tof_expect_sum(label, 0, 0);
    tof_expect_sum(label, 1, 0);
    tof_expect_sum(label, 2, 1);
  endtask

  task automatic tof_edges();
    int unsigned dead;
    int unsigned gate;
    longint      spread;
    string       label;
    label = "tof_edges";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    tof_short_pulses();
    enable_channels('1);
    cm_tb.u_apb.write(ch_reg(8, CH_GATE1), 'h8000_1810);
    cm_tb.u_apb.write(ch_reg(10, CH_GATE1), 'h3000_1810);
    cm_tb.u_apb.write(ch_reg(12, CH_GATE1), 'hE000_1810);
    tof_block_begin("model_one_tree.apb", "model_random_T8.apb", 16'hAAAA, 0, 1'b0);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_DEAD_TIME_EFF), dead);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_GATE0), gate);
    spread = 16 * (longint'(gate[28:24]) - 2) + 15 + 16 * longint'(gate[4:0]);
    tof_calibrate('1, 2000.0, label);

    tof_window_phase({label, " T positive"}, 37);
    tof_window_phase({label, " T negative"}, -41);
    tof_same_edge({label, " same edge"}, longint'(dead));
    tof_class_masks({label, " class masks"});
    tof_bound({label, " bound"}, longint'(dead), spread);
    tof_enable_edges({label, " ENABLE edges"});
    tof_traffic_phase({label, " swap and sync"});
    tof_two_runs({label, " two runs"});
    host_stop();
    stop_run(label, 1'b0);
  endtask

  // ==========================================================================
  // Sixteen channels releasing together
  // ==========================================================================
  // T = 1, L = L_min and the shortest gates give a dead time of 10 samples.
  // Every channel takes the same pulses, each 10.25 samples after the last,
  // so all sixteen release on the same edges, mostly one dead time apart,
  // and the quarter-sample steps give back-to-back decisions of different
  // fine fields. Channels 0 and 1 take the smallest gates of all.
  task automatic tof_release_burst();
    int unsigned dead;
    int unsigned widest;
    string       label;
    label = "tof_release_burst";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    tof_short_pulses();
    pg_set(-1, "tau_rise", 0.8);
    enable_channels('1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch < 2) begin
        cm_tb.u_apb.write(ch_reg(ch, CH_GATE0), 'h0101_0100);
        cm_tb.u_apb.write(ch_reg(ch, CH_GATE1), 'h8000_0000);
      end else begin
        cm_tb.u_apb.write(ch_reg(ch, CH_GATE0), 'h0408_0404);
        cm_tb.u_apb.write(ch_reg(ch, CH_GATE1), ((32 + 16 * (ch % 12)) << 24) | 'h0302);
      end
    end
    tof_block_begin("model_one_tree.apb", "", '0, 0, 1'b1);
    widest = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.read_ok(ch_reg(ch, CH_DEAD_TIME_EFF), dead);
      if (dead > widest) widest = dead;
    end
    dead = widest;
    tb_note($sformatf("%s: L %0d, DT %0d samples", label, latency, dead));

    for (int s = 0; s < TOF_SLOTS; s++) begin
      int shift;
      shift = s % 4 == 0 ? 0 : (s % 4 == 1 ? 2 : (s % 4 == 2 ? 4 : 7));
      tof_plan_slot[s]   = tof_slot_word(2 * s, 2 * s + 1, 'hF, 'hF, 1'b1);
      tof_plan_window[s] = tof_window_word(shift == 7 ? -8192 : -(longint'(64) << shift), shift);
    end
    tof_plan_slot[7] = tof_slot_word(15, 2, 'hF, 'hF, 1'b1);
    tof_phase_begin(label);
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < 24; index++) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          fire(ch, 1.0 + index * (real'(dead) + 0.25), 1500.0 + 350.0 * ((ch + index) % 5), 0);
        end
      end
      samples(24 * (int'(dead) + 1) + 200);
    end
    samples(latency / 2 + 100);
    tof_phase_end(label, tb_edge);
    tb_note($sformatf("%s: %0d fine fields compared at the unit's input, %0d back-to-back strobes of one channel with different fields, %0d edges with two or more strobes",
                      label, tof_fine_checked, tof_fine_changes, cm_tb.u_strobes.multi_edges));
    if (tof_fine_checked < 16 * 60) tb_error($sformatf("%s: only %0d fine fields compared", label, tof_fine_checked));
    if (tof_fine_changes < 100) tb_error($sformatf("%s: only %0d back-to-back decisions of different fine fields", label, tof_fine_changes));
    // Sixteen records every ten samples outrun the event ring, so the event
    // queue drops; each drop must be counted
    host_stop();
    stop_run(label, 1'b1);
    tof_deep_queues({label, " deep queues"});
  endtask

  // At L = 1,024 the dead time is 64 samples and a decision waits about 800
  // edges for its release, so every channel has several decisions queued
  // behind the one it releases, and all sixteen release on the same edges
  task automatic tof_deep_queues(input string label);
    int unsigned dead;
    int unsigned widest;
    longint      checked;
    cm_tb.u_apb.write(REG_LATENCY, 1024);
    latency = 1024;
    wait_calc();
    widest = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.read_ok(ch_reg(ch, CH_DEAD_TIME_EFF), dead);
      if (dead > widest) widest = dead;
    end
    dead = widest;
    tb_note($sformatf("%s: L %0d, DT %0d samples", label, latency, dead));
    tof_start_run(label);
    samples(80);
    tof_phase_begin(label);
    checked = tof_fine_checked;
    for (int index = 0; index < 12; index++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        fire(ch, 1.0 + index * (real'(dead) + 0.25), 1500.0 + 350.0 * ((ch + 2 * index) % 5), 0);
      end
    end
    samples(12 * (int'(dead) + 1) + latency / 2 + 200);
    tof_phase_end(label, tb_edge);
    tb_note($sformatf("%s: %0d fine fields compared at the unit's input", label, tof_fine_checked - checked));
    if (tof_fine_checked - checked < 16 * 12) begin
      tb_error($sformatf("%s: only %0d fine fields compared", label, tof_fine_checked - checked));
    end
    stop_run(label, 1'b1);
  endtask
