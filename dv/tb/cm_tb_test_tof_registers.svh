// ============================================================================
// cm_tb_test_tof_registers.svh : time-of-flight register tests
// ============================================================================

  // ==========================================================================
  // Registers
  // ==========================================================================
  // From edge 0: the sweep's TOF_STATUS, refused writes and bins read as 0,
  // all before the sweep ends at edge 136
  task automatic tof_sweep_after_reset(input string label);
    int unsigned value;
    tof_status({label, " reset sweep"}, value);
    tb_reads_checked++;
    if (value != 'h3) tb_error($sformatf("%s: TOF_STATUS 0x%08h in the reset sweep, 0x00000003 expected", label, value));
    tof_cause_expect(1'b0, {label, " reset sweep"});
    tof_write(REG_TOF_CTRL, TOF_ENABLE, 'hF, TOF_REFUSE, {label, ": ENABLE in the reset sweep"});
    tof_cause_expect(1'b1, {label, ": ENABLE in the reset sweep"});
    tof_write(tof_slot_addr(3), tof_slot_word(4, 5, 'hF, 'hF, 1'b1), 'hF, TOF_REFUSE,
              {label, ": TOF_SLOT in the reset sweep"});
    tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_REFUSE, {label, ": CLEAR in the reset sweep"});
    tof_read(tof_bin_addr(2, 17), {label, ": bin in the reset sweep"}, value);
    tof_read(REG_TOF_CTRL, {label, ": TOF_CTRL in the reset sweep"}, value);
    if (tof_op_done >= TOF_SWEEP_EDGES) begin
      tb_error($sformatf("%s: reset sweep checks ran to edge %0d", label, tof_op_done));
    end
    tof_cause_clear();
    tof_wait_idle({label, " reset sweep"});
    tof_read_back({label, " after the reset sweep"});
  endtask

  task automatic tof_reset_values(input string label);
    int unsigned value;
    cm_tb.u_apb.read_expect(REG_VERSION, 'h0006_0000, "VERSION");
    tof_read(REG_TOF_CTRL, {label, " reset value"}, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: TOF_CTRL reads 0x%08h after reset", label, value));
    tof_status({label, " reset value"}, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: TOF_STATUS 0x%08h after the reset sweep", label, value));
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_read(tof_slot_addr(s), {label, " reset value"}, value);
      tb_reads_checked++;
      if (value != tof_slot_reset(s)) begin
        tb_error($sformatf("%s: TOF_SLOT %0d reads 0x%08h after reset, 0x%08h expected", label, s,
                           value, tof_slot_reset(s)));
      end
      tof_read(tof_window_addr(s), {label, " reset value"}, value);
      tb_reads_checked++;
      if (value != 0) tb_error($sformatf("%s: TOF_WINDOW %0d reads 0x%08h after reset", label, s, value));
    end
    tof_compare({label, " reset values"});
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum({label, " reset values"}, s, 0);
  endtask

  // Field rules, read-only words, unmapped and unaligned words, while IDLE
  task automatic tof_idle_refusals(input string label);
    int unsigned value;
    int          unmapped[6] = '{'h0308, 'h0314, 'h031C, 'h0360, 'h03FC, 'h2000};
    int          unaligned[3] = '{'h0302, 'h0325, 'h1002};

    // TOF_CTRL: CLEAR and ENABLE together; no action and unused bits
    tof_refuse(REG_TOF_CTRL, 3, 'hF, 1'b1, {label, ": CLEAR and ENABLE"});
    tof_refuse(REG_TOF_CTRL, 'hFFFF_FFFF, 'hF, 1'b1, {label, ": TOF_CTRL all ones"});
    tof_refuse(REG_TOF_CTRL, 3, 'h1, 1'b1, {label, ": CLEAR and ENABLE, low byte"});
    tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, {label, ": ENABLE 0 while IDLE"});
    tof_write(REG_TOF_CTRL, 'hFFFF_FFFC, 'hF, TOF_ACCEPT, {label, ": TOF_CTRL unused bits"});
    tof_write(REG_TOF_CTRL, TOF_ENABLE, 'h0, TOF_ACCEPT, {label, ": ENABLE without strobes"});
    tof_status({label, ": after writes without an action"}, value);
    if (value != 0) tb_error($sformatf("%s: TOF_STATUS 0x%08h after writes without an action", label, value));

    // TOF_SLOT: START equal to STOP, whole and merged; unused bits
    tof_refuse(tof_slot_addr(0), tof_slot_word(5, 5, 1, 2, 1'b1), 'hF, 1'b1, {label, ": START = STOP"});
    tof_refuse(tof_slot_addr(1), 'h0000_0022, 'h1, 1'b1, {label, ": START = STOP, low byte"});
    tof_refuse(tof_slot_addr(7), 'h0000_00EE, 'hF, 1'b1, {label, ": START = STOP = 14"});
    tof_write(tof_slot_addr(2), 'hFFFE_0045, 'hF, TOF_ACCEPT, {label, ": TOF_SLOT unused bits"});
    tof_write(tof_slot_addr(3), 'h0000_0100, 'h2, TOF_ACCEPT, {label, ": TOF_SLOT class byte"});
    tof_write(tof_slot_addr(4), tof_slot_word(15, 0, 'hF, 'hF, 1'b1), 'hF, TOF_ACCEPT, {label, ": channels 15 and 0"});
    tof_read_back({label, ": slots written"});
    for (int s = 2; s <= 4; s++) tof_write(tof_slot_addr(s), tof_slot_reset(s), 'hF, TOF_ACCEPT, label);

    // TOF_WINDOW: both ends within +-16,384 units
    tof_write(tof_window_addr(0), tof_window_word(-16384, 0), 'hF, TOF_ACCEPT, {label, ": T0 -16384"});
    tof_refuse(tof_window_addr(0), tof_window_word(-16385, 0), 'hF, 1'b1, {label, ": T0 -16385"});
    tof_write(tof_window_addr(0), tof_window_word(16256, 0), 'hF, TOF_ACCEPT, {label, ": end 16384 at W 0"});
    tof_refuse(tof_window_addr(0), tof_window_word(16257, 0), 'hF, 1'b1, {label, ": end 16385 at W 0"});
    tof_write(tof_window_addr(0), tof_window_word(0, 7), 'hF, TOF_ACCEPT, {label, ": end 16384 at W 7"});
    tof_refuse(tof_window_addr(0), tof_window_word(1, 7), 'hF, 1'b1, {label, ": end 16385 at W 7"});
    tof_write(tof_window_addr(0), tof_window_word(-16384, 7), 'hF, TOF_ACCEPT, {label, ": T0 -16384 at W 7"});
    tof_refuse(tof_window_addr(0), tof_window_word(-32768, 0), 'hF, 1'b1, {label, ": T0 -32768"});
    tof_refuse(tof_window_addr(0), tof_window_word(32767, 0), 'hF, 1'b1, {label, ": T0 32767"});
    tof_write(tof_window_addr(0), tof_window_word(16128, 1), 'hF, TOF_ACCEPT, {label, ": end 16384 at W 1"});
    tof_refuse(tof_window_addr(0), tof_window_word(16128, 2), 'hF, 1'b1, {label, ": end 16640 at W 2"});
    tof_write(tof_window_addr(1), 'h0007_0000, 'h4, TOF_ACCEPT, {label, ": W byte"});
    tof_refuse(tof_window_addr(1), 'h0000_0001, 'h1, 1'b1, {label, ": T0 low byte past the end"});
    tof_write(tof_window_addr(1), 'hFFF8_0000 | tof_window_word(-100, 2), 'hF, TOF_ACCEPT, {label, ": TOF_WINDOW unused bits"});
    tof_read_back({label, ": windows written"});
    for (int s = 0; s < 2; s++) tof_write(tof_window_addr(s), 0, 'hF, TOF_ACCEPT, label);

    // Read-only words, the bin window and words around the map
    tof_refuse(REG_TOF_STATUS, 0, 'hF, 1'b0, {label, ": TOF_STATUS write"});
    tof_refuse(tof_bin_addr(0, 0), 1, 'hF, 1'b0, {label, ": bin window write"});
    tof_refuse(tof_bin_addr(7, 127), 'hFFFF_FFFF, 'h8, 1'b0, {label, ": last bin write"});
    tof_read(tof_bin_addr(7, 127), {label, ": last bin"}, value);
    foreach (unmapped[index]) begin
      tof_read(unmapped[index], {label, ": unmapped read"}, value);
      tof_refuse(unmapped[index], 0, 'hF, 1'b0, {label, ": unmapped write"});
    end
    foreach (unaligned[index]) begin
      tof_read(unaligned[index], {label, ": unaligned read"}, value);
      tof_refuse(unaligned[index], 0, 'hF, 1'b0, {label, ": unaligned write"});
    end

    // A clear while IDLE runs its sweep
    tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_ACCEPT, {label, ": CLEAR while IDLE"});
    tof_status({label, ": CLEAR while IDLE"}, value);
    if (value != 'h3) tb_error($sformatf("%s: TOF_STATUS 0x%08h after a clear, CLEARING expected", label, value));
    tof_wait_idle(label);
  endtask

  // The writes that BUSY, DRAINING or CLEARING refuse: CLEAR, ENABLE, a slot,
  // a window, and CLEAR with ENABLE, which is always refused
  localparam int TOF_KINDS = 5;

  function automatic int tof_kind_addr(int kind);
    int addrs[TOF_KINDS] = '{REG_TOF_CTRL, REG_TOF_CTRL, tof_slot_addr(5), tof_window_addr(5), REG_TOF_CTRL};
    return addrs[kind % TOF_KINDS];
  endfunction

  function automatic int unsigned tof_kind_data(int kind);
    case (kind % TOF_KINDS)
      0:       return TOF_CLEAR;
      1:       return TOF_ENABLE;
      2:       return tof_slot_reg[5] ^ 'h0001_0000;
      3:       return tof_window_reg[5] == tof_window_word(-512, 3) ? tof_window_word(0, 2) : tof_window_word(-512, 3);
      default: return TOF_CLEAR | TOF_ENABLE;
    endcase
  endfunction

  // A write of one kind at a planned setup edge. CFG_ERROR must be clear
  // beforehand; what an accepted write starts is run to its end.
  task automatic tof_kind_write(input int kind, input longint setup, input string what);
    int unsigned value;
    tof_write_at(tof_kind_addr(kind), tof_kind_data(kind), setup, TOF_EITHER, what);
    tof_cause_expect(tof_op_error, what);
    if (tof_op_error) tof_cause_clear();
    tof_read(REG_TOF_CTRL, what, value);
    if (kind % TOF_KINDS >= 2 && kind % TOF_KINDS <= 3) tof_read(tof_kind_addr(kind), what, value);
    if (tof_pairing) tof_disable(what);
    tof_wait_idle(what);
  endtask

  // Refusals while PAIRING, with reads of bins and of TOF_STATUS while pairs
  // are formed and while the last ones drain
  task automatic tof_pairing_reads(input string label);
    int unsigned value;
    for (int s = 0; s < TOF_SLOTS; s++) begin
      int shift;
      shift = s % 4 + 4;
      tof_plan_slot[s]   = tof_slot_word(s, (s + 1) % 8, 'hF, 'hF, s != 5);
      tof_plan_window[s] = tof_window_word(-(longint'(64) << shift), shift);
    end
    tof_phase_begin(label);
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 500.0e3);
    for (int kind = 0; kind < TOF_KINDS; kind++) begin
      tof_cause_clear();
      tof_write(tof_kind_addr(kind), tof_kind_data(kind), 'hF, kind == 1 ? TOF_ACCEPT : TOF_REFUSE,
                $sformatf("%s: kind %0d while PAIRING", label, kind));
      tof_cause_expect(kind != 1, $sformatf("%s: kind %0d while PAIRING", label, kind));
      tof_read_back(label);
    end
    tof_cause_clear();
    for (int round = 0; round < 12; round++) begin
      cycles(400);
      for (int index = 0; index < 24; index++) begin
        int s;
        s = prng_range(prng, 0, TOF_SLOTS - 1);
        tof_read(tof_bin_addr(s, prng_range(prng, 40, 90)), {label, ": bin while PAIRING"}, value);
      end
      tof_status(label, value);
    end
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 100);
    tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, label);
    for (int index = 0; index < 6; index++) begin
      tof_read(tof_bin_addr(index, prng_range(prng, 40, 90)), {label, ": bin while DRAINING"}, value);
    end
    tof_compare(label);
  endtask

  // A write of each kind, and a TOF_STATUS read, set up at each edge of the
  // drain from y + 2 to past its end at y + 17
  task automatic tof_drain_refusals(input string label);
    longint off_edge;
    int unsigned value;
    for (int offset = 2; offset <= 20; offset++) begin
      for (int kind = 0; kind <= TOF_KINDS; kind++) begin
        string what;
        what = $sformatf("%s: kind %0d at y + %0d", label, kind, offset);
        tof_cause_clear();
        tof_enable(what);
        if (kind == 0) fire(offset % 8, 1.0, 2000.0, 0);
        cycles(30);
        tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, what);
        off_edge = tof_op_done;
        if (kind == TOF_KINDS) begin
          tof_read_at(REG_TOF_STATUS, off_edge + longint'(offset), what, value);
          tof_wait_idle(what);
        end else begin
          tof_kind_write(kind, off_edge + longint'(offset), what);
        end
      end
    end
    tof_compare(label);
  endtask

  // The same at each edge of a clear sweep, from x + 2 to past its end at x + 137
  task automatic tof_sweep_refusals(input string label);
    longint clear_edge;
    int unsigned value;
    for (int offset = 2; offset <= 140; offset++) begin
      string what;
      what = $sformatf("%s: kind %0d at x + %0d", label, offset % TOF_KINDS, offset);
      tof_cause_clear();
      tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_ACCEPT, what);
      clear_edge = tof_op_done;
      if (offset >= 132 || offset % 16 == 2) begin
        tof_read_at(REG_TOF_STATUS, clear_edge + longint'(offset), {what, " TOF_STATUS"}, value);
        tof_wait_idle(what);
        tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_ACCEPT, what);
        clear_edge = tof_op_done;
      end
      tof_kind_write(offset, clear_edge + longint'(offset), what);
    end
    tof_compare(label);
  endtask

  task automatic tof_registers();
    string label;
    label = "tof_registers";
    tof_active = 1'b1;
    tof_sweep_after_reset(label);
    boot();
    tof_reset_values(label);
    tof_idle_refusals({label, " idle"});
    generator_defaults();
    enable_channels(16'h00FF);
    tof_block_begin("model_one_tree.apb", "", 16'(prng_next(prng)), 0, 1'b0);
    tof_pairing_reads({label, " PAIRING"});
    tof_drain_refusals({label, " DRAINING"});
    tof_sweep_refusals({label, " CLEARING"});
    tb_note($sformatf("%s: writes to the unit's registers %0d refused, %0d accepted, %0d meeting a change of state; %0d bin reads while pairs were formed; states seen 0x%02h",
                      label, tof_outcomes[0], tof_outcomes[1], tof_outcomes[2], tof_busy_reads,
                      tof_states_seen));
    if (tof_states_seen[3:0] != 4'hF) tb_error($sformatf("%s: TOF_STATUS did not show every state (0x%0h)", label, tof_states_seen));
    if (tof_outcomes[2] == 0) tb_error($sformatf("%s: no write met a change of state", label));
    if (tof_busy_reads < 100) tb_error($sformatf("%s: only %0d bin reads while pairs were formed", label, tof_busy_reads));
    stop_run(label, 1'b0);
  endtask
