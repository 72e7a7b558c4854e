// ============================================================================
// tb_cm_tof.sv : time-of-flight unit test against the model
// ============================================================================

// Bin memory of one slot inside the unit, for presets and power-up contents
`ifndef TOF_BIN_MEMORY
`define TOF_BIN_MEMORY(slot) u_dut.g_slot[slot].u_slot.u_bins.u_ram.memory_q
`endif

module tb_cm_tof;

  import cm_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function void cm_tof_reset();
  import "DPI-C" function void cm_tof_strobe(
    input longint at_edge,
    input int     channel,
    input int     class_id,
    input int     fine
  );
  import "DPI-C" function void cm_tof_edge(input longint at_edge);
  import "DPI-C" function void cm_tof_run_start(input longint at_edge);
  import "DPI-C" function int cm_tof_write(
    input int          addr,
    input int unsigned data,
    input int          strb,
    input longint      at_edge,
    input longint      check_edge
  );
  import "DPI-C" function int cm_tof_cfg_error();
  import "DPI-C" function int cm_tof_refuse_window(
    input int          addr,
    input int unsigned data,
    input int          strb,
    input longint      first_edge,
    input longint      last_edge
  );
  import "DPI-C" function int unsigned cm_tof_status(input longint at_edge);
  import "DPI-C" function int unsigned cm_tof_register(input int addr);
  import "DPI-C" function int unsigned cm_tof_bin(
    input int slot,
    input int bin
  );
  import "DPI-C" function int unsigned cm_tof_bin_at(
    input int     slot,
    input int     bin,
    input longint at_edge
  );
  import "DPI-C" function void cm_tof_preset(
    input int          slot,
    input int          bin,
    input int unsigned value
  );
  import "DPI-C" function longint cm_tof_pairs(input int slot);
  import "DPI-C" function longint cm_tof_counted(input int slot);

  localparam int unsigned NUM_CHAN = NUM_CHANNELS;
  localparam int SLOTS = int'(TOF_SLOTS);
  localparam int BINS = int'(TOF_BINS);
  localparam longint unsigned VALUE_MAX = (64'd1 << TOF_VALUE_W) - 64'd1;
  localparam longint REACH = longint'(TOF_REACH);
  localparam int FINE_MIN = -256;
  localparam int FINE_MAX = 239;
  localparam longint DRAIN = longint'(TOF_DRAIN);
  localparam longint SWEEP = longint'(TOF_SWEEP);
  localparam longint HISTORY = 4096;
  localparam longint DEAD_EDGES = 17;
  localparam int READ_IDLE_LIMIT = 24;
  localparam int READ_LEGAL_LIMIT = 60;
  localparam longint READ_LOOKBACK = 64;
  localparam longint BIN_WINDOW = 1024;
  localparam longint SATURATE_EDGES = 8;
  localparam longint PAIR_HORIZON = 2200;
  localparam longint TEST_CYCLES = 64'd8_000_000;

  // Register offsets and status bits
  localparam int REG_CTRL = 'h300;
  localparam int REG_SLOT = 'h320;
  localparam int REG_WINDOW = 'h324;
  localparam int unsigned STATUS_STATE_MASK = 'h00F;
  localparam int unsigned STATUS_RESET = 'h3;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_CLEARING = 1;
  localparam int STATUS_PAIRING = 2;
  localparam int STATUS_DRAINING = 3;
  localparam int STATUS_SATURATED = 8;

  // Stimulus modes
  localparam int QUIET = 0;
  localparam int RANDOM = 1;
  localparam int LEGAL = 2;
  localparam int FIXED = 3;

  // Script entries
  localparam int SCRIPT_STROBE = 0;
  localparam int SCRIPT_RUN = 1;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                    clk;
  logic                                    rst_n;
  logic         [NUM_CHAN-1:0]             neutron;
  logic         [NUM_CHAN-1:0]             gamma;
  logic         [NUM_CHAN-1:0]             pileup;
  logic         [NUM_CHAN-1:0]             saturated;
  logic         [NUM_CHAN-1:0][FINE_W-1:0] fine;
  logic         [ STAMP_W-1:0]             cycle;
  tof_cfg_t                                cfg;
  tof_command_t                            command;
  tof_read_t                               read_request;
  tof_rdata_t                              read_response;
  tof_status_t                             status;

  cm_tof #(
      .NUM_CHAN(NUM_CHAN)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .rel_tof_neutron_i  (neutron),
      .rel_tof_gamma_i    (gamma),
      .rel_tof_pileup_i   (pileup),
      .rel_tof_saturated_i(saturated),
      .rel_tof_fine_i     (fine),
      .time_tof_cycle_i   (cycle),
      .regs_tof_cfg_i     (cfg),
      .regs_tof_command_i (command),
      .regs_tof_read_i    (read_request),
      .tof_regs_rdata_o   (read_response),
      .tof_regs_status_o  (status)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // The cycle counter starts anywhere and steps at every edge
  initial begin
    cycle = STAMP_W'($urandom());
    forever begin
      @(negedge clk);
      cycle = cycle + 1'b1;
    end
  end

  // ==========================================================================
  // Bench state
  // ==========================================================================
  longint      edge_count;
  int unsigned errors;
  int unsigned model_errors;

  // Strobes of the next edge, a class code or -1, and their fine fields
  typedef struct {
    longint at;
    int     kind;
    int     channel;
    int     class_id;
    int     fine;
  } script_t;

  int              strobe_class    [NUM_CHAN];
  int              strobe_fine     [NUM_CHAN];
  int              strobe_mode;
  int              strobe_level;
  longint          strobe_spacing;
  int              fine_low;
  int              fine_high;
  bit              fine_unknown;
  longint          last_strobe     [NUM_CHAN];
  script_t         script          [       $];
  longint          disable_edge;
  longint          disabled_at;
  int              run_rate;
  int              noise_rate;

  // Writes
  longint          last_write_edge;
  bit              trace;
  int unsigned     writes_accepted;
  int unsigned     writes_refused;
  int unsigned     noise_writes;

  // Model status per edge
  bit              in_reset;
  int unsigned     state_ring      [ HISTORY];
  int unsigned     status_checks;

  // Read in flight
  bit              read_pending;
  bit              read_answered;
  int              read_slot;
  int              read_bin;
  longint          read_edge;
  longint unsigned read_floor;
  longint unsigned read_value;
  int unsigned     reads_idle;
  int unsigned     reads_busy;
  int unsigned     reads_clearing;
  int unsigned     bins_compared;
  int              latency_idle;
  int              latency_legal;
  int              latency_dense;
  bit              read_legal;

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

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic int between(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Fine fields at the ends of their range a third of the time
  function automatic int random_fine();
    case ($urandom_range(
        5
    ))
      0:       return fine_low;
      1:       return fine_high;
      default: return between(fine_low, fine_high);
    endcase
  endfunction

  // The tick that applies an entry: a strobe one edge early, a run start at
  // its completion edge. Run starts go first within a tick.
  function automatic longint script_tick(input script_t entry);
    return (entry.kind == SCRIPT_RUN) ? entry.at : entry.at - 1;
  endfunction

  function automatic longint script_key(input script_t entry);
    return 2 * script_tick(entry) + ((entry.kind == SCRIPT_RUN) ? 0 : 1);
  endfunction

  function automatic void script_add(input longint at, input int kind, input int channel,
                                     input int class_id, input int fine_field);
    script_t entry;
    int      index;
    entry.at       = at;
    entry.kind     = kind;
    entry.channel  = channel;
    entry.class_id = class_id;
    entry.fine     = fine_field;
    index          = script.size();
    while (index > 0 && script_key(
        script[index-1]
    ) > script_key(
        entry
    )) begin
      index--;
    end
    script.insert(index, entry);
  endfunction

  function automatic void script_strobe(input longint at, input int channel, input int class_id,
                                        input int fine_field);
    script_add(at, SCRIPT_STROBE, channel, class_id, fine_field);
  endfunction

  function automatic void script_run(input longint at);
    script_add(at, SCRIPT_RUN, 0, 0, 0);
  endfunction

  function automatic void put_ports();
    for (int c = 0; c < int'(NUM_CHAN); c++) begin
      neutron[c]   = strobe_class[c] == int'(CLASS_NEUTRON);
      gamma[c]     = strobe_class[c] == int'(CLASS_GAMMA);
      pileup[c]    = strobe_class[c] == int'(CLASS_PILEUP);
      saturated[c] = strobe_class[c] == int'(CLASS_SATURATED);
      if (strobe_class[c] >= 0) begin
        fine[c] = FINE_W'(strobe_fine[c]);
      end else if (fine_unknown && $urandom_range(1) == 0) begin
        fine[c] = 'x;
      end else begin
        fine[c] = FINE_W'($urandom());
      end
    end
  endfunction

  function automatic void quiet_strobes();
    for (int c = 0; c < int'(NUM_CHAN); c++) begin
      strobe_class[c] = -1;
      strobe_fine[c]  = 0;
    end
    put_ports();
  endfunction

  function automatic void place(input int channel, input int class_id, input int fine_field,
                                input longint at_edge);
    strobe_class[channel] = class_id;
    strobe_fine[channel]  = fine_field;
    last_strobe[channel]  = at_edge;
  endfunction

  function automatic void drive_strobes(input longint at_edge);
    int order  [NUM_CHAN];
    int other;
    int swap;
    int placed;
    for (int c = 0; c < int'(NUM_CHAN); c++) begin
      strobe_class[c] = -1;
      strobe_fine[c]  = 0;
    end
    case (strobe_mode)
      RANDOM: begin
        for (int c = 0; c < int'(NUM_CHAN); c++) begin
          if ($urandom_range(255) < strobe_level) begin
            place(c, $urandom_range(NUM_CLASSES - 1), random_fine(), at_edge);
          end
        end
      end
      LEGAL: begin
        for (int c = 0; c < int'(NUM_CHAN); c++) begin
          if (at_edge - last_strobe[c] >= strobe_spacing && $urandom_range(
                  255
              ) < strobe_level) begin
            place(c, $urandom_range(NUM_CLASSES - 1), random_fine(), at_edge);
          end
        end
      end
      FIXED: begin
        for (int c = 0; c < int'(NUM_CHAN); c++) begin
          order[c] = c;
        end
        for (int c = int'(NUM_CHAN) - 1; c > 0; c--) begin
          other        = $urandom_range(c);
          swap         = order[c];
          order[c]     = order[other];
          order[other] = swap;
        end
        placed = 0;
        foreach (order[i]) begin
          if (placed < strobe_level) begin
            place(order[i], $urandom_range(NUM_CLASSES - 1), random_fine(), at_edge);
            placed++;
          end
        end
      end
      default: ;
    endcase

    // Scripted strobes replace the random ones of their channel
    while (script.size() > 0 && script[0].kind == SCRIPT_STROBE && script[0].at == at_edge) begin
      place(script[0].channel, script[0].class_id, script[0].fine, at_edge);
      void'(script.pop_front());
    end
    check(script.size() == 0 || script_tick(script[0]) >= at_edge, $sformatf(
          "script entry for edge %0d missed", script[0].at));
    put_ports();
  endfunction

  // A write refused while busy, of a register that the unit must never see
  // change, or an ENABLE = 1 that changes nothing while pairing
  function automatic void noise_write();
    int            slot;
    tof_slot_cfg_t value;
    int            pick;
    slot  = $urandom_range(SLOTS - 1);
    value = cfg.slot[slot];
    pick  = $urandom_range(3);
    case (pick)
      0: begin
        value.stop_channel = value.stop_channel + 1'b1;
        if (value.stop_channel == value.start_channel) begin
          value.stop_channel = value.stop_channel + 1'b1;
        end
        void'(host_write(REG_SLOT + 8 * slot, slot_word(value), 'hF));
      end
      1: begin
        value.window_start = value.window_start - 16'sd1;
        void'(host_write(REG_WINDOW + 8 * slot, window_word(value), 'hF));
      end
      2: void'(host_write(REG_CTRL, {30'd0, 1'b1, cfg.enable}, 'hF));
      default: void'(host_write(REG_CTRL, {31'd0, cfg.enable}, 'hF));
    endcase
    noise_writes++;
  endfunction

  // The host sequence is a class, because Verilator copies a module task
  // that waits for the clock into every call site
  class tof_host;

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

  endclass

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed;
  string       test_name;
  tof_host     host;

  function automatic int slots_hit();
    int count;
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < BINS; b++) begin
        count += (bins_hit[s][b] != 0) ? 1 : 0;
      end
    end
    return count;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    void'($urandom(seed));
    trace             = $test$plusargs("trace");
    host              = new;
    errors            = 0;
    model_errors      = 0;
    edge_count        = -1;
    in_reset          = 1'b0;
    status_checks     = 0;
    reads_idle        = 0;
    reads_busy        = 0;
    reads_clearing    = 0;
    bins_compared     = 0;
    latency_idle      = 0;
    latency_legal     = 0;
    latency_dense     = 0;
    read_pending      = 1'b0;
    read_answered     = 1'b0;
    read_legal        = 1'b1;
    writes_accepted   = 0;
    writes_refused    = 0;
    noise_writes      = 0;
    last_write_edge   = -2;
    pairs_total       = 0;
    pairs_counted     = 0;
    pairs_same_edge   = 0;
    pairs_saturating  = 0;
    run_starts_seen   = 0;
    brute_on          = 1'b0;
    host.idle_edge    = -1;
    host.busy_before  = 1'b0;
    host.busy_earlier = 1'b0;
    host.runs_done    = 0;
    host.bound_pairs  = 0;
    foreach (density_edges[d]) begin
      density_edges[d] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      brute_counted[s] = 0;
      for (int b = 0; b < BINS; b++) begin
        bins_hit[s][b] = 0;
      end
    end
    foreach (last_strobe[c]) begin
      last_strobe[c] = -DEAD_EDGES;
    end
    strobe_mode    = QUIET;
    strobe_level   = 0;
    strobe_spacing = DEAD_EDGES;
    fine_low       = FINE_MIN;
    fine_high      = FINE_MAX;
    fine_unknown   = 1'b0;
    disable_edge   = -1;
    disabled_at    = -1;
    run_rate       = 0;
    noise_rate     = 0;
    command        = '0;
    read_request   = '0;
    cfg            = reset_config();
    quiet_strobes();
    shadow_reset();
    cm_tof_reset();

    // Registers start from random values, so reset needs a falling edge
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    host.scramble_bins();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    host.wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
    check(host.idle_edge == SWEEP, $sformatf("reset sweep ended at edge %0d", host.idle_edge));
    host.read_all();

    case (test_name)
      "random":     host.test_random();
      "density":    host.test_density();
      "limits":     host.test_limits();
      "bound":      host.test_bound();
      "age":        host.test_age();
      "commands":   host.test_commands();
      "runs":       host.test_runs();
      "saturation": host.test_saturation();
      "reset":      host.test_reset();
      "reads":      host.test_reads();
      default:      check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    host.wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
    host.compare_model();
    host.idle_cycles(4);

    check(host.runs_done > 0, "no run completed");
    check(bins_compared >= SLOTS * BINS, "bins not all read");
    // Summary
    $display("tof %s: pairs %0d, counted %0d, same edge %0d, on full bins %0d, bins hit %0d",
             test_name, pairs_total, pairs_counted, pairs_same_edge, pairs_saturating, slots_hit());
    $display("tof %s: runs %0d, run starts %0d, edges with 16 strobes %0d, bound pairs %0d",
             test_name, host.runs_done, run_starts_seen, density_edges[NUM_CHAN], host.bound_pairs);
    $display("tof %s: bins compared %0d, reads idle %0d, busy %0d, clearing %0d", test_name,
             bins_compared, reads_idle, reads_busy, reads_clearing);
    $display("tof %s: longest read idle %0d, legal %0d, dense %0d", test_name, latency_idle,
             latency_legal, latency_dense);
    $display("tof %s: writes accepted %0d, refused %0d, noise writes %0d, status checks %0d",
             test_name, writes_accepted, writes_refused, noise_writes, status_checks);
    $display("tof %s: model disagreements %0d", test_name, model_errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
