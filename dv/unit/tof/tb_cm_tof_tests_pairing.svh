// ============================================================================
// tb_cm_tof_tests_pairing.svh : random, density, limit, bound and age tests
// ============================================================================

    // ==========================================================================
    // Tests
    // ==========================================================================
    task test_random();
      run_t run;
      int modes[12] = '{
          QUIET,
          RANDOM,
          RANDOM,
          RANDOM,
          RANDOM,
          RANDOM,
          LEGAL,
          LEGAL,
          FIXED,
          FIXED,
          FIXED,
          RANDOM
      };
      int levels[12] = '{0, 4, 32, 64, 160, 256, 96, 256, 16, 8, 1, 224};
      fine_unknown = 1'b1;
      for (int round = 0; round < 3; round++) begin
        foreach (modes[i]) begin
          random_slots();
          run            = default_run();
          run.mode       = modes[i];
          run.level      = levels[i];
          run.length     = longint'($urandom_range(1200, 200));
          run.reads      = 8;
          run.run_rate   = ($urandom_range(1) == 0) ? 0 : 400;
          run.noise_rate = 64;
          run.clear      = $urandom_range(3) == 0;
          measure(run);
        end
      end
    endtask

    // Exactly d strobes on every edge, every slot enabled with every class
    task test_density();
      tof_slot_cfg_t values[SLOTS];
      run_t          run;
      fine_unknown = 1'b1;
      for (int d = 0; d <= int'(NUM_CHAN); d++) begin
        for (int s = 0; s < SLOTS; s++) begin
          values[s]               = random_slot();
          values[s].enable        = 1'b1;
          values[s].start_classes = '1;
          values[s].stop_classes  = '1;
        end
        configure(values);
        run        = default_run();
        run.mode   = FIXED;
        run.level  = d;
        run.length = longint'($urandom_range(600, 300));
        run.reads  = 4;
        run.clear  = d % 4 == 0;
        measure(run);
      end
    endtask

    // Windows at both reach limits and centred, each slot at its own width,
    // and one pair per slot at each edge of its window and its bins
    task test_limits();
      tof_slot_cfg_t values [SLOTS];
      longint        span;
      longint        low;
      longint        high;
      longint        targets[   14];
      longint        first;
      fine_unknown = 1'b0;
      for (int layout = 0; layout < 6; layout++) begin
        for (int s = 0; s < SLOTS; s++) begin
          values[s].start_channel = CHANNEL_W'((layout % 2 == 0) ? 2 * s : 2 * s + 1);
          values[s].stop_channel  = CHANNEL_W'((layout % 2 == 0) ? 2 * s + 1 : 2 * s);
          values[s].start_classes = (layout < 4) ? 4'hF : 4'(1 << $urandom_range(3));
          values[s].stop_classes  = (layout < 4) ? 4'hF : 4'(1 << $urandom_range(3));
          values[s].enable        = 1'b1;
          values[s].width_shift   = TOF_SHIFT_W'((s + layout) % 8);
          span                    = longint'(BINS) << values[s].width_shift;
          case (layout % 4)
            0: values[s].window_start = TOF_T0_W'(-REACH);
            1: values[s].window_start = TOF_T0_W'(REACH - span);
            2: values[s].window_start = TOF_T0_W'(-span / 2);
            default:
            values[s].window_start =
                TOF_T0_W'(-REACH + longint'($urandom_range(int'(2 * REACH - span))));
          endcase
        end
        configure(values);
        clear_bins();
        wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
        enable(1'b1);
        for (int k = 0; k < $size(targets); k++) begin
          run_start();
          first = edge_count + 3;
          for (int s = 0; s < SLOTS; s++) begin
            span = longint'(1) << cfg.slot[s].width_shift;
            low = window_start(cfg.slot[s]);
            high = window_end(cfg.slot[s]);
            targets = '{
                low - 1,
                low,
                low + 1,
                low + span - 1,
                low + span,
                low + 64 * span,
                high - span - 1,
                high - span,
                high - 1,
                high,
                high + 1,
                low - span,
                low + longint'($urandom_range(int'(high - low) - 1)),
                longint'(between(-495, 495))
            };
            void'(pair_events(s, first, targets[k]));
          end
          run_script();
        end
        enable(1'b0);
        wait_idle(int'(DRAIN) + READ_IDLE_LIMIT);
        runs_done++;
        compare_model();
        read_all();
      end
    endtask

    // The exactly-once bound of the pairing rule: strobes of each channel
    // spaced 2 DT - 1 edges and more, fields at the ends of the range that
    // PRE and PEAK_WINDOW allow, and windows at the bound and one unit past it
    task bound_case(input int dead_time, input int pre, input int peak_window);
      tof_slot_cfg_t values        [SLOTS];
      longint        spacing;
      int            low;
      int            high;
      longint        bound;
      int            width;
      longint        span;
      longint        starts        [    4];
      longint        at;
      longint        next_a;
      longint        next_b;
      int            events;
      longint        counted_before[SLOTS];
      bit            inside_bound  [    4];
      longint        missed;
      spacing = 2 * longint'(dead_time) - 1;
      low     = -16 * pre;
      high    = 16 * (peak_window - 2) + 15;
      bound   = 8 * spacing - longint'(high) + longint'(low);
      width   = 0;
      while (width < 7 && (longint'(BINS) << (width + 1)) <= 2 * bound - 1 &&
             (longint'(BINS) << (width + 1)) <= REACH) begin
        width++;
      end
      if (width > 0 && $urandom_range(2) == 0) begin
        width = $urandom_range(width - 1);
      end
      span = longint'(BINS) << width;
      check((span <= 2 * bound - 1), $sformatf("no window fits the bound %0d", bound));

      // Inside at the lower end, inside at the upper end, one past each
      starts = '{-bound + 1, bound - span, -bound, bound + 1 - span};
      inside_bound = '{1'b1, 1'b1, 1'b0, 1'b0};
      for (int i = 0; i < 4; i++) begin
        if (starts[i] < -REACH || starts[i] + span > REACH) begin
          starts[i] = (starts[i] < -REACH) ? -REACH : REACH - span;
          inside_bound[i] = 1'b1;
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        values[s].start_channel = CHANNEL_W'((s < 4) ? 5 : 10);
        values[s].stop_channel  = CHANNEL_W'((s < 4) ? 10 : 5);
        values[s].start_classes = '1;
        values[s].stop_classes  = '1;
        values[s].enable        = 1'b1;
        values[s].width_shift   = TOF_SHIFT_W'(width);
        values[s].window_start  = TOF_T0_W'(starts[s%4]);
      end
      configure(values);
      fine_low  = low;
      fine_high = high;
      enable(1'b1);
      for (int s = 0; s < SLOTS; s++) begin
        counted_before[s] = shadow_counted[s];
        brute_counted[s]  = 0;
      end
      brute_on = 1'b1;

      // Random events at the spacing and beyond it
      events   = (dead_time > 500) ? 24 : 60;
      next_a   = edge_count + 4;
      next_b   = edge_count + 4 + longint'($urandom_range(int'(spacing)));
      for (int i = 0; i < events; i++) begin
        script_strobe(next_a, 5, $urandom_range(NUM_CLASSES - 1), random_fine());
        script_strobe(next_b, 10, $urandom_range(NUM_CLASSES - 1), random_fine());
        next_a += spacing + (($urandom_range(
            1
        ) == 0) ? 0 : longint'($urandom_range(
            int'(spacing) / 2
        )));
        next_b += spacing + (($urandom_range(
            1
        ) == 0) ? 0 : longint'($urandom_range(
            int'(spacing) / 2
        )));
      end

      // A pair at exactly the bound hidden by a second event of each channel
      at = ((next_a > next_b) ? next_a : next_b) + spacing;
      for (int i = 0; i < 3; i++) begin
        script_strobe(at, 5, 0, high);
        script_strobe(at + spacing, 5, 1, random_fine());
        script_strobe(at + spacing, 10, 2, low);
        at += 3 * spacing;
        script_strobe(at, 10, 3, high);
        script_strobe(at + spacing, 10, 1, random_fine());
        script_strobe(at + spacing, 5, 0, low);
        at += 3 * spacing;
      end
      run_script();
      brute_on = 1'b0;
      enable(1'b0);
      wait_idle(int'(DRAIN) + READ_IDLE_LIMIT);
      runs_done++;
      for (int s = 0; s < SLOTS; s++) begin
        missed = brute_counted[s] - (shadow_counted[s] - counted_before[s]);
        if (inside_bound[s%4]) begin
          check(missed == 0, $sformatf(
                "slot %0d (%s) inside the bound %0d: %0d in-window pairs, %0d counted",
                s,
                slot_text(
                    cfg.slot[s]
                ),
                bound,
                brute_counted[s],
                shadow_counted[s] - counted_before[s]
                ));
        end else begin
          check(missed > 0, $sformatf(
                "slot %0d (%s) past the bound %0d: no in-window pair hidden",
                s,
                slot_text(
                    cfg.slot[s]
                ),
                bound
                ));
        end
        bound_pairs += brute_counted[s];
      end
      fine_low  = FINE_MIN;
      fine_high = FINE_MAX;
      compare_model();
      read_all();
    endtask

    task test_bound();
      int dead_times[9] = '{36, 9, 17, 64, 40, 100, 300, 1100, 520};
      int pres      [9] = '{16, 0, 4, 16, 8, 16, 16, 16, 0};
      int windows   [9] = '{16, 2, 6, 16, 9, 12, 16, 16, 2};
      fine_unknown = 1'b0;
      bound_pairs  = 0;
      foreach (dead_times[i]) begin
        bound_case(dead_times[i], pres[i], windows[i]);
      end
    endtask

    // Events at and around the drop age and past the 8,192-edge wrap of the
    // release counter, against windows at the reach limits
    task age_pair(input longint delta, input int first_fine, input int second_fine,
                  input bit stop_first);
      longint at;
      run_start();
      at = edge_count + 3;
      script_strobe(at, stop_first ? 1 : 0, $urandom_range(NUM_CLASSES - 1), first_fine);
      script_strobe(at + delta, stop_first ? 0 : 1, $urandom_range(NUM_CLASSES - 1), second_fine);
      run_script();
    endtask

    task test_age();
      tof_slot_cfg_t values[SLOTS];
      longint deltas[31] = '{
          1,
          2047,
          2048,
          2105,
          2108,
          2109,
          2110,
          2111,
          2112,
          2113,
          2114,
          2115,
          2200,
          4095,
          4096,
          4097,
          6142,
          6143,
          6144,
          6145,
          6146,
          8191,
          8192,
          8193,
          10301,
          10304,
          12288,
          14336,
          16384,
          16385,
          24579
      };
      int firsts[3] = '{FINE_MAX, FINE_MIN, 0};
      int seconds[3] = '{FINE_MIN, FINE_MAX, 0};
      longint at;
      int starts[4] = '{-16384, 0, -16384, 16256};
      int widths[4] = '{7, 7, 0, 0};
      fine_unknown = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        values[s].start_channel = CHANNEL_W'((s < 4) ? 0 : 1);
        values[s].stop_channel  = CHANNEL_W'((s < 4) ? 1 : 0);
        values[s].start_classes = '1;
        values[s].stop_classes  = '1;
        values[s].enable        = 1'b1;
        values[s].window_start  = TOF_T0_W'(starts[s%4]);
        values[s].width_shift   = TOF_SHIFT_W'(widths[s%4]);
      end
      configure(values);
      enable(1'b1);
      foreach (deltas[i]) begin
        for (int f = 0; f < 3; f++) begin
          age_pair(deltas[i], firsts[f], seconds[f], (i + f) % 2 == 1);
        end
      end

      // A counted pair, then a second stop a wrap later that pairs with the
      // same old start
      run_start();
      at = edge_count + 3;
      script_strobe(at, 0, 0, 17);
      script_strobe(at + 100, 1, 1, -3);
      script_strobe(at + 8292, 1, 1, -3);
      script_strobe(at + 8292 + 2110, 0, 2, FINE_MAX);
      script_strobe(at + 8292 + 2110 + 4096, 1, 3, FINE_MIN);
      run_script();
      run_start();
      at = edge_count + 3;
      script_strobe(at, 1, 0, 100);
      script_strobe(at + 50, 0, 1, 100);
      script_strobe(at + 50 + 8192, 0, 1, 100);
      script_strobe(at + 50 + 8192 + 6144, 1, 1, 0);
      run_script();
      enable(1'b0);
      wait_idle(int'(DRAIN) + READ_IDLE_LIMIT);
      runs_done++;
      compare_model();
      read_all();
    endtask
