// ============================================================================
// cm_tb_test_msr_registers.svh : multiplicity analyzer reset sweep and register tests
// ============================================================================

  // ==========================================================================
  // Reset sweep
  // ==========================================================================
  // From edge 0: the reset value of MSR_STATUS, a high word before any
  // capture, refused START and configuration writes, bins read as 0
  task automatic msr_sweep_after_reset(input string label);
    int unsigned value;
    longint      result;
    msr_status({label, " reset sweep"}, value);
    tb_reads_checked++;
    if (value != 'h3) tb_error($sformatf("%s: MSR_STATUS 0x%08h in the reset sweep, 0x00000003 expected", label, value));
    msr_read(MSR_WINDOW + 8 * MSR_R_A_SUM + 4, {label, " high word after reset"}, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: high word 0x%08h before any low-word read", label, value));
    msr_cause_expect(IRQ_CFG_ERROR, 1'b0, {label, " reset sweep"});
    msr_write(REG_MSR_CTRL, MSR_START, 'hF, MSR_REFUSE, {label, " START in the reset sweep"});
    msr_cause_expect(IRQ_CFG_ERROR, 1'b1, {label, " START in the reset sweep"});
    msr_write(REG_MSR_GATE, 'h0020_0004, 'hF, MSR_REFUSE, {label, " MSR_GATE in the reset sweep"});
    msr_result(5, {label, " bin in the reset sweep"}, result);
    msr_result(MSR_R_TRIGGERS, {label, " total in the reset sweep"}, result);
    if (msr_op_done > 79) tb_error($sformatf("%s: reset sweep checks ran to edge %0d", label, msr_op_done));
    msr_cause_clear(IRQ_CFG_ERROR);
    msr_wait_idle({label, " reset sweep"});
    msr_read_back({label, " after the reset sweep"});
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================
  task automatic msr_reset_values(input string label);
    int unsigned value;
    int          addrs[7] = '{REG_MSR_CTRL, REG_MSR_STATUS, REG_MSR_SELECT, REG_MSR_GATE, REG_MSR_DELAY,
                              REG_MSR_COUNT_LO, REG_MSR_COUNT_HI};
    int unsigned resets[7] = '{0, 0, MSR_SELECT_RESET, MSR_GATE_RESET, MSR_DELAY_RESET, 0, 0};
    foreach (addrs[index]) begin
      msr_read(addrs[index], {label, " reset value"}, value);
      tb_reads_checked++;
      if (value != resets[index]) begin
        tb_error($sformatf("%s: 0x%04h reads 0x%08h after reset, 0x%08h expected", label,
                           addrs[index], value, resets[index]));
      end
    end
    msr_compare({label, " reset values"});
    foreach (msr_last[r]) begin
      if (msr_last[r] != 0) tb_error($sformatf("%s: result %0d is %0d after reset", label, r, msr_last[r]));
    end
  endtask

  // Field rules, read-only words, the window and its neighbours, while idle
  task automatic msr_idle_refusals(input string label);
    int unsigned value;
    int unsigned multiple[4] = '{3, 5, 6, 7};
    int          unmapped[4] = '{'h021C, 'h03FC, 'h0C28, 'h0FFC};
    int          unaligned[3] = '{'h0202, 'h0805, 'h0C26};

    // MSR_CTRL: one action at a time; no action, unused bits and no strobe are accepted
    foreach (multiple[index]) begin
      msr_refuse(REG_MSR_CTRL, multiple[index], 'hF, 1'b1, $sformatf("%s: MSR_CTRL 0x%0h", label, multiple[index]));
    end
    msr_write(REG_MSR_CTRL, 0, 'hF, MSR_ACCEPT, {label, ": MSR_CTRL 0"});
    msr_write(REG_MSR_CTRL, 'hFFFF_FFF8, 'hF, MSR_ACCEPT, {label, ": MSR_CTRL unused bits"});
    msr_write(REG_MSR_CTRL, MSR_START, 'h0, MSR_ACCEPT, {label, ": START without strobes"});
    msr_write(REG_MSR_CTRL, MSR_STOP, 'hF, MSR_ACCEPT, {label, ": STOP while idle"});
    msr_status({label, ": after writes without an action"}, value);
    if (value != 0) tb_error($sformatf("%s: MSR_STATUS 0x%08h after writes without an action", label, value));

    // G of 0, P + G above D, and D = P + G
    msr_refuse(REG_MSR_GATE, 'h0000_0008, 'hF, 1'b1, {label, ": G 0"});
    msr_refuse(REG_MSR_GATE, (2000 << 16) | 1023, 'hF, 1'b1, {label, ": P + G above D"});
    msr_write(REG_MSR_GATE, (2000 << 16) | 48, 'hF, MSR_ACCEPT, {label, ": P + G at D"});
    msr_refuse(REG_MSR_DELAY, 2047, 'hF, 1'b1, {label, ": D below P + G"});
    msr_write(REG_MSR_DELAY, 2048, 'hF, MSR_ACCEPT, {label, ": D at P + G"});
    msr_read_back({label, ": gates at their limit"});

    // Ranges on the merged word
    msr_write(REG_MSR_GATE, MSR_GATE_RESET, 'hF, MSR_ACCEPT, {label, ": MSR_GATE reset value"});
    msr_refuse(REG_MSR_GATE, 0, 'h4, 1'b1, {label, ": G low byte 0"});
    msr_refuse(REG_MSR_GATE, 'h0F00_0000, 'h8, 1'b1, {label, ": G high bits past D"});
    msr_write(REG_MSR_GATE, 'h0000_00FF, 'h1, MSR_ACCEPT, {label, ": P low byte"});
    msr_refuse(REG_MSR_DELAY, 0, 'h2, 1'b1, {label, ": D high byte 0"});
    msr_read_back({label, ": merged writes"});

    // Every field at its largest, P + G raised above D by a MSR_DELAY write first
    msr_write(REG_MSR_DELAY, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_DELAY all ones"});
    msr_write(REG_MSR_GATE, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_GATE all ones"});
    msr_refuse(REG_MSR_DELAY, 5117, 'hF, 1'b1, {label, ": D below the largest P + G"});
    msr_write(REG_MSR_DELAY, 5118, 'hF, MSR_ACCEPT, {label, ": D at the largest P + G"});
    msr_write(REG_MSR_SELECT, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_SELECT all ones"});
    msr_write(REG_MSR_COUNT_LO, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_COUNT_LO all ones"});
    msr_write(REG_MSR_COUNT_HI, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_COUNT_HI all ones"});
    msr_read_back({label, ": fields at their largest"});
    msr_write(REG_MSR_SELECT, 0, 'hF, MSR_ACCEPT, {label, ": MSR_SELECT 0"});
    msr_write(REG_MSR_COUNT_HI, 0, 'hC, MSR_ACCEPT, {label, ": MSR_COUNT_HI upper bytes"});
    msr_read_back({label, ": MSR_SELECT 0"});
    msr_setup(8, 64, 2048, 0, MSR_SELECT_RESET, {label, ": reset values again"});
    msr_read_back({label, ": reset values again"});

    // Read-only words and the window
    msr_refuse(REG_MSR_STATUS, 0, 'hF, 1'b0, {label, ": MSR_STATUS write"});
    msr_refuse(MSR_WINDOW, 0, 'hF, 1'b0, {label, ": window write, R+A bin 0"});
    msr_refuse(MSR_WINDOW + 8 * MSR_R_A + 4, 'hFFFF_FFFF, 'hF, 1'b0, {label, ": window write, A bin 0 high"});
    msr_refuse(MSR_WINDOW + 8 * MSR_R_START_TS + 4, 1, 'h1, 1'b0, {label, ": window write, START_TS high"});
    msr_read(MSR_WINDOW + 8 * MSR_R_START_TS + 4, {label, ": last window word"}, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: START_TS high word 0x%08h after reset", label, value));

    // Unmapped neighbours and unaligned addresses
    foreach (unmapped[index]) begin
      msr_read(unmapped[index], {label, ": unmapped read"}, value);
      msr_refuse(unmapped[index], 0, 'hF, 1'b0, {label, ": unmapped write"});
    end
    foreach (unaligned[index]) begin
      msr_read(unaligned[index], {label, ": unaligned read"}, value);
      msr_refuse(unaligned[index], 0, 'hF, 1'b0, {label, ": unaligned write"});
    end
  endtask

  // A refused write set up at each edge of a clear sweep from x + 2
  task automatic msr_clearing_refusals(input string label);
    longint clear_edge;
    for (int offset = 0; offset < 73; offset++) begin
      msr_cause_clear(IRQ_CFG_ERROR);
      msr_write(REG_MSR_CTRL, MSR_CLEAR, 'hF, MSR_ACCEPT, {label, ": clear"});
      clear_edge = msr_op_done;
      msr_busy_refusal(offset, clear_edge + 2 + longint'(offset),
                       $sformatf("%s: kind %0d at clear + %0d", label, offset % 7, 2 + offset));
      msr_wait_idle(label);
    end
    msr_compare({label, ": after the sweeps"});
  endtask

  // Refusals while FILLING and COUNTING, reads while running, then a stop
  task automatic msr_run_refusals(input string label);
    longint value;
    int     results[12] = '{0, 1, 2, 3, 64, 65, 66, MSR_R_TRIGGERS, MSR_R_RA_SUM, MSR_R_A_SUM,
                            MSR_R_EDGES, MSR_R_START_TS};
    msr_setup(10, 100, 8000, 0, 'h000F_FFFF, label);
    msr_start(label);
    for (int kind = 0; kind < 7; kind++) begin
      msr_cause_clear(IRQ_CFG_ERROR);
      msr_busy_refusal(kind, tb_edge + 4, $sformatf("%s: kind %0d while FILLING", label, kind));
    end
    foreach (results[index]) msr_result(results[index], {label, ": read while FILLING"}, value);

    // Pulses through the fill and the counting
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 300.0e3);
    msr_wait_edge(msr_run_c0 + 200);
    for (int kind = 0; kind < 7; kind++) begin
      msr_cause_clear(IRQ_CFG_ERROR);
      msr_busy_refusal(kind, tb_edge + 4, $sformatf("%s: kind %0d while COUNTING", label, kind));
    end
    for (int round = 0; round < 4; round++) begin
      foreach (results[index]) msr_result(results[index], {label, ": read while COUNTING"}, value);
      cycles(500);
    end
    msr_stop(label);
    foreach (results[index]) msr_result(results[index], {label, ": read while DRAINING"}, value);
    pg_set(-1, "rate_cps", 0.0);
    msr_compare(label);
    samples(400);
  endtask

  // A refused write set up at each edge of the drain after a stop, from y + 2
  task automatic msr_draining_refusals(input string label);
    longint stop_edge;
    msr_setup(0, 1, 1, 0, 'h000F_FFFF, label);
    for (int offset = 0; offset < 43; offset++) begin
      msr_cause_clear(IRQ_CFG_ERROR);
      msr_write(REG_MSR_CTRL, MSR_START, 'hF, MSR_ACCEPT, {label, ": start"});
      if (offset % 4 == 0) fire(offset % 8, 1.0, amplitude(500, 4000), 0);
      cycles(30);
      msr_stop({label, ": stop"});
      stop_edge = msr_op_done;
      if (offset == 42) begin
        msr_write_at(REG_MSR_CTRL, MSR_STOP, stop_edge + 10, MSR_ACCEPT, {label, ": STOP while DRAINING"});
      end else begin
        msr_busy_refusal(offset, stop_edge + 2 + longint'(offset),
                         $sformatf("%s: kind %0d at stop + %0d", label, offset % 7, 2 + offset));
      end
      msr_wait_idle(label);
    end
    msr_compare(label);
  endtask

  // Writes whose transfers meet the end of a clear sweep or of a drain, set
  // up at each edge from before the transfer can reach the end to after it.
  // The block may accept or refuse those that meet it, and the model and the
  // register shadows follow its outcome.
  task automatic msr_busy_end_writes(input string label);
    int          addrs[5] = '{REG_MSR_CTRL, REG_MSR_CTRL, REG_MSR_SELECT, REG_MSR_DELAY,
                              REG_MSR_COUNT_LO};
    int          outcomes[2];
    longint      latency_w;
    longint      idle_edge;
    int unsigned data;
    string       name;
    msr_setup(0, 1, 1, 30, 'h000F_FFFF, label);
    latency_w = msr_write_latency();
    outcomes  = '{0, 0};
    for (int at_drain = 0; at_drain < 2; at_drain++) begin
      for (int kind = 0; kind < 5; kind++) begin
        for (longint offset = -latency_w - 2; offset <= 1; offset++) begin
          name = $sformatf("%s: kind %0d set up %0d edges from the end of %s", label, kind, offset,
                           at_drain != 0 ? "the drain" : "the sweep");
          if (at_drain != 0) begin
            msr_start(name);
            idle_edge = msr_run_u + MSR_DRAIN_EDGES;
          end else begin
            msr_write(REG_MSR_CTRL, MSR_CLEAR, 'hF, MSR_ACCEPT, name);
            idle_edge = msr_op_done + MSR_SWEEP_EDGES + 1;
          end
          case (kind)
            0:       data = MSR_START;
            1:       data = MSR_CLEAR;
            2:       data = msr_select ^ 'h0000_00FF;
            3:       data = msr_delay == 1 ? 2 : 1;
            default: data = msr_count_lo == 30 ? 31 : 30;
          endcase
          msr_write_at(addrs[kind], data, idle_edge + offset, MSR_EITHER, name);
          if (cm_msr_busy_window(msr_op_setup, msr_op_done) < 0) outcomes[msr_op_error]++;
          msr_wait_idle(name);
          msr_read_back(name);
        end
      end
    end
    tb_note($sformatf("%s: %0d writes met the end of BUSY, %0d accepted and %0d refused", label,
                      outcomes[0] + outcomes[1], outcomes[0], outcomes[1]));
    if (outcomes[0] + outcomes[1] == 0) tb_error($sformatf("%s: no write met the end of BUSY", label));
    msr_compare(label);
  endtask

  // START_TS far from the other results after a sync load, and the high
  // word following the last low-word read of any result
  task automatic msr_snapshot(input string label);
    int unsigned value;
    longint      expected;
    cm_tb.u_apb.write(REG_SYNC_LO, 'h1234_5678);
    cm_tb.u_apb.write(REG_SYNC_HI, 'hABCD);
    cm_tb.pulse_sync(2);
    cycles(20);
    msr_setup(8, 64, 2048, 500, 'h000F_FFFF, label);
    msr_start(label);
    msr_wait_edge(msr_run_c0 - longint'(latency));
    for (int ch = 0; ch < 4; ch++) fire(ch, 1.0 + 30 * ch, 2000.0, 0);
    msr_compare(label);
    if (msr_last[MSR_R_START_TS][47:32] != 'hABCD) begin
      tb_error($sformatf("%s: START_TS 0x%012h after a sync load of 0xABCD12345678", label,
                         msr_last[MSR_R_START_TS]));
    end

    msr_read(MSR_WINDOW + 8 * MSR_R_START_TS, {label, ": START_TS low"}, value);
    msr_read(MSR_WINDOW + 8 * MSR_R_EDGES, {label, ": EDGES low"}, value);
    msr_read(MSR_WINDOW + 8 * MSR_R_START_TS + 4, {label, ": START_TS high after EDGES low"}, value);
    expected = msr_last[MSR_R_EDGES] >> 32;
    tb_reads_checked++;
    if (longint'(value) != expected) begin
      tb_error($sformatf("%s: high word 0x%08h after a read of EDGES low, 0x%08h expected", label,
                         value, expected));
    end
    msr_read(MSR_WINDOW + 8 * MSR_R_EDGES, {label, ": EDGES low"}, value);
    msr_read(MSR_WINDOW + 8 * MSR_R_START_TS, {label, ": START_TS low"}, value);
    tb_reads_checked++;
    if (value != msr_last[MSR_R_START_TS][31:0]) begin
      tb_error($sformatf("%s: START_TS low 0x%08h, 0x%08h expected", label, value,
                         msr_last[MSR_R_START_TS][31:0]));
    end
    msr_read(REG_MSR_STATUS, {label, ": status between the words"}, value);
    msr_read(REG_MSR_SELECT, {label, ": select between the words"}, value);
    msr_read(MSR_WINDOW + 8 * MSR_R_EDGES + 4, {label, ": EDGES high after START_TS low"}, value);
    tb_reads_checked++;
    if (value != 'hABCD) begin
      tb_error($sformatf("%s: high word 0x%08h after a read of START_TS low, 0x0000ABCD expected", label, value));
    end
  endtask

  // MSR_DONE with and without its enable, and DONE until the next start or clear
  task automatic msr_done_interrupt(input string label);
    int unsigned value;
    longint      end_edge;
    msr_cause_clear(IRQ_MSR_DONE);
    msr_write(REG_IRQ_ENABLE, 1 << IRQ_MSR_DONE, 'hF, MSR_ACCEPT, label);
    msr_setup(0, 1, 1, 300, 'h000F_FFFF, label);
    msr_start(label);
    end_edge = msr_run_u;
    msr_watch_irq(end_edge, 1'b1, {label, ": enabled"});
    msr_status(label, value);
    if (!value[MSR_ST_DONE] || value[MSR_ST_BUSY]) tb_error($sformatf("%s: MSR_STATUS 0x%03h after the run", label, value));
    msr_cause_expect(IRQ_MSR_DONE, 1'b1, label);

    // Clearing the cause lowers irq_o, DONE stays
    msr_cause_clear(IRQ_MSR_DONE);
    cycles(4);
    if (cm_tb.irq !== 1'b0) tb_error($sformatf("%s: irq_o still high after MSR_DONE was cleared", label));
    msr_status(label, value);
    if (!value[MSR_ST_DONE]) tb_error($sformatf("%s: DONE cleared with the cause", label));

    // Without its enable the cause is raised and irq_o stays low
    msr_write(REG_IRQ_ENABLE, 0, 'hF, MSR_ACCEPT, label);
    msr_start(label);
    end_edge = msr_run_u;
    msr_status({label, ": next start"}, value);
    if (value[MSR_ST_DONE]) tb_error($sformatf("%s: DONE still set after a start", label));
    msr_watch_cause(end_edge, {label, ": disabled"});
    cycles(4);
    if (cm_tb.irq !== 1'b0) tb_error($sformatf("%s: irq_o high with MSR_DONE disabled", label));
    msr_compare(label);
    msr_clear(label);
    msr_status({label, ": clear"}, value);
    if (value[MSR_ST_DONE]) tb_error($sformatf("%s: DONE still set after a clear", label));
    msr_cause_clear(IRQ_MSR_DONE);
  endtask

  task automatic msr_registers();
    msr_sweep_after_reset("msr_registers");
    boot();
    msr_reset_values("msr_registers");
    msr_idle_refusals("msr_registers idle");
    msr_block_begin("model_one_tree.apb", "", 16'h00FF, 0);
    msr_clearing_refusals("msr_registers CLEARING");
    msr_run_refusals("msr_registers run");
    msr_draining_refusals("msr_registers DRAINING");
    msr_busy_end_writes("msr_registers end of BUSY");
    msr_snapshot("msr_registers snapshot");
    msr_done_interrupt("msr_registers MSR_DONE");
    stop_run("msr_registers", 1'b0);
  endtask
