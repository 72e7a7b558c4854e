// ============================================================================
// tb_cm_tof_tests_control.svh : command, run start, saturation, reset and read tests
// ============================================================================

    // ==========================================================================
    // Commands at each edge of the drain and the sweep
    // ==========================================================================
    localparam int DO_CLEAR = 0;
    localparam int DO_SLOT = 1;
    localparam int DO_WINDOW = 2;
    localparam int DO_ENABLE = 3;
    localparam int DO_DISABLE = 4;
    localparam int DO_RUN = 5;

    task action(input int kind);
      tof_slot_cfg_t value;
      int            slot;
      int            refused;
      slot  = $urandom_range(SLOTS - 1);
      value = random_slot();
      case (kind)
        DO_CLEAR:   write(REG_CTRL, 32'h2, 'hF, refused);
        DO_SLOT:    write(REG_SLOT + 8 * slot, slot_word(value), 'hF, refused);
        DO_WINDOW:  write(REG_WINDOW + 8 * slot, window_word(value), 'hF, refused);
        DO_ENABLE:  write(REG_CTRL, 32'h1, 'hF, refused);
        DO_DISABLE: write(REG_CTRL, 32'h0, 'hF, refused);
        default:    run_start();
      endcase
      tick();
    endtask

    // Strobes around the enable edge x and the disable edge y on every slot:
    // a start at x and a stop at x + 1 are no pair, a stop at y pairs, and the
    // strobes of y + 1 are no events
    task boundary_run(input longint length);
      longint on;
      longint off;
      strobe_mode  = RANDOM;
      strobe_level = 48;
      write_slot();
      on = edge_count + 4;
      for (int s = 0; s < SLOTS; s++) begin
        script_strobe(on, int'(cfg.slot[s].start_channel), class_of(cfg.slot[s].start_classes),
                      random_fine());
        script_strobe(on + 1, int'(cfg.slot[s].stop_channel), class_of(cfg.slot[s].stop_classes),
                      random_fine());
        script_strobe(on + 2, int'(cfg.slot[s].start_channel), class_of(cfg.slot[s].start_classes),
                      random_fine());
      end
      until_edge(on);
      void'(host_write(REG_CTRL, 32'h1, 'hF));
      off = on + length;
      for (int s = 0; s < SLOTS; s++) begin
        script_strobe(off, int'(cfg.slot[s].stop_channel), class_of(cfg.slot[s].stop_classes),
                      random_fine());
        script_strobe(off + 1, int'(cfg.slot[s].start_channel), class_of(cfg.slot[s].start_classes),
                      random_fine());
        script_strobe(off + 1, int'(cfg.slot[s].stop_channel), class_of(cfg.slot[s].stop_classes),
                      random_fine());
      end
      until_edge(off);
      void'(host_write(REG_CTRL, 32'h0, 'hF));
      runs_done++;
    endtask

    // Ends a pairing period that the action started, and reads every bin
    // after it or when `read` is set
    task settle(input bit read);
      bit paired;
      paired = cfg.enable;
      if (paired) begin
        idle_cycles($urandom_range(60, 20));
        enable(1'b0);
        runs_done++;
      end
      wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
      strobe_mode = QUIET;
      compare_model();
      if (paired || read) begin
        read_all();
      end
    endtask

    task test_commands();
      longint          off;
      longint          sweep_start;
      longint unsigned value;
      fine_unknown = 1'b1;
      random_slots();

      // After the disable, at every edge of the drain and just past it
      for (int offset = 0; offset < 19; offset++) begin
        for (int kind = DO_CLEAR; kind <= DO_RUN; kind++) begin
          wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
          if (kind == DO_CLEAR && offset % 6 == 0) begin
            random_slots();
          end
          boundary_run(longint'($urandom_range(120, 30)));
          off = last_write_edge;
          until_edge(off + 2 + longint'(offset));
          action(kind);
          settle(1'b1);
        end
      end

      // After a clear, at every edge of the sweep and just past it
      for (int offset = 0; offset < int'(SWEEP) + 3; offset++) begin
        for (int kind = DO_CLEAR; kind <= DO_DISABLE; kind++) begin
          if ((kind == DO_SLOT || kind == DO_WINDOW) && offset % 8 != 0 &&
              offset < int'(SWEEP) - 2) begin
            continue;
          end
          wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
          strobe_mode  = RANDOM;
          strobe_level = 32;
          clear_bins();
          sweep_start = last_write_edge;
          if (offset > 30 && $urandom_range(3) == 0) begin
            read_bin($urandom_range(SLOTS - 1), $urandom_range(BINS - 1), READ_IDLE_LIMIT, value);
          end
          until_edge(sweep_start + 2 + longint'(offset));
          action(kind);
          settle(offset % 17 == 0 || offset >= int'(SWEEP) - 2);
        end
      end

      // After a reset, at every edge of its sweep
      for (int offset = 0; offset < int'(SWEEP) + 3; offset++) begin
        for (int kind = DO_CLEAR; kind <= DO_ENABLE; kind += 3) begin
          reset_block($urandom_range(4, 1));
          strobe_mode  = RANDOM;
          strobe_level = 32;
          until_edge(longint'(offset));
          action(kind);
          settle(offset % 17 == 0 || offset >= int'(SWEEP) - 2);
        end
      end
    endtask

    // ==========================================================================
    // Run starts
    // ==========================================================================
    task test_runs();
      tof_slot_cfg_t values[SLOTS];
      run_t          run;
      longint        x;
      fine_unknown = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        values[s].start_channel = CHANNEL_W'(2 * s);
        values[s].stop_channel  = CHANNEL_W'(2 * s + 1);
        values[s].start_classes = '1;
        values[s].stop_classes  = '1;
        values[s].enable        = 1'b1;
        values[s].window_start  = -16'sd8192;
        values[s].width_shift   = 3'd7;
      end
      configure(values);
      enable(1'b1);

      // Each case on every slot, x the completion edge of the run start
      for (int round = 0; round < 4; round++) begin
        for (int kind = 0; kind < 8; kind++) begin
          idle_cycles(4);
          x = edge_count + 8 + ((kind == 6) ? 900 : 0);
          for (int s = 0; s < SLOTS; s++) begin
            case (kind)
              0: begin
                script_strobe(x, 2 * s, 0, random_fine());
                script_strobe(x + 1, 2 * s + 1, 1, random_fine());
              end
              1: begin
                script_strobe(x + 1, 2 * s, 0, random_fine());
                script_strobe(x + 2, 2 * s + 1, 1, random_fine());
              end
              2: begin
                script_strobe(x, 2 * s, 0, random_fine());
                script_strobe(x, 2 * s + 1, 1, random_fine());
                script_strobe(x + 1, 2 * s + 1, 1, random_fine());
              end
              3: begin
                script_strobe(x + 1, 2 * s, 2, random_fine());
                script_strobe(x + 1, 2 * s + 1, 3, random_fine());
              end
              4: begin
                script_strobe(x - 5, 2 * s + 1, 1, random_fine());
                script_strobe(x, 2 * s, 0, random_fine());
                script_strobe(x + 3, 2 * s, 0, random_fine());
              end
              5: begin
                script_strobe(x + 1, 2 * s, 0, random_fine());
                script_strobe(x + 2, 2 * s, 0, random_fine());
                script_strobe(x + 3, 2 * s + 1, 1, random_fine());
              end
              6: begin
                script_strobe(x - 900, 2 * s, 0, random_fine());
                script_strobe(x + 1 + longint'($urandom_range(900)), 2 * s + 1, 1, random_fine());
              end
              default: begin
                script_strobe(x - 1, 2 * s + 1, 1, random_fine());
                script_strobe(x + 1, 2 * s + 1, 1, random_fine());
                script_strobe(x + 4, 2 * s, 0, random_fine());
              end
            endcase
          end
          script_run(x);
          if (kind == 5) begin
            script_run(x + 2);
          end
          run_script();
        end
      end
      enable(1'b0);
      wait_idle(int'(DRAIN) + READ_IDLE_LIMIT);
      runs_done++;
      compare_model();
      read_all();

      // Run starts at random while pairing, draining, clearing and idle
      for (int i = 0; i < 10; i++) begin
        run          = default_run();
        run.mode     = (i % 2 == 0) ? RANDOM : LEGAL;
        run.level    = (i % 2 == 0) ? 96 : 200;
        run.length   = longint'($urandom_range(800, 200));
        run.run_rate = (i < 5) ? 24 : 6;
        run.reads    = 4;
        run.clear    = i % 3 == 0;
        traffic(run);
        run_start();
        measure(run);
        run_start();
        idle_cycles(3);
        run_start();
      end
    endtask

    // ==========================================================================
    // Saturation
    // ==========================================================================
    // Bins are brought near 2^32 - 1 by writing the unit's memory and the
    // model while idle, because 2^32 pairs would take far longer than any test
    task memory_put(input int slot, input int bin, input logic [TOF_VALUE_W-1:0] value);
      case (slot)
        0:       `TOF_BIN_MEMORY(0) [bin] = value;
        1:       `TOF_BIN_MEMORY(1) [bin] = value;
        2:       `TOF_BIN_MEMORY(2) [bin] = value;
        3:       `TOF_BIN_MEMORY(3) [bin] = value;
        4:       `TOF_BIN_MEMORY(4) [bin] = value;
        5:       `TOF_BIN_MEMORY(5) [bin] = value;
        6:       `TOF_BIN_MEMORY(6) [bin] = value;
        default: `TOF_BIN_MEMORY(7) [bin] = value;
      endcase
    endtask

    task preset(input int slot, input int bin, input longint unsigned value);
      check(!status.busy, "preset while busy");
      memory_put(slot, bin, TOF_VALUE_W'(value));
      cm_tof_preset(slot, bin, int'(value));
      shadow_bin[slot][bin] = value;
    endtask

    // Same-edge pairs of time of flight t on slot 0, one every `gap` edges
    task hits(input int count, input int gap, input longint t);
      longint at;
      int     start_fine;
      at         = edge_count + 3;
      start_fine = between(-200, 200) - int'(t) / 2;
      for (int i = 0; i < count; i++) begin
        script_strobe(at, 0, 0, start_fine);
        script_strobe(at, 1, 1, start_fine + int'(t));
        at += longint'(gap);
      end
      run_script();
    endtask

    task saturation_run(input int count, input int gap, input longint t);
      wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
      enable(1'b1);
      hits(count, gap, t);
      enable(1'b0);
      wait_idle(int'(DRAIN) + READ_IDLE_LIMIT);
      idle_cycles(int'(SATURATE_EDGES));
      runs_done++;
    endtask

    task test_saturation();
      tof_slot_cfg_t   values[SLOTS];
      longint unsigned value;
      longint unsigned room;
      int              bin;
      run_t            run;
      fine_unknown = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        values[s]               = reset_slot(s);
        values[s].enable        = 1'b1;
        values[s].start_classes = '1;
        values[s].stop_classes  = '1;
        values[s].window_start  = -16'sd64;
      end
      configure(values);

      // Every bin preset near full and read back
      wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
      for (int s = 0; s < SLOTS; s++) begin
        for (int b = 0; b < BINS; b++) begin
          preset(s, b, VALUE_MAX - longint'($urandom_range(1000)));
        end
      end
      read_all();
      clear_bins();
      wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
      check(!status.saturated, "SATURATED after a clear");

      // One bin filled exactly, then passed, by pairs 1 to 4 edges apart
      for (int gap = 1; gap <= 5; gap++) begin
        for (int round = 0; round < 2; round++) begin
          clear_bins();
          wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
          bin  = $urandom_range(BINS - 1);
          room = 64'(6 - round);
          preset(0, bin, VALUE_MAX - room);
          preset(0, (bin + 1) % BINS, VALUE_MAX);
          saturation_run(6, gap, longint'(bin) - 64);
          read_bin(0, bin, READ_IDLE_LIMIT, value);
          check(value == VALUE_MAX, $sformatf("bin %0d at %0d after pairs that fill it", bin, value
                ));
          check(status.saturated == (round == 1), $sformatf(
                "SATURATED %0d after bin %0d reached 2^32 - 1 %s",
                status.saturated,
                bin,
                (round == 0) ? "exactly" : "and passed it"
                ));
          compare_model();
          read_all();
        end
      end

      // A full bin hit once, alone and beside hits on other bins
      clear_bins();
      wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
      preset(0, 64, VALUE_MAX);
      saturation_run(1, 1, 0);
      check(status.saturated, "SATURATED clear after a pair on a full bin");
      read_all();
      saturation_run(3, 2, 5);
      check(status.saturated, "SATURATED cleared without a clear");
      read_all();

      // Random traffic over bins of every slot preset near full
      clear_bins();
      wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
      for (int s = 0; s < SLOTS; s++) begin
        values[s].start_channel = CHANNEL_W'(2 * s);
        values[s].stop_channel  = CHANNEL_W'(2 * s + 1);
        values[s].width_shift   = 3'd2;
        values[s].window_start  = -16'sd256;
      end
      configure(values);
      for (int s = 0; s < SLOTS; s++) begin
        for (int b = 48; b < 80; b++) begin
          preset(s, b, VALUE_MAX - longint'($urandom_range(4)));
        end
      end
      run        = default_run();
      run.mode   = RANDOM;
      run.level  = 128;
      run.length = 600;
      run.reads  = 6;
      measure(run);
      check(status.saturated, "SATURATED clear after random pairs on full bins");
      clear_bins();
      wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
      check(!status.saturated, "SATURATED set after a clear");
      read_all();
    endtask

    // ==========================================================================
    // Reset
    // ==========================================================================
    // The bin memories are given random contents before every reset, as the
    // macros would hold after power-up, so only the sweep can zero them
    task scramble_bins();
      for (int s = 0; s < SLOTS; s++) begin
        for (int b = 0; b < BINS; b++) begin
          memory_put(s, b, TOF_VALUE_W'($urandom()));
        end
      end
    endtask

    task reset_block(input int cycles);
      @(posedge clk);
      #0.3 rst_n = 1'b0;
      cfg          = reset_config();
      disable_edge = -1;
      script.delete();
      scramble_bins();

      // The first tick ends in the cycle of the assertion, so `cycles`
      // counts the rising edges that sample the reset
      idle_cycles(cycles + 1);
      if (trace) begin
        $display("reset for %0d cycles", cycles);
      end
      rst_n           = 1'b1;
      last_write_edge = -2;
    endtask

    task test_reset();
      run_t            run;
      longint          point;
      longint unsigned value;
      fine_unknown = 1'b1;
      for (int i = 0; i < 20; i++) begin
        random_slots();
        run        = default_run();
        run.mode   = (i % 3 == 0) ? FIXED : RANDOM;
        run.level  = (i % 3 == 0) ? 6 : 128;
        run.length = longint'($urandom_range(400, 100));
        run.reads  = 2;
        wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
        traffic(run);

        // Reset point: CLEARING, PAIRING, DRAINING, IDLE, or a read in flight
        case (i % 6)
          0: begin
            clear_bins();
            idle_cycles($urandom_range(int'(SWEEP) - 1));
          end
          1: begin
            enable(1'b1);
            idle_cycles(int'(run.length));
          end
          2: begin
            enable(1'b1);
            idle_cycles(int'(run.length));
            enable(1'b0);
            idle_cycles($urandom_range(int'(DRAIN) - 2));
          end
          3: idle_cycles($urandom_range(10));
          4: begin
            enable(1'b1);
            idle_cycles(int'(run.length));
            read_request.valid = 1'b1;
            read_request.slot  = TOF_SLOT_W'($urandom_range(SLOTS - 1));
            read_request.bin   = TOF_BIN_W'(hot_bin[read_request.slot]);
          end
          default: begin
            reset_block($urandom_range(3, 1));
            idle_cycles($urandom_range(int'(SWEEP) + 4));
          end
        endcase
        reset_block($urandom_range(5, 1));

        // Reads during the reset sweep, then every bin 0 and a run
        strobe_mode = QUIET;
        for (int r = 0; r < 4; r++) begin
          read_bin($urandom_range(SLOTS - 1), $urandom_range(BINS - 1), READ_IDLE_LIMIT, value);
          check(value == 0, $sformatf("read after reset gave %0d", value));
        end
        wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
        check(idle_edge == SWEEP, $sformatf("reset sweep ended at edge %0d", idle_edge));
        compare_model();
        read_all();
        random_slots();
        measure(run);
      end
    endtask

    // ==========================================================================
    // Reads while pairs are binned
    // ==========================================================================
    task test_reads();
      tof_slot_cfg_t   values  [SLOTS];
      run_t            run;
      longint unsigned value;
      longint          stop_at;
      fine_unknown = 1'b1;
      for (int round = 0; round < 6; round++) begin
        // Narrow windows around the common times, so pairs meet few bins
        for (int s = 0; s < SLOTS; s++) begin
          values[s].start_channel = CHANNEL_W'((round % 2 == 0) ? 2 * s : $urandom_range(15));
          values[s].stop_channel  = CHANNEL_W'((int'(values[s].start_channel) + 1 + s % 15) % 16);
          values[s].start_classes = '1;
          values[s].stop_classes  = '1;
          values[s].enable        = 1'b1;
          values[s].width_shift   = TOF_SHIFT_W'($urandom_range(6, 3));
          values[s].window_start  = TOF_T0_W'(-(longint'(BINS) << values[s].width_shift) / 2);
        end
        configure(values);
        run         = default_run();
        run.mode    = (round < 3) ? LEGAL : RANDOM;
        run.level   = (round < 3) ? 256 : 64 * round;
        run.spacing = DEAD_EDGES;
        run.length  = 3000;
        run.reads   = 0;
        wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
        traffic(run);
        enable(1'b1);
        disable_edge = last_write_edge + run.length;
        stop_at      = disable_edge;
        while (edge_count < stop_at - 80) begin
          read_during_run();
        end
        wait_idle(int'(run.length) + int'(DRAIN) + READ_IDLE_LIMIT);
        compare_model();
        read_all();

        // Reads during the drain and the sweep
        enable(1'b1);
        idle_cycles(100);
        enable(1'b0);
        for (int r = 0; r < 4; r++) begin
          read_bin($urandom_range(SLOTS - 1), hot_bin[$urandom_range(SLOTS-1)], READ_LEGAL_LIMIT,
                   value);
        end
        wait_idle(int'(DRAIN) + READ_IDLE_LIMIT);
        strobe_mode = QUIET;
        runs_done += 2;
        compare_model();
        read_all();
        if (round % 2 == 1) begin
          clear_bins();
          for (int r = 0; r < 8; r++) begin
            read_bin($urandom_range(SLOTS - 1), $urandom_range(BINS - 1), READ_IDLE_LIMIT, value);
          end
        end
      end
    endtask
