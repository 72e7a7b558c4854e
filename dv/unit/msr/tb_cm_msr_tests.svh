// ============================================================================
// tb_cm_msr_tests.svh : multiplicity analyzer unit tests
// ============================================================================

    // ==========================================================================
    // Tests
    // ==========================================================================
    task test_random();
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
      int levels[12] = '{0, 2, 16, 64, 160, 256, 64, 256, 16, 8, 1, 224};
      noise = 1'b1;
      for (int round = 0; round < 8; round++) begin
        foreach (modes[i]) begin
          measure(random_run(modes[i], levels[i]));
        end
      end
    endtask

    task test_limits();
      int   predelays[10] = '{0, 0, 1023, 1023, 0, 1023, 1023, 0, 5, 1023};
      int   gates    [10] = '{1, 4095, 1, 4095, 1, 4095, 1, 4095, 100, 7168};
      int   delays   [10] = '{1, 4095, 1024, 5118, 8191, 8191, 8191, 8191, 105, 8191};
      run_t run;
      noise = 1'b1;
      for (int variant = 0; variant < 3; variant++) begin
        foreach (predelays[i]) begin
          run          = default_run();
          run.predelay = predelays[i];
          run.gate     = (gates[i] > GATE_MAX) ? GATE_MAX : gates[i];
          run.delay    = delays[i];
          run.count    = longint'($urandom_range(600, 200));
          run.mode     = (variant == 0) ? LEGAL : ((variant == 1) ? RANDOM : FIXED);
          run.level    = (variant == 0) ? 96 : ((variant == 1) ? 200 : int'(NUM_CHAN));
          run.reads    = 6;
          run.channels = (variant == 2) ? '1 : random_channels();
          run.classes  = (variant == 2) ? '1 : random_classes();
          measure(run);
        end
      end
    endtask

    // G = 1 puts the R+A multiplicity of edge n at e(n - P), so a pattern of
    // event counts gives runs of one bin, and bins alternating at one, two and
    // three edges
    task test_bins();
      int lengths[8] = '{1, 2, 2, 3, 3, 4, 2, 6};
      int shapes[8][6] = '{
          '{5, 5, 5, 5, 5, 5},
          '{1, 4, 1, 4, 1, 4},
          '{16, 2, 16, 2, 16, 2},
          '{3, 3, 9, 3, 3, 9},
          '{1, 2, 3, 1, 2, 3},
          '{7, 0, 7, 0, 7, 0},
          '{16, 16, 16, 16, 16, 16},
          '{1, 1, 2, 1, 1, 2}
      };
      run_t run;
      noise = 1'b0;
      for (int k = 0; k < 2 * $size(lengths); k++) begin
        int i = k % $size(lengths);
        pattern.delete();
        for (int j = 0; j < lengths[i]; j++) begin
          pattern.push_back(shapes[i][j]);
        end
        run          = default_run();
        run.predelay = (k < $size(lengths)) ? 0 : $urandom_range(40, 1);
        run.gate     = 1;
        run.delay    = run.predelay + 1 + $urandom_range(i);
        run.mode     = PATTERN;
        run.count    = longint'($urandom_range(500, 300));
        run.reads    = 3;
        measure(run);
      end

      // Two bins drawn at random on every edge
      pattern.delete();
      for (int j = 0; j < 512; j++) begin
        pattern.push_back(($urandom_range(1) == 0) ? 2 : 11);
      end
      run          = default_run();
      run.predelay = 3;
      run.gate     = 1;
      run.delay    = 9;
      run.mode     = PATTERN;
      run.count    = 500;
      measure(run);
    endtask

    // Events only on the first edges of a run, with every tap at its smallest
    // lag and near it
    task test_first_edges();
      int   predelays[7] = '{0, 0, 0, 1, 0, 2, 0};
      int   gates    [7] = '{1, 1, 3, 1, 7, 1, 14};
      int   delays   [7] = '{1, 2, 3, 2, 7, 3, 15};
      run_t run;
      noise = 1'b1;
      foreach (predelays[i]) begin
        for (int span = 0; span < 24; span += 1 + i % 3) begin
          run          = default_run();
          run.predelay = predelays[i];
          run.gate     = gates[i];
          run.delay    = delays[i];
          run.mode     = FIRST;
          run.level    = (span % 4 == 3) ? 0 : $urandom_range(NUM_CHAN, 1);
          run.count    = 40;
          run.channels = (span % 5 == 4) ? random_channels() : '1;
          first_span   = span;
          measure(run);
        end
      end
    endtask

    // Commands at each cycle from the first idle status after a drain, a clear
    // sweep and a reset sweep. Offsets 0 and 1 are closer than a register
    // write can follow the status, which sees it two edges later.
    localparam int AFTER_DRAIN = 0;
    localparam int AFTER_CLEAR = 1;
    localparam int AFTER_RESET = 2;
    localparam int DO_START = 0;
    localparam int DO_CLEAR = 1;
    localparam int DO_CONFIG = 2;

    task reset_block(input int cycles);
      @(posedge clk);
      #0.3 rst_n = 1'b0;
      cfg = reset_config();
      host.scramble_bins();
      idle_cycles(cycles);
      rst_n = 1'b1;
    endtask

    // The current configuration as a run, stopped when it has no count time
    function run_t current_run();
      run_t run;
      run          = default_run();
      run.predelay = int'(cfg.predelay);
      run.gate     = int'(cfg.gate);
      run.delay    = int'(cfg.delay);
      run.channels = cfg.channels;
      run.classes  = cfg.classes;
      run.count    = longint'(cfg.count_time);
      run.stop_at  = (run.count == 0) ? longint'(run.delay) + longint'(run.gate) + 20 : -1;
      run.mode     = RANDOM;
      run.level    = 96;
      run.reads    = 2;
      return run;
    endfunction

    task command_case(input int busy_end, input int action, input int offset);
      run_t            run;
      run_t            next_run;
      longint          first;
      longint unsigned value;
      int              waited;

      // The end of busy that the command follows
      run         = default_run();
      run.gate    = $urandom_range(12, 1);
      run.delay   = run.gate + $urandom_range(8);
      run.count   = 0;
      run.stop_at = longint'(run.delay) + longint'(run.gate) + longint'($urandom_range(60, 1));
      run.mode    = RANDOM;
      run.level   = 128;
      case (busy_end)
        AFTER_DRAIN: begin
          wait_idle(int'(MSR_SWEEP) + int'(MSR_DRAIN) + READ_IDLE_LIMIT);
          apply_config(run);
          idle_cycles(2);
          start_run(run, first);
          tick();
          finish_run(run, first);
        end
        AFTER_CLEAR: begin
          wait_idle(int'(MSR_SWEEP) + int'(MSR_DRAIN) + READ_IDLE_LIMIT);
          clear_results();
          read_result($urandom_range(MSR_RESULT_EDGES), int'(MSR_SWEEP) + READ_IDLE_LIMIT, value);
        end
        default: reset_block($urandom_range(4, 2));
      endcase
      strobe_mode  = RANDOM;
      strobe_level = 64;
      waited       = 0;
      while (status.busy && waited <= int'(MSR_SWEEP) + int'(MSR_DRAIN)) begin
        tick();
        waited++;
      end
      check(!status.busy, "busy did not end");
      idle_cycles(offset);

      // The command at the offset, then a run that shows the state it left
      next_run       = default_run();
      next_run.gate  = $urandom_range(20, 1);
      next_run.delay = next_run.gate + $urandom_range(20);
      next_run.count = longint'($urandom_range(80, 20));
      next_run.mode  = RANDOM;
      next_run.level = 96;
      next_run.reads = 2;
      case (action)
        DO_START: next_run = current_run();
        DO_CLEAR: begin
          clear_results();
          idle_cycles($urandom_range(10));
          read_result($urandom_range(MSR_RESULT_EDGES), int'(MSR_SWEEP) + READ_IDLE_LIMIT, value);
          wait_idle(int'(MSR_SWEEP) + READ_IDLE_LIMIT);
          apply_config(next_run);
          idle_cycles(2);
        end
        default: begin
          apply_config(next_run);
          idle_cycles(2 + offset % 2);
        end
      endcase
      start_run(next_run, first);
      tick();
      finish_run(next_run, first);
      compare_model();
      read_all();
    endtask

    task test_commands();
      noise = 1'b1;
      for (int busy_end = AFTER_DRAIN; busy_end <= AFTER_RESET; busy_end++) begin
        for (int action = DO_START; action <= DO_CONFIG; action++) begin
          for (int offset = 0; offset < 8; offset++) begin
            command_case(busy_end, action, offset);
          end
        end
      end
    endtask

    // Stops in FILLING, on the last FILLING edge, on the first counted edge and
    // against the end of the count time. Stops while draining, clearing and
    // idle change nothing.
    task test_stop();
      longint stops [10] = '{1, 5, 0, 0, 0, 20, 19, 21, 0, 0};
      longint counts[10] = '{100, 0, 0, 100, 100, 20, 20, 20, 64'h1_0000_0010, 1};
      run_t   run;
      longint first;
      longint fill;
      noise = 1'b1;
      foreach (stops[i]) begin
        run       = default_run();
        run.gate  = $urandom_range(30, 1);
        run.delay = run.gate + $urandom_range(30);
        fill      = longint'(run.delay) + longint'(run.gate);
        run.count = counts[i];
        run.mode  = RANDOM;
        run.level = 128;
        run.reads = 2;
        case (i)
          2: run.stop_at = fill;
          3: run.stop_at = fill + 1;
          4: run.stop_at = longint'($urandom_range(int'(fill) - 1, 1));
          5, 6, 7: run.stop_at = fill + stops[i];
          8: run.stop_at = fill + 300;
          9: run.stop_at = -1;
          default: run.stop_at = (stops[i] < fill) ? stops[i] : fill - 1;
        endcase
        if (i == 1) begin
          run.stop_at = fill - 1;
        end
        measure(run);
      end

      // Random stops over the fill and the count time
      for (int i = 0; i < 16; i++) begin
        run         = default_run();
        run.gate    = $urandom_range(200, 1);
        run.delay   = run.gate + $urandom_range(200);
        fill        = longint'(run.delay) + longint'(run.gate);
        run.count   = (i % 2 == 0) ? 0 : longint'($urandom_range(300, 1));
        run.stop_at = longint'($urandom_range(int'(fill) + 300, 1));
        run.mode    = (i % 3 == 0) ? LEGAL : RANDOM;
        run.level   = 160;
        run.reads   = 3;
        measure(run);
      end

      // Stops outside a run
      run         = default_run();
      run.count   = 30;
      run.stop_at = -1;
      wait_idle(int'(MSR_DRAIN) + READ_IDLE_LIMIT);
      apply_config(run);
      idle_cycles(2);
      start_run(run, first);
      stop_edge = first + longint'(run.delay) + longint'(run.gate) + run.count + 10;
      tick();
      finish_run(run, first);
      command.stop = 1'b1;
      tick();
      clear_results();
      idle_cycles(5);
      command.stop = 1'b1;
      wait_idle(int'(MSR_SWEEP) + READ_IDLE_LIMIT);
      command.stop = 1'b1;
      tick();
      compare_model();
      read_all();
    endtask

    // Results add up over runs until a clear
    task test_accumulate();
      run_t run;
      noise = 1'b1;
      for (int i = 0; i < 12; i++) begin
        run       = random_run((i % 2 == 0) ? RANDOM : LEGAL, 40 + 20 * i);
        run.delay = run.predelay + run.gate + $urandom_range(200);
        run.delay = (run.delay > DELAY_MAX) ? DELAY_MAX : run.delay;
        if (i % 4 == 3) begin
          wait_idle(int'(MSR_DRAIN) + READ_IDLE_LIMIT);
          clear_results();
        end
        measure(run);
      end
    endtask

    // ==========================================================================
    // Saturation
    // ==========================================================================
    // Bins and totals are brought near 2^48 - 1 by writing the unit's storage
    // and the model while idle, because 2^48 triggers would take far longer
    // than any run
    task preset(input int result, input longint unsigned value);
      check(!status.busy, "preset while busy");
      if (result < int'(MSR_RESULT_A)) begin
        u_dut.u_bins_ra.u_ram.memory_q[result] = MSR_VALUE_W'(value);
      end else if (result < int'(MSR_RESULT_TRIGGERS)) begin
        u_dut.u_bins_a.u_ram.memory_q[result-int'(MSR_RESULT_A)] = MSR_VALUE_W'(value);
      end else begin
        u_dut.u_totals.total_q[result-int'(MSR_RESULT_TRIGGERS)] <= MSR_VALUE_W'(value);
      end
      cm_msr_preset(result, value);
      shadow[result] = value;
    endtask

    task test_saturation();
      run_t            run;
      int              events;
      longint unsigned step;
      longint unsigned value;
      longint unsigned room;
      noise = 1'b0;
      pattern.delete();
      pattern.push_back(3);
      events       = 3;

      // A steady run: 3 events an edge, so R+A = 3 G - 1 at P = 0 and A = 3 G
      run          = default_run();
      run.predelay = 0;
      run.gate     = 5;
      run.delay    = 5;
      run.count    = 50;
      run.mode     = PATTERN;
      run.reads    = 0;

      // Every bin and total preset and read back
      wait_idle(int'(MSR_SWEEP) + READ_IDLE_LIMIT);
      for (int r = 0; r < int'(MSR_RESULT_START_TS); r++) begin
        preset(r, VALUE_MAX - longint'($urandom_range(1000)));
      end
      read_all();
      clear_results();

      // Each result in turn: exactly full at the run's end, then past full
      for (int r = 0; r < int'(MSR_RESULT_START_TS); r++) begin
        case (r)
          int'(MSR_RESULT_RA) + 14, int'(MSR_RESULT_A) + 15, int'(MSR_RESULT_TRIGGERS): begin
            step = longint'(events);
          end
          int'(MSR_RESULT_RA_SUM): step = longint'(events) * 14;
          int'(MSR_RESULT_A_SUM): step = longint'(events) * 15;
          int'(MSR_RESULT_EDGES): step = 1;
          default: continue;
        endcase
        for (int round = 0; round < 2; round++) begin
          wait_idle(int'(MSR_SWEEP) + READ_IDLE_LIMIT);
          clear_results();
          wait_idle(int'(MSR_SWEEP) + READ_IDLE_LIMIT);
          room = step * longint'(run.count) - ((round == 0) ? 0 : 1);
          preset(r, VALUE_MAX - room);
          measure(run);
          read_result(r, READ_IDLE_LIMIT, value);
          check(
              value == VALUE_MAX, $sformatf(
              "%s at %0d after a run that fills it, expected %0d", result_name(r), value, VALUE_MAX
              ));
          check(status.saturated == (round == 1), $sformatf(
                "SATURATED %0d after %s reached 2^48 - 1 %s",
                status.saturated,
                result_name(
                    r
                ),
                (round == 0) ? "exactly" : "and passed it"
                ));
        end
      end

      // Saturated results stay full over another run, and a clear ends it
      wait_idle(int'(MSR_SWEEP) + READ_IDLE_LIMIT);
      preset(int'(MSR_RESULT_RA) + 63, VALUE_MAX - 1);
      run.mode  = FIXED;
      run.level = 16;
      run.count = 20;
      measure(run);
      clear_results();
      wait_idle(int'(MSR_SWEEP) + READ_IDLE_LIMIT);
      check(!status.saturated, "SATURATED set after a clear");
      read_all();
    endtask

    // ==========================================================================
    // Reset
    // ==========================================================================
    // The bin memories are given random contents before every reset, as the
    // macros would hold after power-up, so only the sweep can zero them
    task scramble_bins();
      for (int b = 0; b < int'(MSR_BINS); b++) begin
        u_dut.u_bins_ra.u_ram.memory_q[b] = MSR_VALUE_W'({$urandom(), $urandom()});
        u_dut.u_bins_a.u_ram.memory_q[b]  = MSR_VALUE_W'({$urandom(), $urandom()});
      end
    endtask

    task test_reset();
      run_t   run;
      longint first;
      longint counted;
      longint point;
      noise = 1'b1;
      for (int i = 0; i < 20; i++) begin
        run         = random_run(RANDOM, 128);
        run.delay   = run.predelay + run.gate + $urandom_range(100);
        run.delay   = (run.delay > DELAY_MAX) ? DELAY_MAX : run.delay;
        run.count   = longint'($urandom_range(400, 100));
        run.stop_at = -1;
        wait_idle(int'(MSR_SWEEP) + int'(MSR_DRAIN) + READ_IDLE_LIMIT);
        apply_config(run);
        idle_cycles(2);
        start_run(run, first);

        // Reset point: FILLING, COUNTING, DRAINING, CLEARING or IDLE
        counted = first + longint'(run.delay) + longint'(run.gate);
        case (i % 5)
          0: point = first + longint'($urandom_range(run.delay + run.gate - 1));
          1: point = counted + longint'($urandom_range(int'(run.count) - 1));
          2: point = counted + run.count + longint'($urandom_range(MSR_DRAIN - 1));
          default: point = counted + run.count + longint'(MSR_DRAIN) + 4;
        endcase
        while (edge_count < point) begin
          tick();
        end
        if (i % 5 == 3) begin
          wait_idle(READ_IDLE_LIMIT);
          clear_results();
          idle_cycles($urandom_range(MSR_SWEEP - 1));
        end
        stop_edge = -1;
        reset_block($urandom_range(5, 2));
        measure(random_run(RANDOM, 96));
      end
    endtask
