// ============================================================================
// tb_cm_msr_scoreboard.svh : bench results and per-edge model checks
// ============================================================================

  // ==========================================================================
  // Bench count of the results
  // ==========================================================================
  // The bench keeps its own results from the strobes it drives, to tell a
  // model fault from a design fault when the two disagree
  int unsigned     events_ring      [    HISTORY];
  longint unsigned shadow           [MSR_RESULTS];
  bit              shadow_saturated;
  msr_cfg_t        shadow_cfg;
  int              window_ra;
  int              window_a;
  bit              shadow_active;
  longint          shadow_first;
  longint          shadow_counted;
  longint          shadow_end;
  longint          shadow_last_end;
  int              shadow_runs;
  longint          clear_edge;

  // Cover counts
  longint unsigned counted_edges;
  longint unsigned counted_triggers;
  longint unsigned ra_hits          [   MSR_BINS];
  longint unsigned a_hits           [   MSR_BINS];
  int unsigned     density_edges    [ NUM_CHAN+1];
  int unsigned     zero_ra_edges;

  function automatic int events_at(input longint at_edge);
    if (at_edge < 0) begin
      return 0;
    end
    return int'(events_ring[int'(at_edge%HISTORY)]);
  endfunction

  function automatic int window_sum(input longint at_edge, input int lag, input int length);
    int sum;
    sum = 0;
    for (int i = 0; i < length; i++) begin
      sum += events_at(at_edge - longint'(lag) - longint'(i));
    end
    return sum;
  endfunction

  function automatic void shadow_add(input int result, input longint unsigned amount);
    if (amount > VALUE_MAX - shadow[result]) begin
      shadow[result]   = VALUE_MAX;
      shadow_saturated = 1'b1;
    end else begin
      shadow[result] += amount;
    end
  endfunction

  // A clear leaves START_TS, the stamp of the last run that counted an edge
  function automatic void shadow_clear();
    for (int r = 0; r < START_TS_RESULT; r++) begin
      shadow[r] = 0;
    end
    shadow_saturated = 1'b0;
  endfunction

  function automatic void shadow_reset();
    for (int i = 0; i < int'(HISTORY); i++) begin
      events_ring[i] = 0;
    end
    shadow_clear();
    shadow[START_TS_RESULT] = 0;
    shadow_cfg              = reset_config();
    window_ra               = 0;
    window_a                = 0;
    shadow_active           = 1'b0;
    shadow_first            = -1;
    shadow_counted          = -1;
    shadow_end              = -1;
    shadow_last_end         = -1;
    shadow_runs             = 0;
    clear_edge              = 0;
  endfunction

  function automatic int edge_events(input msr_cfg_t value);
    int count;
    count = 0;
    for (int c = 0; c < int'(NUM_CHAN); c++) begin
      if (value.channels[c] && ((gamma[c] && value.classes[CLASS_GAMMA]) ||
                                (neutron[c] && value.classes[CLASS_NEUTRON]) ||
                                (pileup[c] && value.classes[CLASS_PILEUP]) ||
                                (saturated[c] && value.classes[CLASS_SATURATED]))) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void shadow_edge(input longint at_edge);
    int     events;
    longint predelay;
    longint gate;
    longint delay;
    int     multiplicity_ra;
    int     multiplicity_a;
    longint count_time;

    // Commands
    if (command.clear) begin
      shadow_clear();
      clear_edge = at_edge;
    end
    if (command.start) begin
      shadow_active  = 1'b1;
      shadow_first   = at_edge;
      shadow_counted = at_edge + longint'(cfg.delay) + longint'(cfg.gate);
      count_time     = longint'(cfg.count_time);
      shadow_end     = (count_time == 0) ? 64'h7FFF_FFFF_FFFF_FFFF : shadow_counted + count_time;
      shadow_runs++;
    end
    if (command.stop && shadow_active && at_edge < shadow_end) begin
      shadow_end = at_edge;
    end

    // Gate windows
    events = edge_events(cfg);
    events_ring[int'(at_edge%HISTORY)] = events;
    density_edges[events]++;
    predelay = longint'(cfg.predelay);
    gate     = longint'(cfg.gate);
    delay    = longint'(cfg.delay);
    if (cfg != shadow_cfg) begin
      shadow_cfg = cfg;
      window_ra  = window_sum(at_edge, int'(predelay), int'(gate));
      window_a   = window_sum(at_edge, int'(delay), int'(gate));
    end else begin
      window_ra += events_at(at_edge - predelay) - events_at(at_edge - predelay - gate);
      window_a += events_at(at_edge - delay) - events_at(at_edge - delay - gate);
    end

    // Counted edge
    if (shadow_active && at_edge >= shadow_end) begin
      shadow_active   = 1'b0;
      shadow_last_end = shadow_end;
    end
    if (shadow_active && at_edge >= shadow_counted) begin
      if (at_edge == shadow_counted) begin
        shadow[START_TS_RESULT] = longint'(ts);
      end
      counted_edges++;
      shadow_add(int'(MSR_RESULT_EDGES), 1);
      if (events > 0) begin
        multiplicity_ra = window_ra - ((predelay == 0) ? 1 : 0);
        multiplicity_a  = window_a;
        multiplicity_ra = (multiplicity_ra > 63) ? 63 : multiplicity_ra;
        multiplicity_a  = (multiplicity_a > 63) ? 63 : multiplicity_a;
        counted_triggers += longint'(events);
        ra_hits[multiplicity_ra]++;
        a_hits[multiplicity_a]++;
        if (multiplicity_ra == 0) begin
          zero_ra_edges++;
        end
        shadow_add(int'(MSR_RESULT_RA) + multiplicity_ra, longint'(events));
        shadow_add(int'(MSR_RESULT_A) + multiplicity_a, longint'(events));
        shadow_add(int'(MSR_RESULT_TRIGGERS), longint'(events));
        shadow_add(int'(MSR_RESULT_RA_SUM),
                   longint'(events) * (longint'(window_ra) - ((predelay == 0) ? 64'sd1 : 64'sd0)));
        shadow_add(int'(MSR_RESULT_A_SUM), longint'(events) * longint'(window_a));
      end
    end
  endfunction

  // ==========================================================================
  // Model stepping and per-edge checks
  // ==========================================================================
  msr_cfg_t        model_cfg;
  bit              in_reset;
  int unsigned     state_ring        [HISTORY];
  int              done_last;
  int              done_before;
  int unsigned     status_checks;
  int unsigned     done_pulses;
  longint          idle_edge;
  bit              busy_before;

  // Read in flight
  bit              read_pending;
  bit              read_answered;
  int              read_result_index;
  longint          read_edge;
  longint unsigned read_floor;
  longint unsigned read_value;
  int unsigned     reads_idle;
  int unsigned     reads_busy;
  int unsigned     reads_clearing;
  int              latency_idle;
  int              latency_busy;
  int              latency_total;

  // A command or configuration sampled at edge k is a write that completed at
  // k - 1. It is checked against BUSY at k - 1, the state the unit itself
  // sees, because the bench also drives commands in the first cycles of an
  // idle status, earlier than a register write could.
  function automatic bit model_write(input int addr, input int unsigned data,
                                     input longint at_edge);
    int refused;
    refused = cm_msr_write(addr, data, 'hF, at_edge - 1, at_edge - 1);
    check(refused == 0, $sformatf("model refused write of %08h to %04h", data, addr));
    if (addr != REG_CTRL) begin
      model_check(
          cm_msr_register(addr) == data, $sformatf(
          "register %04h reads %08h after a write of %08h", addr, cm_msr_register(addr), data));
    end
    return refused == 0;
  endfunction

  // Configuration sampled at an edge, given to the model as writes that
  // completed at the edge before. MSR_DELAY goes first when the new gate
  // would not fit below the old delay, as a host would order them.
  function automatic void config_writes(input longint at_edge);
    int unsigned select_word;
    int unsigned gate_word;
    bit          gate_changed;
    bit          delay_changed;
    select_word   = {12'd0, cfg.classes, cfg.channels};
    gate_word     = {4'd0, cfg.gate, 6'd0, cfg.predelay};
    gate_changed  = cfg.gate != model_cfg.gate || cfg.predelay != model_cfg.predelay;
    delay_changed = cfg.delay != model_cfg.delay;
    if (cfg.channels != model_cfg.channels || cfg.classes != model_cfg.classes) begin
      void'(model_write(REG_SELECT, select_word, at_edge));
    end
    if (delay_changed && int'(cfg.delay) >= int'(model_cfg.predelay) + int'(model_cfg.gate)) begin
      void'(model_write(REG_DELAY, 32'(cfg.delay), at_edge));
      delay_changed = 1'b0;
    end
    if (gate_changed) begin
      void'(model_write(REG_GATE, gate_word, at_edge));
    end
    if (delay_changed) begin
      void'(model_write(REG_DELAY, 32'(cfg.delay), at_edge));
    end
    if (cfg.count_time[31:0] != model_cfg.count_time[31:0]) begin
      void'(model_write(REG_COUNT_LO, cfg.count_time[31:0], at_edge));
    end
    if (cfg.count_time[TS_W-1:32] != model_cfg.count_time[TS_W-1:32]) begin
      void'(model_write(REG_COUNT_HI, 32'(cfg.count_time[TS_W-1:32]), at_edge));
    end
    model_cfg = cfg;
  endfunction

  // A bin or total read while busy returns the result after the counted
  // edges up to some m between the request edge minus 64 and the response
  // edge. The model keeps 1,024 edges, so an older floor is checked as a bound.
  function automatic void check_response(input longint at_edge);
    longint          first;
    longint unsigned value;
    bit              idle;
    bit              clearing;
    bit              found;
    idle     = 1'b1;
    clearing = 1'b1;
    for (longint k = read_edge - 1; k <= at_edge; k++) begin
      idle     = idle && (k < 0 || state_ring[int'(k%HISTORY)][0] == 1'b0);
      clearing = clearing && k >= 0 && state_ring[int'(k%HISTORY)][1] == 1'b1;
    end
    value = longint'(read_response.data);
    read_value = value;
    if (idle) begin
      reads_idle++;
      latency_idle = (int'(at_edge - read_edge) > latency_idle) ? int'(at_edge - read_edge) :
          latency_idle;
      check(value == cm_msr_result(read_result_index), $sformatf(
            "idle read of %s gave %0d, model %0d",
            result_name(
                read_result_index
            ),
            value,
            cm_msr_result(
                read_result_index
            )
            ));
      return;
    end
    latency_busy = (int'(at_edge - read_edge) > latency_busy) ? int'(at_edge - read_edge) :
        latency_busy;
    if (read_result_index >= int'(MSR_RESULT_TRIGGERS) &&
        int'(at_edge - read_edge) > latency_total) begin
      latency_total = int'(at_edge - read_edge);
    end
    if (clearing) begin
      reads_clearing++;
      check(value == 0, $sformatf(
            "read of %s while clearing gave %0d", result_name(read_result_index), value));
      return;
    end
    reads_busy++;
    first = read_edge - READ_LOOKBACK;
    first = (first < clear_edge) ? clear_edge : first;
    first = (first < 0) ? 0 : first;
    if (first < at_edge - RESULT_WINDOW + 1) begin
      first = at_edge - RESULT_WINDOW + 1;
      if (value < read_floor) begin
        check(1'b0, $sformatf(
              "read of %s at edge %0d gave %0d, below %0d of edge %0d",
              result_name(
                  read_result_index
              ),
              read_edge,
              value,
              read_floor,
              read_edge - READ_LOOKBACK
              ));
        return;
      end
      if (value <= cm_msr_result_at(read_result_index, first)) begin
        return;
      end
    end
    found = 1'b0;
    for (longint m = first; m <= at_edge && !found; m++) begin
      found = cm_msr_result_at(read_result_index, m) == value;
    end
    check(found, $sformatf(
          "read of %s requested at edge %0d gave %0d, model %0d at edge %0d to %0d at %0d",
          result_name(
              read_result_index
          ),
          read_edge,
          value,
          cm_msr_result_at(
              read_result_index, first
          ),
          first,
          cm_msr_result_at(
              read_result_index, at_edge
          ),
          at_edge
          ));
  endfunction

  function automatic void request_read(input longint at_edge);
    longint floor_edge;
    check(!read_pending, "read requested with one in flight");
    read_pending      = 1'b1;
    read_answered     = 1'b0;
    read_result_index = int'(read_request.result);
    read_edge         = at_edge;
    floor_edge        = at_edge - READ_LOOKBACK;
    floor_edge        = (floor_edge < clear_edge) ? clear_edge : floor_edge;
    floor_edge        = (floor_edge < 0) ? 0 : floor_edge;
    read_floor        = cm_msr_result_at(read_result_index, floor_edge);
  endfunction

  function automatic void model_edge(input longint at_edge);
    int unsigned expected;
    int unsigned seen;
    bit          pulse;
    bit          saturated_now;
    bit          saturated_due;

    // Host side of the edge
    if (cfg != model_cfg) begin
      config_writes(at_edge);
    end
    if (command.start || command.stop || command.clear) begin
      void'(model_write(REG_CTRL, {29'd0, command.clear, command.stop, command.start}, at_edge));
    end
    cm_msr_edge(at_edge, 32'(neutron), 32'(gamma), 32'(pileup), 32'(saturated), longint'(ts));
    shadow_edge(at_edge);

    // Status of the edge before, and the pulse of a run that became idle then
    expected = (at_edge == 0) ? STATUS_RESET : state_ring[int'((at_edge-1)%HISTORY)];
    pulse    = done_last != done_before;
    seen     = status_word(status);
    status_checks++;
    check(!$isunknown(status), $sformatf("status %b has unknown bits", status));
    check((seen & STATUS_MASK) == (expected & STATUS_MASK), $sformatf(
          "status of edge %0d is %03h, model %03h", at_edge - 1, seen, expected & STATUS_MASK));

    // SATURATED sets within 32 edges of the counted edge whose update passes
    // full, and stays set until a clear
    saturated_now = (expected & STATUS_SATURATED_MASK) != 0;
    saturated_due = saturated_now && (at_edge - 1 - SATURATE_EDGES >= 0) &&
        ((state_ring[int'((at_edge-1-SATURATE_EDGES)%HISTORY)] & STATUS_SATURATED_MASK) != 0);
    check(!((seen & STATUS_SATURATED_MASK) != 0 && !saturated_now), $sformatf(
          "SATURATED at edge %0d before the model's", at_edge - 1));
    check(!((seen & STATUS_SATURATED_MASK) == 0 && saturated_due), $sformatf(
          "SATURATED missing at edge %0d, %0d edges after the model's", at_edge - 1,
          SATURATE_EDGES));
    check(status.done_event == pulse, $sformatf(
          "done_event %0d in the cycle after edge %0d, model %0d",
          status.done_event,
          at_edge - 1,
          pulse
          ));
    done_pulses += (status.done_event == 1'b1) ? 1 : 0;
    state_ring[int'(at_edge%HISTORY)] = cm_msr_status(at_edge);
    done_before = done_last;
    done_last = cm_msr_done_count();

    // Result reads
    check(!$isunknown(read_response.valid), "read response valid is unknown");
    if (read_request.valid) begin
      request_read(at_edge);
    end
    if (read_response.valid) begin
      check(read_pending, $sformatf("read response %0d without a request", read_response.data));
      if (read_pending) begin
        check(!$isunknown(read_response.data), $sformatf(
              "read of %s has unknown bits", result_name(read_result_index)));
        check_response(at_edge);
        read_pending  = 1'b0;
        read_answered = 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!in_reset) begin
        cm_msr_reset();
        shadow_reset();
        read_pending = 1'b0;
      end
      in_reset    = 1'b1;
      edge_count  = -1;
      model_cfg   = reset_config();
      done_last   = 0;
      done_before = 0;
      check((status_word(status) & STATUS_MASK) == STATUS_RESET && !status.done_event, $sformatf(
            "status %03h in reset", status_word(status)));
      check(read_response.valid !== 1'b1, "read response in reset");
    end else begin
      in_reset = 1'b0;
      edge_count++;
      model_edge(edge_count);
    end
  end

  initial begin
    #(TEST_CYCLES * 2);
    check(1'b0, $sformatf("watchdog after %0d cycles", TEST_CYCLES));
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
