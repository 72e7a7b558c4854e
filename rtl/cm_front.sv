// ============================================================================
// cm_front.sv : pair front end, baseline, trigger and pile-up
// ============================================================================

module cm_front
  import cm_pkg::*;
#(
    parameter int unsigned PAIR = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input pair_sample_t                                adc_front_sample_i,
    input global_cfg_t                                 regs_front_global_i,
    input channel_cfg_t [        1:0]                  regs_front_channel_i,
    input logic         [        1:0][DEAD_TIME_W-1:0] regs_front_dead_time_i,
    input logic         [STAMP_W-1:0]                  time_front_cycle_i,
    input ts_hist_t                                    time_front_ts_i,

    output trigger_t        front_feat_trigger_o,
    output gate_end_t       front_feat_gate_end_o,
    output logic      [1:0] front_regs_trigger_o,
    output logic      [1:0] front_regs_loss_o,
    output logic            front_regs_busy_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================
  if (PAIR >= NUM_PAIRS) begin : g_pair_error
    $error("cm_front: PAIR out of range");
  end

  localparam int unsigned DIFF_W = BASELINE_W + 1;
  localparam int unsigned RUN_W = 5;
  localparam int unsigned EDGE_AGE_W = 5;
  localparam int unsigned PEAK_LEFT_W = 5;
  localparam int unsigned TAP_W = $clog2(HISTORY_DEPTH);
  localparam int unsigned START_HOLD = 16;
  localparam int unsigned WAIT_COUNT_W = REARM_TIMEOUT_W + 1;
  localparam int unsigned TIMER_W = (DEAD_TIME_W > WAIT_COUNT_W) ? DEAD_TIME_W : WAIT_COUNT_W;

  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam logic [EDGE_AGE_W-1:0] EDGE_AGE_MAX = '1;
  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;

  typedef enum logic [2:0] {
    STATE_START      = 3'd0,
    STATE_ARMED      = 3'd1,
    STATE_DEAD       = 3'd2,
    STATE_WAIT_REARM = 3'd3,
    STATE_RECOVER    = 3'd4
  } trigger_state_e;

  // Both channels' histories interleaved, newest first, every entry the
  // complement of the one before
  localparam int unsigned HISTORY_ENTRIES = 2 * HISTORY_DEPTH - 1;

  typedef logic [HISTORY_ENTRIES-1:0][SAMPLE_W-1:0] history_t;

  typedef struct packed {
    logic                      odd;
    logic                      age_two;
    logic                      repeated;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic [SAMPLE_W-1:0]       signal;
    logic [SAMPLE_W-1:0]       pre_tap;
    logic [SAMPLE_W-1:0]       lag_tap;
    logic [TS_W-1:0]           timestamp;
  } stage1_t;

  typedef struct packed {
    logic                       odd;
    logic                       age_two;
    logic                       repeated;
    logic [SAMPLE_INDEX_W-1:0]  index;
    logic signed [SIGNED_W-1:0] level;
    logic signed [SIGNED_W-1:0] slope;
    logic signed [SIGNED_W-1:0] step;
    logic signed [DIFF_W-1:0]   error;
    logic [BASELINE_W-1:0]      baseline;
  } stage2_t;

  // The front end reads only some configuration fields, and no saturation mark
  logic unused_inputs;
  assign unused_inputs = ^{regs_front_global_i, regs_front_channel_i,
                           adc_front_sample_i.saturated, time_front_ts_i[1:0]};

  // ==========================================================================
  // Per-channel state
  // ==========================================================================
  history_t                                 history_q;
  logic           [1:0][         TAP_W-1:0] history_fill_q;
  logic           [1:0][    BASELINE_W-1:0] baseline_q;
  logic           [1:0]                     live_q;
  logic           [1:0]                     seeded_q;
  trigger_state_e [1:0]                     state_q;
  logic           [1:0]                     attempt_q;
  logic           [1:0][       TIMER_W-1:0] timer_q;
  logic           [1:0][         RUN_W-1:0] clean_run_q;
  logic           [1:0]                     above_q;
  logic           [1:0]                     step_above_q;
  logic           [1:0]                     wait_step_q;
  logic           [1:0]                     wait_lag_q;
  logic           [1:0][    EDGE_AGE_W-1:0] last_edge_age_q;
  logic           [1:0][    EDGE_AGE_W-1:0] second_edge_age_q;
  logic           [1:0]                     peak_open_q;
  logic           [1:0][   PEAK_LEFT_W-1:0] peak_left_q;
  logic           [1:0]                     gate_open_q;
  logic           [1:0][        GATE_W-1:0] gate_left_q;
  logic           [1:0][               1:0] edge_count_q;
  logic           [1:0][SAMPLE_INDEX_W-1:0] pulse_gate_start_q;
  logic           [1:0][       STAMP_W-1:0] pulse_stamp_q;
  logic           [1:0][          TS_W-1:0] pulse_timestamp_q;
  logic           [1:0][      SAMPLE_W-1:0] pulse_baseline_q;
  logic           [1:0][      SIGNED_W-1:0] pulse_peak_q;
  logic           [1:0][         SEQ_W-1:0] seq_q;

  // ==========================================================================
  // Run window
  // ==========================================================================
  // A sample from slot edge s is in the run when RUN was set in the cycle
  // ending with edge s - 1, two cycles before it is seen here
  logic                                     run_delay1_q;
  logic                                     run_delay2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_delay1_q <= 1'b0;
      run_delay2_q <= 1'b0;
    end else begin
      run_delay1_q <= regs_front_global_i.run;
      run_delay2_q <= run_delay1_q;
    end
  end

  // ==========================================================================
  // Stage 0: polarity, history taps and seed detection
  // ==========================================================================
  logic                   ch0;
  logic    [SAMPLE_W-1:0] signal0;
  logic    [         4:0] pre0;
  logic    [         3:0] lag0;
  logic    [SAMPLE_W-1:0] pre_tap0;
  logic    [SAMPLE_W-1:0] lag_tap0;
  logic                   seed0;
  logic                   active0;
  stage1_t                stage1_d;
  stage1_t                stage1_q;
  logic                   valid1_q;
  logic                   seed1_q;
  logic                   active1_q;

  assign ch0 = adc_front_sample_i.odd;
  assign pre0 = regs_front_channel_i[ch0].pre_trigger;
  assign lag0 = regs_front_channel_i[ch0].deriv_lag;
  assign signal0 = regs_front_channel_i[ch0].polarity ? ~adc_front_sample_i.code
                                                      : adc_front_sample_i.code;

  // In stage 0, entry 2j of the interleaved history holds sample n - 1 - j of
  // the presented channel. A tap that reaches past the seed reads the seed,
  // which gives the taps of a history filled with the seed.
  logic [HISTORY_DEPTH-1:0][SAMPLE_W-1:0] own_history0;
  logic [        TAP_W-1:0]               pre_index0;
  logic [        TAP_W-1:0]               lag_index0;

  for (genvar tap = 0; tap < HISTORY_DEPTH; tap++) begin : g_own_history
    assign own_history0[tap] = ~history_q[2*tap];
  end

  assign pre_index0 = TAP_W'(pre0 - 5'd1);
  assign lag_index0 = TAP_W'(lag0 - 4'd1);

  assign pre_tap0 = (pre0 == '0) ? signal0 :
      own_history0[(pre_index0 < history_fill_q[ch0]) ? pre_index0 : history_fill_q[ch0]];
  assign lag_tap0 = own_history0[(lag_index0<history_fill_q[ch0])?lag_index0 : history_fill_q[ch0]];

  // The seed is the first sample of the run that is not a repeat
  assign active0 = run_delay2_q && (seeded_q[ch0] || !adc_front_sample_i.repeated);
  assign seed0 = adc_front_sample_i.valid && active0 && !seeded_q[ch0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeded_q <= '0;
      live_q   <= '0;
    end else if (adc_front_sample_i.valid) begin
      seeded_q[ch0] <= active0;
      live_q[ch0]   <= live_q[ch0] || seed0;
    end
  end

  // Newest history tap written since the seed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_fill_q <= '0;
    end else if (adc_front_sample_i.valid) begin
      if (seed0) begin
        history_fill_q[ch0] <= '0;
      end else if (history_fill_q[ch0] != '1) begin
        history_fill_q[ch0] <= history_fill_q[ch0] + TAP_W'(1);
      end
    end
  end

  always_comb begin
    stage1_d.odd       = ch0;
    stage1_d.age_two   = adc_front_sample_i.age_two;
    stage1_d.repeated  = adc_front_sample_i.repeated;
    stage1_d.index     = adc_front_sample_i.index;
    stage1_d.signal    = signal0;
    stage1_d.pre_tap   = pre_tap0;
    stage1_d.lag_tap   = lag_tap0;
    stage1_d.timestamp = adc_front_sample_i.age_two ? time_front_ts_i[3] : time_front_ts_i[2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q  <= 1'b0;
      seed1_q   <= 1'b0;
      active1_q <= 1'b0;
    end else begin
      valid1_q  <= adc_front_sample_i.valid;
      seed1_q   <= seed0;
      active1_q <= adc_front_sample_i.valid && active0;
    end
  end

  // Stage data is used only with its valid, so it loads at every edge
  always_ff @(posedge clk_i) begin
    stage1_q <= stage1_d;
  end

  // ==========================================================================
  // Stage 1: baseline difference, level, derivative and step
  // ==========================================================================
  logic                     ch1;
  logic    [BASELINE_W-1:0] baseline1;
  logic    [  SAMPLE_W-1:0] pre_tap1;
  logic    [  SAMPLE_W-1:0] lag_tap1;
  logic    [  SAMPLE_W-1:0] step_tap1;
  stage2_t                  stage2_d;
  stage2_t                  stage2_q;
  logic                     valid2_q;
  logic                     seed2_q;
  logic                     active2_q;

  assign ch1 = stage1_q.odd;

  // At the seed the tracker and every history tap read the seed itself
  assign baseline1 = seed1_q ? {stage1_q.signal, BASELINE_FRAC'(0)} : baseline_q[ch1];
  assign pre_tap1 = seed1_q ? stage1_q.signal : stage1_q.pre_tap;
  assign lag_tap1 = seed1_q ? stage1_q.signal : stage1_q.lag_tap;

  // In stage 1, history entry 1 holds the channel's previous sample in its
  // true polarity, so the step needs no tap of its own
  assign step_tap1 = seed1_q ? stage1_q.signal : history_q[1];

  always_comb begin
    stage2_d.odd = ch1;
    stage2_d.age_two = stage1_q.age_two;
    stage2_d.repeated = stage1_q.repeated;
    stage2_d.index = stage1_q.index;
    stage2_d.level = $signed({1'b0, stage1_q.signal}) -
        $signed({1'b0, baseline1[BASELINE_W-1:BASELINE_FRAC]});
    stage2_d.slope = $signed({1'b0, stage1_q.signal}) - $signed({1'b0, lag_tap1});
    stage2_d.step = $signed({1'b0, stage1_q.signal}) - $signed({1'b0, step_tap1});
    stage2_d.error = $signed({1'b0, pre_tap1, BASELINE_FRAC'(0)}) - $signed({1'b0, baseline1});
    stage2_d.baseline = baseline1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q  <= 1'b0;
      seed2_q   <= 1'b0;
      active2_q <= 1'b0;
    end else begin
      valid2_q  <= valid1_q;
      seed2_q   <= seed1_q;
      active2_q <= active1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage2_q <= stage2_d;
  end

  // The history shifts at every edge. This relies on the pair stream's fixed
  // slots, in which an enabled channel presents a sample every second cycle.
  // Each entry takes the complement of the one before, so the chain runs
  // from the inverting output of one flop to the next without an inverter.
  always_ff @(posedge clk_i) begin
    history_q[0] <= ~stage1_q.signal;
    for (int unsigned entry = 1; entry < HISTORY_ENTRIES; entry++) begin
      history_q[entry] <= ~history_q[entry-1];
    end
  end

  // The trigger time is loaded at every armed sample, so the trigger sample
  // leaves it in place. The dead time (at least LONG) keeps the channel out
  // of ARMED until its trigger event has been sent.
  for (genvar ch = 0; ch < 2; ch++) begin : g_time_capture
    always_ff @(posedge clk_i) begin
      if (valid1_q && ch1 == ch[0] && state_q[ch] == STATE_ARMED) begin
        pulse_timestamp_q[ch] <= stage1_q.timestamp;
      end
    end
  end

  // ==========================================================================
  // Stage 2: thresholds
  // ==========================================================================
  logic                ch2;
  logic                update2;
  logic [SAMPLE_W-1:0] trig_threshold2;
  logic [SAMPLE_W-1:0] rearm_threshold2;
  logic [SAMPLE_W-1:0] pileup_threshold2;
  logic [         4:0] pre2;
  logic [         3:0] lag2;
  logic [         4:0] peak_window2;
  logic [  GATE_W-1:0] long2;
  logic [         3:0] shift2;
  logic [ TIMER_W-1:0] dead_time2;
  logic [ TIMER_W-1:0] rearm_timeout2;
  logic                at_threshold;
  logic                below_rearm;
  logic                above;
  logic                step_above;

  assign ch2               = stage2_q.odd;
  assign update2           = valid2_q && live_q[ch2];
  assign trig_threshold2   = regs_front_channel_i[ch2].trig_threshold;
  assign rearm_threshold2  = regs_front_channel_i[ch2].rearm_threshold;
  assign pileup_threshold2 = regs_front_channel_i[ch2].pileup_threshold;
  assign pre2              = regs_front_channel_i[ch2].pre_trigger;
  assign lag2              = regs_front_channel_i[ch2].deriv_lag;
  assign peak_window2      = regs_front_channel_i[ch2].peak_window;
  assign long2             = regs_front_channel_i[ch2].long_len;
  assign shift2            = regs_front_channel_i[ch2].baseline_shift;
  assign dead_time2        = TIMER_W'(regs_front_dead_time_i[ch2]);
  assign rearm_timeout2    = TIMER_W'(regs_front_channel_i[ch2].rearm_timeout);

  assign at_threshold      = stage2_q.level >= $signed({1'b0, trig_threshold2});
  assign below_rearm       = stage2_q.level < $signed({1'b0, rearm_threshold2});
  assign above             = stage2_q.slope >= $signed({1'b0, pileup_threshold2});
  assign step_above        = stage2_q.step >= $signed({1'b0, pileup_threshold2});

  // ==========================================================================
  // Stage 2: rising edges
  // ==========================================================================
  logic                  above_before_seed;
  logic                  above_cur;
  logic                  step_above_cur;
  logic                  above_next;
  logic                  step_above_next;
  logic                  compared;
  logic                  lag_crossing;
  logic                  step_crossing;
  logic                  wait_step_cur;
  logic                  wait_lag_cur;
  logic                  wait_step_next;
  logic                  wait_lag_next;
  logic                  lag_in_reach;
  logic                  rising;
  logic [EDGE_AGE_W-1:0] last_edge_cur;
  logic [EDGE_AGE_W-1:0] second_edge_cur;
  logic [EDGE_AGE_W-1:0] last_edge_next;
  logic [EDGE_AGE_W-1:0] second_edge_next;
  logic [EDGE_AGE_W-1:0] last_edge_older;
  logic [EDGE_AGE_W-1:0] second_edge_older;
  logic [           1:0] edges_before;

  // The derivative and the step before the seed are taken as 0
  assign above_before_seed = pileup_threshold2 == '0;
  assign above_cur = seed2_q ? above_before_seed : above_q[ch2];
  assign step_above_cur = seed2_q ? above_before_seed : step_above_q[ch2];
  assign wait_step_cur = !seed2_q && wait_step_q[ch2];
  assign wait_lag_cur = !seed2_q && wait_lag_q[ch2];

  // A repeated sample keeps the comparisons of the sample before it
  assign compared = !stage2_q.repeated;
  assign above_next = compared ? above : above_cur;
  assign step_above_next = compared ? step_above : step_above_cur;

  assign lag_crossing = compared && above && !above_cur;
  assign step_crossing = compared && step_above && !step_above_cur;

  // n - m <= LAG - 1, where the stored age is n - 1 - m. The age register
  // and LAG are compared directly so the term runs beside the threshold
  // compares. The extra bit covers a saturated age and an unchecked LAG.
  assign lag_in_reach = {1'b0, last_edge_age_q[ch2]} + (EDGE_AGE_W + 1)'(2) <=
                        (EDGE_AGE_W + 1)'(lag2);

  // A crossing that completes the edge before it is not a new edge
  assign rising = (step_crossing && !wait_step_cur) ||
                  (lag_crossing && !(wait_lag_cur && lag_in_reach));

  // Completion state of the last edge
  always_comb begin
    wait_step_next = wait_step_cur;
    wait_lag_next  = wait_lag_cur;
    if (rising) begin
      wait_step_next = !step_above;
      wait_lag_next  = !above;
    end else if (compared) begin
      if (step_crossing || !above) begin
        wait_step_next = 1'b0;
      end
      if (lag_crossing) begin
        wait_lag_next = 1'b0;
      end
    end
  end

  assign last_edge_cur = seed2_q ? EDGE_AGE_MAX : last_edge_age_q[ch2];
  assign second_edge_cur = seed2_q ? EDGE_AGE_MAX : second_edge_age_q[ch2];

  assign last_edge_older   = (last_edge_cur == EDGE_AGE_MAX) ? EDGE_AGE_MAX :
                             last_edge_cur + EDGE_AGE_W'(1);
  assign second_edge_older = (second_edge_cur == EDGE_AGE_MAX) ? EDGE_AGE_MAX :
                             second_edge_cur + EDGE_AGE_W'(1);

  assign last_edge_next = rising ? '0 : last_edge_older;
  assign second_edge_next = rising ? last_edge_older : second_edge_older;

  // Rising edges from the gate start g = n_t - PRE up to the trigger sample
  assign edges_before = 2'(last_edge_next <= EDGE_AGE_W'(pre2)) +
                        2'(second_edge_next <= EDGE_AGE_W'(pre2));

  // ==========================================================================
  // Stage 2: trigger states
  // ==========================================================================
  trigger_state_e               state_cur;
  trigger_state_e               state_next;
  logic                         dead_period;
  logic                         own_edge_seen;
  logic                         attempt_next;
  logic           [TIMER_W-1:0] timer_next;
  logic           [  RUN_W-1:0] clean_run_cur;
  logic           [  RUN_W-1:0] clean_run_next;
  logic                         frozen;
  logic                         trigger;
  logic                         loss;
  logic                         rearm;

  assign state_cur     = seed2_q ? STATE_START : state_q[ch2];
  assign clean_run_cur = seed2_q ? '0 : clean_run_q[ch2];

  // The edge count runs on through the whole dead period, so a nonzero count
  // means the pulse's own edge has passed and every later edge is a loss
  assign dead_period   = state_cur inside {STATE_DEAD, STATE_WAIT_REARM, STATE_RECOVER};
  assign own_edge_seen = edge_count_q[ch2] != 2'd0;
  assign loss          = dead_period && rising && own_edge_seen;
  assign rearm         = below_rearm && !loss;

  always_comb begin
    state_next   = state_cur;
    attempt_next = attempt_q[ch2];
    timer_next   = timer_q[ch2];
    frozen       = 1'b0;
    trigger      = 1'b0;

    unique case (state_cur)
      STATE_START: begin
        if (clean_run_cur >= RUN_W'(START_HOLD) && below_rearm) begin
          state_next = STATE_ARMED;
        end
      end

      STATE_ARMED: begin
        if (active2_q && at_threshold) begin
          trigger      = 1'b1;
          frozen       = 1'b1;
          attempt_next = 1'b0;
          timer_next   = dead_time2 - TIMER_W'(1);
          state_next   = STATE_DEAD;
        end
      end

      STATE_DEAD: begin
        frozen       = 1'b1;
        attempt_next = (attempt_q[ch2] || below_rearm) && !loss;
        if (timer_q[ch2] <= TIMER_W'(1)) begin
          state_next = attempt_next ? STATE_ARMED : STATE_WAIT_REARM;
          timer_next = TIMER_W'(1);
        end else begin
          timer_next = timer_q[ch2] - TIMER_W'(1);
        end
      end

      // The timer numbers the WAIT_REARM samples from 1 and is compared with
      // the timeout in effect at each sample. It is one bit wider than the
      // timeout and holds at its top, so a timeout of 0, a value the count
      // has passed or a held count never matches.
      STATE_WAIT_REARM: begin
        frozen = 1'b1;
        if (rearm) begin
          state_next = STATE_ARMED;
        end else if (timer_q[ch2] == rearm_timeout2) begin
          state_next = STATE_RECOVER;
        end
        if (timer_q[ch2] != TIMER_MAX) begin
          timer_next = timer_q[ch2] + TIMER_W'(1);
        end
      end

      STATE_RECOVER: begin
        if (rearm) begin
          state_next = STATE_ARMED;
        end
      end

      default: begin
        state_next = STATE_START;
      end
    endcase
  end

  assign clean_run_next = frozen ? '0 : (clean_run_cur == RUN_MAX) ? RUN_MAX :
                          clean_run_cur + RUN_W'(1);

  // ==========================================================================
  // Stage 2: baseline tracker
  // ==========================================================================
  logic                         baseline_step;
  logic signed [    DIFF_W-1:0] baseline_shifted;
  logic        [BASELINE_W-1:0] baseline_next;

  // c[n] >= PRE + 1 with c[n] = c[n-1] + 1 on a sample that is not frozen
  logic                         unused_shifted;
  assign unused_shifted = baseline_shifted[DIFF_W-1];

  assign baseline_step = !frozen && (clean_run_cur >= RUN_W'(pre2));
  assign baseline_shifted = stage2_q.error >>> shift2;
  assign baseline_next    = baseline_step ?
                            stage2_q.baseline + baseline_shifted[BASELINE_W-1:0] :
                            stage2_q.baseline;

  // ==========================================================================
  // Stage 2: peak window and long gate
  // ==========================================================================
  logic                          peak_open_next;
  logic        [PEAK_LEFT_W-1:0] peak_left_next;
  logic signed [   SIGNED_W-1:0] peak_next;
  logic                          peak_done;
  logic                          gate_open_next;
  logic        [     GATE_W-1:0] gate_left_next;
  logic        [     GATE_W-1:0] gate_after_trigger;
  logic        [            1:0] edge_count_next;
  logic                          gate_done;

  // LONG >= PRE + PEAK_WINDOW, so the gate never ends before the trigger
  assign gate_after_trigger = long2 - GATE_W'(pre2) - GATE_W'(1);

  always_comb begin
    peak_open_next = peak_open_q[ch2];
    peak_left_next = peak_left_q[ch2];
    peak_next      = pulse_peak_q[ch2];
    peak_done      = 1'b0;
    if (trigger) begin
      peak_next      = stage2_q.level;
      peak_left_next = PEAK_LEFT_W'(peak_window2) - PEAK_LEFT_W'(1);
      peak_open_next = (peak_window2 > 5'd1);
      peak_done      = (peak_window2 <= 5'd1);
    end else if (peak_open_q[ch2]) begin
      if (stage2_q.level > $signed(pulse_peak_q[ch2])) begin
        peak_next = stage2_q.level;
      end
      peak_left_next = peak_left_q[ch2] - PEAK_LEFT_W'(1);
      if (peak_left_q[ch2] <= PEAK_LEFT_W'(1)) begin
        peak_open_next = 1'b0;
        peak_done      = 1'b1;
      end
    end
  end

  always_comb begin
    gate_open_next = gate_open_q[ch2];
    gate_left_next = gate_left_q[ch2];
    gate_done      = 1'b0;
    if (trigger) begin
      gate_left_next = gate_after_trigger;
      gate_open_next = (gate_after_trigger != '0);
      gate_done      = (gate_after_trigger == '0);
    end else if (gate_open_q[ch2]) begin
      gate_left_next = gate_left_q[ch2] - GATE_W'(1);
      if (gate_left_q[ch2] <= GATE_W'(1)) begin
        gate_open_next = 1'b0;
        gate_done      = 1'b1;
      end
    end
  end

  // The gate lies inside the dead period (DT >= LONG), so counting through
  // the dead period gives the gate's count at the gate end
  always_comb begin
    edge_count_next = edge_count_q[ch2];
    if (trigger) begin
      edge_count_next = edges_before;
    end else if (dead_period && rising && edge_count_q[ch2] != 2'd2) begin
      edge_count_next = edge_count_q[ch2] + 2'd1;
    end
  end

  // ==========================================================================
  // Stage 2: per-channel state update
  // ==========================================================================
  for (genvar ch = 0; ch < 2; ch++) begin : g_state
    logic load;

    assign load = update2 && ch2 == ch[0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[ch]           <= STATE_START;
        attempt_q[ch]         <= 1'b0;
        timer_q[ch]           <= '0;
        clean_run_q[ch]       <= '0;
        above_q[ch]           <= 1'b0;
        step_above_q[ch]      <= 1'b0;
        wait_step_q[ch]       <= 1'b0;
        wait_lag_q[ch]        <= 1'b0;
        last_edge_age_q[ch]   <= EDGE_AGE_MAX;
        second_edge_age_q[ch] <= EDGE_AGE_MAX;
        peak_open_q[ch]       <= 1'b0;
        peak_left_q[ch]       <= '0;
        gate_open_q[ch]       <= 1'b0;
        gate_left_q[ch]       <= '0;
        edge_count_q[ch]      <= '0;
      end else if (load) begin
        state_q[ch]           <= state_next;
        attempt_q[ch]         <= attempt_next;
        timer_q[ch]           <= timer_next;
        clean_run_q[ch]       <= clean_run_next;
        above_q[ch]           <= above_next;
        step_above_q[ch]      <= step_above_next;
        wait_step_q[ch]       <= wait_step_next;
        wait_lag_q[ch]        <= wait_lag_next;
        last_edge_age_q[ch]   <= last_edge_next;
        second_edge_age_q[ch] <= second_edge_next;
        peak_open_q[ch]       <= peak_open_next;
        peak_left_q[ch]       <= peak_left_next;
        gate_open_q[ch]       <= gate_open_next;
        gate_left_q[ch]       <= gate_left_next;
        edge_count_q[ch]      <= edge_count_next;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        baseline_q[ch]   <= baseline_next;
        pulse_peak_q[ch] <= peak_next;
      end
    end

    // The port edge is the slot edge minus the age, three edges back here
    always_ff @(posedge clk_i) begin
      if (load && trigger) begin
        pulse_gate_start_q[ch] <= stage2_q.index - SAMPLE_INDEX_W'(pre2);
        pulse_stamp_q[ch]      <= time_front_cycle_i - STAMP_W'(4) - STAMP_W'(stage2_q.age_two);
        pulse_baseline_q[ch]   <= stage2_q.baseline[BASELINE_W-1:BASELINE_FRAC];
      end
    end
  end

  // ==========================================================================
  // Counter pulses
  // ==========================================================================
  logic [1:0] trigger_pulse_q;
  logic [1:0] loss_pulse_q;
  logic       loss_counted;

  // A loss always clears the attempt flag, but counts only inside the run
  assign loss_counted = update2 && loss && active2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_pulse_q <= '0;
      loss_pulse_q    <= '0;
    end else begin
      trigger_pulse_q <= {update2 && trigger && ch2, update2 && trigger && !ch2};
      loss_pulse_q    <= {loss_counted && ch2, loss_counted && !ch2};
    end
  end

  assign front_regs_trigger_o = trigger_pulse_q;
  assign front_regs_loss_o    = loss_pulse_q;

  // ==========================================================================
  // Stage 3: trigger and gate-end events
  // ==========================================================================
  logic      emit_trigger_q;
  logic      emit_gate_q;
  logic      emit_odd_q;
  trigger_t  trigger_q;
  gate_end_t gate_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_trigger_q <= 1'b0;
      emit_gate_q    <= 1'b0;
      emit_odd_q     <= 1'b0;
    end else begin
      emit_trigger_q <= update2 && peak_done;
      emit_gate_q    <= update2 && gate_done;
      emit_odd_q     <= ch2;
    end
  end

  // The channel's pulse registers are read in the cycle after its own
  // stage 2, while stage 2 works on the other channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_q <= '0;
    end else begin
      trigger_q.valid <= emit_trigger_q;
      if (emit_trigger_q) begin
        trigger_q.odd        <= emit_odd_q;
        trigger_q.gate_start <= pulse_gate_start_q[emit_odd_q];
        trigger_q.stamp      <= pulse_stamp_q[emit_odd_q];
        trigger_q.timestamp  <= pulse_timestamp_q[emit_odd_q];
        trigger_q.baseline   <= pulse_baseline_q[emit_odd_q];
        trigger_q.peak       <= pulse_peak_q[emit_odd_q];
        trigger_q.seq        <= seq_q[emit_odd_q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_end_q <= '0;
    end else begin
      gate_end_q.valid <= emit_gate_q;
      if (emit_gate_q) begin
        gate_end_q.odd    <= emit_odd_q;
        gate_end_q.pileup <= (edge_count_q[emit_odd_q] == 2'd2);
      end
    end
  end

  // Sequence numbers restart at the seed and advance with every event
  logic [SEQ_W-1:0] seq_next;

  assign seq_next = seq_q[emit_odd_q] + SEQ_W'(1);

  for (genvar ch = 0; ch < 2; ch++) begin : g_seq
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seq_q[ch] <= '0;
      end else if (valid2_q && seed2_q && ch2 == ch[0]) begin
        seq_q[ch] <= '0;
      end else if (emit_trigger_q && emit_odd_q == ch[0]) begin
        seq_q[ch] <= seq_next;
      end
    end
  end

  assign front_feat_trigger_o = trigger_q;
  assign front_feat_gate_end_o = gate_end_q;

  // ==========================================================================
  // Busy
  // ==========================================================================
  // A sample still in the pipeline can trigger, so the run window counts
  assign front_regs_busy_o = run_delay1_q || run_delay2_q || active1_q ||
                             active2_q || (|peak_open_q) || (|gate_open_q) ||
                             emit_trigger_q || emit_gate_q || trigger_q.valid ||
                             gate_end_q.valid;

endmodule
