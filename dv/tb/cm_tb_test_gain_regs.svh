// ============================================================================
// cm_tb_test_gain_regs.svh : gain tracking registers, read lags and reset
// ============================================================================

  // A W1C write of GAIN_LIMIT whose transfer completes at edge `done`
  task automatic gain_clear_at(input int unsigned bits, input longint done, input string what);
    bit error;
    if (tb_edge > done - 3 - gain_write_waits[REG_GAIN_LIMIT]) begin
      tb_error($sformatf("%s: a write to complete at edge %0d starts too late at %0d", what, done, tb_edge));
      return;
    end
    gain_wait_until(done - 3 - gain_write_waits[REG_GAIN_LIMIT]);
    cm_tb.u_apb.write_known(REG_GAIN_LIMIT, bits, 'hF, 1'b0, error);
    if (error || tb_edge != done) begin
      tb_error($sformatf("%s: GAIN_LIMIT write completed at edge %0d, planned %0d (PSLVERR %0d)", what,
                         tb_edge, done, error));
    end
  endtask

  // Register values of the specification's reset table
  task automatic gain_reset_values(input string label);
    cm_tb.u_apb.read_expect(REG_VERSION, 'h0006_0000, {label, ": VERSION"});
    cm_tb.u_apb.read_expect(REG_GAIN_CTRL, 0, {label, ": GAIN_CTRL"});
    cm_tb.u_apb.read_expect(REG_GAIN_EDGE, 'h0000_1000, {label, ": GAIN_EDGE"});
    cm_tb.u_apb.read_expect(REG_GAIN_HALF, 'h0000_0400, {label, ": GAIN_HALF"});
    cm_tb.u_apb.read_expect(REG_GAIN_WEIGHT, 'h0000_0101, {label, ": GAIN_WEIGHT"});
    cm_tb.u_apb.read_expect(REG_GAIN_THRESHOLD, 'h0000_0040, {label, ": GAIN_THRESHOLD"});
    cm_tb.u_apb.read_expect(REG_GAIN_STEP, 'h0040_0001, {label, ": GAIN_STEP"});
    cm_tb.u_apb.read_expect(REG_GAIN_LIMIT, 0, {label, ": GAIN_LIMIT"});
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.read_expect(gain_live_addr(ch), 'h0000_0100, $sformatf("%s: GAIN_LIVE of channel %0d", label, ch));
    end
    gain_cause_expect(IRQ_GAIN_LIMIT, 1'b0, label);
    for (int addr = REG_GAIN_CTRL; addr <= REG_GAIN_LIMIT; addr += 4) gain_expect(addr, label);
  endtask

  // ==========================================================================
  // Refusals while idle
  // ==========================================================================
  // Each refused write leaves every register and the accumulators of the
  // channels that the running part left non-zero as they were
  task automatic gain_refuse_idle(input int addr, input int unsigned data, input int strb,
                                  input string what);
    gain_refuse(addr, data, strb, 1'b1, what);
    foreach (gain_value[ch]) begin
      if (ch == 2 || ch == 6 || ch == 7) gain_expect(gain_live_addr(ch), {what, ", GAIN_LIVE kept"});
    end
  endtask

  task automatic gain_accept_idle(input int addr, input int unsigned data, input int strb,
                                  input string what);
    bit cause;
    if (gain_refused(addr, data, strb, 1'b1, cause)) begin
      tb_error($sformatf("%s: the rules refuse 0x%08h at 0x%04h", what, data, addr));
    end
    gain_write(addr, data, strb, 1'b1, what);
    gain_expect(addr, {what, ", read back"});
  endtask

  task automatic gain_registers_idle(input string label);
    string what;
    what = {label, " idle"};
    for (int addr = REG_GAIN_LIMIT + 4; addr < REG_GAIN_LIVE; addr += 4) begin
      cm_tb.u_apb.read_error_expect(addr, 1'b1);
      gain_refuse_idle(addr, 'hFFFF_FFFF, 'hF, $sformatf("%s unmapped 0x%03h", what, addr));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch += 5) gain_refuse_idle(gain_live_addr(ch), 'h1234_5678, 'hF, {what, " GAIN_LIVE"});

    // E_c against both ends of the energy range, also through one strobe
    gain_set_windows(4096, 1024);
    gain_set_weights(1, 1, 64);
    gain_set(REG_GAIN_STEP, 'h0040_0001);
    gain_refuse_idle(REG_GAIN_EDGE, (GAIN_ENERGY_LOW + 1023) & 'h1F_FFFF, 'hF, {what, " E_c - H below -2^20"});
    gain_refuse_idle(REG_GAIN_EDGE, GAIN_ENERGY_HIGH - 1023, 'hF, {what, " E_c + H above 2^20 - 1"});
    gain_accept_idle(REG_GAIN_EDGE, (GAIN_ENERGY_LOW + 1024) & 'h1F_FFFF, 'hF, {what, " E_c - H at -2^20"});
    gain_accept_idle(REG_GAIN_EDGE, GAIN_ENERGY_HIGH - 1024, 'hF, {what, " E_c + H at 2^20 - 1"});
    gain_refuse_idle(REG_GAIN_EDGE, 'h0000_FF00, 'h2, {what, " E_c strobed above the range"});
    gain_accept_idle(REG_GAIN_EDGE, 'h0000_0000, 'h4, {what, " E_c strobed inside the range"});

    // H of 0 and against both ends
    gain_set(REG_GAIN_EDGE, 4096);
    gain_refuse_idle(REG_GAIN_HALF, 0, 'hF, {what, " H of 0"});
    gain_refuse_idle(REG_GAIN_HALF, GAIN_ENERGY_HIGH - 4096 + 1, 'hF, {what, " E_c + H above 2^20 - 1"});
    gain_accept_idle(REG_GAIN_HALF, GAIN_ENERGY_HIGH - 4096, 'hF, {what, " E_c + H at 2^20 - 1"});
    gain_set_windows(-4096, 1024);
    gain_refuse_idle(REG_GAIN_HALF, (1 << 20) - 4096 + 1, 'hF, {what, " E_c - H below -2^20"});
    gain_accept_idle(REG_GAIN_HALF, (1 << 20) - 4096, 'hF, {what, " E_c - H at -2^20"});
    gain_refuse_idle(REG_GAIN_HALF, 0, 'h7, {what, " H strobed to 0"});
    gain_set_windows(4096, 1024);

    // a and b of 0 and above K
    gain_refuse_idle(REG_GAIN_WEIGHT, 'h0100, 'hF, {what, " a of 0"});
    gain_refuse_idle(REG_GAIN_WEIGHT, 'h0001, 'hF, {what, " b of 0"});
    gain_refuse_idle(REG_GAIN_WEIGHT, 'h0141, 'hF, {what, " a above K"});
    gain_refuse_idle(REG_GAIN_WEIGHT, 'h4101, 'hF, {what, " b above K"});
    gain_refuse_idle(REG_GAIN_WEIGHT, 'h0000, 'h1, {what, " a strobed to 0"});
    gain_accept_idle(REG_GAIN_WEIGHT, 'h4040, 'hF, {what, " a and b at K"});

    // K below max(a, b) and above 32,767
    gain_refuse_idle(REG_GAIN_THRESHOLD, 63, 'hF, {what, " K below max(a, b)"});
    gain_refuse_idle(REG_GAIN_THRESHOLD, GAIN_K_MAX + 1, 'hF, {what, " K of 32,768"});
    gain_refuse_idle(REG_GAIN_THRESHOLD, 'hFFFF, 'hF, {what, " K of 65,535"});
    gain_accept_idle(REG_GAIN_THRESHOLD, GAIN_K_MAX, 'hF, {what, " K of 32,767"});
    gain_accept_idle(REG_GAIN_THRESHOLD, 'h0100, 'hF, {what, " K of 256"});
    gain_refuse_idle(REG_GAIN_THRESHOLD, 0, 'h2, {what, " K strobed to 0"});
    gain_accept_idle(REG_GAIN_THRESHOLD, 64, 'hF, {what, " K at max(a, b)"});
    gain_accept_idle(REG_GAIN_WEIGHT, 'h4001, 'hF, {what, " a of 1 and b at K"});
    gain_refuse_idle(REG_GAIN_THRESHOLD, 63, 'h1, {what, " K below b by strobe"});

    // S of 0; every M from 0 to 65,535 is taken
    gain_refuse_idle(REG_GAIN_STEP, 'h0040_0000, 'hF, {what, " S of 0"});
    gain_refuse_idle(REG_GAIN_STEP, 0, 'h3, {what, " S strobed to 0"});
    gain_accept_idle(REG_GAIN_STEP, 'hFFFF_FFFF, 'hF, {what, " S and M of 65,535"});
    gain_accept_idle(REG_GAIN_STEP, 0, 'hC, {what, " M strobed to 0"});
    gain_accept_idle(REG_GAIN_STEP, 'h0001_0001, 'hF, {what, " S and M of 1"});

    gain_accept_idle(REG_GAIN_CTRL, 'hFFFF_FFFF, 'hF, {what, " every channel"});
    gain_accept_idle(REG_GAIN_CTRL, 'h0000_0000, 'hF, {what, " no channel"});
    gain_set_weights(1, 1, 64);
    gain_set(REG_GAIN_STEP, 'h0040_0001);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) gain_expect(gain_live_addr(ch), {what, " after the writes"});
  endtask

  // ==========================================================================
  // Writes and reads while running
  // ==========================================================================
  // Channel 2 steps up on every second gamma (a = 1, K = 2), so its pulses
  // alternate between a change of A and a step. Channels 6 and 7 sit at
  // G = 65,535 with ENERGY_SHIFT 16, so each of their steps is stopped.
  function automatic longint gain_decide_edge(int ch, longint port);
    return gain_hold_edge(ch, port) + 1 + longint'(gain_bank_trees[0]) - 1 + GAIN_DECIDE_EDGES;
  endfunction

  // Next pulse of a channel made a step: a pulse is added first when A is 0
  task automatic gain_next_step(input int ch, input string what, output longint decide);
    int     gain;
    int     accum;
    longint port;
    gain_live(ch, what, gain, accum);
    if (accum == 0) begin
      gain_fire_at(ch, gain_port_edge(ch, tb_edge + 100), GAIN_HEIGHT_HIGH);
      samples(200);
    end
    port   = gain_port_edge(ch, tb_edge + 200);
    decide = gain_decide_edge(ch, port);
    gain_fire_at(ch, port, GAIN_HEIGHT_HIGH);
  endtask

  task automatic gain_registers_running(input string label);
    string  what;
    longint lags[6] = '{GAIN_LAG_A - 1, GAIN_LAG_A - 1, GAIN_LAG_A, GAIN_LAG_A, GAIN_LAG_G, GAIN_LAG_G};
    longint decide;
    longint step_decide;
    int     direction;
    int unsigned value;
    bit     on_time;
    int     checked;

    gain_channels(16'h00C4);
    gain_gates(2, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_gates(6, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    gain_gates(7, GAIN_GATE0_SHORT, GAIN_GATE1_SHORT);
    load_model("model_one_tree.apb");
    gain_bank_trees[0] = tree_count;
    gain_thresholds(GAIN_ALL_GAMMA);
    gain_latency_min();
    gain_set_windows(1 << 19, (1 << 19) - 1);
    gain_set_weights(1, 1, 2);
    gain_set(REG_GAIN_STEP, 16 | (GAIN_G_MAX << 16));
    gain_set_energy(2, 256, 8, 0);
    gain_set_energy(6, GAIN_G_MAX, 16, 0);
    gain_set_energy(7, GAIN_G_MAX, 16, 0);
    gain_set(REG_GAIN_CTRL, 'h00C4);
    gain_start(label);

    // Every loop setting and CH_ENERGY refused while running, GAIN_LIVE
    // refused as read-only, GAIN_LIMIT taken
    what = {label, " running"};
    gain_refuse(REG_GAIN_CTRL, 'h0000_0001, 'hF, 1'b0, {what, " GAIN_CTRL"});
    gain_refuse(REG_GAIN_EDGE, 'h0000_2000, 'hF, 1'b0, {what, " GAIN_EDGE"});
    gain_refuse(REG_GAIN_HALF, 'h0000_0100, 'hF, 1'b0, {what, " GAIN_HALF"});
    gain_refuse(REG_GAIN_WEIGHT, 'h0000_0101, 'hF, 1'b0, {what, " GAIN_WEIGHT"});
    gain_refuse(REG_GAIN_THRESHOLD, 'h0000_0010, 'hF, 1'b0, {what, " GAIN_THRESHOLD"});
    gain_refuse(REG_GAIN_STEP, 'h0010_0002, 'hF, 1'b0, {what, " GAIN_STEP"});
    gain_refuse(REG_GAIN_STEP, 'h0010_0002, 'h1, 1'b0, {what, " GAIN_STEP by one strobe"});
    gain_refuse(ch_reg(2, CH_ENERGY), 'h0008_0200, 'hF, 1'b0, {what, " CH_ENERGY"});
    gain_refuse(gain_live_addr(2), 'h0000_0000, 'hF, 1'b0, {what, " GAIN_LIVE"});
    gain_write(REG_GAIN_LIMIT, 'hFFFF, 'hF, 1'b0, {what, " GAIN_LIMIT"});

    gain_calibrate(2, GAIN_HEIGHT_HIGH, label);
    gain_calibrate(6, GAIN_HEIGHT_HIGH, label);
    gain_calibrate(7, GAIN_HEIGHT_HIGH, label);
    gain_measure(gain_live_addr(2), 1'b0);
    gain_measure(REG_GAIN_LIMIT, 1'b0);
    gain_measure(REG_IRQ_STATUS, 1'b0);
    gain_measure(REG_GAIN_LIMIT, 1'b1);

    // GAIN_LIVE read at t_d + 3, 4 and 5 of one pulse each, on pulses that
    // step and pulses that only change A
    checked = 0;
    foreach (lags[index]) begin
      int     gain_old;
      int     accum_old;
      int     gain_new;
      int     accum_new;
      longint port;
      what = $sformatf("%s GAIN_LIVE at t_d + %0d", label, lags[index]);
      samples(60);
      gain_live(2, what, gain_old, accum_old);
      gain_new  = accum_old + gain_low >= gain_threshold ? gain_old + gain_step : gain_old;
      accum_new = accum_old + gain_low >= gain_threshold ? accum_old + gain_low - gain_threshold : accum_old + gain_low;
      port      = gain_port_edge(2, tb_edge + 200);
      decide    = gain_decide_edge(2, port);
      gain_fire_at(2, port, GAIN_HEIGHT_HIGH);
      gain_read_at(gain_live_addr(2), decide + lags[index], what, value, on_time);
      if (on_time) begin
        int gain_seen;
        int accum_seen;
        int gain_wanted;
        int accum_wanted;
        gain_seen    = int'(value & 'hFFFF);
        accum_seen   = int'($signed(value[31:16]));
        gain_wanted  = lags[index] >= GAIN_LAG_G ? gain_new : gain_old;
        accum_wanted = lags[index] >= GAIN_LAG_A ? accum_new : accum_old;
        checked++;
        if (gain_seen != gain_wanted || accum_seen != accum_wanted) begin
          tb_error($sformatf("%s: G %0d and A %0d, expected %0d and %0d (before %0d, %0d, after %0d, %0d)",
                             what, gain_seen, accum_seen, gain_wanted, accum_wanted, gain_old,
                             accum_old, gain_new, accum_new));
        end
      end
      if (gain_new != gain_old) begin
        cm_model_gain_last_step(2, step_decide, direction);
        if (step_decide != decide || direction != 1) begin
          tb_error($sformatf("%s: model's last step at t_d %0d direction %0d, planned t_d %0d", what,
                             step_decide, direction, decide));
        end
      end
    end

    // GAIN_LIMIT and the cause read at t_d + 5 and t_d + 6 of a stopped step
    for (int index = 0; index < 4; index++) begin
      int     reg_addr;
      int     bit_index;
      longint lag;
      reg_addr  = index < 2 ? REG_GAIN_LIMIT : REG_IRQ_STATUS;
      bit_index = index < 2 ? 6 : IRQ_GAIN_LIMIT;
      lag       = GAIN_LAG_LIMIT - 1 + longint'(index) % 2;
      what      = $sformatf("%s %s at t_d + %0d", label, index < 2 ? "GAIN_LIMIT" : "IRQ_STATUS", lag);
      samples(60);
      gain_write(REG_GAIN_LIMIT, 1 << 6, 'hF, 1'b0, what);
      cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_GAIN_LIMIT);
      gain_next_step(6, what, decide);
      gain_read_at(reg_addr, decide + lag, what, value, on_time);
      if (on_time) begin
        checked++;
        if (value[bit_index] != (lag >= GAIN_LAG_LIMIT)) begin
          tb_error($sformatf("%s: bit %0d reads %0d", what, bit_index, value[bit_index]));
        end
      end
    end

    // A clearing write of GAIN_LIMIT at each edge around the setting of bit 7.
    // The ends are decided by the read lag alone; the model judges them all.
    for (longint lag = 2; lag <= 9; lag++) begin
      what = $sformatf("%s GAIN_LIMIT cleared at t_d + %0d", label, lag);
      samples(60);
      gain_write(REG_GAIN_LIMIT, 1 << 7, 'hF, 1'b0, what);
      gain_next_step(7, what, decide);
      gain_clear_at('hFFFF_0000 | (1 << 7), decide + lag, what);
      samples(20);
      gain_read(REG_GAIN_LIMIT, what, value);
      if ((lag <= 2 && !value[7]) || (lag >= 9 && value[7])) begin
        tb_error($sformatf("%s: bit 7 reads %0d", what, value[7]));
      end
    end

    // W1C with other bits, and by strobe: bits 6 and 7 are set by now
    what = {label, " GAIN_LIMIT W1C"};
    gain_next_step(6, what, decide);
    gain_next_step(7, what, decide);
    gain_wait_until(decide + 20);
    gain_read(REG_GAIN_LIMIT, what, value);
    if ((value & 'hC0) != 'hC0) tb_error($sformatf("%s: GAIN_LIMIT 0x%04h before the writes", what, value));
    cm_tb.u_apb.write(REG_GAIN_LIMIT, 'hFFFF_0000 | (1 << 6));
    gain_read(REG_GAIN_LIMIT, what, value);
    if ((value & 'hC0) != 'h80) tb_error($sformatf("%s: GAIN_LIMIT 0x%04h after clearing bit 6", what, value));
    cm_tb.u_apb.write_known(REG_GAIN_LIMIT, 1 << 7, 'h2, 1'b0, on_time);
    gain_read(REG_GAIN_LIMIT, what, value);
    if ((value & 'hC0) != 'h80) tb_error($sformatf("%s: GAIN_LIMIT 0x%04h after a write of bit 7 without its strobe", what, value));
    cm_tb.u_apb.write_known(REG_GAIN_LIMIT, 1 << 7, 'h1, 1'b0, on_time);
    gain_read(REG_GAIN_LIMIT, what, value);
    if ((value & 'hC0) != 0) tb_error($sformatf("%s: GAIN_LIMIT 0x%04h after clearing bit 7", what, value));

    // irq_o with the cause enabled only
    what = {label, " irq_o"};
    gain_next_step(6, what, decide);
    gain_wait_until(decide + 20);
    cm_tb.u_apb.write(REG_IRQ_ENABLE, 0);
    gain_irq_expect(1'b0, {what, " with IRQ_ENABLE 0"});
    cm_tb.u_apb.write(REG_IRQ_ENABLE, 1 << IRQ_GAIN_LIMIT);
    gain_irq_expect(1'b1, {what, " with the cause enabled"});
    cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_GAIN_LIMIT);
    gain_irq_expect(1'b0, {what, " after the cause was cleared"});
    gain_next_step(7, what, decide);
    gain_wait_until(decide + GAIN_LAG_LIMIT);
    gain_irq_expect(1'b1, {what, " after a stopped step"});
    cm_tb.u_apb.write(REG_IRQ_ENABLE, 0);

    samples(100);
    tb_note($sformatf("%s: %0d timed reads checked", label, checked));
    if (checked != 10) tb_error($sformatf("%s: %0d of 10 timed reads checked", label, checked));

    // The limit bits were cleared during the run, so the replay's are
    // replaced by a clear of every bit at idle
    stop_run(label, 1'b0);
    gain_replay(label);
    gain_write(REG_GAIN_LIMIT, 'hFFFF, 'hF, 1'b1, {label, " clear"});
    gain_flags = 0;
    gain_cause = 1'b0;
    gain_check_state(label);
  endtask

  task automatic gain_registers();
    gain_test_begin();
    gain_reset_values("gain_registers reset");
    gain_registers_running("gain_registers");
    gain_registers_idle("gain_registers");
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Poisson pulses on channels 0 to 7 with every pulse gamma, windows across
  // the middle of their energies and a small K, so that the loop steps both
  // ways
  task automatic gain_reset_run(input string label, input int edges);
    gain_channels(16'h00FF);
    load_model("model_one_tree.apb");
    gain_bank_trees[0] = tree_count;
    gain_thresholds(GAIN_ALL_GAMMA);
    gain_latency_min();
    gain_set_windows(3000, 2500);
    gain_set_weights(3, 2, 8);
    gain_set(REG_GAIN_STEP, 4 | (200 << 16));
    gain_set(REG_GAIN_CTRL, 'h00FF);
    gain_start(label);
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 400.0e3);
    cycles(edges);
  endtask

  task automatic gain_reset();
    string label;
    int    gain;
    int    accum;
    int    moved;
    int    ups;
    int    downs;
    label = "gain_reset";

    // From the start state of the simulator
    gain_test_begin();
    gain_reset_values({label, " after the first reset"});

    // Reset under traffic with tracking on, part way through a burst
    gain_reset_run({label, " traffic"}, 12000);
    moved = 0;
    for (int ch = 0; ch < 8; ch++) begin
      gain_live(ch, label, gain, accum);
      if (gain != 256) moved++;
    end
    tb_note($sformatf("%s: %0d of 8 live gains moved before the reset", label, moved));
    if (moved == 0) tb_error($sformatf("%s: no live gain moved before the reset", label));
    while (cm_tb.u_axi.beat == 0) @(posedge cm_tb.clk);
    tb_note($sformatf("%s: reset at edge %0d with %0d bursts accepted, beat %0d", label, tb_edge,
                      cm_tb.u_axi.bursts, cm_tb.u_axi.beat));
    cm_tb.u_adc.drive_in_reset = 1'b1;
    cm_tb.apply_reset(40);
    cm_tb.u_adc.drive_in_reset = 1'b0;
    pg_set(-1, "rate_cps", 0.0);

    gain_test_begin();
    gain_reset_values({label, " after the reset under traffic"});
    gain_reset_run({label, " after the reset"}, 20000);
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 300);
    gain_stop({label, " after the reset"});
    ups   = 0;
    downs = 0;
    for (int ch = 0; ch < 8; ch++) begin
      ups += gain_ups[ch];
      downs += gain_downs[ch];
    end
    tb_note($sformatf("%s: %0d decisions counted, %0d up and %0d down steps after the reset", label,
                      gain_counted, ups, downs));
    if (ups == 0 || downs == 0) tb_error($sformatf("%s: the loop did not step both ways", label));
  endtask
