// ============================================================================
// tb_cm_pair_long_wait.svh : WAIT_REARM waits past the timer's top
// ============================================================================

  // ==========================================================================
  // Cases
  // ==========================================================================
  localparam int LONG_WAIT_STEP = 300;
  localparam int LONG_WAIT_CASES = 4;
  localparam int LONG_WAIT_PROBES = 2;
  // The front end's wait count holds at this value, so the long waits run
  // past it
  localparam int LONG_WAIT_TIMER_TOP = 8191;

  // Counts are WAIT_REARM sample counts, 1 at the first WAIT_REARM sample. A
  // change_at of 0 leaves REARM_TIMEOUT as it was set before the step.
  typedef struct {
    string name;
    int    timeout_before;
    int    change_at;
    int    timeout_after;
    int    probe_at[LONG_WAIT_PROBES];
    bit    probe_triggers[LONG_WAIT_PROBES];
    int    probes;
  } long_wait_t;

  int unsigned long_wait_checked;

  function automatic long_wait_t long_wait_case(input int index);
    long_wait_t value;
    value.change_at     = 0;
    value.timeout_after = 0;
    value.probes        = 1;
    case (index)
      0: begin
        value.name           = "timeout 0 past the timer's top";
        value.timeout_before = 0;
        value.probe_at       = '{LONG_WAIT_TIMER_TOP + 120, 0};
        value.probe_triggers = '{1'b0, 1'b0};
      end
      1: begin
        value.name           = "timeout 4095";
        value.timeout_before = 4095;
        value.probe_at       = '{4000, 4095 + 150};
        value.probe_triggers = '{1'b0, 1'b1};
        value.probes         = 2;
      end
      2: begin
        value.name           = "timeout 1";
        value.timeout_before = 1;
        value.probe_at       = '{150, 0};
        value.probe_triggers = '{1'b1, 1'b0};
      end
      default: begin
        value.name           = "timeout lowered below the count and held past the top";
        value.timeout_before = 4000;
        value.change_at      = 1200;
        value.timeout_after  = 100;
        value.probe_at       = '{LONG_WAIT_TIMER_TOP + 1 + 100 + 120, 0};
        value.probe_triggers = '{1'b0, 1'b0};
      end
    endcase
    return value;
  endfunction

  // ==========================================================================
  // One channel through one case
  // ==========================================================================
  // A DC step triggers once and then holds y above REARM, so the channel
  // waits in WAIT_REARM until the timeout, if any, or the release of the
  // step. A probe triggers only on an ARMED channel, and in the dead period
  // its rising edge is a loss. The step is released after the last probe,
  // and a final pulse triggers once the channel is ARMED. The write during
  // the wait is made with RUN set, so it is unit-only.
  task automatic long_wait_channel(input int ch, input long_wait_t value);
    longint earlier;
    int     trigger;
    int     dead;
    int     last_probe;
    int     release_at;
    int     change;
    int     expect_triggers;
    int     expect_losses;
    int     dut_triggers;
    int     dut_losses;
    int     model_triggers;
    int     model_losses;

    timing_write(ch, edge_now + 3, 0, value.timeout_before);
    wait_cycles(20 + 6 * ch);
    dut_triggers   = dut_counts[ch][0];
    dut_losses     = dut_counts[ch][1];
    model_triggers = cm_model_counter(ch, 0);
    model_losses   = cm_model_counter(ch, 1);

    // Trigger on the step
    earlier = cm_model_trigger_edge(ch);
    pg_step(ch, 16.0, real'(LONG_WAIT_STEP), 1.5);
    repeat (400) begin
      @(posedge clk);
      if (cm_model_trigger_edge(ch) != earlier) begin
        break;
      end
    end
    trigger = sample_at_port(ch, cm_model_trigger_edge(ch));
    if (cm_model_trigger_edge(ch) == earlier || trigger < 0) begin
      check(1'b0, $sformatf("long_wait %s, channel %0d: the model did not trigger", value.name,
                            ch));
      return;
    end
    dead = int'(dead_time[ch]);

    // Probes, release, final pulse and change, placed from the trigger sample
    expect_triggers = 2;
    expect_losses   = 0;
    last_probe      = 0;
    for (int p = 0; p < value.probes; p++) begin
      int at;
      at = trigger + dead - 1 + value.probe_at[p];
      pg_pulse(ch, real'(at - sample_code[ch].size()), 1000.0, 0);
      expect_triggers += int'(value.probe_triggers[p]);
      expect_losses   += int'(!value.probe_triggers[p]);
      last_probe = at;
    end
    release_at = last_probe + 150;
    pg_step(ch, real'(release_at - sample_code[ch].size()), -real'(LONG_WAIT_STEP), 1.5);
    pg_pulse(ch, real'(release_at + 100 - sample_code[ch].size()), 1000.0, 0);
    if (value.change_at != 0) begin
      change = trigger + dead - 1 + value.change_at;
      timing_write(ch, slot_edge(ch, change) - 1, 0, value.timeout_after);
    end

    while (sample_code[ch].size() < release_at + 400) begin
      @(posedge clk);
    end
    wait_cycles(300);

    // Outcome against the rule
    dut_triggers   = dut_counts[ch][0] - dut_triggers;
    dut_losses     = dut_counts[ch][1] - dut_losses;
    model_triggers = cm_model_counter(ch, 0) - model_triggers;
    model_losses   = cm_model_counter(ch, 1) - model_losses;
    $display("long_wait %s, channel %0d: trigger sample %0d, %0d triggers and %0d losses (model %0d and %0d)",
             value.name, ch, trigger, dut_triggers, dut_losses, model_triggers, model_losses);
    check(dut_triggers == expect_triggers && dut_losses == expect_losses, $sformatf(
          "long_wait %s, channel %0d: %0d triggers and %0d losses, the rule gives %0d and %0d",
          value.name, ch, dut_triggers, dut_losses, expect_triggers, expect_losses));
    check(model_triggers == expect_triggers && model_losses == expect_losses, $sformatf(
          "long_wait %s, channel %0d: model has %0d triggers and %0d losses, the rule gives %0d and %0d",
          value.name, ch, model_triggers, model_losses, expect_triggers, expect_losses));
    long_wait_checked++;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic long_wait();
    for (int index = 0; index < LONG_WAIT_CASES; index++) begin
      long_wait_t value;
      value = long_wait_case(index);
      fork
        long_wait_channel(0, value);
        long_wait_channel(1, value);
      join
      wait_cycles(200);
    end
  endtask
