// ============================================================================
// tb_cm_tof_scoreboard.svh : checks, bench pairing and model stepping
// ============================================================================

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $display("TEST FAILED at edge %0d: %s", edge_count, message);
      end
    end
  endfunction

  // A disagreement between the model and the bench's own pairing
  function automatic void model_check(input bit condition, input string message);
    if (!condition) begin
      model_errors++;
      check(1'b0, {"model and bench disagree: ", message});
    end
  endfunction

  function automatic int unsigned status_word(input tof_status_t value);
    return {
      23'd0, value.saturated, 4'd0, value.draining, value.pairing, value.clearing, value.busy
    };
  endfunction

  function automatic int unsigned slot_word(input tof_slot_cfg_t value);
    return {
      15'd0,
      value.enable,
      value.stop_classes,
      value.start_classes,
      value.stop_channel,
      value.start_channel
    };
  endfunction

  function automatic int unsigned window_word(input tof_slot_cfg_t value);
    return {13'd0, value.width_shift, value.window_start};
  endfunction

  function automatic tof_slot_cfg_t reset_slot(input int slot);
    tof_slot_cfg_t value;
    value.enable        = 1'b0;
    value.start_channel = CHANNEL_W'(2 * slot);
    value.stop_channel  = CHANNEL_W'(2 * slot + 1);
    value.start_classes = TOF_START_CLASSES_RESET;
    value.stop_classes  = TOF_STOP_CLASSES_RESET;
    value.window_start  = '0;
    value.width_shift   = '0;
    return value;
  endfunction

  function automatic tof_cfg_t reset_config();
    tof_cfg_t value;
    value.enable = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      value.slot[s] = reset_slot(s);
    end
    return value;
  endfunction

  function automatic string slot_text(input tof_slot_cfg_t value);
    return $sformatf(
        "A %0d B %0d classes %01h/%01h T0 %0d W %0d%s",
        value.start_channel,
        value.stop_channel,
        value.start_classes,
        value.stop_classes,
        value.window_start,
        value.width_shift,
        value.enable ? "" : " disabled"
    );
  endfunction

  function automatic longint window_start(input tof_slot_cfg_t value);
    return longint'($signed(value.window_start));
  endfunction

  function automatic longint window_end(input tof_slot_cfg_t value);
    return window_start(value) + (longint'(BINS) << value.width_shift);
  endfunction

  function automatic bit in_window(input tof_slot_cfg_t value, input longint time_of_flight);
    return time_of_flight >= window_start(value) && time_of_flight < window_end(value);
  endfunction

  function automatic int bin_of(input tof_slot_cfg_t value, input longint time_of_flight);
    return int'((time_of_flight - window_start(value)) >>> value.width_shift);
  endfunction

  // ==========================================================================
  // Bench pairing
  // ==========================================================================
  // The bench pairs the strobes it drives by the rule of the specification,
  // with exact times, to tell a model fault from a design fault
  longint unsigned shadow_bin       [     SLOTS] [BINS];
  bit              shadow_saturated;
  bit              start_valid      [     SLOTS];
  longint          start_time       [     SLOTS];
  bit              stop_valid       [     SLOTS];
  longint          stop_time        [     SLOTS];
  longint          shadow_pairs     [     SLOTS];
  longint          shadow_counted   [     SLOTS];
  int              hot_bin          [     SLOTS];
  longint          clear_edge;

  // Bench state: the edges of the last sweep and drain, and the enable seen
  longint          clearing_last;
  longint          draining_last;
  bit              enable_before;
  int unsigned     bench_ring       [   HISTORY];

  // Every start and stop event of a slot in the current pairing period, to
  // count each in-window pair once whatever the pairing rule chose
  bit              brute_on;
  longint          brute_start      [     SLOTS] [   $];
  longint          brute_stop       [     SLOTS] [   $];
  longint          brute_counted    [     SLOTS];

  // Cover counts
  longint          pairs_total;
  longint          pairs_counted;
  longint          pairs_same_edge;
  longint          pairs_saturating;
  longint          run_starts_seen;
  int unsigned     density_edges    [NUM_CHAN+1];
  int unsigned     bins_hit         [     SLOTS] [BINS];

  function automatic void shadow_clear();
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < BINS; b++) begin
        shadow_bin[s][b] = 0;
      end
    end
    shadow_saturated = 1'b0;
  endfunction

  function automatic void forget_events();
    for (int s = 0; s < SLOTS; s++) begin
      start_valid[s] = 1'b0;
      stop_valid[s]  = 1'b0;
      brute_start[s].delete();
      brute_stop[s].delete();
    end
  endfunction

  function automatic void shadow_reset();
    shadow_clear();
    forget_events();
    for (int s = 0; s < SLOTS; s++) begin
      shadow_pairs[s]   = 0;
      shadow_counted[s] = 0;
      hot_bin[s]        = 0;
    end
    clear_edge    = 0;
    clearing_last = SWEEP - 1;
    draining_last = -1;
    enable_before = 1'b0;
  endfunction

  function automatic void shadow_pair(input int slot, input longint time_of_flight,
                                      input bit same_edge);
    tof_slot_cfg_t value;
    int            bin;
    value = cfg.slot[slot];
    shadow_pairs[slot]++;
    pairs_total++;
    pairs_same_edge += same_edge ? 1 : 0;
    if (!in_window(value, time_of_flight)) begin
      return;
    end
    bin = bin_of(value, time_of_flight);
    shadow_counted[slot]++;
    pairs_counted++;
    hot_bin[slot] = bin;
    bins_hit[slot][bin]++;
    if (shadow_bin[slot][bin] == VALUE_MAX) begin
      shadow_saturated = 1'b1;
      pairs_saturating++;
    end else begin
      shadow_bin[slot][bin]++;
    end
  endfunction

  function automatic void brute_edge(input int slot, input bit is_start, input bit is_stop,
                                     input longint start_now, input longint stop_now,
                                     input longint at_edge);
    tof_slot_cfg_t value;
    value = cfg.slot[slot];
    while (brute_start[slot].size() > 0 &&
           brute_start[slot][0] < 8 * (at_edge - PAIR_HORIZON)) begin
      void'(brute_start[slot].pop_front());
    end
    while (brute_stop[slot].size() > 0 && brute_stop[slot][0] < 8 * (at_edge - PAIR_HORIZON)) begin
      void'(brute_stop[slot].pop_front());
    end
    if (is_start) begin
      for (int i = 0; i < brute_stop[slot].size(); i++) begin
        brute_counted[slot] += in_window(value, brute_stop[slot][i] - start_now) ? 1 : 0;
      end
    end
    if (is_stop) begin
      for (int i = 0; i < brute_start[slot].size(); i++) begin
        brute_counted[slot] += in_window(value, stop_now - brute_start[slot][i]) ? 1 : 0;
      end
    end
    if (is_start && is_stop) begin
      brute_counted[slot] += in_window(value, stop_now - start_now) ? 1 : 0;
    end
    if (is_start) begin
      brute_start[slot].push_back(start_now);
    end
    if (is_stop) begin
      brute_stop[slot].push_back(stop_now);
    end
  endfunction

  function automatic bit class_selected(input int channel, input logic [NUM_CLASSES-1:0] classes);
    return strobe_class[channel] >= 0 && classes[strobe_class[channel]];
  endfunction

  function automatic void shadow_edge(input longint at_edge);
    tof_slot_cfg_t value;
    bit            is_start;
    bit            is_stop;
    longint        start_now;
    longint        stop_now;
    bit            clearing;
    bit            draining;

    // Commands and the state of the edge
    if (command.clear) begin
      shadow_clear();
      clear_edge    = at_edge;
      clearing_last = at_edge + SWEEP - 1;
    end
    if (!cfg.enable && enable_before) begin
      draining_last = at_edge + DRAIN - 1;
    end
    if (cfg.enable && !enable_before) begin
      forget_events();
    end
    if (command.run_start) begin
      forget_events();
      run_starts_seen++;
    end
    enable_before = cfg.enable;
    clearing = at_edge <= clearing_last;
    draining = !cfg.enable && at_edge <= draining_last;
    bench_ring[int'(at_edge%HISTORY)] = {
      28'd0, draining, cfg.enable, clearing, clearing || draining || cfg.enable
    };
    if (!cfg.enable) begin
      return;
    end

    // Events and pairs of every enabled slot
    for (int s = 0; s < SLOTS; s++) begin
      value = cfg.slot[s];
      if (!value.enable) begin
        continue;
      end
      is_start  = class_selected(int'(value.start_channel), value.start_classes);
      is_stop   = class_selected(int'(value.stop_channel), value.stop_classes);
      start_now = 8 * at_edge + longint'(strobe_fine[value.start_channel]);
      stop_now  = 8 * at_edge + longint'(strobe_fine[value.stop_channel]);
      if (brute_on) begin
        brute_edge(s, is_start, is_stop, start_now, stop_now, at_edge);
      end
      if (is_start && is_stop) begin
        shadow_pair(s, stop_now - start_now, 1'b1);
      end else if (is_start && stop_valid[s]) begin
        shadow_pair(s, stop_time[s] - start_now, 1'b0);
      end else if (is_stop && start_valid[s]) begin
        shadow_pair(s, stop_now - start_time[s], 1'b0);
      end
      if (is_start) begin
        start_valid[s] = 1'b1;
        start_time[s]  = start_now;
      end
      if (is_stop) begin
        stop_valid[s] = 1'b1;
        stop_time[s]  = stop_now;
      end
    end
  endfunction

  // ==========================================================================
  // Register writes
  // ==========================================================================
  function automatic int unsigned strobe_mask(input int strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic int unsigned state_at(input longint at_edge);
    return (at_edge < 0) ? STATUS_RESET : bench_ring[int'(at_edge%HISTORY)];
  endfunction

  // A write that completes at the current edge x, checked against the state
  // at x or x - 1, both edges of a two-cycle transfer. It is applied to the
  // unit only when the model accepts it.
  function automatic int host_write(input int addr, input int unsigned data, input int strb,
                                    input bit during_read = 1'b0);
    longint        at_edge;
    longint        check_edge;
    int unsigned   state;
    int unsigned   mask;
    int unsigned   merged;
    int            slot;
    bit            busy;
    bit            expected;
    int            refused;
    int            window_refused;
    bit            new_enable;
    bit            new_clear;
    tof_slot_cfg_t value;

    at_edge    = edge_count;
    check_edge = (at_edge > 0) ? at_edge - longint'($urandom_range(1)) : at_edge;
    check(at_edge >= last_write_edge + 2, $sformatf(
          "bench wrote %04h one edge after the write of edge %0d", addr, last_write_edge));
    check(during_read || !read_pending, $sformatf("bench wrote %04h with a read in flight", addr));
    state = state_at(check_edge);
    busy  = state[STATUS_BUSY];
    mask  = strobe_mask(strb);

    // Refusal by the rules of the specification
    if (addr == REG_CTRL) begin
      new_enable = strb[0] ? data[0] : cfg.enable;
      new_clear = strb[0] && data[1];
      expected   = (new_clear && busy) || (new_clear && new_enable) ||
          (new_enable && (state[STATUS_DRAINING] || state[STATUS_CLEARING]));
    end else begin
      slot  = (addr - REG_SLOT) / 8;
      value = cfg.slot[slot];
      if (addr % 8 == 0) begin
        merged              = (slot_word(value) & ~mask) | (data & mask);
        value.start_channel = merged[3:0];
        value.stop_channel  = merged[7:4];
        value.start_classes = merged[11:8];
        value.stop_classes  = merged[15:12];
        value.enable        = merged[16];
        expected            = busy || value.start_channel == value.stop_channel;
      end else begin
        merged             = (window_word(value) & ~mask) | (data & mask);
        value.window_start = merged[15:0];
        value.width_shift  = merged[18:16];
        expected           = busy || window_start(value) < -REACH || window_end(value) > REACH;
      end
    end

    window_refused = cm_tof_refuse_window(addr, data, strb, check_edge, check_edge);
    refused        = cm_tof_write(addr, data, strb, at_edge, check_edge);
    model_check(refused == int'(expected), $sformatf(
                "write of %08h (strobes %01h) to %04h at edge %0d, state %01h at %0d: PSLVERR %0d",
                data,
                strb,
                addr,
                at_edge,
                state,
                check_edge,
                refused
                ));
    model_check(window_refused == refused, $sformatf(
                "refusal of the write to %04h over one edge %0d, of the write %0d",
                addr,
                window_refused,
                refused
                ));
    if (refused != 0) begin
      model_check(cm_tof_cfg_error() == 1, $sformatf("refused write to %04h without CFG_ERROR", addr
                  ));
    end
    last_write_edge = at_edge;
    if (trace) begin
      $display("edge %0d: write %08h (strobes %01h) to %04h checked at %0d, state %01h: %s",
               at_edge, data, strb, addr, check_edge, state,
               (refused != 0) ? "refused" : "accepted");
    end
    if (refused != 0) begin
      writes_refused++;
      return refused;
    end
    writes_accepted++;

    // The accepted write as the register block would present it
    if (addr == REG_CTRL) begin
      cfg.enable    = new_enable;
      command.clear = new_clear;
      model_check(cm_tof_register(REG_CTRL) % 2 == int'(new_enable), $sformatf(
                  "TOF_CTRL reads %08h after a write of %08h", cm_tof_register(REG_CTRL), data));
    end else begin
      cfg.slot[slot] = value;
      model_check(
          cm_tof_register(addr) == merged, $sformatf(
          "register %04h reads %08h after a write of %08h", addr, cm_tof_register(addr), merged));
    end
    return refused;
  endfunction

  // A write of CTRL.RUN = 1 that completes at the current edge
  function automatic void host_run_start();
    check(edge_count >= last_write_edge + 2, "run start one edge after a write");
    cm_tof_run_start(edge_count);
    command.run_start = 1'b1;
    if (trace) begin
      $display("edge %0d: run start", edge_count);
    end
    last_write_edge = edge_count;
  endfunction

  // ==========================================================================
  // Model stepping and per-edge checks
  // ==========================================================================
  // Smallest edge m in [low, high] whose model value reaches the read value.
  // The model's bins only grow between clears, so a binary search finds it.
  function automatic longint first_reaching(input longint low, input longint high,
                                            input longint unsigned value);
    longint middle;
    while (low < high) begin
      middle = low + (high - low) / 2;
      if (longint'(cm_tof_bin_at(read_slot, read_bin, middle)) >= value) begin
        high = middle;
      end else begin
        low = middle + 1;
      end
    end
    return low;
  endfunction

  // A read while pairs are formed returns the bin after the pairs of the
  // event edges up to some m between the request edge minus 64 and the
  // response edge. The model keeps 1,024 edges, so an older floor is checked
  // as a bound.
  function automatic void check_response(input longint at_edge);
    longint          first;
    longint          found;
    longint unsigned value;
    longint unsigned expected;
    int unsigned     state;
    bit              idle;
    bit              clearing;
    int              latency;
    idle     = 1'b1;
    clearing = 1'b0;
    for (longint k = read_edge - 1; k <= at_edge; k++) begin
      state    = (k < 0) ? STATUS_RESET : state_ring[int'(k%HISTORY)];
      idle     = idle && !state[STATUS_BUSY];
      clearing = clearing || (k >= read_edge && state[STATUS_CLEARING]);
    end
    value      = longint'(read_response.data);
    read_value = value;
    latency    = int'(at_edge - read_edge);
    if (idle) begin
      reads_idle++;
      bins_compared++;
      latency_idle = (latency > latency_idle) ? latency : latency_idle;
      expected     = longint'(cm_tof_bin(read_slot, read_bin));
      check(
          value == expected, $sformatf(
          "idle read of slot %0d bin %0d gave %0d, model %0d", read_slot, read_bin, value, expected
          ));
      return;
    end
    if (clearing) begin
      reads_clearing++;
      check(value == 0, $sformatf(
            "read of slot %0d bin %0d while clearing gave %0d", read_slot, read_bin, value));
      return;
    end
    reads_busy++;
    if (read_legal) begin
      latency_legal = (latency > latency_legal) ? latency : latency_legal;
    end else begin
      latency_dense = (latency > latency_dense) ? latency : latency_dense;
    end
    first = read_edge - READ_LOOKBACK;
    first = (first < clear_edge) ? clear_edge : first;
    first = (first < 0) ? 0 : first;
    if (first < at_edge - BIN_WINDOW + 1) begin
      first = at_edge - BIN_WINDOW + 1;
      if (value < read_floor) begin
        check(1'b0, $sformatf(
              "read of slot %0d bin %0d at edge %0d gave %0d, below %0d of edge %0d",
              read_slot,
              read_bin,
              read_edge,
              value,
              read_floor,
              read_edge - READ_LOOKBACK
              ));
        return;
      end
      if (value <= longint'(cm_tof_bin_at(read_slot, read_bin, first))) begin
        return;
      end
    end
    found = first_reaching(first, at_edge, value);
    check(longint'(cm_tof_bin_at(read_slot, read_bin, found)) == value, $sformatf(
          "read of slot %0d bin %0d at edge %0d gave %0d, model %0d at %0d to %0d at %0d",
          read_slot,
          read_bin,
          read_edge,
          value,
          cm_tof_bin_at(
              read_slot, read_bin, first
          ),
          first,
          cm_tof_bin_at(
              read_slot, read_bin, at_edge
          ),
          at_edge
          ));
  endfunction

  function automatic void request_read(input longint at_edge);
    longint floor_edge;
    check(!read_pending, "read requested with one in flight");
    read_pending  = 1'b1;
    read_answered = 1'b0;
    read_slot     = int'(read_request.slot);
    read_bin      = int'(read_request.bin);
    read_edge     = at_edge;
    floor_edge    = at_edge - READ_LOOKBACK;
    floor_edge    = (floor_edge < clear_edge) ? clear_edge : floor_edge;
    floor_edge    = (floor_edge < 0) ? 0 : floor_edge;
    read_floor    = longint'(cm_tof_bin_at(read_slot, read_bin, floor_edge));
  endfunction

  function automatic void model_edge(input longint at_edge);
    int unsigned expected;
    int unsigned seen;
    int unsigned bench_state;
    int          strobes;
    bit          saturated_now;
    bit          saturated_due;

    // Strobes and pairing of the edge
    strobes = 0;
    for (int c = 0; c < int'(NUM_CHAN); c++) begin
      if (strobe_class[c] >= 0) begin
        cm_tof_strobe(at_edge, c, strobe_class[c], strobe_fine[c]);
        strobes++;
      end
    end
    density_edges[strobes]++;
    shadow_edge(at_edge);
    cm_tof_edge(at_edge);

    // Status of the edge before
    expected = (at_edge == 0) ? STATUS_RESET : state_ring[int'((at_edge-1)%HISTORY)];
    seen = status_word(status);
    status_checks++;
    check(!$isunknown(status), $sformatf("status %b has unknown bits", status));
    check((seen & STATUS_STATE_MASK) == (expected & STATUS_STATE_MASK), $sformatf(
          "status of edge %0d is %03h, model %03h", at_edge - 1, seen, expected));

    // SATURATED sets within 8 edges of the pair that passes full, and
    // stays set until a clear
    saturated_now = expected[STATUS_SATURATED];
    saturated_due = saturated_now && at_edge - 1 - SATURATE_EDGES >= 0 &&
        state_ring[int'((at_edge-1-SATURATE_EDGES)%HISTORY)][STATUS_SATURATED] &&
        at_edge - 1 - SATURATE_EDGES > clear_edge;
    check(!(seen[STATUS_SATURATED] && !saturated_now), $sformatf(
          "SATURATED at edge %0d without the model's", at_edge - 1));
    check(!(!seen[STATUS_SATURATED] && saturated_due), $sformatf(
          "SATURATED missing at edge %0d, %0d edges after the model's", at_edge - 1, SATURATE_EDGES
          ));
    state_ring[int'(at_edge%HISTORY)] = cm_tof_status(at_edge);
    bench_state = bench_ring[int'(at_edge%HISTORY)];
    model_check((state_ring[int'(at_edge%HISTORY)] & STATUS_STATE_MASK) == bench_state, $sformatf(
                "state of edge %0d is %01h, bench %01h",
                at_edge,
                state_ring[int'(at_edge%HISTORY)] & STATUS_STATE_MASK,
                bench_state
                ));

    // Bin reads
    check(!$isunknown(read_response.valid), "read response valid is unknown");
    if (read_request.valid) begin
      request_read(at_edge);
    end
    if (read_response.valid) begin
      check(read_pending, $sformatf("read response %0d without a request", read_response.data));
      if (read_pending) begin
        check(!$isunknown(read_response.data), $sformatf(
              "read of slot %0d bin %0d has unknown bits", read_slot, read_bin));
        check_response(at_edge);
        read_pending  = 1'b0;
        read_answered = 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!in_reset) begin
        cm_tof_reset();
        shadow_reset();
        read_pending = 1'b0;
      end
      in_reset   = 1'b1;
      edge_count = -1;
      check(status_word(status) == STATUS_RESET, $sformatf(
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
