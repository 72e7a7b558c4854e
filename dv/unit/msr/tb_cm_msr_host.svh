// ============================================================================
// tb_cm_msr_host.svh : host cycles, actions and runs
// ============================================================================

    // One cycle: inputs for the next edge are driven at the falling edge, where
    // the status shows the state of the edge just past
    task tick();
      longint next_edge;
      @(negedge clk);
      if (busy_before && !status.busy) begin
        idle_edge = edge_count;
      end
      busy_before  = status.busy;
      next_edge    = edge_count + 1;
      command      = '0;
      read_request = '0;
      if (rst_n) begin
        drive_strobes(next_edge);
      end else begin
        neutron   = '0;
        gamma     = '0;
        pileup    = '0;
        saturated = '0;
      end
      if (ts_jumps > 0 && $urandom_range(4095) == 0) begin
        ts_next = {$urandom(), $urandom()};
      end
      ts = ts_next[TS_W-1:0];
      ts_next++;
      if (rst_n && next_edge == stop_edge) begin
        command.stop = 1'b1;
      end
    endtask

    task idle_cycles(input int count);
      for (int i = 0; i < count; i++) begin
        tick();
      end
    endtask

    // ==========================================================================
    // Host actions
    // ==========================================================================
    task wait_idle(input int limit);
      int waited;
      waited = 0;
      while ((status.busy || read_pending) && waited <= limit) begin
        tick();
        waited++;
      end
      check(!status.busy, $sformatf("still busy after %0d cycles", limit));
    endtask

    // Reads one result from the next edge. The limit is the number of edges
    // from the request to the response.
    task read_result(input int result, input int limit, output longint unsigned value);
      int waited;
      read_request.valid  = 1'b1;
      read_request.result = MSR_RESULT_W'(result);
      waited              = 0;
      do begin
        tick();
        waited++;
      end while (!read_answered && waited <= limit);
      check(read_answered, $sformatf(
            "no response to a read of %s within %0d cycles", result_name(result), limit));
      if (!read_answered) begin
        read_pending = 1'b0;
      end
      read_answered = 1'b0;
      value         = read_value;
    endtask

    task read_all();
      longint unsigned value;
      check(!status.busy, "results read while busy");
      for (int r = 0; r < int'(MSR_RESULTS); r++) begin
        read_result(r, READ_IDLE_LIMIT, value);
      end
    endtask

    task clear_results();
      command.clear = 1'b1;
      tick();
    endtask

    // Bench results against the model's, while idle
    task compare_model();
      longint first;
      longint counted;
      longint last;
      int     runs;
      for (int r = 0; r < int'(MSR_RESULTS); r++) begin
        model_check(cm_msr_result(r) == shadow[r], $sformatf(
                    "%s model %0d bench %0d", result_name(r), cm_msr_result(r), shadow[r]));
      end
      model_check(state_ring[int'(edge_count%HISTORY)][STATUS_SATURATED] == shadow_saturated,
                  $sformatf(
                  "SATURATED model %0d bench %0d",
                  state_ring[int'(edge_count%HISTORY)][STATUS_SATURATED],
                  shadow_saturated
                  ));
      cm_msr_run(first, counted, last, runs);
      if (shadow_runs > 0) begin
        model_check(first == shadow_first && counted == shadow_counted && last == shadow_last_end,
                    $sformatf(
                    "run n0 %0d c0 %0d u %0d, bench %0d %0d %0d",
                    first,
                    counted,
                    last,
                    shadow_first,
                    shadow_counted,
                    shadow_last_end
                    ));
      end
      model_check(runs == shadow_runs, $sformatf("runs model %0d bench %0d", runs, shadow_runs));
    endtask

    // ==========================================================================
    // Runs
    // ==========================================================================
    typedef struct {
      int                     predelay;
      int                     gate;
      int                     delay;
      logic [NUM_CHAN-1:0]    channels;
      logic [NUM_CLASSES-1:0] classes;
      longint                 count;
      int                     mode;
      int                     level;
      longint                 stop_at;
      int                     reads;
    } run_t;

    int unsigned runs_done;
    int unsigned stops_filling;
    int unsigned stops_counting;
    int unsigned count_ends;

    function run_t default_run();
      run_t run;
      run.predelay = 0;
      run.gate     = 4;
      run.delay    = 8;
      run.channels = '1;
      run.classes  = '1;
      run.count    = 100;
      run.mode     = RANDOM;
      run.level    = 64;
      run.stop_at  = -1;
      run.reads    = 0;
      return run;
    endfunction

    function msr_cfg_t run_config(input run_t run);
      msr_cfg_t value;
      value.channels   = run.channels;
      value.classes    = run.classes;
      value.predelay   = MSR_PREDELAY_W'(run.predelay);
      value.gate       = MSR_GATE_W'(run.gate);
      value.delay      = MSR_DELAY_W'(run.delay);
      value.count_time = TS_W'(run.count);
      return value;
    endfunction

    task apply_config(input run_t run);
      check(!status.busy, "configuration changed while busy");
      cfg = run_config(run);
    endtask

    task start_run(input run_t run, output longint first);
      check(!status.busy, "start while busy");
      first          = edge_count + 1;
      command.start  = 1'b1;
      strobe_mode    = run.mode;
      strobe_level   = run.level;
      pattern_origin = first;
      first_from     = first;
      first_to       = first + longint'(first_span);
      stop_edge      = (run.stop_at >= 0) ? first + run.stop_at : -1;
    endtask

    // Waits for DONE, reading results on the way. A bin read meets updates
    // at every edge of a dense run, so its limit runs to the end of the drain.
    task finish_run(input run_t run, input longint first);
      longint          counted;
      longint          last;
      longint          limit;
      longint          waited;
      int              reads;
      int              read_limit;
      longint unsigned value;
      counted = first + longint'(run.delay) + longint'(run.gate);
      last    = (run.count > 0) ? counted + run.count : 64'h7FFF_FFFF_FFFF_FFFF;
      if (run.stop_at >= 0 && first + run.stop_at < last) begin
        last = first + run.stop_at;
      end
      check(last < 64'h7FFF_FFFF_FFFF_FFFF, "run with neither a count time nor a stop");
      limit  = last - edge_count + longint'(MSR_DRAIN) + 8;
      waited = 0;
      reads  = 0;
      while ((status.busy || edge_count < first) && waited <= limit) begin
        if (reads < run.reads && edge_count >= first && $urandom_range(31) == 0) begin
          if (run.mode == LEGAL || run.mode == QUIET) begin
            read_limit = READ_LEGAL_LIMIT;
          end else begin
            read_limit = int'(last - edge_count) + int'(MSR_DRAIN) + READ_LEGAL_LIMIT;
          end
          read_result($urandom_range(MSR_RESULT_EDGES), read_limit, value);
          reads++;
        end else begin
          tick();
        end
        waited = edge_count - first;
      end
      check(!status.busy && status.done, $sformatf(
            "run from edge %0d not done after %0d edges", first, waited));
      check(idle_edge == last + longint'(MSR_DRAIN), $sformatf(
            "run from edge %0d (%s, stop at %0d) became idle at edge %0d, expected %0d",
            first,
            config_text(
                run_config(run)
            ),
            run.stop_at,
            idle_edge,
            last + longint'(MSR_DRAIN)
            ));
      if (last <= counted) begin
        stops_filling++;
      end else if (run.count == 0 || last < counted + run.count) begin
        stops_counting++;
      end else begin
        count_ends++;
      end
      stop_edge   = -1;
      strobe_mode = QUIET;
      runs_done++;
    endtask

    task measure(input run_t run);
      longint first;
      wait_idle(int'(MSR_SWEEP) + int'(MSR_DRAIN) + READ_IDLE_LIMIT);
      if (run_config(run) != cfg) begin
        apply_config(run);
        idle_cycles($urandom_range(3, 2));
      end
      start_run(run, first);
      tick();
      finish_run(run, first);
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
        0: return low;
        1: return high;
        default: return int'($urandom_range(high, low));
      endcase
    endfunction

    function logic [NUM_CHAN-1:0] random_channels();
      logic [NUM_CHAN-1:0] value;
      case ($urandom_range(
          3
      ))
        0, 1: return '1;
        default: begin
          value = NUM_CHAN'($urandom());
          return (value == '0) ? NUM_CHAN'(1) : value;
        end
      endcase
    endfunction

    function logic [NUM_CLASSES-1:0] random_classes();
      logic [NUM_CLASSES-1:0] value;
      case ($urandom_range(
          3
      ))
        0, 1: return '1;
        default: begin
          value = NUM_CLASSES'($urandom());
          return (value == '0) ? NUM_CLASSES'(2) : value;
        end
      endcase
    endfunction

    // Gates over their whole ranges, with a short gate half the time so that
    // more runs fit in the test
    function run_t random_run(input int mode, input int level);
      run_t run;
      run          = default_run();
      run.predelay = pick(0, PREDELAY_MAX);
      run.gate     = ($urandom_range(1) == 0) ? pick(1, 64) : pick(1, GATE_MAX);
      if (run.predelay + run.gate > DELAY_MAX) begin
        run.gate = DELAY_MAX - run.predelay;
      end
      run.delay = ($urandom_range(1) == 0) ? run.predelay + run.gate + pick(0, 64) :
          pick(run.predelay + run.gate, DELAY_MAX);
      run.delay = (run.delay > DELAY_MAX) ? DELAY_MAX : run.delay;
      run.channels = random_channels();
      run.classes = random_classes();
      run.mode = mode;
      run.level = level;
      run.count = longint'($urandom_range(1500, 200));
      run.reads = 12;
      if ($urandom_range(3) == 0) begin
        run.count   = 0;
        run.stop_at = longint'(run.delay) + longint'(run.gate) + longint'($urandom_range(1200, 1));
      end
      if (mode == FIXED && level == int'(NUM_CHAN)) begin
        run.channels = '1;
        run.classes  = '1;
      end
      return run;
    endfunction
