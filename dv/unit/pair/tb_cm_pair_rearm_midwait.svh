// ============================================================================
// tb_cm_pair_rearm_midwait.svh : timing writes during the dead period
// ============================================================================

  // ==========================================================================
  // Cases
  // ==========================================================================
  localparam int MIDWAIT_STEP = 300;
  localparam int MIDWAIT_PROBES = 2;
  localparam int MIDWAIT_CASES = 9;

  // Counts are WAIT_REARM sample counts (1 at the first WAIT_REARM sample),
  // or samples after the trigger sample when in_dead is set. The change
  // completes write_offset edges after the slot edge of sample change_at.
  // With order_free set that edge is in the window where either value may be
  // taken, and the probes may give the outcome of the new value or old_triggers
  // and old_losses, that of the old one.
  typedef struct {
    string name;
    bit    step;
    bit    in_dead;
    int    dead_before;
    int    timeout_before;
    int    change_at;
    int    write_offset;
    int    dead_after;
    int    timeout_after;
    int    probe_at[MIDWAIT_PROBES];
    bit    probe_triggers[MIDWAIT_PROBES];
    int    probes;
    bit    order_free;
    int    old_triggers;
    int    old_losses;
  } midwait_t;

  int unsigned midwait_checked;

  function automatic midwait_t midwait_case(input int index);
    midwait_t value;
    value.step           = 1'b1;
    value.in_dead        = 1'b0;
    value.dead_before    = 0;
    value.timeout_before = 200;
    value.dead_after     = 0;
    value.write_offset   = -1;
    value.probes         = 2;
    value.order_free     = 1'b0;
    value.old_triggers   = 0;
    value.old_losses     = 0;
    case (index)
      0: begin
        value.name           = "timeout lowered below the count";
        value.change_at      = 120;
        value.timeout_after  = 80;
        value.probe_at       = '{300, 4240};
        value.probe_triggers = '{1'b0, 1'b0};
      end
      1: begin
        value.name           = "timeout lowered to the count of its sample";
        value.change_at      = 120;
        value.timeout_after  = 120;
        value.probe_at       = '{178, 0};
        value.probe_triggers = '{1'b1, 1'b0};
        value.probes         = 1;
      end
      2: begin
        value.name           = "timeout at the count, written one edge before its sample";
        value.change_at      = 119;
        value.timeout_after  = 119;
        value.probe_at       = '{178, 0};
        value.probe_triggers = '{1'b1, 1'b0};
        value.probes         = 1;
      end
      3: begin
        value.name           = "timeout at the count, written three edges after its sample";
        value.change_at      = 119;
        value.write_offset   = 3;
        value.timeout_after  = 119;
        value.probe_at       = '{178, 300};
        value.probe_triggers = '{1'b0, 1'b0};
      end
      4: begin
        value.name           = "timeout raised above the old one";
        value.timeout_before = 100;
        value.change_at      = 60;
        value.timeout_after  = 250;
        value.probe_at       = '{200, 340};
        value.probe_triggers = '{1'b0, 1'b1};
      end
      5: begin
        value.name           = "timeout set to 0";
        value.change_at      = 100;
        value.timeout_after  = 0;
        value.probe_at       = '{300, 4400};
        value.probe_triggers = '{1'b0, 1'b0};
      end
      6: begin
        value.name           = "DEAD_TIME lowered below the dead count";
        value.step           = 1'b0;
        value.in_dead        = 1'b1;
        value.dead_before    = 200;
        value.change_at      = 100;
        value.timeout_after  = 200;
        value.probe_at       = '{150, 320};
        value.probe_triggers = '{1'b0, 1'b1};
      end
      7: begin
        value.name           = "DEAD_TIME lowered to end at its sample";
        value.step           = 1'b0;
        value.in_dead        = 1'b1;
        value.dead_before    = 200;
        value.change_at      = 119;
        value.dead_after     = 120;
        value.timeout_after  = 200;
        value.probe_at       = '{150, 320};
        value.probe_triggers = '{1'b0, 1'b1};
      end
      // Last of the run, because a trigger taken by one side alone shifts
      // every later sequence number until the next seed
      default: begin
        value.name           = "timeout at the count, written one edge after its sample";
        value.change_at      = 119;
        value.write_offset   = 1;
        value.timeout_after  = 119;
        value.probe_at       = '{178, 0};
        value.probe_triggers = '{1'b1, 1'b0};
        value.probes         = 1;
        value.order_free     = 1'b1;
        value.old_triggers   = 2;
        value.old_losses     = 1;
      end
    endcase
    return value;
  endfunction

  // ==========================================================================
  // One channel through one case
  // ==========================================================================
  // Every write here is made with RUN set, so it is unit-only: the register
  // block refuses CH_DEAD_TIME while STATUS.IDLE is clear. The probes show
  // the state: a probe triggers only on an ARMED channel, and in the dead
  // period its rising edge is a loss.
  task automatic midwait_channel(input int ch, input midwait_t value);
    longint earlier;
    int     trigger;
    int     dead;
    int     last_probe;
    int     release_at;
    int     end_at;
    int     change;
    int     expect_triggers;
    int     expect_losses;
    int     dut_triggers;
    int     dut_losses;
    int     model_triggers;
    int     model_losses;

    if (value.dead_before != settings[ch].dead_time ||
          value.timeout_before != settings[ch].rearm_timeout) begin
      timing_write(ch, edge_now + 3, value.dead_before, value.timeout_before);
    end
    wait_cycles(20 + 6 * ch);
    dut_triggers   = dut_counts[ch][0];
    dut_losses     = dut_counts[ch][1];
    model_triggers = cm_model_counter(ch, 0);
    model_losses   = cm_model_counter(ch, 1);

    // Trigger
    earlier = cm_model_trigger_edge(ch);
    if (value.step) begin
      pg_step(ch, 16.0, real'(MIDWAIT_STEP), 1.5);
    end else begin
      pg_pulse(ch, 16.0, 400.0, 0);
    end
    repeat (400) begin
      @(posedge clk);
      if (cm_model_trigger_edge(ch) != earlier) begin
        break;
      end
    end
    trigger = sample_at_port(ch, cm_model_trigger_edge(ch));
    if (cm_model_trigger_edge(ch) == earlier || trigger < 0) begin
      check(1'b0, $sformatf("rearm_midwait %s, channel %0d: the model did not trigger", value.name,
                            ch));
      return;
    end
    dead = int'(dead_time[ch]);

    // Probes, release and change, placed from the trigger sample
    expect_triggers = 1;
    expect_losses   = 0;
    last_probe      = 0;
    for (int p = 0; p < value.probes; p++) begin
      int at;
      at = trigger + value.probe_at[p] + (value.in_dead ? 0 : dead - 1);
      pg_pulse(ch, real'(at - sample_code[ch].size()), 1000.0, 0);
      expect_triggers += int'(value.probe_triggers[p]);
      expect_losses   += int'(!value.probe_triggers[p]);
      last_probe = at;
    end
    end_at = last_probe + 300;
    if (value.step) begin
      release_at = last_probe + 150;
      pg_step(ch, real'(release_at - sample_code[ch].size()), -real'(MIDWAIT_STEP), 1.5);
      pg_pulse(ch, real'(release_at + 100 - sample_code[ch].size()), 1000.0, 0);
      expect_triggers++;
      end_at = release_at + 400;
    end
    change = trigger + value.change_at + (value.in_dead ? 0 : dead - 1);
    records_held[ch] = value.order_free;
    timing_write(ch, slot_edge(ch, change) + longint'(value.write_offset), value.dead_after,
                 value.timeout_after);

    while (sample_code[ch].size() < end_at) begin
      @(posedge clk);
    end
    wait_cycles(300);

    // Outcome against the rule
    dut_triggers   = dut_counts[ch][0] - dut_triggers;
    dut_losses     = dut_counts[ch][1] - dut_losses;
    model_triggers = cm_model_counter(ch, 0) - model_triggers;
    model_losses   = cm_model_counter(ch, 1) - model_losses;
    $display("rearm_midwait %s, channel %0d: trigger sample %0d, change at sample %0d", value.name,
             ch, trigger, change);
    $display("rearm_midwait %s, channel %0d: %0d triggers and %0d losses (model %0d and %0d)",
             value.name, ch, dut_triggers, dut_losses, model_triggers, model_losses);
    if (value.order_free) begin
      check((dut_triggers == expect_triggers && dut_losses == expect_losses) ||
              (dut_triggers == value.old_triggers && dut_losses == value.old_losses), $sformatf(
            "rearm_midwait %s, channel %0d: %0d triggers and %0d losses, the rule gives %0d and %0d or %0d and %0d",
            value.name, ch, dut_triggers, dut_losses, expect_triggers, expect_losses,
            value.old_triggers, value.old_losses));
      check((model_triggers == expect_triggers && model_losses == expect_losses) ||
              (model_triggers == value.old_triggers && model_losses == value.old_losses),
            $sformatf(
            "rearm_midwait %s, channel %0d: model has %0d triggers and %0d losses, the rule gives %0d and %0d or %0d and %0d",
            value.name, ch, model_triggers, model_losses, expect_triggers, expect_losses,
            value.old_triggers, value.old_losses));
    end else begin
      check(dut_triggers == expect_triggers && dut_losses == expect_losses, $sformatf(
            "rearm_midwait %s, channel %0d: %0d triggers and %0d losses, the rule gives %0d and %0d",
            value.name, ch, dut_triggers, dut_losses, expect_triggers, expect_losses));
      check(model_triggers == expect_triggers && model_losses == expect_losses, $sformatf(
            "rearm_midwait %s, channel %0d: model has %0d triggers and %0d losses, the rule gives %0d and %0d",
            value.name, ch, model_triggers, model_losses, expect_triggers, expect_losses));
    end
    midwait_checked++;

    // Records of an order-free case are compared only where both sides took
    // the same value. Otherwise each side must have one record a trigger.
    if (value.order_free) begin
      if (dut_triggers == model_triggers) begin
        records_held[ch] = 1'b0;
        match_records(ch);
      end else begin
        check(dut_records[ch].size() == dut_triggers &&
                model_records[ch].size() == model_triggers, $sformatf(
              "rearm_midwait %s, channel %0d: %0d and %0d records held for %0d and %0d triggers",
              value.name, ch, dut_records[ch].size(), model_records[ch].size(), dut_triggers,
              model_triggers));
        $display("rearm_midwait %s, channel %0d: the design took the %s value, the model the %s",
                 value.name, ch, dut_triggers == expect_triggers ? "new" : "old",
                 model_triggers == expect_triggers ? "new" : "old");
        dut_records[ch].delete();
        model_records[ch].delete();
        records_held[ch]    = 1'b0;
        counts_apart[ch][0] += dut_triggers - model_triggers;
        counts_apart[ch][1] += dut_losses - model_losses;
      end
    end

    if (settings[ch].dead_time != 0 || settings[ch].rearm_timeout != 200) begin
      timing_write(ch, edge_now + 3, 0, 200);
    end
  endtask

  // ==========================================================================
  // The write that the register block allows
  // ==========================================================================
  // CH_DEAD_TIME is accepted while STATUS.IDLE is set, so with RUN clear and
  // the unit quiet, while the trigger states still run. Nothing can trigger
  // or count then, and the next run starts from a new seed.
  task automatic midwait_idle();
    int dut_triggers  [DRIVEN];
    int dut_losses    [DRIVEN];
    int model_triggers[DRIVEN];
    int model_losses  [DRIVEN];
    for (int ch = 0; ch < DRIVEN; ch++) begin
      dut_triggers[ch]   = dut_counts[ch][0];
      dut_losses[ch]     = dut_counts[ch][1];
      model_triggers[ch] = cm_model_counter(ch, 0);
      model_losses[ch]   = cm_model_counter(ch, 1);
      pg_step(ch, 16.0 + 3.0 * ch, real'(MIDWAIT_STEP), 1.5);
    end
    wait_cycles(2 * (16 + int'(dead_time[0]) + 40));

    stop_run();
    for (int ch = 0; ch < DRIVEN; ch++) begin
      timing_write(ch, edge_now + 3, 0, 20);
      pg_pulse(ch, 10.0, 1000.0, 0);
    end
    wait_cycles(400);
    for (int ch = 0; ch < DRIVEN; ch++) begin
      pg_step(ch, 4.0, -real'(MIDWAIT_STEP), 1.5);
    end
    wait_cycles(400);

    start_run();
    for (int ch = 0; ch < DRIVEN; ch++) begin
      pg_pulse(ch, 10.0 + 3.0 * ch, 1000.0, 0);
    end
    wait_cycles(1000);

    for (int ch = 0; ch < DRIVEN; ch++) begin
      int triggers;
      int losses;
      int expected_triggers;
      int expected_losses;
      triggers          = dut_counts[ch][0] - dut_triggers[ch];
      losses            = dut_counts[ch][1] - dut_losses[ch];
      expected_triggers = cm_model_counter(ch, 0) - model_triggers[ch];
      expected_losses   = cm_model_counter(ch, 1) - model_losses[ch];
      $display("rearm_midwait idle write, channel %0d: %0d triggers and %0d losses", ch, triggers,
               losses);
      check(triggers == 2 && losses == 0, $sformatf(
            "rearm_midwait idle write, channel %0d: %0d triggers and %0d losses, 2 and 0 expected",
            ch, triggers, losses));
      check(expected_triggers == 2 && expected_losses == 0, $sformatf(
            "rearm_midwait idle write, channel %0d: model has %0d triggers and %0d losses", ch,
            expected_triggers, expected_losses));
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic rearm_midwait();
    for (int index = 0; index < MIDWAIT_CASES; index++) begin
      midwait_t value;
      value = midwait_case(index);
      fork
        midwait_channel(0, value);
        midwait_channel(1, value);
      join
      wait_cycles(200);
    end

    // A new run numbers the triggers from 0 again on both sides
    stop_run();
    start_run();
    midwait_idle();
  endtask
