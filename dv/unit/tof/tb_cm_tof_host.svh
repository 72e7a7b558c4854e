// ============================================================================
// tb_cm_tof_host.svh : host cycles, actions, runs and slot configurations
// ============================================================================

    // ==========================================================================
    // Host state and cycles
    // ==========================================================================
    longint idle_edge;
    bit     busy_before;
    bit     busy_earlier;
    int     runs_done;
    longint bound_pairs;

    // One cycle: inputs for the next edge are driven at the falling edge,
    // where the status shows the state of the edge just past
    task tick();
      longint next_edge;
      @(negedge clk);
      if (busy_before && !status.busy) begin
        idle_edge = edge_count;
      end
      busy_earlier = busy_before;
      busy_before  = status.busy;
      next_edge    = edge_count + 1;
      command      = '0;
      read_request = '0;
      if (!rst_n) begin
        quiet_strobes();
        return;
      end

      // Scheduled writes
      while (script.size() > 0 && script[0].kind == SCRIPT_RUN && script[0].at == edge_count) begin
        host_run_start();
        void'(script.pop_front());
      end
      // A disable is not held back by a read, because in traffic beyond the
      // block's rates the read may wait for the drain
      if (disable_edge >= 0 && edge_count >= disable_edge &&
          edge_count >= last_write_edge + 2) begin
        void'(host_write(REG_CTRL, 32'd0, 'hF, 1'b1));
        disable_edge = -1;
        disabled_at  = edge_count;
      end else if (edge_count >= last_write_edge + 2 && !read_pending) begin
        if (run_rate > 0 && $urandom_range(run_rate - 1) == 0) begin
          host_run_start();
        end else if (noise_rate > 0 && cfg.enable && $urandom_range(noise_rate - 1) == 0) begin
          noise_write();
        end
      end
      drive_strobes(next_edge);
    endtask

    task idle_cycles(input int count);
      for (int i = 0; i < count; i++) begin
        tick();
      end
    endtask

    task until_edge(input longint at_edge);
      check(edge_count <= at_edge, $sformatf("edge %0d already past, at %0d", at_edge, edge_count));
      while (edge_count < at_edge) begin
        tick();
      end
    endtask

    // Ticks until another write may complete at the current edge
    task write_slot();
      while (edge_count < last_write_edge + 2 || read_pending) begin
        tick();
      end
    endtask

    task write(input int addr, input int unsigned data, input int strb, output int refused);
      write_slot();
      refused = host_write(addr, data, strb);
    endtask

    task write_ok(input int addr, input int unsigned data, input int strb);
      int refused;
      write(addr, data, strb, refused);
      check(refused == 0, $sformatf("write of %08h to %04h refused", data, addr));
    endtask

    task run_start();
      write_slot();
      host_run_start();
    endtask

    // ==========================================================================
    // Host actions
    // ==========================================================================
    // Idle at the current edge and the one before, so that a write of the
    // next edge is checked against an idle state at either edge
    task wait_idle(input int limit);
      int waited;
      waited = 0;
      while ((status.busy || busy_earlier || read_pending || edge_count < 0) &&
             waited <= limit) begin
        tick();
        waited++;
      end
      check(!status.busy, $sformatf("still busy after %0d cycles", limit));
    endtask

    // Reads one bin from the next edge. The limit is the number of edges from
    // the request to the response.
    task read_bin(input int slot, input int bin, input int limit, output longint unsigned value);
      int waited;
      while (read_pending) begin
        tick();
      end
      read_legal         = strobe_mode == QUIET || strobe_mode == LEGAL;
      read_request.valid = 1'b1;
      read_request.slot  = TOF_SLOT_W'(slot);
      read_request.bin   = TOF_BIN_W'(bin);
      waited             = 0;
      do begin
        tick();
        waited++;
      end while (!read_answered && waited <= limit);
      check(read_answered, $sformatf(
            "no response to a read of slot %0d bin %0d within %0d cycles", slot, bin, limit));
      if (!read_answered) begin
        read_pending = 1'b0;
      end
      read_answered = 1'b0;
      value         = read_value;
    endtask

    // Every bin of every slot, in a random order of slots
    task read_all();
      longint unsigned value;
      int              first;
      check(!status.busy, "bins read while busy");
      first = $urandom_range(SLOTS - 1);
      for (int i = 0; i < SLOTS; i++) begin
        for (int b = 0; b < BINS; b++) begin
          read_bin((first + i) % SLOTS, b, READ_IDLE_LIMIT, value);
        end
      end
    endtask

    // A read while pairing: a recently hit bin or any bin. In traffic beyond
    // what the block's strobes can reach a read may wait for the drain.
    task read_during_run();
      longint unsigned value;
      int              slot;
      int              bin;
      int              limit;
      slot  = $urandom_range(SLOTS - 1);
      bin   = ($urandom_range(1) == 0) ? hot_bin[slot] : $urandom_range(BINS - 1);
      limit = READ_LEGAL_LIMIT;
      if (strobe_mode != QUIET && strobe_mode != LEGAL) begin
        limit = (disable_edge >= 0) ? int'(disable_edge - edge_count) : 0;
        limit = limit + int'(DRAIN) + READ_LEGAL_LIMIT;
      end
      read_bin(slot, bin, limit, value);
    endtask

    task clear_bins();
      write_ok(REG_CTRL, 32'h2, 'hF);
      tick();
    endtask

    task enable(input bit on);
      write_ok(REG_CTRL, {31'd0, on}, 'hF);
      tick();
    endtask

    // Bench results against the model's, while idle
    task compare_model();
      for (int s = 0; s < SLOTS; s++) begin
        for (int b = 0; b < BINS; b++) begin
          model_check(
              longint'(cm_tof_bin(s, b)) == shadow_bin[s][b], $sformatf(
              "slot %0d bin %0d model %0d bench %0d", s, b, cm_tof_bin(s, b), shadow_bin[s][b]));
        end
        model_check(
            cm_tof_counted(s) == shadow_counted[s], $sformatf(
            "slot %0d counted pairs model %0d bench %0d", s, cm_tof_counted(s), shadow_counted[s]));
        model_check(cm_tof_pairs(s) == shadow_pairs[s], $sformatf(
                    "slot %0d pairs model %0d bench %0d", s, cm_tof_pairs(s), shadow_pairs[s]));
      end
      model_check(state_ring[int'(edge_count%HISTORY)][STATUS_SATURATED] == shadow_saturated,
                  $sformatf(
                  "SATURATED model %0d bench %0d",
                  state_ring[int'(edge_count%HISTORY)][STATUS_SATURATED],
                  shadow_saturated
                  ));
    endtask

    // Slot writes while idle, only of the registers that change
    task configure(input tof_slot_cfg_t values[SLOTS]);
      wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
      for (int s = 0; s < SLOTS; s++) begin
        if (window_word(values[s]) != window_word(cfg.slot[s])) begin
          write_ok(REG_WINDOW + 8 * s, window_word(values[s]), 'hF);
        end
        if (slot_word(values[s]) != slot_word(cfg.slot[s])) begin
          // Some slots are written in two parts, the enable byte last
          if ($urandom_range(3) == 0) begin
            write_ok(REG_SLOT + 8 * s, slot_word(values[s]) | 32'hFF00_0000, 'h3);
            write_ok(REG_SLOT + 8 * s, slot_word(values[s]), 'h4);
          end else begin
            write_ok(REG_SLOT + 8 * s, slot_word(values[s]), 'hF);
          end
        end
        check(slot_word(cfg.slot[s]) == slot_word(values[s]) && window_word(cfg.slot[s]
              ) == window_word(values[s]), $sformatf("slot %0d not configured", s));
      end
      tick();
    endtask

    // ==========================================================================
    // Runs
    // ==========================================================================
    typedef struct {
      int     mode;
      int     level;
      longint spacing;
      longint length;
      int     reads;
      int     run_rate;
      int     noise_rate;
      bit     clear;
    } run_t;

    function run_t default_run();
      run_t run;
      run.mode       = RANDOM;
      run.level      = 64;
      run.spacing    = DEAD_EDGES;
      run.length     = 400;
      run.reads      = 4;
      run.run_rate   = 0;
      run.noise_rate = 0;
      run.clear      = 1'b0;
      return run;
    endfunction

    // Legal traffic starts every channel at its own phase of the spacing
    task traffic(input run_t run);
      strobe_mode    = run.mode;
      strobe_level   = run.level;
      strobe_spacing = run.spacing;
      if (run.mode == LEGAL) begin
        for (int c = 0; c < int'(NUM_CHAN); c++) begin
          last_strobe[c] = edge_count - longint'($urandom_range(int'(run.spacing) - 1));
        end
      end
    endtask

    // Pairing for the run's length with traffic, reads, run starts and
    // refused writes, then the drain, every bin read and compared
    task measure(input run_t run);
      longint first;
      longint last;
      int     reads;
      longint waited;
      wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
      if (run.clear) begin
        clear_bins();
        wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
      end
      traffic(run);
      idle_cycles($urandom_range(3));
      enable(1'b1);
      first        = last_write_edge + 1;
      last         = first + run.length - 1;
      disable_edge = last;
      run_rate     = run.run_rate;
      noise_rate   = run.noise_rate;
      reads        = 0;
      waited       = 0;
      while ((cfg.enable || status.busy || disable_edge >= 0) &&
             waited <= run.length + DRAIN + 4 * READ_LEGAL_LIMIT) begin
        if (reads < run.reads && $urandom_range(31) == 0) begin
          read_during_run();
          reads++;
        end else begin
          tick();
        end
        waited = edge_count - first;
      end
      run_rate   = 0;
      noise_rate = 0;
      check(!status.busy, $sformatf("run from edge %0d not idle after %0d edges", first, waited));
      check(
          idle_edge == disabled_at + DRAIN + 1, $sformatf(
          "run from edge %0d disabled at %0d became idle at edge %0d", first, disabled_at, idle_edge
          ));
      traffic(default_run());
      strobe_mode = QUIET;
      runs_done++;
      compare_model();
      read_all();
    endtask

    // ==========================================================================
    // Random configurations
    // ==========================================================================
    function int pick(input int low, input int high);
      case ($urandom_range(
          7
      ))
        0:       return low;
        1:       return high;
        default: return between(low, high);
      endcase
    endfunction

    function logic [NUM_CLASSES-1:0] random_classes();
      case ($urandom_range(
          7
      ))
        0:       return '0;
        1, 2, 3: return '1;
        default: return NUM_CLASSES'($urandom_range(14, 1));
      endcase
    endfunction

    function tof_slot_cfg_t random_slot();
      tof_slot_cfg_t value;
      longint        span;
      longint        start;
      value.start_channel = CHANNEL_W'($urandom_range(NUM_CHAN - 1));
      value.stop_channel  = CHANNEL_W'(value.start_channel + $urandom_range(NUM_CHAN - 1, 1));
      value.start_classes = random_classes();
      value.stop_classes  = random_classes();
      value.enable        = $urandom_range(7) != 0;
      value.width_shift   = TOF_SHIFT_W'(pick(0, 7));
      span                = longint'(BINS) << value.width_shift;
      case ($urandom_range(
          7
      ))
        0:       start = -REACH;
        1:       start = REACH - span;
        2:       start = 0;
        3:       start = -span;
        4:       start = -REACH + longint'($urandom_range(int'(2 * REACH - span)));
        default: start = -span / 2 + longint'(between(-int'(span) / 4, int'(span) / 4));
      endcase
      value.window_start = TOF_T0_W'(start);
      return value;
    endfunction

    task random_slots();
      tof_slot_cfg_t values[SLOTS];
      for (int s = 0; s < SLOTS; s++) begin
        values[s] = random_slot();
      end
      configure(values);
    endtask

    // ==========================================================================
    // Directed pairs
    // ==========================================================================
    // A start and a stop event whose time of flight is t: the edges apart and
    // fine fields, with the fields drawn over their whole range
    function void split_time(input longint t, output longint delta, output int start_fine,
                             output int stop_fine);
      int residue;
      int lowest;
      int highest;
      int spread;
      int low;
      int high;
      residue = int'(((t % 8) + 8) % 8);
      lowest  = -((FINE_MAX - FINE_MIN - residue) / 8);
      highest = (FINE_MAX - FINE_MIN - residue) / 8;
      case ($urandom_range(
          3
      ))
        0:       spread = residue + 8 * lowest;
        1:       spread = residue + 8 * highest;
        default: spread = residue + 8 * between(lowest, highest);
      endcase
      if (spread < FINE_MIN - FINE_MAX) begin
        spread += 8;
      end
      delta = (t - longint'(spread)) / 8;
      low = (FINE_MIN > FINE_MIN - spread) ? FINE_MIN : FINE_MIN - spread;
      high = (FINE_MAX < FINE_MAX - spread) ? FINE_MAX : FINE_MAX - spread;
      start_fine = ($urandom_range(1) == 0) ? (($urandom_range(1) == 0) ? low : high) :
          between(low, high);
      stop_fine = start_fine + spread;
    endfunction

    // Schedules the pair from edge `first` on; returns the later edge
    function longint pair_events(input int slot, input longint first, input longint t);
      tof_slot_cfg_t value;
      longint        delta;
      int            start_fine;
      int            stop_fine;
      longint        start_edge;
      longint        stop_edge;
      value = cfg.slot[slot];
      split_time(t, delta, start_fine, stop_fine);
      start_edge = (delta >= 0) ? first : first - delta;
      stop_edge  = start_edge + delta;
      script_strobe(start_edge, int'(value.start_channel), class_of(value.start_classes),
                    start_fine);
      script_strobe(stop_edge, int'(value.stop_channel), class_of(value.stop_classes), stop_fine);
      return (start_edge > stop_edge) ? start_edge : stop_edge;
    endfunction

    function int class_of(input logic [NUM_CLASSES-1:0] classes);
      int code;
      if (classes == '0) begin
        return $urandom_range(NUM_CLASSES - 1);
      end
      do begin
        code = $urandom_range(NUM_CLASSES - 1);
      end while (!classes[code]);
      return code;
    endfunction

    task run_script();
      while (script.size() > 0) begin
        tick();
      end
      idle_cycles(4);
    endtask
