// ============================================================================
// cm_tb_test_gain_track.svh : gain tracking and settling under traffic
// ============================================================================

  // ==========================================================================
  // Tracking
  // ==========================================================================
  localparam int LOOP_PLAN_WANTED    = 0;
  localparam int LOOP_PLAN_LOW       = 1;
  localparam int LOOP_PLAN_HIGH      = 2;
  localparam int LOOP_PLAN_RAMP_UP   = 3;
  localparam int LOOP_PLAN_RAMP_DOWN = 4;

  // Channels 0 to 11 are tracked, 12 to 15 are not
  function automatic int loop_plan(int ch);
    if (ch == 12) return LOOP_PLAN_WANTED;
    return LOOP_PLAN_LOW + (ch < 12 ? ch / 3 : ch - 13);
  endfunction

  // Tracked channels start 6% below or above the wanted gain, or at it while
  // their gain factor ramps by 8% up or down. A ramp takes the first 70% of
  // the traffic, so that the loop's lag behind it has decayed by the end.
  // Untracked channels sit at the wanted gain, off it, or under a ramp. With
  // check_lock clear the final gains are printed but not held to 3% of G*,
  // for a run too short to settle within it.
  task automatic gain_tracking(input int microseconds, input bit check_lock);
    string  label;
    real    ratio;
    real    finish[NUM_CHANNELS];
    longint edges;
    label = "gain_tracking";
    edges = longint'(microseconds) * 53333 / 100;
    boot();
    loop_block_begin();
    loop_choose_edge(label, ratio);
    loop_weights_for(ratio);
    // K of twice the larger weight and S of 0.5% of the wanted gain trade the
    // loop's spread about G* against its lag behind the ramps
    loop_threshold = 2 * (loop_low_weight > loop_high_weight ? loop_low_weight : loop_high_weight);
    loop_step      = LOOP_GAIN_WANTED / 200;
    loop_limit     = LOOP_GAIN_WANTED / 5;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      loop_tracked[ch] = ch < 12;
      loop_base[ch]    = LOOP_GAIN_WANTED;
      case (loop_plan(ch))
        LOOP_PLAN_LOW: begin
          loop_kind[ch] = "6% low";
          loop_base[ch] = LOOP_GAIN_WANTED * 94 / 100;
        end
        LOOP_PLAN_HIGH: begin
          loop_kind[ch] = "6% high";
          loop_base[ch] = LOOP_GAIN_WANTED * 106 / 100;
        end
        LOOP_PLAN_RAMP_UP:   loop_kind[ch] = "factor ramp up 8%";
        LOOP_PLAN_RAMP_DOWN: loop_kind[ch] = "factor ramp down 8%";
        default:             loop_kind[ch] = "wanted gain";
      endcase
      if (!loop_tracked[ch]) loop_kind[ch] = {"untracked, ", loop_kind[ch]};
    end
    loop_block_settings();

    // Ramps from the start of the traffic
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (loop_plan(ch) == LOOP_PLAN_RAMP_UP || loop_plan(ch) == LOOP_PLAN_RAMP_DOWN) begin
        pg_gain_ramp(ch, 1.0, loop_plan(ch) == LOOP_PLAN_RAMP_UP ? 1.08 : 0.92,
                     loop_sample_index(ch) + 200.0, real'(edges * 7 / 20));
      end
    end
    loop_run(label, edges, int'(edges / 40));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) finish[ch] = loop_sample_index(ch);

    loop_histogram_check(label);
    loop_print_track(label);
    loop_print_final(label, finish, check_lock);
    if (!check_lock) tb_note($sformatf("%s: final gains not held to 3%% of G* in this run (+gain_lock=0)", label));
    loop_check_limits(label);
    tb_note($sformatf("%s: %0d rows of GAIN_LIVE reads, %0d reads of untracked channels at G_0",
                      label, loop_samples, loop_untracked_reads));
  endtask

  // ==========================================================================
  // Settling
  // ==========================================================================
  // Weights a = 2 and b = 3 with K = 3, far from the reference spectrum's
  // N_high / N_low, so the loop moves every tracked channel from the wanted
  // gain to a new lock point. Untracked channels stay at the wanted gain and
  // show the ratio that a loop which did not settle would leave. S of 1% of
  // the wanted gain brings the loop to its lock point, about 9% away, early
  // in the settling run. A measuring run then counts the window gammas of
  // the ring.
  task automatic gain_settling(input int settle_us, input int measure_us);
    string label;
    real   ratio;
    real   finish    [NUM_CHANNELS];
    int    gain_start[NUM_CHANNELS];
    int    accum_start[NUM_CHANNELS];
    label = "gain_settling";
    boot();
    loop_block_begin();
    loop_choose_edge(label, ratio);
    loop_low_weight  = 2;
    loop_high_weight = 3;
    loop_threshold   = 3;
    loop_step        = LOOP_GAIN_WANTED / 100;
    loop_limit       = LOOP_GAIN_WANTED / 4;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      loop_tracked[ch] = ch < 12;
      loop_base[ch]    = LOOP_GAIN_WANTED;
      loop_kind[ch]    = loop_tracked[ch] ? "wanted gain" : "untracked, wanted gain";
    end
    loop_block_settings();

    loop_run({label, " settle"}, longint'(settle_us) * 53333 / 100, settle_us * 533 / 20);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gain_start[ch]  = loop_gain[ch];
      accum_start[ch] = loop_accum[ch];
    end
    loop_print_track({label, " settle"});
    loop_track_clear();

    loop_run({label, " measure"}, longint'(measure_us) * 53333 / 100, measure_us * 533 / 20);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) finish[ch] = loop_sample_index(ch);
    loop_histogram_check(label);
    loop_print_track({label, " measure"});
    loop_print_final(label, finish, 1'b0);
    loop_check_limits(label);
    loop_check_balance(label, gain_start, accum_start);
    loop_check_ratio(label);
  endtask

  // Every counted gamma moves A by a or -b and every step takes K back, so
  // over a run without a bound a N_low - b N_high = K (G_end - G_start) / S
  // + A_end - A_start on each tracked channel, exactly
  task automatic loop_check_balance(input string label, input int gain_start[NUM_CHANNELS],
                                    input int accum_start[NUM_CHANNELS]);
    int unsigned limits;
    longint      net;
    net = 0;
    cm_tb.u_apb.read_ok(LOOP_LIMIT, limits);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      longint moved;
      longint steps;
      int     gain_steps;
      int     accum_moved;
      if (!loop_tracked[ch]) continue;
      if (limits[ch]) tb_error($sformatf("%s: channel %0d reached a bound", label, ch));
      if ((loop_gain[ch] - gain_start[ch]) % loop_step != 0) begin
        tb_error($sformatf("%s: channel %0d moved from G %0d to %0d, not a whole number of steps of %0d",
                           label, ch, gain_start[ch], loop_gain[ch], loop_step));
      end
      gain_steps = (loop_gain[ch] - gain_start[ch]) / loop_step;
      accum_moved = loop_accum[ch] - accum_start[ch];
      steps = longint'(gain_steps);
      moved = longint'(loop_low_weight) * loop_low_count[ch]
              - longint'(loop_high_weight) * loop_high_count[ch];
      net += steps;
      if (moved != longint'(loop_threshold) * steps + longint'(accum_moved)) begin
        tb_error($sformatf("%s: channel %0d with %0d low and %0d high window gammas moved A by %0d, but G by %0d steps and A from %0d to %0d",
                           label, ch, loop_low_count[ch], loop_high_count[ch], moved, steps,
                           accum_start[ch], loop_accum[ch]));
      end
    end
    tb_note($sformatf("%s: window gammas balance the steps on every tracked channel, %0d net steps in all",
                      label, net));
  endtask

  // The ratio of two counts, N_high / N_low, has the standard error
  // sqrt(N_high (N_high + N_low) / N_low^3), from independent Poisson counts
  // (the binomial split of N_high + N_low gives the same). The tracked
  // channels must settle within three standard errors of a / b, and the
  // untracked ones must lie more than three away, or the check has no power.
  task automatic loop_check_ratio(input string label);
    longint count_high[2];
    longint count_low [2];
    real    target;
    target = real'(loop_low_weight) / real'(loop_high_weight);
    count_high = '{0, 0};
    count_low  = '{0, 0};
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      count_high[loop_tracked[ch]] += loop_high_count[ch];
      count_low[loop_tracked[ch]]  += loop_low_count[ch];
    end
    for (int group = 1; group >= 0; group--) begin
      real measured;
      real error;
      real distance;
      if (count_low[group] == 0 || count_high[group] == 0) begin
        tb_error($sformatf("%s: %0d low and %0d high window gammas on the %s channels", label,
                           count_low[group], count_high[group], group == 1 ? "tracked" : "untracked"));
        continue;
      end
      measured = real'(count_high[group]) / real'(count_low[group]);
      error    = $sqrt(real'(count_high[group]) * real'(count_high[group] + count_low[group])
                       / (real'(count_low[group]) ** 3));
      distance = (measured - target) / error;
      $display("GAIN %s %s channels: N_high %0d, N_low %0d, N_high / N_low %0.4f, a / b %0.4f, standard error %0.4f, %s standard errors",
               label, group == 1 ? "tracked" : "untracked", count_high[group], count_low[group], measured,
               target, error, loop_signed(distance));
      if (group == 1 && (distance > 3.0 || distance < -3.0)) begin
        tb_error($sformatf("%s: settled N_high / N_low %0.4f is %0.2f standard errors from a / b %0.4f",
                           label, measured, distance, target));
      end
      if (group == 0 && distance <= 3.0 && distance >= -3.0) begin
        tb_error($sformatf("%s: untracked N_high / N_low %0.4f is within 3 standard errors of a / b, so the check has no power",
                           label, measured));
      end
    end
  endtask
