// ============================================================================
// cm_front_checker.sv : trigger, gate and baseline assertions for cm_front
// ============================================================================

module cm_front_checker
  import cm_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input pair_sample_t                                 adc_front_sample_i,
    input logic                                         run_i,
    input channel_cfg_t [         1:0]                  regs_front_channel_i,
    input logic         [         1:0][DEAD_TIME_W-1:0] regs_front_dead_time_i,
    input trigger_t                                     front_feat_trigger_o,
    input gate_end_t                                    front_feat_gate_end_o,
    input logic         [         1:0]                  front_regs_trigger_o,
    input logic         [         1:0]                  front_regs_loss_o,
    input logic                                         front_regs_busy_o,
    input logic                                         update_i,
    input logic                                         update_odd_i,
    input logic                                         seed_i,
    input logic                                         trigger_i,
    input logic                                         armed_i,
    input logic signed  [SIGNED_W-1:0]                  level_i,
    input logic signed  [SIGNED_W-1:0]                  slope_i,
    input logic signed  [BASELINE_W:0]                  error_i,
    input logic         [         1:0][ BASELINE_W-1:0] baseline_i,
    input logic         [         1:0][       TS_W-1:0] pulse_timestamp_i,
    input logic         [         1:0]                  peak_open_i,
    input logic         [         1:0]                  gate_open_i,
    input logic         [         1:0]                  seeded_i,
    input logic                                         active_i,
    input logic                                         frozen_i,
    input logic                                         rising_i,
    input logic                                         loss_i,
    input logic                                         dead_i,
    input logic                                         wait_rearm_i,
    input logic                                         recover_i,
    input logic                                         next_armed_i,
    input logic                                         next_recover_i,
    input logic                                         below_rearm_i
);

  // Only a few fields of the stream, the events and the configuration are checked
  logic unused_fields;
  assign unused_fields = ^{adc_front_sample_i, front_feat_trigger_o, front_feat_gate_end_o,
                           regs_front_channel_i};

  // Trigger sample to trigger event, at the longest peak window
  localparam int unsigned EVENT_BOUND = 2 * PEAK_WIN_MAX + 4;
  localparam int unsigned SINCE_W = DEAD_TIME_W + 2;
  localparam int unsigned EDGE_AGE_W = 6;
  localparam int unsigned LAG_INDEX_W = $clog2(LAG_MAX);
  localparam int unsigned WAIT_COUNT_W = REARM_TIMEOUT_W + 1;
  localparam int unsigned GATE_COUNT_W = GATE_W + 1;
  localparam logic [EDGE_AGE_W-1:0] EDGE_AGE_MAX = '1;
  localparam logic [WAIT_COUNT_W-1:0] WAIT_COUNT_MAX = '1;

  // The properties sample rst_ni through disable iff, while the counters
  // below reset on it asynchronously
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Stream and configuration
  // ==========================================================================
  assert_pair_alternates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adc_front_sample_i.valid && $past(
      adc_front_sample_i.valid
  ) |-> adc_front_sample_i.odd != $past(
      adc_front_sample_i.odd
  ));

  assert_count_pulses_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {front_regs_trigger_o, front_regs_loss_o}
  ));

  assert_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        front_feat_trigger_o.valid,
        front_feat_gate_end_o.valid,
        front_regs_trigger_o,
        front_regs_loss_o,
        front_regs_busy_o
      }
  ));

  // ==========================================================================
  // Samples at stage 2
  // ==========================================================================
  // The polarity-corrected sample of the stream and its repeated mark,
  // delayed to the stage 2 edge of the design, give the derivative and the
  // step without the design's history
  logic [SAMPLE_W-1:0] signal_in;
  logic [SAMPLE_W-1:0] signal_delay1_q;
  logic [SAMPLE_W-1:0] signal_delay2_q;
  logic                repeated_delay1_q;
  logic                repeated_delay2_q;
  logic [         3:0] lag_delay1_q;
  logic [         3:0] lag_delay2_q;

  assign signal_in = regs_front_channel_i[adc_front_sample_i.odd].polarity ?
                     ~adc_front_sample_i.code : adc_front_sample_i.code;

  // LAG is carried with the sample because the design takes it for its tap
  // at stage 0. A CH_CTRL write in the order-free edges of a sample then
  // gives both taps the same LAG.
  always_ff @(posedge clk_i) begin
    signal_delay1_q   <= signal_in;
    signal_delay2_q   <= signal_delay1_q;
    repeated_delay1_q <= adc_front_sample_i.repeated;
    repeated_delay2_q <= repeated_delay1_q;
    lag_delay1_q      <= regs_front_channel_i[adc_front_sample_i.odd].deriv_lag;
    lag_delay2_q      <= lag_delay1_q;
  end

  // Tap index of a LAG, clamped to the history. A LAG outside 1 to 8 fails
  // the gate rules below.
  function automatic logic [LAG_INDEX_W-1:0] lag_to_index(input logic [3:0] lag);
    if (lag == '0) begin
      return '0;
    end else if (lag > 4'(LAG_MAX)) begin
      return LAG_INDEX_W'(LAG_MAX - 1);
    end
    return LAG_INDEX_W'(lag - 4'd1);
  endfunction

  // ==========================================================================
  // Trigger rules
  // ==========================================================================
  assert_trigger_only_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i && trigger_i |-> armed_i);

  // At the seed the tracker, the tap and the derivative all read the seed
  assert_seed_is_flat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_i && seed_i |-> level_i == '0 && slope_i == '0 && error_i == '0);

  assert_busy_covers_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|peak_open_i) || (|gate_open_i) |-> front_regs_busy_o);

  // ==========================================================================
  // Per-channel pulse order
  // ==========================================================================
  for (genvar ch = 0; ch < 2; ch++) begin : g_channel
    localparam logic Odd = ch[0];

    logic                   event_trigger;
    logic                   event_gate_end;
    logic                   gate_pending_q;
    logic [    SINCE_W-1:0] since_trigger_q;
    logic                   seen_trigger_q;
    logic [DEAD_TIME_W-1:0] dead_time_q;
    logic [   SAMPLE_W-1:0] trig_threshold_q;
    logic [            5:0] event_wait_q;
    logic                   event_pending_q;

    assign event_trigger  = front_feat_trigger_o.valid && front_feat_trigger_o.odd == Odd;
    assign event_gate_end = front_feat_gate_end_o.valid && front_feat_gate_end_o.odd == Odd;

    // The gate rules and the dead-time floor are what keep one pulse per
    // channel in flight, so they are checked wherever the channel runs
    assert_gate_rules :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_i && regs_front_channel_i[ch].enable |->
      regs_front_channel_i[ch].pre_trigger <= 5'(PRE_MAX) && regs_front_channel_i[ch].peak_window >= 5'd1 &&
      regs_front_channel_i[ch].peak_window <= 5'(PEAK_WIN_MAX) && regs_front_channel_i[ch].deriv_lag >= 4'd1 &&
      regs_front_channel_i[ch].deriv_lag <= 4'(LAG_MAX) &&
      GATE_W'(regs_front_channel_i[ch].pre_trigger) + GATE_W'(regs_front_channel_i[ch].peak_window) <= regs_front_channel_i[ch].long_len &&
      regs_front_dead_time_i[ch] >= DEAD_TIME_W'(regs_front_channel_i[ch].long_len));

    // The interleaved history shifts at every edge, so a channel in use must
    // present a sample in each of its slots
    assert_slots_filled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      adc_front_sample_i.valid && adc_front_sample_i.odd == Odd &&
      (seeded_i[ch] || peak_open_i[ch] || gate_open_i[ch]) |->
      $past(
        adc_front_sample_i.valid, 2
    ));

    // Samples of this channel since its last trigger, and the dead time and
    // THR that the design took at that trigger
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_trigger_q  <= '0;
        seen_trigger_q   <= 1'b0;
        dead_time_q      <= '0;
        trig_threshold_q <= '0;
      end else if (update_i && update_odd_i == Odd) begin
        if (seed_i) begin
          seen_trigger_q <= 1'b0;
        end else if (trigger_i) begin
          since_trigger_q  <= SINCE_W'(1);
          seen_trigger_q   <= 1'b1;
          dead_time_q      <= regs_front_dead_time_i[ch];
          trig_threshold_q <= regs_front_channel_i[ch].trig_threshold;
        end else if (since_trigger_q != '1) begin
          since_trigger_q <= since_trigger_q + SINCE_W'(1);
        end
      end
    end

    assert_dead_time_spacing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_i && update_odd_i == Odd && trigger_i && seen_trigger_q |->
      since_trigger_q >= SINCE_W'(dead_time_q));

    // Each trigger event is followed by its gate end before the next one
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gate_pending_q <= 1'b0;
      end else if (event_trigger || event_gate_end) begin
        gate_pending_q <= event_trigger && !event_gate_end;
      end
    end

    assert_trigger_after_gate_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni) event_trigger |-> !gate_pending_q);

    assert_gate_end_after_trigger :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_gate_end |-> gate_pending_q || event_trigger);

    // A counted trigger gives its event within the peak window and a margin
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        event_pending_q <= 1'b0;
        event_wait_q    <= '0;
      end else if (front_regs_trigger_o[ch]) begin
        event_pending_q <= 1'b1;
        event_wait_q    <= '0;
      end else if (event_trigger) begin
        event_pending_q <= 1'b0;
      end else if (event_pending_q) begin
        event_wait_q <= event_wait_q + 6'd1;
      end
    end

    assert_event_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_pending_q |-> event_wait_q <= 6'(EVENT_BOUND));

    assert_event_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) event_trigger |-> event_pending_q);

    // The trigger sample itself is in the peak window
    assert_peak_reaches_threshold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_trigger |-> front_feat_trigger_o.peak >= $signed(
        {1'b0, trig_threshold_q}
    ));

    // A pulse never moves its own baseline
    assert_baseline_frozen :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        peak_open_i[ch] || gate_open_i[ch]
    ) |-> baseline_i[ch] == $past(
        baseline_i[ch]
    ));

    // The trigger time is captured on armed samples only, so it must hold
    // from the trigger to the event
    assert_time_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        peak_open_i[ch]
    ) |-> pulse_timestamp_i[ch] == $past(
        pulse_timestamp_i[ch]
    ));

    // ------------------------------------------------------------------------
    // Dead period and losses
    // ------------------------------------------------------------------------
    // Rising edges, the dead period and the own edge are rebuilt here from
    // the stream, the seed, the trigger and ARMED alone
    logic                                         sample;
    logic                                         compared;
    logic        [ LAG_INDEX_W-1:0]               lag_index;
    logic        [    EDGE_AGE_W:0]               lag_last;
    logic        [    EDGE_AGE_W:0]               edge_distance;
    logic signed [    SIGNED_W-1:0]               threshold;
    logic signed [    SIGNED_W-1:0]               slope_now;
    logic signed [    SIGNED_W-1:0]               step_now;
    logic                                         slope_high;
    logic                                         step_high;
    logic                                         slope_before_high;
    logic                                         step_before_high;
    logic                                         slope_cross;
    logic                                         step_cross;
    logic                                         slope_completes;
    logic                                         step_completes;
    logic                                         lag_edge;
    logic                                         step_edge;
    logic                                         rule_edge;
    logic                                         rising;
    logic                                         sample_delay1_q;
    logic                                         sample_delay2_q;
    logic                                         unbroken;
    logic                                         unbroken_q;
    logic        [     LAG_MAX-1:0][SAMPLE_W-1:0] history_q;
    logic                                         slope_high_q;
    logic                                         step_high_q;
    logic                                         repeated_last_q;
    logic                                         edge_seen_q;
    logic                                         edge_slope_low_q;
    logic                                         edge_step_low_q;
    logic                                         slope_between_q;
    logic                                         step_between_q;
    logic                                         slope_held_q;
    logic        [  EDGE_AGE_W-1:0]               edge_age_q;
    logic                                         in_dead_q;
    logic                                         own_seen_q;
    logic        [WAIT_COUNT_W-1:0]               wait_count_q;
    logic        [  WAIT_COUNT_W:0]               wait_position;
    logic        [WAIT_COUNT_W-1:0]               timeout;
    logic                                         timeout_due;
    logic                                         loss_expected_q;

    assign sample    = update_i && update_odd_i == Odd;
    assign compared  = !repeated_delay2_q;
    assign threshold = $signed({1'b0, regs_front_channel_i[ch].pileup_threshold});

    // The completion window takes LAG at stage 2, as the design does
    assign lag_index = lag_to_index(lag_delay2_q);
    assign lag_last  = (EDGE_AGE_W + 1)'(lag_to_index(regs_front_channel_i[ch].deriv_lag));

    // Every sample before the seed is s[n0], so d[n0] and e[n0] are 0
    assign slope_now = seed_i ? '0 :
                       $signed({1'b0, signal_delay2_q}) - $signed({1'b0, history_q[lag_index]});
    assign step_now  = seed_i ? '0 :
                       $signed({1'b0, signal_delay2_q}) - $signed({1'b0, history_q[0]});

    // The previous comparisons are those of the last sample that was not
    // repeated, each made with its own PU_THR, so a write between two samples
    // cannot move them. d[n0 - 1] and e[n0 - 1] are 0.
    assign slope_high        = slope_now >= threshold;
    assign step_high         = step_now >= threshold;
    assign slope_before_high = seed_i ? SIGNED_W'(0) >= threshold : slope_high_q;
    assign step_before_high  = seed_i ? SIGNED_W'(0) >= threshold : step_high_q;

    assign slope_cross = compared && slope_high && !slope_before_high;
    assign step_cross  = compared && step_high && !step_before_high;

    // Completion of the last rising edge m, with n - m counted in slots
    assign edge_distance   = (EDGE_AGE_W + 1)'(edge_age_q) + (EDGE_AGE_W + 1)'(1);
    assign slope_completes = slope_cross && edge_seen_q && edge_slope_low_q && !slope_between_q &&
                             edge_distance <= lag_last;
    assign step_completes  = step_cross && edge_seen_q && edge_step_low_q && !step_between_q &&
                             slope_held_q;

    assign lag_edge  = slope_cross && !slope_completes;
    assign step_edge = step_cross && !step_completes;
    assign rule_edge = lag_edge || step_edge;

    // The design's history holds the channel's own samples only while every
    // slot since the seed has brought one. A channel enabled again between
    // runs breaks that until its next seed, where the specification sets no
    // rule, so there the design's edges are taken.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sample_delay1_q <= 1'b0;
        sample_delay2_q <= 1'b0;
      end else begin
        sample_delay1_q <= sample;
        sample_delay2_q <= sample_delay1_q;
      end
    end

    assign unbroken = seed_i || (sample_delay2_q && unbroken_q);
    assign rising   = unbroken ? rule_edge : rising_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unbroken_q       <= 1'b0;
        history_q        <= '0;
        slope_high_q     <= 1'b0;
        step_high_q      <= 1'b0;
        repeated_last_q  <= 1'b0;
        edge_seen_q      <= 1'b0;
        edge_slope_low_q <= 1'b0;
        edge_step_low_q  <= 1'b0;
        slope_between_q  <= 1'b0;
        step_between_q   <= 1'b0;
        slope_held_q     <= 1'b0;
        edge_age_q       <= EDGE_AGE_MAX;
        in_dead_q        <= 1'b0;
        own_seen_q       <= 1'b0;
      end else if (sample) begin
        unbroken_q      <= unbroken;
        history_q       <= seed_i ? {LAG_MAX{signal_delay2_q}} :
                                    {history_q[LAG_MAX-2:0], signal_delay2_q};
        repeated_last_q <= !compared;

        // State of the last rising edge, left alone by repeated samples
        if (compared) begin
          slope_high_q <= slope_high;
          step_high_q  <= step_high;
          if (rising) begin
            edge_seen_q      <= 1'b1;
            edge_slope_low_q <= !slope_high;
            edge_step_low_q  <= !step_high;
            slope_between_q  <= 1'b0;
            step_between_q   <= 1'b0;
            slope_held_q     <= slope_high;
          end else begin
            edge_seen_q     <= edge_seen_q && !seed_i;
            slope_between_q <= slope_between_q || slope_cross;
            step_between_q  <= step_between_q || step_cross;
            slope_held_q    <= slope_held_q && slope_high;
          end
        end

        if (rising) begin
          edge_age_q <= '0;
        end else if (seed_i) begin
          edge_age_q <= EDGE_AGE_MAX;
        end else if (edge_age_q != EDGE_AGE_MAX) begin
          edge_age_q <= edge_age_q + EDGE_AGE_W'(1);
        end
        if (seed_i) begin
          in_dead_q <= 1'b0;
        end else if (trigger_i) begin
          in_dead_q  <= 1'b1;
          own_seen_q <= rising || edge_age_q < EDGE_AGE_W'(regs_front_channel_i[ch].pre_trigger);
        end else if (in_dead_q) begin
          in_dead_q  <= !next_armed_i;
          own_seen_q <= own_seen_q || rising;
        end
      end
    end

    assert_rising_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sample && unbroken |-> rising_i == rule_edge);

    assert_loss_only_dead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sample && loss_i |-> in_dead_q);

    assert_loss_not_own_edge :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sample && loss_i |-> own_seen_q);

    assert_every_later_edge_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample && in_dead_q && !seed_i && rising && own_seen_q |-> loss_i);

    assert_dead_states :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample && !seed_i |-> in_dead_q == (dead_i || wait_rearm_i || recover_i));

    assert_no_arm_on_loss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sample && loss_i |-> !next_armed_i);

    assert_gate_inside_dead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample && !seed_i && gate_open_i[ch] |-> dead_i);

    // Counted exactly when RUN applies, one edge after the sample
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loss_expected_q <= 1'b0;
      end else begin
        loss_expected_q <= sample && loss_i && active_i;
      end
    end

    assert_loss_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) front_regs_loss_o[ch] == loss_expected_q);

    // ------------------------------------------------------------------------
    // Pile-up flag
    // ------------------------------------------------------------------------
    // Rising edges of the long gate, g = n_t - PRE to g + LONG - 1, from the
    // edges of the PRE_MAX samples before each sample
    logic [     PRE_MAX-1:0] edge_history_q;
    logic [     PRE_MAX-1:0] pre_mask;
    logic [GATE_COUNT_W-1:0] edges_at_trigger;
    logic [GATE_COUNT_W-1:0] gate_edges_q;
    logic [      GATE_W-1:0] gate_rest_q;
    logic [      GATE_W-1:0] rest_at_trigger;
    logic                    pileup_expected_q;

    assign pre_mask = PRE_MAX'((1 << regs_front_channel_i[ch].pre_trigger) - 1);
    assign edges_at_trigger = GATE_COUNT_W'(rising) + GATE_COUNT_W'($countones(
        edge_history_q & pre_mask
    ));
    assign rest_at_trigger = regs_front_channel_i[ch].long_len -
                             GATE_W'(regs_front_channel_i[ch].pre_trigger) - GATE_W'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_history_q    <= '0;
        gate_edges_q      <= '0;
        gate_rest_q       <= '0;
        pileup_expected_q <= 1'b0;
      end else if (sample) begin
        edge_history_q <= seed_i ? '0 : {edge_history_q[PRE_MAX-2:0], rising};
        if (trigger_i) begin
          gate_edges_q <= edges_at_trigger;
          gate_rest_q  <= rest_at_trigger;
          if (rest_at_trigger == '0) begin
            pileup_expected_q <= edges_at_trigger >= GATE_COUNT_W'(2);
          end
        end else if (gate_rest_q != '0) begin
          gate_edges_q <= gate_edges_q + GATE_COUNT_W'(rising);
          gate_rest_q  <= gate_rest_q - GATE_W'(1);
          if (gate_rest_q == GATE_W'(1)) begin
            pileup_expected_q <= gate_edges_q + GATE_COUNT_W'(rising) >= GATE_COUNT_W'(2);
          end
        end
      end
    end

    assert_pileup_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_gate_end |-> front_feat_gate_end_o.pileup == pileup_expected_q);

    // ------------------------------------------------------------------------
    // Re-arm timeout
    // ------------------------------------------------------------------------
    // Consecutive WAIT_REARM samples before the current one. The count holds
    // at its top, which is above every timeout, so a long wait never meets a
    // timeout again.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_count_q <= '0;
      end else if (sample) begin
        if (wait_rearm_i && !seed_i) begin
          if (wait_count_q != WAIT_COUNT_MAX) begin
            wait_count_q <= wait_count_q + WAIT_COUNT_W'(1);
          end
        end else begin
          wait_count_q <= '0;
        end
      end
    end

    // The timeout is the register value at this sample
    assign wait_position = {1'b0, wait_count_q} + (WAIT_COUNT_W + 1)'(1);
    assign timeout = WAIT_COUNT_W'(regs_front_channel_i[ch].rearm_timeout);
    assign timeout_due = wait_rearm_i && timeout != '0 && wait_position == {1'b0, timeout};

    assert_recover_after_timeout :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample && !seed_i && next_recover_i && !recover_i |-> timeout_due);

    assert_timeout_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample && !seed_i && timeout_due && !(below_rearm_i && !loss_i) |-> next_recover_i);

    assert_rearm_from_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample && !seed_i && (wait_rearm_i || recover_i) |->
      next_armed_i == (below_rearm_i && !loss_i));

    assert_wait_frozen :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample && !seed_i && (dead_i || wait_rearm_i) |-> frozen_i);

    assert_recover_tracks :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample && !seed_i && recover_i |-> !frozen_i);

    // A DC step that holds y above REARM must still come back to ARMED
    cover_recover_rearm :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      sample && !seed_i && recover_i && next_armed_i);

    cover_step_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni) sample && unbroken && step_edge);

    cover_step_edge_loss :
    cover property (@(posedge clk_i) disable iff (!rst_ni) sample && unbroken && step_edge && loss_i);

    // Completions, and a derivative crossing just past the window
    cover_step_completes_lag_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni) sample && unbroken && step_completes);

    cover_lag_completes_step_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      sample && unbroken && slope_completes && edge_distance == lag_last);

    // Alone, such a crossing needs a repeated sample between m and n
    cover_lag_edge_after_window :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      sample && unbroken && lag_edge && !step_cross && edge_seen_q && edge_slope_low_q &&
      !slope_between_q && edge_distance == lag_last + (EDGE_AGE_W + 1)'(1));

    // A pulse found on the fall of the one before
    cover_step_loss_on_fall :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      sample && unbroken && step_edge && !slope_cross && !slope_before_high && loss_i);

    cover_repeat_in_rise :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      sample && unbroken && compared && repeated_last_q && step_before_high && step_high);

    // A timeout written during the wait below the samples already waited
    cover_timeout_passed :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      sample && !seed_i && wait_rearm_i && timeout != '0 && wait_position > {1'b0, timeout});
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cm_front cm_front_checker u_cm_front_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .adc_front_sample_i    (adc_front_sample_i),
    .run_i                 (regs_front_global_i.run),
    .regs_front_channel_i  (regs_front_channel_i),
    .regs_front_dead_time_i(regs_front_dead_time_i),
    .front_feat_trigger_o  (front_feat_trigger_o),
    .front_feat_gate_end_o (front_feat_gate_end_o),
    .front_regs_trigger_o  (front_regs_trigger_o),
    .front_regs_loss_o     (front_regs_loss_o),
    .front_regs_busy_o     (front_regs_busy_o),
    .update_i              (update2),
    .update_odd_i          (ch2),
    .seed_i                (seed2_q),
    .trigger_i             (trigger),
    .armed_i               (state_cur == STATE_ARMED),
    .level_i               (stage2_q.level),
    .slope_i               (stage2_q.slope),
    .error_i               (stage2_q.error),
    .baseline_i            (baseline_q),
    .pulse_timestamp_i     (pulse_timestamp_q),
    .peak_open_i           (peak_open_q),
    .gate_open_i           (gate_open_q),
    .seeded_i              (seeded_q),
    .active_i              (active2_q),
    .frozen_i              (frozen),
    .rising_i              (rising),
    .loss_i                (loss),
    .dead_i                (state_cur == STATE_DEAD),
    .wait_rearm_i          (state_cur == STATE_WAIT_REARM),
    .recover_i             (state_cur == STATE_RECOVER),
    .next_armed_i          (state_next == STATE_ARMED),
    .next_recover_i        (state_next == STATE_RECOVER),
    .below_rearm_i         (below_rearm)
);
