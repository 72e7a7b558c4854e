// ============================================================================
// cm_tb_test_front_idle.svh : DERIV_LAG written while idle
// ============================================================================

  // ==========================================================================
  // DERIV_LAG write against a rise after RUN = 0
  // ==========================================================================
  // Channel 0 runs at CH_CTRL 0x141 (DERIV_LAG 1) with every other setting at
  // its reset value, and stops. While idle, pulses of 3,000 codes arrive on a
  // noise-free baseline of 1,000, and a CH_CTRL write of 0x841 (DERIV_LAG 8)
  // completes k edges after the port edge p of the first rising sample
  // (3,086). A sample whose slot edge is the completion edge or one of the
  // two before it takes either LAG, so the block may find a second rising
  // edge there or none. Nothing may be counted or released, and a run started
  // afterwards must match the model.
  localparam int IDLE_BEFORE  = 40;
  localparam int IDLE_GAP     = 400;
  localparam int IDLE_SWEEP   = 14;
  localparam int IDLE_FINAL   = 4;
  localparam int IDLE_LAG_OLD = 'h141;
  localparam int IDLE_LAG_NEW = 'h841;

  // Completion edge of the last CH_CTRL write of channel 0, taken from the bus
  logic   idle_ctrl_done_q;
  longint idle_ctrl_done_edge = -1;

  always @(posedge cm_tb.clk) begin
    idle_ctrl_done_q <= cm_tb.psel && cm_tb.penable && cm_tb.pready && cm_tb.pwrite
                        && cm_tb.paddr == APB_ADDR_W'(ch_reg(0, CH_CTRL));
  end

  initial begin
    forever begin
      @(posedge cm_tb.clk);
      #(AT_EDGE_COUNT + 1);
      if (idle_ctrl_done_q === 1'b1 && !tb_in_reset) idle_ctrl_done_edge = tb_edge;
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  // The specification allows wait states, so the edges from the start of a
  // CH_CTRL write to its completion are measured on a write of the value
  // already held, which changes nothing.
  task automatic idle_ctrl_measure(input string label, output int lead);
    longint start;
    bit     error;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    start               = tb_edge;
    idle_ctrl_done_edge = -1;
    cm_tb.u_apb.write_known(ch_reg(0, CH_CTRL), IDLE_LAG_OLD, 'hF, 1'b1, error);
    if (error) tb_error($sformatf("%s: CH_CTRL write of 0x%03h refused while idle", label, IDLE_LAG_OLD));
    if (idle_ctrl_done_edge <= start) begin
      tb_error($sformatf("%s: no completion of the CH_CTRL write started after edge %0d seen on the bus",
                         label, start));
      lead = 3;
    end else begin
      lead = int'(idle_ctrl_done_edge - start);
    end
  endtask

  task automatic idle_ctrl_write(input string label, input longint target, input int lead);
    bit error;
    do begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end while (tb_edge < target - longint'(lead));
    if (tb_edge != target - longint'(lead)) begin
      tb_error($sformatf("%s: CH_CTRL write for edge %0d started late, at edge %0d", label, target,
                         tb_edge));
    end
    idle_ctrl_done_edge = -1;
    cm_tb.u_apb.write_known(ch_reg(0, CH_CTRL), IDLE_LAG_NEW, 'hF, 1'b1, error);
    if (error) tb_error($sformatf("%s: CH_CTRL write of 0x%03h refused while idle", label, IDLE_LAG_NEW));
    if (idle_ctrl_done_edge != target) begin
      tb_error($sformatf("%s: CH_CTRL write completed at edge %0d, %0d intended", label,
                         idle_ctrl_done_edge, target));
    end
  endtask

  // One pulse group on channel 0: the index and port edge of its 3,086
  function automatic void idle_pulse(output int rise_index, output longint rise_edge);
    if (cm_tb.u_adc.driven[0].size() != 0) begin
      tb_error($sformatf("idle_lag_write: %0d codes of the group before still queued",
                         cm_tb.u_adc.driven[0].size()));
    end
    rise_index = cm_tb.u_adc.codes[0].size() + IDLE_BEFORE + 1;
    for (int index = 0; index < IDLE_GAP; index++) begin
      cm_tb.u_adc.driven[0].push_back(1000 + int'(3000.0 * rise_shape(real'(index - IDLE_BEFORE))));
    end
    rise_edge = cm_tb.u_adc.first_edge[0] + 2 * longint'(rise_index);
  endfunction

  // Waits for the group to be sent, then checks its codes
  task automatic idle_pulse_end(input string label, input int rise_index);
    int listed[5] = '{1000, 3086, 3135, 2754, 2361};
    int last;
    int differ;
    while (cm_tb.u_adc.driven[0].size() != 0) cycles(2);
    samples(8);
    differ = 0;
    foreach (listed[index]) begin
      int at;
      at = rise_index - 1 + index;
      if (at >= cm_tb.u_adc.codes[0].size() || cm_tb.u_adc.codes[0][at] != listed[index]) differ++;
    end
    if (differ != 0) tb_error($sformatf("%s: %0d codes sent around the rise differ from the listed ones", label, differ));
    last = rise_index + IDLE_GAP - IDLE_BEFORE - 2;
    if (last >= cm_tb.u_adc.codes[0].size() || cm_tb.u_adc.codes[0][last] != 1000) begin
      tb_error($sformatf("%s: pulse not back at the baseline at the end of its group", label));
    end
  endtask

  // Strobes of one run on channel 0, one at each rise, none of them pile-up
  function automatic void idle_check_strobes(string label, longint rises[$]);
    if (port_strobe_edges[0].size() != rises.size()) begin
      tb_error($sformatf("%s: %0d decisions on channel 0, %0d expected", label,
                         port_strobe_edges[0].size(), rises.size()));
      return;
    end
    foreach (rises[index]) begin
      if (port_strobe_edges[0][index] - longint'(latency) != rises[index]) begin
        tb_error($sformatf("%s: decision %0d from trigger edge %0d, %0d expected", label, index,
                           port_strobe_edges[0][index] - longint'(latency), rises[index]));
      end
      if (port_strobe_classes[0][index] == int'(CLASS_PILEUP)) begin
        tb_error($sformatf("%s: decision %0d at edge %0d is pile-up", label, index,
                           port_strobe_edges[0][index]));
      end
    end
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic idle_lag_write();
    string       label;
    longint      rises[$];
    longint      rise_edge;
    longint      slot_edge;
    int          rise_index;
    int          lead;
    int          records;
    int          flagged;
    int unsigned status;
    int unsigned triggers_before;
    int unsigned losses_before;
    int unsigned pointer_before;
    int unsigned bursts_before;
    int unsigned triggers;
    int unsigned losses;
    int unsigned pointer;

    label = "idle_lag_write";
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    front_begin();
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    cm_tb.u_apb.write(ch_reg(0, CH_CTRL), IDLE_LAG_OLD);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    cm_tb.u_ring.keep = 1'b1;

    // Run with one pulse at DERIV_LAG 1
    port_watch_start();
    start_run();
    samples(200);
    idle_pulse(rise_index, rise_edge);
    rises.push_back(rise_edge);
    idle_pulse_end({label, " first run"}, rise_index);
    stop_run({label, " first run"}, 1'b0);
    idle_check_strobes({label, " first run"}, rises);

    // Idle from here on
    read_status(status);
    if (!status[STATUS_IDLE]) tb_error($sformatf("%s: STATUS.IDLE clear after the run (0x%08h)", label, status));
    cm_tb.u_apb.read_ok(ch_reg(0, CH_TRIGGERS), triggers_before);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_LOSSES), losses_before);
    cm_tb.u_apb.read_ok(RING_EVENT + RING_WPTR, pointer_before);
    bursts_before = cm_tb.u_axi.bursts;
    port_watch_start();

    // Write completing at s + 3, s the slot edge of 3,086, so 3,135 at s + 2
    // takes either LAG and 2,754 at s + 4 takes LAG 8
    idle_ctrl_measure(label, lead);
    idle_pulse(rise_index, rise_edge);
    slot_edge = rise_edge + (rise_edge % 2 == 0 ? 2 : 1);
    idle_ctrl_write({label, " at s + 3"}, slot_edge + 3, lead);
    tb_note($sformatf("%s: 3,086 at port edge %0d, slot edge %0d, CH_CTRL 0x%03h completed at %0d (lead %0d)",
                      label, rise_edge, slot_edge, IDLE_LAG_NEW, idle_ctrl_done_edge, lead));
    idle_pulse_end({label, " at s + 3"}, rise_index);

    // Completion 0 to 13 edges after 3,086 reached the port
    for (int offset = 0; offset < IDLE_SWEEP; offset++) begin
      string step;
      step = $sformatf("%s at p + %0d", label, offset);
      idle_ctrl_measure(step, lead);
      idle_pulse(rise_index, rise_edge);
      idle_ctrl_write(step, rise_edge + longint'(offset), lead);
      tb_note($sformatf("%s: 3,086 at port edge %0d, CH_CTRL 0x%03h completed at %0d", step,
                        rise_edge, IDLE_LAG_NEW, idle_ctrl_done_edge));
      idle_pulse_end(step, rise_index);
    end
    tb_note($sformatf("%s: %0d idle writes of DERIV_LAG 8 placed", label, IDLE_SWEEP + 1));

    // Nothing counted or released while idle
    read_status(status);
    if (!status[STATUS_IDLE]) tb_error($sformatf("%s: STATUS.IDLE clear after the idle pulses (0x%08h)", label, status));
    cm_tb.u_apb.read_ok(ch_reg(0, CH_TRIGGERS), triggers);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_LOSSES), losses);
    cm_tb.u_apb.read_ok(RING_EVENT + RING_WPTR, pointer);
    $display("IDLE %s: CH_TRIGGERS %0d to %0d, CH_LOSSES %0d to %0d, RING_WPTR 0x%0h to 0x%0h, %0d bursts, %0d strobes while idle",
             label, triggers_before, triggers, losses_before, losses, pointer_before, pointer,
             cm_tb.u_axi.bursts - bursts_before, port_strobe_edges[0].size());
    if (triggers != triggers_before || losses != losses_before) begin
      tb_error($sformatf("%s: CH_TRIGGERS %0d to %0d and CH_LOSSES %0d to %0d while idle", label,
                         triggers_before, triggers, losses_before, losses));
    end
    if (pointer != pointer_before || cm_tb.u_axi.bursts != bursts_before) begin
      tb_error($sformatf("%s: RING_WPTR 0x%0h to 0x%0h and %0d bursts while idle", label,
                         pointer_before, pointer, cm_tb.u_axi.bursts - bursts_before));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (port_strobe_edges[ch].size() != 0) begin
        tb_error($sformatf("%s: %0d strobes on channel %0d while idle, the first at edge %0d", label,
                           port_strobe_edges[ch].size(), ch, port_strobe_edges[ch][0]));
      end
    end

    // Run at DERIV_LAG 8 from a fresh seed
    rises.delete();
    port_watch_start();
    start_run();
    samples(200);
    for (int number = 0; number < IDLE_FINAL; number++) begin
      idle_pulse(rise_index, rise_edge);
      rises.push_back(rise_edge);
      idle_pulse_end($sformatf("%s last run pulse %0d", label, number), rise_index);
    end
    stop_run({label, " last run"}, 1'b0);
    if (cm_tb.u_ring.model_records != IDLE_FINAL) begin
      tb_error($sformatf("%s: the model gives %0d records in the last run, %0d expected", label,
                         cm_tb.u_ring.model_records, IDLE_FINAL));
    end
    idle_check_strobes({label, " last run"}, rises);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_TRIGGERS), triggers);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_LOSSES), losses);
    if (triggers - triggers_before != IDLE_FINAL || losses != losses_before) begin
      tb_error($sformatf("%s: last run CH_TRIGGERS %0d and CH_LOSSES %0d, %0d and %0d expected",
                         label, triggers, losses, triggers_before + IDLE_FINAL, losses_before));
    end
    records = 0;
    flagged = 0;
    foreach (cm_tb.u_ring.kept[index]) begin
      if (cm_tb.u_ring.entry_channel(cm_tb.u_ring.kept[index]) != 0) continue;
      records++;
      if (cm_tb.u_ring.kept[index][4][22]) flagged++;
    end
    if (records != IDLE_FINAL || flagged != 0) begin
      tb_error($sformatf("%s: last run %0d records, %0d with the pile-up flag, %0d and 0 expected",
                         label, records, flagged, IDLE_FINAL));
    end
  endtask
