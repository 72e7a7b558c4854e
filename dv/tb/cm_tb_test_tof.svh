// ============================================================================
// cm_tb_test_tof.svh : time-of-flight tests
// ============================================================================

  localparam int REG_TOF_CTRL    = 'h300;
  localparam int REG_TOF_STATUS  = 'h304;
  localparam int REG_TOF_SLOT    = 'h320;
  localparam int REG_TOF_WINDOW  = 'h324;
  localparam int TOF_SLOT_STRIDE = 8;
  localparam int TOF_BIN_BASE    = 'h1000;
  localparam int TOF_BIN_STRIDE  = 'h200;

  localparam int TOF_ENABLE = 1;
  localparam int TOF_CLEAR  = 2;

  localparam int TOF_ST_BUSY      = 0;
  localparam int TOF_ST_CLEARING  = 1;
  localparam int TOF_ST_PAIRING   = 2;
  localparam int TOF_ST_DRAINING  = 3;
  localparam int TOF_ST_SATURATED = 8;

  localparam int TOF_IS_IDLE     = 0;
  localparam int TOF_IS_CLEARING = 1;
  localparam int TOF_IS_PAIRING  = 2;
  localparam int TOF_IS_DRAINING = 3;

  localparam longint TOF_DRAIN_EDGES    = 16;
  localparam longint TOF_SWEEP_EDGES    = 136;
  localparam longint TOF_READ_BACK      = 64;
  localparam longint TOF_SATURATE_EDGES = 8;
  localparam longint TOF_WINDOW_REACH   = 16384;
  localparam longint TOF_NEVER          = longint'(1) << 60;
  localparam int unsigned TOF_FULL      = 32'hFFFF_FFFF;

  localparam int unsigned TOF_SLOT_FIELDS   = 'h0001_FFFF;
  localparam int unsigned TOF_WINDOW_FIELDS = 'h0007_FFFF;

  localparam int TOF_ACCEPT = 0;
  localparam int TOF_REFUSE = 1;
  localparam int TOF_EITHER = -1;

  localparam time AT_TOF = AT_CHECK + 2;

  function automatic int unsigned tof_slot_reset(int s);
    return 'h0000_2110 + 'h22 * s;
  endfunction

  function automatic int tof_slot_addr(int s);
    return REG_TOF_SLOT + TOF_SLOT_STRIDE * s;
  endfunction

  function automatic int tof_window_addr(int s);
    return REG_TOF_WINDOW + TOF_SLOT_STRIDE * s;
  endfunction

  function automatic int tof_bin_addr(int s, int bin);
    return TOF_BIN_BASE + TOF_BIN_STRIDE * s + 4 * bin;
  endfunction

  function automatic int unsigned tof_slot_word(int start, int stop, int start_classes,
                                                int stop_classes, bit enable);
    return (start & 'hF) | ((stop & 'hF) << 4) | ((start_classes & 'hF) << 8)
           | ((stop_classes & 'hF) << 12) | (int'(enable) << 16);
  endfunction

  function automatic int unsigned tof_window_word(longint t0, int shift);
    return int'(t0 & 'hFFFF) | ((shift & 7) << 16);
  endfunction

  // ==========================================================================
  // State of the tests
  // ==========================================================================
  typedef struct {
    longint edge_k;
    int     channel;
    int     class_id;
    longint time_c;
  } tof_event_t;

  typedef struct {
    longint first;
    longint last;
    int     state;
  } tof_span_t;

  int unsigned tof_slot_reg  [TOF_SLOTS];
  int unsigned tof_window_reg[TOF_SLOTS];
  bit          tof_pairing;
  longint      tof_pair_first;
  tof_span_t   tof_spans     [$];
  longint      tof_breaks    [$];

  // Events seen at the strobe pins with the model's fine fields, and the
  // testbench's own bins by the pairing rule
  bit          tof_collect;
  tof_event_t  tof_events    [$];
  longint      tof_own       [TOF_SLOTS][TOF_BINS];
  longint      tof_own_pairs [TOF_SLOTS];
  longint      tof_own_count [TOF_SLOTS];
  bit          tof_own_valid;
  longint      tof_tally_due;

  // Bins read by the last compare
  int unsigned tof_last      [TOF_SLOTS][TOF_BINS];

  // Fine fields at the unit's input against the model
  bit          tof_fine_check;
  longint      tof_fine_checked;
  longint      tof_fine_changes;
  int          tof_fine_previous[NUM_CHANNELS];
  bit          tof_fine_had     [NUM_CHANNELS];

  // Pulse placement: trigger port edge minus the first pulse sample's edge
  longint      tof_offset    [NUM_CHANNELS];
  int          tof_std_fine  [NUM_CHANNELS];
  int          tof_std_class [NUM_CHANNELS];
  longint      tof_last_strobe;

  // Every strobe while tof_logging is set, with the L of its run, for the
  // random test's checks against the generator and the event ring
  typedef struct {
    longint edge_k;
    int     channel;
    int     class_id;
    int     fine;
    int     latency;
  } tof_logged_t;

  bit          tof_logging;
  tof_logged_t tof_log       [$];

  function automatic void tof_own_clear();
    for (int s = 0; s < TOF_SLOTS; s++) begin
      for (int bin = 0; bin < TOF_BINS; bin++) tof_own[s][bin] = 0;
      tof_own_pairs[s] = 0;
      tof_own_count[s] = 0;
    end
  endfunction

  function automatic void tof_state_reset();
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_slot_reg[s]   = tof_slot_reset(s);
      tof_window_reg[s] = 0;
    end
    tof_pairing    = 1'b0;
    tof_pair_first = -1;
    tof_spans.delete();
    tof_spans.push_back('{first: 0, last: TOF_SWEEP_EDGES - 1, state: TOF_IS_CLEARING});
    tof_breaks.delete();
    tof_events.delete();
    tof_own_clear();
    tof_own_valid = 1'b1;
    tof_tally_due = -1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) tof_fine_had[ch] = 1'b0;
  endfunction

  // State at an edge by the timing rules of section 19.3
  function automatic int tof_state_at(longint edge_k);
    for (int index = tof_spans.size() - 1; index >= 0; index--) begin
      if (edge_k >= tof_spans[index].first && edge_k <= tof_spans[index].last) begin
        return tof_spans[index].state;
      end
    end
    return TOF_IS_IDLE;
  endfunction

  function automatic int unsigned tof_state_bits(int state);
    case (state)
      TOF_IS_CLEARING: return (1 << TOF_ST_BUSY) | (1 << TOF_ST_CLEARING);
      TOF_IS_PAIRING:  return (1 << TOF_ST_BUSY) | (1 << TOF_ST_PAIRING);
      TOF_IS_DRAINING: return (1 << TOF_ST_BUSY) | (1 << TOF_ST_DRAINING);
      default:         return 0;
    endcase
  endfunction

  // ==========================================================================
  // Strobe monitor
  // ==========================================================================
  // The model's fine field of the strobe on a channel at an edge
  function automatic bit tof_model_fine(int ch, longint edge_k, output int fine);
    int value;
    bit known;
    known = cm_model_strobe_fine(ch, edge_k, value) != 0;
    fine  = value;
    return known;
  endfunction

  function automatic void tof_monitor_edge(longint edge_k);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int class_id;
      int strobes;
      int fine;
      int seen_fine;
      class_id = -1;
      strobes  = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (cm_tb.u_strobes.seen[c][ch] === 1'b1) begin
          class_id = c;
          strobes++;
        end
      end
      if (strobes == 0) continue;
      tof_last_strobe = edge_k;
      if (!tof_model_fine(ch, edge_k, fine)) begin
        tb_error($sformatf("time of flight: no model fine field for the strobe on channel %0d at edge %0d",
                           ch, edge_k));
        continue;
      end
      if (tof_fine_check) begin
        seen_fine = int'($signed(cm_tb.tof_fine_seen[ch]));
        if ($isunknown(cm_tb.tof_fine_seen[ch]) || seen_fine != fine) begin
          tb_error($sformatf("channel %0d strobe at edge %0d: fine field %0d (0x%03h) at the unit, model %0d",
                             ch, edge_k, seen_fine, cm_tb.tof_fine_seen[ch], fine));
        end
        tof_fine_checked++;
        if (tof_fine_had[ch] && tof_fine_previous[ch] != fine) tof_fine_changes++;
        tof_fine_previous[ch] = fine;
        tof_fine_had[ch]      = 1'b1;
      end
      if (tof_collect) begin
        tof_events.push_back('{edge_k: edge_k, channel: ch, class_id: class_id,
                               time_c: 8 * edge_k + longint'(fine)});
      end
      if (tof_logging) begin
        tof_log.push_back('{edge_k: edge_k, channel: ch, class_id: class_id, fine: fine,
                            latency: latency});
      end
    end
    if (tof_tally_due >= 0 && edge_k >= tof_tally_due) begin
      tof_tally(tof_pair_first, tof_tally_due);
      tof_tally_due = -1;
    end
  endfunction

  // The monitor runs in the time-of-flight tests only
  bit tof_active;
  bit tof_in_reset;

  initial begin : p_tof_monitor
    tof_active       = 1'b0;
    tof_logging      = 1'b0;
    tof_collect      = 1'b1;
    tof_fine_check   = 1'b1;
    tof_fine_checked = 0;
    tof_fine_changes = 0;
    tof_in_reset     = 1'b1;
    tof_state_reset();
    forever begin
      @(posedge cm_tb.clk);
      #(AT_TOF);
      if (tb_in_reset || tb_edge < 0) begin
        if (!tof_in_reset) tof_state_reset();
        tof_in_reset = 1'b1;
      end else begin
        tof_in_reset = 1'b0;
        if (tof_active) tof_monitor_edge(tb_edge);
      end
    end
  end

  // ==========================================================================
  // Pairing rule of section 19.2
  // ==========================================================================
  function automatic bit tof_break_between(longint low, longint high);
    foreach (tof_breaks[index]) begin
      if (tof_breaks[index] >= low && tof_breaks[index] < high) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void tof_count(int s, longint flight);
    longint t0;
    longint width;
    longint bin;
    t0    = longint'($signed(tof_window_reg[s][15:0]));
    width = longint'(1) << tof_window_reg[s][18:16];
    tof_own_pairs[s]++;
    if (flight < t0 || flight >= t0 + 128 * width) return;
    bin = (flight - t0) / width;
    tof_own_count[s]++;
    if (tof_own[s][int'(bin)] < longint'(TOF_FULL)) tof_own[s][int'(bin)]++;
  endfunction

  // Pairs of the events at edges first to last, which must be in edge order,
  // with the slot settings of that pairing period
  function automatic void tof_tally(longint first, longint last);
    for (int s = 0; s < TOF_SLOTS; s++) begin
      int          start;
      int          stop;
      logic [3:0]  start_classes;
      logic [3:0]  stop_classes;
      bit          have_start;
      bit          have_stop;
      longint      start_time;
      longint      stop_time;
      longint      previous;
      int          index;
      if (!tof_slot_reg[s][16]) continue;
      start         = int'(tof_slot_reg[s][3:0]);
      stop          = int'(tof_slot_reg[s][7:4]);
      start_classes = tof_slot_reg[s][11:8];
      stop_classes  = tof_slot_reg[s][15:12];
      have_start    = 1'b0;
      have_stop     = 1'b0;
      start_time    = 0;
      stop_time     = 0;
      previous      = first - 1;
      index         = 0;
      while (index < tof_events.size()) begin
        longint edge_k;
        bit     start_now;
        bit     stop_now;
        longint start_new;
        longint stop_new;
        edge_k = tof_events[index].edge_k;
        if (edge_k > last) break;
        start_now = 1'b0;
        stop_now  = 1'b0;
        start_new = 0;
        stop_new  = 0;
        while (index < tof_events.size() && tof_events[index].edge_k == edge_k) begin
          if (edge_k >= first) begin
            if (tof_events[index].channel == start && start_classes[tof_events[index].class_id]) begin
              start_now = 1'b1;
              start_new = tof_events[index].time_c;
            end
            if (tof_events[index].channel == stop && stop_classes[tof_events[index].class_id]) begin
              stop_now = 1'b1;
              stop_new = tof_events[index].time_c;
            end
          end
          index++;
        end
        if (!start_now && !stop_now) continue;
        if (tof_break_between(previous, edge_k)) begin
          have_start = 1'b0;
          have_stop  = 1'b0;
        end
        previous = edge_k;
        if (start_now && stop_now) tof_count(s, stop_new - start_new);
        else if (start_now && have_stop) tof_count(s, stop_time - start_new);
        else if (stop_now && have_start) tof_count(s, stop_new - start_time);
        if (start_now) begin
          have_start = 1'b1;
          start_time = start_new;
        end
        if (stop_now) begin
          have_stop = 1'b1;
          stop_time = stop_new;
        end
      end
    end
    while (tof_events.size() > 0 && tof_events[0].edge_k <= last) void'(tof_events.pop_front());
  endfunction

  // ==========================================================================
  // Expected outcome of a write
  // ==========================================================================
  function automatic bit tof_register(int addr);
    return addr >= REG_TOF_CTRL && addr <= tof_window_addr(TOF_SLOTS - 1) && addr[1:0] == 0
           && (addr <= REG_TOF_STATUS || addr >= REG_TOF_SLOT);
  endfunction

  function automatic bit tof_bin_window(int addr);
    return addr >= TOF_BIN_BASE && addr < TOF_BIN_BASE + TOF_BIN_STRIDE * TOF_SLOTS;
  endfunction

  function automatic int unsigned tof_shadow(int addr);
    if (addr == REG_TOF_CTRL) return int'(tof_pairing);
    if (addr == REG_TOF_STATUS) return 0;
    if ((addr - REG_TOF_SLOT) % TOF_SLOT_STRIDE == 0) return tof_slot_reg[(addr-REG_TOF_SLOT)/TOF_SLOT_STRIDE];
    return tof_window_reg[(addr-REG_TOF_WINDOW)/TOF_SLOT_STRIDE];
  endfunction

  // Refusal of a write checked at one edge in a given state
  function automatic bit tof_refused_in(int addr, int unsigned data, int strb, int state);
    int unsigned merged;
    bit          busy;
    busy = state != TOF_IS_IDLE;
    if (addr == REG_TOF_CTRL) begin
      merged = strobe_merge(int'(tof_pairing), data, strb) & 3;
      if (merged == 3) return 1'b1;
      if (merged[1] && busy) return 1'b1;
      return merged[0] && (state == TOF_IS_DRAINING || state == TOF_IS_CLEARING);
    end
    if (busy) return 1'b1;
    merged = strobe_merge(tof_shadow(addr), data, strb);
    if ((addr - REG_TOF_SLOT) % TOF_SLOT_STRIDE == 0) return merged[3:0] == merged[7:4];
    return longint'($signed(merged[15:0])) < -TOF_WINDOW_REACH
           || longint'($signed(merged[15:0])) + (longint'(128) << merged[18:16]) > TOF_WINDOW_REACH;
  endfunction

  // 1 refused, 0 accepted, -1 either over the edges of the transfer; cause
  // tells whether a refusal raises CFG_ERROR
  function automatic int tof_refusal(int addr, int unsigned data, int strb, longint first,
                                     longint last, output bit cause);
    int refused;
    int accepted;
    cause = 1'b0;
    if (addr[1:0] != 0) return TOF_REFUSE;
    if (tof_bin_window(addr) || addr == REG_TOF_STATUS) return TOF_REFUSE;
    if (addr >= REG_TOF_CTRL && addr < 'h0400 && !tof_register(addr)) return TOF_REFUSE;
    if (addr >= TOF_BIN_BASE + TOF_BIN_STRIDE * TOF_SLOTS && addr < 'h4000) return TOF_REFUSE;
    if (!tof_register(addr)) return TOF_EITHER;
    refused  = 0;
    accepted = 0;
    for (longint edge_k = first; edge_k <= last; edge_k++) begin
      if (tof_refused_in(addr, data, strb, tof_state_at(edge_k))) refused++;
      else accepted++;
    end
    cause = refused > 0;
    if (accepted == 0) return TOF_REFUSE;
    if (refused == 0) return TOF_ACCEPT;
    return TOF_EITHER;
  endfunction

  // An accepted write, with its effect from the edge after its completion
  function automatic void tof_accepted(int addr, int unsigned data, int strb, longint done);
    int unsigned merged;
    if (addr == REG_CTRL && (strobe_merge(0, data, strb) & 1) != 0) begin
      tof_breaks.push_back(done);
      return;
    end
    if (!tof_register(addr) || addr == REG_TOF_STATUS) return;
    if (addr == REG_TOF_CTRL) begin
      merged = strobe_merge(int'(tof_pairing), data, strb) & 3;
      if (merged[1]) begin
        tof_spans.push_back('{first: done + 1, last: done + TOF_SWEEP_EDGES, state: TOF_IS_CLEARING});
        tof_own_clear();
      end else if (merged[0] && !tof_pairing && tof_state_at(done) == TOF_IS_IDLE) begin
        tof_pairing    = 1'b1;
        tof_pair_first = done + 1;
        tof_spans.push_back('{first: done + 1, last: TOF_NEVER, state: TOF_IS_PAIRING});
        while (tof_events.size() > 0 && tof_events[0].edge_k <= done) void'(tof_events.pop_front());
      end else if (!merged[0] && tof_pairing) begin
        tof_pairing       = 1'b0;
        tof_spans[$].last = done;
        tof_spans.push_back('{first: done + 1, last: done + TOF_DRAIN_EDGES, state: TOF_IS_DRAINING});
        tof_tally_due = done;
      end
      return;
    end
    merged = strobe_merge(tof_shadow(addr), data, strb);
    if ((addr - REG_TOF_SLOT) % TOF_SLOT_STRIDE == 0) begin
      tof_slot_reg[(addr-REG_TOF_SLOT)/TOF_SLOT_STRIDE] = merged & TOF_SLOT_FIELDS;
    end else begin
      tof_window_reg[(addr-REG_TOF_WINDOW)/TOF_SLOT_STRIDE] = merged & TOF_WINDOW_FIELDS;
    end
  endfunction

  // ==========================================================================
  // Time-of-flight access
  // ==========================================================================
  // One process serves every access, so that the bus and check sequences exist
  // once. Each transfer's setup and completion edges are known. A write whose
  // transfer meets a change of state may go either way; the model is then
  // given the outcome the block chose, at an edge of the transfer that has it.
  localparam int TOF_OP_WRITE = 0;
  localparam int TOF_OP_READ  = 1;

  bit          tof_op_busy;
  bit          tof_op_request;
  bit          tof_op_response;
  int          tof_op_kind;
  int          tof_op_addr;
  int unsigned tof_op_data;
  int          tof_op_strb;
  int          tof_op_expect;
  bit          tof_op_idle;
  longint      tof_op_target;
  string       tof_op_label;
  int unsigned tof_op_rdata;
  bit          tof_op_error;
  bit          tof_op_cause;
  longint      tof_op_setup;
  longint      tof_op_done;
  int          tof_op_mismatches;

  // Outcomes of the writes to the unit's registers by section 19.5 (refused,
  // accepted, either), states seen in TOF_STATUS reads, and bin reads made
  // while pairs are formed
  int          tof_outcomes[3];
  int unsigned tof_states_seen;
  int          tof_busy_reads;

  task automatic tof_op(input int kind, input int addr, input int unsigned data, input int strb,
                        input int expect_refused, input bit idle, input longint target,
                        input string label);
    while (tof_op_busy) #(CLOCK_PERIOD);
    tof_op_busy    = 1'b1;
    tof_op_kind    = kind;
    tof_op_addr    = addr;
    tof_op_data    = data;
    tof_op_strb    = strb;
    tof_op_expect  = expect_refused;
    tof_op_idle    = idle;
    tof_op_target  = target;
    tof_op_label   = label;
    tof_op_request = 1'b1;
    wait (tof_op_response);
    tof_op_response = 1'b0;
    tof_op_busy     = 1'b0;
  endtask

  // One transfer whose setup edge is `target` when that is not yet past
  task automatic tof_bus(input bit write, input int addr, input int unsigned data, input int strb,
                         input longint target, output int unsigned rdata, output bit error,
                         output longint setup, output longint done);
    if (target >= 0) begin
      while (tb_edge < target - 2) begin
        @(posedge cm_tb.clk);
        #(AT_HOST);
      end
    end
    while (cm_tb.u_apb.busy) @(posedge cm_tb.clk);
    cm_tb.u_apb.busy = 1'b1;
    #(AT_HOST);
    setup = tb_edge + 2;
    cm_tb.u_apb.transfer(write, addr, data, strb, rdata, error, done);
    cm_tb.u_apb.busy = 1'b0;
  endtask

  // The first edge of the transfer at which the block's outcome holds
  function automatic longint tof_outcome_edge(int addr, int unsigned data, int strb, longint first,
                                              longint last, bit error);
    for (longint edge_k = first; edge_k <= last; edge_k++) begin
      if (cm_tof_refuse_window(addr, data, strb, edge_k, edge_k) == int'(error)) return edge_k;
    end
    return -1;
  endfunction

  task automatic tof_serve_write();
    int unsigned unused;
    bit          error;
    bit          cause;
    longint      setup;
    longint      done;
    int          spec;
    int          window;
    int          model_error;
    longint      check;
    tof_bus(1'b1, tof_op_addr, tof_op_data, tof_op_strb, tof_op_target, unused, error, setup, done);
    spec = tof_refusal(tof_op_addr, tof_op_data, tof_op_strb, setup, done, cause);
    if (tof_register(tof_op_addr) && tof_op_addr != REG_TOF_STATUS) begin
      window = cm_tof_refuse_window(tof_op_addr, tof_op_data, tof_op_strb, setup, done);
      if (window != spec) begin
        tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h over edges %0d to %0d: the model's window gives %0d, section 19.5 %0d",
                           tof_op_label, tof_op_addr, tof_op_data, tof_op_strb, setup, done, window,
                           spec));
      end
      if (window == TOF_EITHER) begin
        check = tof_outcome_edge(tof_op_addr, tof_op_data, tof_op_strb, setup, done, error);
        if (check < 0) begin
          tb_error($sformatf("%s: write 0x%04h %s, the model's outcome at no edge of %0d to %0d",
                             tof_op_label, tof_op_addr, error ? "refused" : "accepted", setup, done));
        end
      end
      cm_model_apb_transfer(setup, int'(error), 0);
      model_error = cm_model_apb_write(tof_op_addr, tof_op_data, tof_op_strb, done, int'(tof_op_idle));
      if (int'(cause && error) != cm_tof_cfg_error()) begin
        tb_error($sformatf("%s: write 0x%04h <- 0x%08h: CFG_ERROR %0d by section 19.5, model %0d",
                           tof_op_label, tof_op_addr, tof_op_data, cause && error, cm_tof_cfg_error()));
      end
    end else begin
      model_error = cm_model_apb_write(tof_op_addr, tof_op_data, tof_op_strb, done, int'(tof_op_idle));
    end
    if (model_error != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h at edges %0d to %0d: PSLVERR %0d, model %0d",
                         tof_op_label, tof_op_addr, tof_op_data, tof_op_strb, setup, done, error,
                         model_error));
    end
    if (spec != TOF_EITHER && spec != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h at edges %0d to %0d (state %0d to %0d): PSLVERR %0d, %0d expected",
                         tof_op_label, tof_op_addr, tof_op_data, tof_op_strb, setup, done,
                         tof_state_at(setup), tof_state_at(done), error, spec));
    end
    if (tof_op_expect != TOF_EITHER && tof_op_expect != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h at edges %0d to %0d %s, the test needs it %s",
                         tof_op_label, tof_op_addr, tof_op_data, setup, done,
                         error ? "refused" : "accepted", tof_op_expect != 0 ? "refused" : "accepted"));
    end
    if (tof_register(tof_op_addr)) tof_outcomes[spec == TOF_EITHER ? 2 : (spec == TOF_REFUSE ? 0 : 1)]++;
    if (!error) tof_accepted(tof_op_addr, tof_op_data, tof_op_strb, done);
    tof_op_error = error;
    tof_op_cause = cause && error;
    tof_op_setup = setup;
    tof_op_done  = done;
  endtask

  // TOF_STATUS against the states of section 19.3 and the model
  function automatic void tof_status_judge(int unsigned value, longint setup, longint done,
                                           string label);
    bit          state_found;
    bit          model_found;
    int unsigned model_value;
    if ((value & ~32'h0000_010F) != 0 || value[TOF_ST_BUSY] != |value[TOF_ST_DRAINING:TOF_ST_CLEARING]
        || $countones(value[TOF_ST_DRAINING:TOF_ST_CLEARING]) > 1) begin
      tb_error($sformatf("%s: TOF_STATUS 0x%08h is not a state of section 19.3", label, value));
    end
    tof_states_seen |= 1 << (value[TOF_ST_DRAINING:TOF_ST_BUSY] == 0 ? 0 : $clog2(value[TOF_ST_DRAINING:TOF_ST_CLEARING]) + 1);
    if (value[TOF_ST_SATURATED]) tof_states_seen |= 1 << 4;
    state_found = 1'b0;
    model_found = 1'b0;
    for (longint edge_k = setup; edge_k <= done; edge_k++) begin
      if (tof_state_bits(tof_state_at(edge_k)) == (value & 'hF)) state_found = 1'b1;
      if (cm_tof_status(edge_k) == value) model_found = 1'b1;
    end
    tb_reads_checked++;
    if (!state_found) begin
      tb_error($sformatf("%s: TOF_STATUS 0x%08h over edges %0d to %0d, state 0x%0h to 0x%0h by section 19.3",
                         label, value, setup, done, tof_state_bits(tof_state_at(setup)),
                         tof_state_bits(tof_state_at(done))));
    end
    if (cm_tof_status_window(setup, done, model_value) != 0) begin
      if (value != model_value) begin
        tb_error($sformatf("%s: TOF_STATUS 0x%08h over edges %0d to %0d, model 0x%08h", label, value,
                           setup, done, model_value));
      end
    end else if (!model_found) begin
      tb_error($sformatf("%s: TOF_STATUS 0x%08h, model 0x%08h to 0x%08h over edges %0d to %0d", label,
                         value, cm_tof_status(setup), cm_tof_status(done), setup, done));
    end
  endfunction

  // A bin read: exact while IDLE, 0 while CLEARING, and otherwise the model's
  // value after the pairs of the event edges up to an edge m from the setup
  // edge minus 64 to the completion edge
  function automatic void tof_bin_judge(int s, int bin, int unsigned value, longint setup,
                                        longint done, string label);
    bit     idle;
    bit     clearing;
    bit     found;
    longint first;
    idle     = 1'b1;
    clearing = 1'b1;
    for (longint edge_k = setup; edge_k <= done; edge_k++) begin
      if (tof_state_at(edge_k) != TOF_IS_IDLE) idle = 1'b0;
      if (tof_state_at(edge_k) != TOF_IS_CLEARING) clearing = 1'b0;
    end
    tb_reads_checked++;
    if (idle) begin
      if (value != cm_tof_bin(s, bin)) begin
        tof_op_mismatches++;
        tb_error($sformatf("%s: slot %0d bin %0d reads %0d, model %0d", label, s, bin, value,
                           cm_tof_bin(s, bin)));
      end
      return;
    end
    if (clearing) begin
      if (value != 0) begin
        tof_op_mismatches++;
        tb_error($sformatf("%s: slot %0d bin %0d reads %0d while CLEARING", label, s, bin, value));
      end
      return;
    end
    tof_busy_reads++;
    first = setup - TOF_READ_BACK;
    if (first < 0) first = 0;
    if (first < cm_tof_last_edge() - 1000) first = cm_tof_last_edge() - 1000;
    found = 1'b0;
    for (longint edge_k = done; edge_k >= first && !found; edge_k--) begin
      if (cm_tof_bin_at(s, bin, edge_k) == value) found = 1'b1;
    end
    if (!found) begin
      tof_op_mismatches++;
      tb_error($sformatf("%s: slot %0d bin %0d reads %0d while pairs are formed, model %0d at edge %0d to %0d at edge %0d",
                         label, s, bin, value, cm_tof_bin_at(s, bin, first), first,
                         cm_tof_bin_at(s, bin, done), done));
    end
  endfunction

  task automatic tof_serve_read();
    int unsigned value;
    bit          error;
    longint      setup;
    longint      done;
    int          addr;
    addr = tof_op_addr;
    tof_bus(1'b0, addr, 0, 0, tof_op_target, value, error, setup, done);
    if (addr >= REG_TOF_CTRL && addr < 'h0360 && int'(tof_register(addr)) != cm_tof_mapped(addr)) begin
      tb_error($sformatf("%s: 0x%04h is %s in section 19.5 and %s in the model", tof_op_label, addr,
                         tof_register(addr) ? "a register" : "unmapped",
                         cm_tof_mapped(addr) != 0 ? "a register" : "unmapped"));
    end
    if (addr[1:0] != 0 || (addr >= REG_TOF_CTRL && addr < 'h0400 && !tof_register(addr))
        || (addr >= TOF_BIN_BASE + TOF_BIN_STRIDE * TOF_SLOTS && addr < 'h4000)) begin
      tb_reads_checked++;
      if (!error) tb_error($sformatf("%s: read 0x%04h accepted, PSLVERR expected", tof_op_label, addr));
      if (cm_model_apb_read_error(addr, 1) != int'(error)) begin
        tb_error($sformatf("%s: read 0x%04h PSLVERR %0d, model %0d", tof_op_label, addr, error,
                           cm_model_apb_read_error(addr, 1)));
      end
    end else if (error) begin
      tb_error($sformatf("%s: read 0x%04h refused", tof_op_label, addr));
    end else if (addr == REG_TOF_STATUS) begin
      tof_status_judge(value, setup, done, tof_op_label);
    end else if (tof_register(addr)) begin
      tb_reads_checked++;
      if (value != tof_shadow(addr) || value != cm_tof_register(addr)) begin
        tb_error($sformatf("%s: 0x%04h reads 0x%08h, 0x%08h by the writes, model 0x%08h", tof_op_label,
                           addr, value, tof_shadow(addr), cm_tof_register(addr)));
      end
    end else if (tof_bin_window(addr)) begin
      tof_bin_judge((addr - TOF_BIN_BASE) / TOF_BIN_STRIDE, ((addr - TOF_BIN_BASE) % TOF_BIN_STRIDE) / 4,
                    value, setup, done, tof_op_label);
    end
    tof_op_rdata = value;
    tof_op_error = error;
    tof_op_setup = setup;
    tof_op_done  = done;
  endtask

  initial begin : p_tof_server
    tof_op_busy       = 1'b0;
    tof_op_request    = 1'b0;
    tof_op_response   = 1'b0;
    tof_op_mismatches = 0;
    tof_outcomes      = '{0, 0, 0};
    tof_states_seen   = 0;
    tof_busy_reads    = 0;
    forever begin
      wait (tof_op_request);
      tof_op_request = 1'b0;
      if (tof_op_kind == TOF_OP_WRITE) tof_serve_write();
      else tof_serve_read();
      tof_op_response = 1'b1;
    end
  end

  // ==========================================================================
  // Access steps
  // ==========================================================================
  task automatic tof_write(input int addr, input int unsigned data, input int strb,
                           input int expect_refused, input string what);
    tof_op(TOF_OP_WRITE, addr, data, strb, expect_refused, 1'b0, -1, what);
  endtask

  // Write whose setup edge is planned
  task automatic tof_write_at(input int addr, input int unsigned data, input longint setup,
                              input int expect_refused, input string what);
    tof_op(TOF_OP_WRITE, addr, data, 'hF, expect_refused, 1'b0, setup, what);
    if (tof_op_setup != setup) begin
      tb_error($sformatf("%s: write set up at edge %0d, planned %0d", what, tof_op_setup, setup));
    end
  endtask

  task automatic tof_read(input int addr, input string what, output int unsigned value);
    tof_op(TOF_OP_READ, addr, 0, 0, TOF_EITHER, 1'b0, -1, what);
    value = tof_op_rdata;
  endtask

  task automatic tof_read_at(input int addr, input longint setup, input string what,
                             output int unsigned value);
    tof_op(TOF_OP_READ, addr, 0, 0, TOF_EITHER, 1'b0, setup, what);
    value = tof_op_rdata;
    if (tof_op_setup != setup) begin
      tb_error($sformatf("%s: read set up at edge %0d, planned %0d", what, tof_op_setup, setup));
    end
  endtask

  task automatic tof_status(input string what, output int unsigned value);
    tof_read(REG_TOF_STATUS, what, value);
  endtask

  task automatic tof_wait_idle(input string what);
    int unsigned status;
    longint      start;
    start = tb_edge;
    do begin
      tof_status(what, status);
      if (status[TOF_ST_BUSY]) cycles(8);
    end while (status[TOF_ST_BUSY] && tb_edge - start < 100000);
    if (status[TOF_ST_BUSY]) tb_error($sformatf("%s: time-of-flight unit busy %0d edges on", what, tb_edge - start));
  endtask

  task automatic tof_cause_expect(input bit set, input string what);
    int unsigned value;
    tof_read(REG_IRQ_STATUS, what, value);
    tb_reads_checked++;
    if (value[IRQ_CFG_ERROR] != set) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h, CFG_ERROR expected %0d", what, value, set));
    end
  endtask

  task automatic tof_cause_clear();
    tof_write(REG_IRQ_STATUS, 1 << IRQ_CFG_ERROR, 'hF, TOF_ACCEPT, "IRQ_STATUS clear");
  endtask

  // Every register against the writes and the model
  task automatic tof_read_back(input string what);
    int unsigned value;
    tof_read(REG_TOF_CTRL, what, value);
    tof_status(what, value);
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_read(tof_slot_addr(s), what, value);
      tof_read(tof_window_addr(s), what, value);
    end
  endtask

  task automatic tof_enable(input string what);
    tof_write(REG_TOF_CTRL, TOF_ENABLE, 'hF, TOF_ACCEPT, what);
    if (!tof_pairing) tb_error($sformatf("%s: pairing not turned on by an accepted ENABLE", what));
  endtask

  task automatic tof_disable(input string what);
    tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, what);
    cycles(2);
  endtask

  task automatic tof_clear(input string what);
    tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_ACCEPT, what);
    tof_wait_idle(what);
  endtask

  // Refused write with CFG_ERROR and every register unchanged
  task automatic tof_refuse(input int addr, input int unsigned data, input int strb, input bit cause,
                            input string what);
    tof_cause_clear();
    tof_write(addr, data, strb, TOF_REFUSE, what);
    tof_cause_expect(cause, what);
    tof_read_back(what);
  endtask

  task automatic tof_set_slot(input int s, input int unsigned slot, input int unsigned window,
                              input string what);
    tof_write(tof_window_addr(s), window, 'hF, TOF_ACCEPT, what);
    tof_write(tof_slot_addr(s), slot, 'hF, TOF_ACCEPT, what);
  endtask

  // A run start that the pairing rule sees
  task automatic tof_start_run(input string what);
    int unsigned status;
    cm_tb.u_ring.begin_run();
    cm_tb.u_apb.write(REG_ENGINE_BUSY, 0);
    cm_tb.u_apb.write(REG_WAIT_MAX, 0);
    wait_calc();
    read_status(status);
    if (!status[STATUS_IDLE]) tb_error($sformatf("%s: STATUS.IDLE clear before the run start", what));
    tof_op(TOF_OP_WRITE, REG_CTRL, 1, 'hF, TOF_ACCEPT, status[STATUS_IDLE], -1, what);
  endtask

  // Every bin once the unit is IDLE, against the model and the testbench's
  // own count of the strobes where it is kept
  task automatic tof_compare(input string label);
    int     wrong;
    int     own_wrong;
    longint sums[TOF_SLOTS];
    tof_wait_idle(label);
    cycles(4);
    wrong = tof_op_mismatches;
    for (int s = 0; s < TOF_SLOTS; s++) begin
      sums[s] = 0;
      for (int bin = 0; bin < TOF_BINS; bin++) begin
        int unsigned value;
        tof_read(tof_bin_addr(s, bin), label, value);
        tof_last[s][bin] = value;
        sums[s] += longint'(value);
      end
    end
    wrong     = tof_op_mismatches - wrong;
    own_wrong = 0;
    if (tof_own_valid) begin
      for (int s = 0; s < TOF_SLOTS; s++) begin
        for (int bin = 0; bin < TOF_BINS; bin++) begin
          if (longint'(tof_last[s][bin]) != tof_own[s][bin]) begin
            own_wrong++;
            if (own_wrong <= 10) begin
              tb_error($sformatf("%s: slot %0d bin %0d reads %0d, %0d by the pairing rule of section 19.2 from the strobes",
                                 label, s, bin, tof_last[s][bin], tof_own[s][bin]));
            end
          end
        end
      end
    end
    for (int s = 0; s < TOF_SLOTS; s++) begin
      $display("TOF %s slot %0d: 0x%05h window 0x%05h, %0d counts in the bins; model %0d pairs, %0d in the window%s",
               label, s, tof_slot_reg[s], tof_window_reg[s], sums[s], cm_tof_pairs(s),
               cm_tof_counted(s),
               tof_own_valid ? $sformatf("; own count %0d pairs, %0d in the window", tof_own_pairs[s], tof_own_count[s]) : "");
    end
    tb_note($sformatf("%s: %0d bins differ from the model, %0d from the testbench's own count%s", label,
                      wrong, own_wrong, tof_own_valid ? "" : " (not kept)"));
  endtask

  // A planned count of one bin, from the settings and the strobe times
  task automatic tof_expect_bin(input string label, input int s, input longint flight, input longint count);
    longint t0;
    longint width;
    longint bin;
    t0    = longint'($signed(tof_window_reg[s][15:0]));
    width = longint'(1) << tof_window_reg[s][18:16];
    tb_reads_checked++;
    if (flight < t0 || flight >= t0 + 128 * width) begin
      if (count != 0) tb_error($sformatf("%s: slot %0d planned T %0d lies outside its window", label, s, flight));
      return;
    end
    bin = (flight - t0) / width;
    if (longint'(tof_last[s][int'(bin)]) != count) begin
      tb_error($sformatf("%s: slot %0d bin %0d (T %0d) reads %0d, %0d planned", label, s, bin, flight,
                         tof_last[s][int'(bin)], count));
    end
  endtask

  task automatic tof_expect_sum(input string label, input int s, input longint count);
    longint sum;
    sum = 0;
    for (int bin = 0; bin < TOF_BINS; bin++) sum += longint'(tof_last[s][bin]);
    tb_reads_checked++;
    if (sum != count) tb_error($sformatf("%s: slot %0d bins hold %0d counts, %0d planned", label, s, sum, count));
  endtask

  // ==========================================================================
  // Block set-up and pulse placement
  // ==========================================================================
  // Short pulses with no slow component fall below REARM within a few samples,
  // so a channel triggers again exactly one dead time later and its strobes
  // can be placed on chosen edges
  task automatic tof_short_pulses();
    pg_set(-1, "noise_rms", 0.0);
    pg_set(-1, "tau_rise", 0.3);
    pg_set(-1, "tau_fast", 1.2);
    pg_set(-1, "slow_gamma", 0.0);
    pg_set(-1, "slow_neutron", 0.0);
  endtask

  // With smallest set, L is written to LATENCY_MIN
  task automatic tof_block_begin(input string model, input string second_model,
                                 input bit [NUM_CHANNELS-1:0] phase, input int host_period,
                                 input bit smallest);
    int unsigned minimum;
    cm_tb.u_adc.set_phase(phase);
    cm_tb.u_adc.start();
    swap_reset();
    load_model(model);
    bank_trees[0] = tree_count;
    if (second_model != "") begin
      load_bank(1, second_model, 1'b0);
      cm_tb.u_apb.write(REG_BANK_SEL, 0);
    end
    safe_latency();
    if (smallest) begin
      cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
      cm_tb.u_apb.write(REG_LATENCY, minimum);
      latency = int'(minimum);
      wait_calc();
    end
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    tof_start_run("run start");
    if (host_period > 0) host_start(host_period);
    samples(80);
  endtask

  // Generator samples of a channel already drawn at the current edge
  function automatic longint tof_drawn(int ch);
    if (cm_tb.u_adc.first_edge[ch] < 0) return 0;
    return (tb_edge - cm_tb.u_adc.first_edge[ch]) / 2 + 1;
  endfunction

  // A pulse whose trigger sample arrives at edge `target`, which must have the
  // channel's phase; `fraction` delays it by part of a sample. The count of
  // samples drawn holds at AT_HOST, so the placement waits for it.
  task automatic tof_fire_at(input int ch, input longint target, input real height,
                             input real fraction);
    longint start;
    longint drawn;
    real    placed;
    real    unused;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    if (((target - tof_offset[ch] - cm_tb.u_adc.first_edge[ch]) & 1) != 0) begin
      tb_error($sformatf("channel %0d: trigger edge %0d has the other phase", ch, target));
      return;
    end
    start = (target - tof_offset[ch] - cm_tb.u_adc.first_edge[ch]) / 2;
    drawn = tof_drawn(ch);
    if (start - drawn < 2) begin
      tb_error($sformatf("channel %0d: trigger at %0d is too close to edge %0d", ch, target, tb_edge));
      return;
    end
    fire(ch, real'(start - drawn) + fraction, height, 0);
    void'(pg_truth(ch, pg_count(ch) - 1, placed, unused));
    if (placed < real'(start) || placed > real'(start) + 0.999) begin
      tb_error($sformatf("channel %0d: pulse placed at sample %0.2f, %0d planned", ch, placed, start));
    end
  endtask

  // A pulse whose strobe is driven at edge `strobe`
  task automatic tof_strobe_at(input int ch, input longint strobe, input real height);
    tof_fire_at(ch, strobe - longint'(latency), height, 0.0);
  endtask

  // Parity of the strobe edges of a channel
  function automatic int tof_parity(int ch);
    return int'(cm_tb.u_adc.phase[ch]) ^ (latency & 1);
  endfunction

  // First edge at or after `edge_k` on which channel ch can strobe
  function automatic longint tof_align(int ch, longint edge_k);
    return (edge_k & 1) == longint'(tof_parity(ch)) ? edge_k : edge_k + 1;
  endfunction

  // Last collected strobe of a channel at or after an edge
  function automatic int tof_event_on(int ch, longint from, output int class_id, output int fine,
                                      output longint edge_k);
    for (int index = tof_events.size() - 1; index >= 0; index--) begin
      if (tof_events[index].edge_k < from) break;
      if (tof_events[index].channel == ch) begin
        class_id = tof_events[index].class_id;
        edge_k   = tof_events[index].edge_k;
        fine     = int'(tof_events[index].time_c - 8 * edge_k);
        return 1;
      end
    end
    return 0;
  endfunction

  // Trigger offsets and the fine field and class of a pulse of the given
  // height on each channel of the mask, four channels at a time so that the
  // event ring takes every record
  task automatic tof_calibrate(input bit [NUM_CHANNELS-1:0] channels, input real height,
                               input string label);
    real    placed;
    real    unused;
    longint previous[NUM_CHANNELS];
    longint placed_edge[NUM_CHANNELS];
    longint from;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    from = tb_edge + longint'(latency);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tof_offset[ch] = 0;
      if (!channels[ch]) continue;
      if (ch % 4 == 0) begin
        samples(200);
        #(AT_HOST);
      end
      previous[ch] = cm_model_trigger_edge(ch);
      fire(ch, 4.0, height, 0);
      void'(pg_truth(ch, pg_count(ch) - 1, placed, unused));
      placed_edge[ch] = cm_tb.u_adc.first_edge[ch] + 2 * longint'(placed);
    end
    samples(latency / 2 + 300);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int     class_id;
      int     fine;
      longint edge_k;
      if (!channels[ch]) continue;
      if (cm_model_trigger_edge(ch) == previous[ch]) begin
        tb_error($sformatf("%s: calibration pulse on channel %0d did not trigger", label, ch));
        continue;
      end
      tof_offset[ch] = cm_model_trigger_edge(ch) - placed_edge[ch];
      if (tof_event_on(ch, from, class_id, fine, edge_k) == 0) begin
        tb_error($sformatf("%s: no strobe of the calibration pulse on channel %0d", label, ch));
        continue;
      end
      if (edge_k != cm_model_trigger_edge(ch) + longint'(latency)) begin
        tb_error($sformatf("%s: channel %0d strobe at edge %0d, trigger %0d plus L %0d", label, ch,
                           edge_k, cm_model_trigger_edge(ch), latency));
      end
      tof_std_fine[ch]  = fine;
      tof_std_class[ch] = class_id;
      tb_note($sformatf("%s: channel %0d, trigger %0d edges after the first pulse sample, fine field %0d, class %0d",
                        label, ch, tof_offset[ch], fine, class_id));
    end
  endtask

  // Waits until the strobes planned up to `edge_k` have been driven
  task automatic tof_wait_strobes(input longint edge_k);
    while (tb_edge < edge_k + 4) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
  endtask

  // Slots of a phase, each written while the unit is IDLE
  int unsigned tof_plan_slot  [TOF_SLOTS];
  int unsigned tof_plan_window[TOF_SLOTS];

  task automatic tof_phase_begin(input string label);
    tof_clear(label);
    for (int s = 0; s < TOF_SLOTS; s++) tof_set_slot(s, tof_plan_slot[s], tof_plan_window[s], label);
    tof_enable(label);
  endtask

  task automatic tof_phase_end(input string label, input longint last_strobe);
    tof_wait_strobes(last_strobe);
    tof_disable(label);
    tof_compare(label);
  endtask

  // Edge far enough ahead to place pulses on
  function automatic longint tof_ahead(int margin);
    return tb_edge + longint'(latency) + longint'(margin);
  endfunction

  // ==========================================================================
  // Window ends and bin edges
  // ==========================================================================
  // One start on channel 0 and one stop on channel 1 per phase, and eight
  // windows placed around its T. With stop - start = T the pair lies on the
  // planned edge of each window.
  task automatic tof_window_phase(input string label, input longint distance);
    longint start_edge;
    longint stop_edge;
    longint flight;
    longint planned[TOF_SLOTS];
    int     shifts[TOF_SLOTS];
    longint lows[TOF_SLOTS];
    flight = 8 * distance + (longint'(tof_std_fine[1]) - longint'(tof_std_fine[0]));
    if (flight > 0) begin
      // T0 positive, the upper end of a W = 7 window, bin edges at W = 3
      shifts = '{0, 0, 0, 0, 7, 7, 3, 3};
      lows   = '{flight, flight + 1, flight - 127, flight - 128, flight - 16383, flight - 16384,
                 flight - 8 * 50, flight - 8 * 50 + 1};
      planned = '{1, 0, 1, 0, 1, 0, 1, 1};
    end else begin
      // T0 negative, the lower end of a W = 7 window, bin edges at W = 5
      shifts = '{7, 7, 0, 0, 0, 0, 5, 5};
      lows   = '{flight, flight + 1, flight, flight + 1, flight - 127, flight - 128,
                 flight - 32 * 77, flight - 32 * 77 + 1};
      planned = '{1, 0, 1, 0, 1, 0, 1, 1};
    end
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_plan_slot[s]   = tof_slot_word(0, 1, 'hF, 'hF, 1'b1);
      tof_plan_window[s] = tof_window_word(lows[s], shifts[s]);
    end
    tof_phase_begin(label);
    start_edge = tof_align(0, tof_ahead(200) + (distance < 0 ? -distance : 0));
    stop_edge  = start_edge + distance;
    if ((stop_edge & 1) != longint'(tof_parity(1))) tb_error($sformatf("%s: stop edge %0d has the other parity", label, stop_edge));
    tb_note($sformatf("%s: start at edge %0d, stop at %0d, T %0d units", label, start_edge, stop_edge, flight));
    tof_strobe_at(0, start_edge, 2000.0);
    tof_strobe_at(1, stop_edge, 2000.0);
    tof_phase_end(label, start_edge > stop_edge ? start_edge : stop_edge);
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_expect_sum(label, s, planned[s]);
      tof_expect_bin(label, s, flight, planned[s]);
    end
  endtask

  // ==========================================================================
  // Same-edge pairs
  // ==========================================================================
  // Channels 8, 10 and 12 take different CFD fractions, so pairs on one edge
  // have T of either sign. Channel 6 also strobes one dead time before, and
  // that event pairs with nothing.
  task automatic tof_same_edge(input string label, input longint dead);
    longint edge_k;
    int     starts[TOF_SLOTS] = '{2, 8, 8, 10, 12, 8, 2, 6};
    int     stops[TOF_SLOTS]  = '{4, 6, 10, 8, 10, 12, 6, 2};
    int     shifts[TOF_SLOTS] = '{0, 0, 0, 0, 1, 2, 0, 0};
    bit     signs[2];
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_plan_slot[s]   = tof_slot_word(starts[s], stops[s], 'hF, 'hF, 1'b1);
      tof_plan_window[s] = tof_window_word(-(longint'(64) << shifts[s]), shifts[s]);
    end
    tof_phase_begin(label);
    edge_k = tof_align(2, tof_ahead(200) + 2 * dead);
    tof_strobe_at(6, edge_k - 2 * dead, 2000.0);
    for (int ch = 2; ch <= 12; ch += 2) tof_strobe_at(ch, edge_k, 2000.0);
    tof_phase_end(label, edge_k);
    signs = '{1'b0, 1'b0};
    for (int s = 0; s < TOF_SLOTS; s++) begin
      longint flight;
      flight = longint'(tof_std_fine[stops[s]]) - longint'(tof_std_fine[starts[s]]);
      if (flight > 0) signs[0] = 1'b1;
      if (flight < 0) signs[1] = 1'b1;
      tof_expect_sum(label, s, 1);
      tof_expect_bin(label, s, flight, 1);
    end
    if (!signs[0] || !signs[1]) tb_error($sformatf("%s: same-edge pairs of one sign only", label));
  endtask

  // ==========================================================================
  // Class masks and a disabled slot
  // ==========================================================================
  // Channel 4 takes a saturated pulse on the start edge
  task automatic tof_class_masks(input string label);
    longint start_edge;
    longint stop_edge;
    int     standard;
    int     fine;
    int     class_id;
    longint edge_k;
    int     counts[TOF_SLOTS] = '{1, 0, 0, 0, 0, 1, 0, 1};
    standard = 1 << tof_std_class[0];
    tof_plan_slot[0] = tof_slot_word(0, 1, standard, 1 << tof_std_class[1], 1'b1);
    tof_plan_slot[1] = tof_slot_word(0, 1, 'hF & ~standard, 'hF, 1'b1);
    tof_plan_slot[2] = tof_slot_word(0, 1, 'hF, 'hF & ~(1 << tof_std_class[1]), 1'b1);
    tof_plan_slot[3] = tof_slot_word(0, 1, 'hF, 'hF, 1'b0);
    tof_plan_slot[4] = tof_slot_word(0, 1, 0, 0, 1'b1);
    tof_plan_slot[5] = tof_slot_word(4, 1, 1 << CLASS_SATURATED, 'hF, 1'b1);
    tof_plan_slot[6] = tof_slot_word(4, 1, 'h7, 'hF, 1'b1);
    tof_plan_slot[7] = tof_slot_word(1, 0, 'hF, 'hF, 1'b1);
    for (int s = 0; s < TOF_SLOTS; s++) tof_plan_window[s] = tof_window_word(-1024, 4);
    tof_phase_begin(label);
    start_edge = tof_align(0, tof_ahead(200));
    stop_edge  = start_edge + 25;
    tof_strobe_at(0, start_edge, 2000.0);
    tof_strobe_at(1, stop_edge, 2000.0);
    tof_strobe_at(4, tof_align(4, start_edge), 20000.0);
    tof_phase_end(label, stop_edge + 4);
    if (tof_event_on(4, start_edge - 8, class_id, fine, edge_k) != 0) begin
      tb_note($sformatf("%s: channel 4 strobes class %0d at edge %0d", label, class_id, edge_k));
    end
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum(label, s, longint'(counts[s]));
    tof_expect_bin(label, 0, 8 * 25 + (longint'(tof_std_fine[1]) - longint'(tof_std_fine[0])), 1);
    tof_expect_bin(label, 7, -8 * 25 + (longint'(tof_std_fine[0]) - longint'(tof_std_fine[1])), 1);
  endtask

  // ==========================================================================
  // The exactly-once bound
  // ==========================================================================
  // E = 8 (2 DT - 1) - S. Windows end just inside and just beyond +-E. A start
  // with a second start one dead time later and a stop on the next edge gives
  // the pair of finding 26 of the Comrie-PSD Design Review, which must not be
  // counted; the mirror image does the same for stops.
  task automatic tof_bound(input string label, input longint dead, input longint spread);
    longint bound;
    longint base;
    longint gap;
    longint gap_back;
    longint difference;
    longint edge_k;
    bound      = 8 * (2 * dead - 1) - spread;
    difference = (longint'(tof_std_fine[1]) - longint'(tof_std_fine[0]));
    gap        = (bound - 1 - difference) / 8;
    gap_back   = (bound - 1 + difference) / 8;
    if ((gap & 1) == 0) gap--;
    if ((gap_back & 1) == 0) gap_back--;
    tb_note($sformatf("%s: DT %0d, S %0d, E %0d units; single pairs at T %0d and %0d", label, dead,
                      spread, bound, 8 * gap + difference, -8 * gap_back + difference));
    for (int s = 0; s < TOF_SLOTS; s++) tof_plan_slot[s] = tof_slot_word(0, 1, 'hF, 'hF, 1'b1);
    tof_plan_slot[7]   = tof_slot_word(1, 0, 'hF, 'hF, 1'b1);
    tof_plan_window[0] = tof_window_word(bound - 1024, 3);
    tof_plan_window[1] = tof_window_word(bound + 1 - 1024, 3);
    tof_plan_window[2] = tof_window_word(-bound + 1, 3);
    tof_plan_window[3] = tof_window_word(-bound, 3);
    tof_plan_window[4] = tof_window_word(-256, 4);
    tof_plan_window[5] = tof_window_word(-1792, 4);
    tof_plan_window[6] = tof_window_word(-8192, 7);
    tof_plan_window[7] = tof_window_word(bound - 1024, 3);
    tof_phase_begin(label);

    // Single pairs at T just inside the bound, either sign
    base = tof_align(0, tof_ahead(200));
    tof_strobe_at(0, base, 2000.0);
    tof_strobe_at(1, base + gap, 2000.0);
    edge_k = base + 2400;
    tof_strobe_at(1, edge_k + 1, 2000.0);
    tof_strobe_at(0, edge_k + 1 + gap_back, 2000.0);

    // Start, start one dead time later, stop on the next edge
    edge_k += 2400;
    tof_strobe_at(0, edge_k, 2000.0);
    tof_strobe_at(0, edge_k + 2 * dead, 2000.0);
    tof_strobe_at(1, edge_k + 2 * dead + 1, 2000.0);

    // Stop, stop one dead time later, start on the next edge
    edge_k += 2400;
    tof_strobe_at(1, edge_k + 1, 2000.0);
    tof_strobe_at(1, edge_k + 1 + 2 * dead, 2000.0);
    tof_strobe_at(0, edge_k + 2 + 2 * dead, 2000.0);
    tof_phase_end(label, edge_k + 2 + 2 * dead);

    // The earlier start and the stop are 2 DT + 1 edges apart, inside the
    // wide windows of slots 4 and 6 but beyond the bound
    tof_expect_bin(label, 4, 8 * (2 * dead + 1) + difference, 0);
    tof_expect_bin(label, 5, -8 * (2 * dead + 1) + difference, 0);
    tof_expect_bin(label, 4, 8 + difference, 1);
    tof_expect_bin(label, 4, -8 + difference, 1);
    tof_expect_bin(label, 0, 8 * gap + difference, 1);
    tof_expect_bin(label, 2, -8 * gap_back + difference, 1);
    tof_expect_sum(label, 6, 4);
  endtask

  // ==========================================================================
  // ENABLE's exact edges
  // ==========================================================================
  // ENABLE = 1 completes at x and ENABLE = 0 at y. Strobes at x are not
  // events and at x + 1 are; strobes at y are events and at y + 1 are not.
  // Twelve channels take one role each, eight of them strobing on edges of
  // the parity of x and four on the others.
  task automatic tof_enable_edges(input string label);
    int     same[$];
    int     other[$];
    int     counts[TOF_SLOTS] = '{0, 1, 0, 1, 1, 0, 1, 0};
    longint x;
    longint y;
    longint write_latency;
    int     unused;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (tof_parity(ch) == 0) same.push_back(ch);
      else other.push_back(ch);
    end

    // Slots 0 to 3 around x, 4 to 7 around y
    tof_plan_slot[0] = tof_slot_word(same[0], same[1], 'hF, 'hF, 1'b1);
    tof_plan_slot[1] = tof_slot_word(other[0], same[1], 'hF, 'hF, 1'b1);
    tof_plan_slot[2] = tof_slot_word(same[3], same[2], 'hF, 'hF, 1'b1);
    tof_plan_slot[3] = tof_slot_word(same[3], other[1], 'hF, 'hF, 1'b1);
    tof_plan_slot[4] = tof_slot_word(same[4], same[5], 'hF, 'hF, 1'b1);
    tof_plan_slot[5] = tof_slot_word(same[4], other[2], 'hF, 'hF, 1'b1);
    tof_plan_slot[6] = tof_slot_word(same[7], same[6], 'hF, 'hF, 1'b1);
    tof_plan_slot[7] = tof_slot_word(other[3], same[6], 'hF, 'hF, 1'b1);
    for (int s = 0; s < TOF_SLOTS; s++) tof_plan_window[s] = tof_window_word(-1024, 4);
    tof_clear(label);
    for (int s = 0; s < TOF_SLOTS; s++) tof_set_slot(s, tof_plan_slot[s], tof_plan_window[s], label);

    // Write latency of TOF_CTRL, from a write that changes nothing
    tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, {label, ": ENABLE 0 while IDLE"});
    write_latency = tof_op_done - tof_op_setup;
    x = tof_ahead(400);
    if ((x & 1) != 0) x++;
    y = x + 300;

    tof_strobe_at(same[0], x, 2000.0);
    tof_strobe_at(other[0], x + 1, 2000.0);
    tof_strobe_at(same[1], x + 40, 2000.0);
    tof_strobe_at(same[2], x, 2000.0);
    tof_strobe_at(other[1], x + 1, 2000.0);
    tof_strobe_at(same[3], x + 60, 2000.0);
    tof_strobe_at(same[4], y - 40, 2000.0);
    tof_strobe_at(same[5], y, 2000.0);
    tof_strobe_at(other[2], y + 1, 2000.0);
    tof_strobe_at(same[6], y - 50, 2000.0);
    tof_strobe_at(same[7], y, 2000.0);
    tof_strobe_at(other[3], y + 1, 2000.0);

    tof_write_at(REG_TOF_CTRL, TOF_ENABLE, x - write_latency, TOF_ACCEPT, {label, ": ENABLE at x"});
    if (tof_op_done != x) tb_error($sformatf("%s: ENABLE completed at edge %0d, planned %0d", label, tof_op_done, x));
    tof_write_at(REG_TOF_CTRL, 0, y - write_latency, TOF_ACCEPT, {label, ": ENABLE 0 at y"});
    if (tof_op_done != y) tb_error($sformatf("%s: ENABLE 0 completed at edge %0d, planned %0d", label, tof_op_done, y));
    tof_wait_strobes(y + 1);
    tof_compare(label);
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum(label, s, longint'(counts[s]));
    tb_note($sformatf("%s: ENABLE at edge %0d, cleared at %0d, write latency %0d", label, x, y, write_latency));
  endtask

  // ==========================================================================
  // Traffic across a bank swap and a sync load
  // ==========================================================================
  // Random pulses on channels 0 to 7 paired both ways round by slots 0 to 6.
  // The model follows the new bank's classes, and the testbench's own count,
  // made on cycle numbers, shows that the sync load moves no T. Slot 7 takes
  // one pair of channels 8 and 9 whose triggers lie on either side of the
  // edge at which TS is loaded.
  task automatic tof_traffic_phase(input string label);
    longint flight;
    longint load_edge;
    longint start_edge;
    flight = 8 * 41 + (longint'(tof_std_fine[9]) - longint'(tof_std_fine[8]));
    for (int s = 0; s < TOF_SLOTS; s++) begin
      int start;
      int stop;
      start = s < 4 ? 2 * s : 2 * (s - 4) + 1;
      stop  = s < 4 ? 2 * s + 1 : 2 * (s - 4);
      tof_plan_slot[s]   = tof_slot_word(start, stop, 'hF, 'hF, 1'b1);
      tof_plan_window[s] = tof_window_word(s % 2 == 0 ? -4096 : -1024, s % 2 == 0 ? 6 : 4);
    end
    tof_plan_slot[7]   = tof_slot_word(8, 9, 'hF, 'hF, 1'b1);
    tof_plan_window[7] = tof_window_word(flight - 64, 0);
    tof_phase_begin(label);
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 400.0e3);
    cycles(6000);
    arm_swap(tb_edge + SWAP_MARGIN);
    wait_swap(label);
    wait_drained(label);
    cycles(3000);
    cm_tb.u_apb.write(REG_SYNC_LO, 'h7654_3210);
    cm_tb.u_apb.write(REG_SYNC_HI, 'h0000_00FE);

    // sync_i is sampled high two edges after the call and TS loaded four
    // edges later
    @(posedge cm_tb.clk);
    #(AT_HOST);
    load_edge  = tb_edge + 400 + 2 + 4;
    start_edge = load_edge - 20;
    if ((start_edge - longint'(cm_tb.u_adc.phase[8])) % 2 != 0) start_edge--;
    tof_fire_at(8, start_edge, 2000.0, 0.0);
    tof_fire_at(9, start_edge + 41, 2000.0, 0.0);
    while (tb_edge < load_edge - 6) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
    cm_tb.pulse_sync(3);
    tb_note($sformatf("%s: TS loaded at edge %0d, triggers of the pair at %0d and %0d (T %0d units)",
                      label, load_edge, start_edge, start_edge + 41, flight));
    cycles(6000);
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 300);
    tof_phase_end(label, tb_edge);
    tof_expect_sum(label, 7, 1);
    tof_expect_bin(label, 7, flight, 1);
  endtask

  // ==========================================================================
  // Pairing across two runs with L changed between them
  // ==========================================================================
  // Finding 23 of the Comrie-PSD Design Review: a start released at the end of
  // a run at L = 4,095 and a stop early in the next run at L = 400 would pair
  // inside a W = 7 window. The run start between them empties the stored
  // events. The stop must come within 2,048 edges of the start, or the pair
  // would fall outside every window anyway.
  task automatic tof_two_runs(input string label);
    longint start_edge;
    longint stop_edge;
    longint run_edge;
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_plan_slot[s]   = tof_slot_word(s < 2 ? s : 2, s < 2 ? 1 - s : 3, 'hF, 'hF, s < 4);
      tof_plan_window[s] = tof_window_word(s == 1 ? -16384 : 0, 7);
    end
    stop_run({label, " first run"}, 1'b0);
    cm_tb.u_apb.write(REG_LATENCY, 4095);
    latency = 4095;
    wait_calc();
    tof_phase_begin(label);
    tof_start_run({label, " run at L 4095"});
    samples(80);

    // A start, also the stop of slot 1, at the end of the run at L 4095
    start_edge = tof_align(0, tof_ahead(200));
    tof_strobe_at(0, start_edge, 2000.0);
    cycles(400);
    stop_run({label, " run at L 4095"}, 1'b0);
    cm_tb.u_apb.write(REG_LATENCY, 400);
    latency = 400;
    wait_calc();
    tof_start_run({label, " run at L 400"});
    run_edge = tof_op_done;

    // Early in the next run: a start for slot 1, a stop for slot 0 and a pair
    // on slot 2
    stop_edge = tof_align(1, tb_edge + longint'(latency) + 100);
    tof_strobe_at(1, stop_edge, 2000.0);
    tof_strobe_at(0, tof_align(0, stop_edge + 20), 2000.0);
    tof_strobe_at(2, tof_align(2, stop_edge + 40), 2000.0);
    tof_strobe_at(3, tof_align(3, stop_edge + 65), 2000.0);
    tb_note($sformatf("%s: start released at edge %0d, run started at %0d, stop at %0d (%0d edges later)",
                      label, start_edge, run_edge, stop_edge, stop_edge - start_edge));
    if (stop_edge - start_edge > 2048) begin
      tb_error($sformatf("%s: the stop comes %0d edges after the start, too late to test the run start",
                         label, stop_edge - start_edge));
    end
    tof_phase_end(label, stop_edge + 70);
    tof_expect_sum(label, 0, 0);
    tof_expect_sum(label, 1, 0);
    tof_expect_sum(label, 2, 1);
  endtask

  task automatic tof_edges();
    int unsigned dead;
    int unsigned gate;
    longint      spread;
    string       label;
    label = "tof_edges";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    tof_short_pulses();
    enable_channels('1);
    cm_tb.u_apb.write(ch_reg(8, CH_GATE1), 'h8000_1810);
    cm_tb.u_apb.write(ch_reg(10, CH_GATE1), 'h3000_1810);
    cm_tb.u_apb.write(ch_reg(12, CH_GATE1), 'hE000_1810);
    tof_block_begin("model_one_tree.apb", "model_random_T8.apb", 16'hAAAA, 0, 1'b0);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_DEAD_TIME_EFF), dead);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_GATE0), gate);
    spread = 16 * (longint'(gate[28:24]) - 2) + 15 + 16 * longint'(gate[4:0]);
    tof_calibrate('1, 2000.0, label);

    tof_window_phase({label, " T positive"}, 37);
    tof_window_phase({label, " T negative"}, -41);
    tof_same_edge({label, " same edge"}, longint'(dead));
    tof_class_masks({label, " class masks"});
    tof_bound({label, " bound"}, longint'(dead), spread);
    tof_enable_edges({label, " ENABLE edges"});
    tof_traffic_phase({label, " swap and sync"});
    tof_two_runs({label, " two runs"});
    host_stop();
    stop_run(label, 1'b0);
  endtask

  // ==========================================================================
  // Sixteen channels releasing together
  // ==========================================================================
  // T = 1, L = L_min and the shortest gates give a dead time of 10 samples.
  // Every channel takes the same pulses, each 10.25 samples after the last,
  // so all sixteen release on the same edges, mostly one dead time apart,
  // and the quarter-sample steps give back-to-back decisions of different
  // fine fields. Channels 0 and 1 take the smallest gates of all.
  task automatic tof_release_burst();
    int unsigned dead;
    int unsigned widest;
    string       label;
    label = "tof_release_burst";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    tof_short_pulses();
    pg_set(-1, "tau_rise", 0.8);
    enable_channels('1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch < 2) begin
        cm_tb.u_apb.write(ch_reg(ch, CH_GATE0), 'h0101_0100);
        cm_tb.u_apb.write(ch_reg(ch, CH_GATE1), 'h8000_0000);
      end else begin
        cm_tb.u_apb.write(ch_reg(ch, CH_GATE0), 'h0408_0404);
        cm_tb.u_apb.write(ch_reg(ch, CH_GATE1), ((32 + 16 * (ch % 12)) << 24) | 'h0302);
      end
    end
    tof_block_begin("model_one_tree.apb", "", '0, 0, 1'b1);
    widest = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.read_ok(ch_reg(ch, CH_DEAD_TIME_EFF), dead);
      if (dead > widest) widest = dead;
    end
    dead = widest;
    tb_note($sformatf("%s: L %0d, DT %0d samples", label, latency, dead));

    for (int s = 0; s < TOF_SLOTS; s++) begin
      int shift;
      shift = s % 4 == 0 ? 0 : (s % 4 == 1 ? 2 : (s % 4 == 2 ? 4 : 7));
      tof_plan_slot[s]   = tof_slot_word(2 * s, 2 * s + 1, 'hF, 'hF, 1'b1);
      tof_plan_window[s] = tof_window_word(shift == 7 ? -8192 : -(longint'(64) << shift), shift);
    end
    tof_plan_slot[7] = tof_slot_word(15, 2, 'hF, 'hF, 1'b1);
    tof_phase_begin(label);
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < 24; index++) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          fire(ch, 1.0 + index * (real'(dead) + 0.25), 1500.0 + 350.0 * ((ch + index) % 5), 0);
        end
      end
      samples(24 * (int'(dead) + 1) + 200);
    end
    samples(latency / 2 + 100);
    tof_phase_end(label, tb_edge);
    tb_note($sformatf("%s: %0d fine fields compared at the unit's input, %0d back-to-back strobes of one channel with different fields, %0d edges with two or more strobes",
                      label, tof_fine_checked, tof_fine_changes, cm_tb.u_strobes.multi_edges));
    if (tof_fine_checked < 16 * 60) tb_error($sformatf("%s: only %0d fine fields compared", label, tof_fine_checked));
    if (tof_fine_changes < 100) tb_error($sformatf("%s: only %0d back-to-back decisions of different fine fields", label, tof_fine_changes));
    // Sixteen records every ten samples outrun the event ring, so the event
    // queue drops; each drop must be counted
    host_stop();
    stop_run(label, 1'b1);
    tof_deep_queues({label, " deep queues"});
  endtask

  // At L = 1,024 the dead time is 64 samples and a decision waits about 800
  // edges for its release, so every channel has several decisions queued
  // behind the one it releases, and all sixteen release on the same edges
  task automatic tof_deep_queues(input string label);
    int unsigned dead;
    int unsigned widest;
    longint      checked;
    cm_tb.u_apb.write(REG_LATENCY, 1024);
    latency = 1024;
    wait_calc();
    widest = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.read_ok(ch_reg(ch, CH_DEAD_TIME_EFF), dead);
      if (dead > widest) widest = dead;
    end
    dead = widest;
    tb_note($sformatf("%s: L %0d, DT %0d samples", label, latency, dead));
    tof_start_run(label);
    samples(80);
    tof_phase_begin(label);
    checked = tof_fine_checked;
    for (int index = 0; index < 12; index++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        fire(ch, 1.0 + index * (real'(dead) + 0.25), 1500.0 + 350.0 * ((ch + 2 * index) % 5), 0);
      end
    end
    samples(12 * (int'(dead) + 1) + latency / 2 + 200);
    tof_phase_end(label, tb_edge);
    tb_note($sformatf("%s: %0d fine fields compared at the unit's input", label, tof_fine_checked - checked));
    if (tof_fine_checked - checked < 16 * 12) begin
      tb_error($sformatf("%s: only %0d fine fields compared", label, tof_fine_checked - checked));
    end
    stop_run(label, 1'b1);
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================
  // From edge 0: the sweep's TOF_STATUS, refused writes and bins read as 0,
  // all before the sweep ends at edge 136
  task automatic tof_sweep_after_reset(input string label);
    int unsigned value;
    tof_status({label, " reset sweep"}, value);
    tb_reads_checked++;
    if (value != 'h3) tb_error($sformatf("%s: TOF_STATUS 0x%08h in the reset sweep, 0x00000003 expected", label, value));
    tof_cause_expect(1'b0, {label, " reset sweep"});
    tof_write(REG_TOF_CTRL, TOF_ENABLE, 'hF, TOF_REFUSE, {label, ": ENABLE in the reset sweep"});
    tof_cause_expect(1'b1, {label, ": ENABLE in the reset sweep"});
    tof_write(tof_slot_addr(3), tof_slot_word(4, 5, 'hF, 'hF, 1'b1), 'hF, TOF_REFUSE,
              {label, ": TOF_SLOT in the reset sweep"});
    tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_REFUSE, {label, ": CLEAR in the reset sweep"});
    tof_read(tof_bin_addr(2, 17), {label, ": bin in the reset sweep"}, value);
    tof_read(REG_TOF_CTRL, {label, ": TOF_CTRL in the reset sweep"}, value);
    if (tof_op_done >= TOF_SWEEP_EDGES) begin
      tb_error($sformatf("%s: reset sweep checks ran to edge %0d", label, tof_op_done));
    end
    tof_cause_clear();
    tof_wait_idle({label, " reset sweep"});
    tof_read_back({label, " after the reset sweep"});
  endtask

  task automatic tof_reset_values(input string label);
    int unsigned value;
    cm_tb.u_apb.read_expect(REG_VERSION, 'h0006_0000, "VERSION");
    tof_read(REG_TOF_CTRL, {label, " reset value"}, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: TOF_CTRL reads 0x%08h after reset", label, value));
    tof_status({label, " reset value"}, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: TOF_STATUS 0x%08h after the reset sweep", label, value));
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_read(tof_slot_addr(s), {label, " reset value"}, value);
      tb_reads_checked++;
      if (value != tof_slot_reset(s)) begin
        tb_error($sformatf("%s: TOF_SLOT %0d reads 0x%08h after reset, 0x%08h expected", label, s,
                           value, tof_slot_reset(s)));
      end
      tof_read(tof_window_addr(s), {label, " reset value"}, value);
      tb_reads_checked++;
      if (value != 0) tb_error($sformatf("%s: TOF_WINDOW %0d reads 0x%08h after reset", label, s, value));
    end
    tof_compare({label, " reset values"});
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum({label, " reset values"}, s, 0);
  endtask

  // Field rules, read-only words, unmapped and unaligned words, while IDLE
  task automatic tof_idle_refusals(input string label);
    int unsigned value;
    int          unmapped[6] = '{'h0308, 'h0314, 'h031C, 'h0360, 'h03FC, 'h2000};
    int          unaligned[3] = '{'h0302, 'h0325, 'h1002};

    // TOF_CTRL: CLEAR and ENABLE together; no action and unused bits
    tof_refuse(REG_TOF_CTRL, 3, 'hF, 1'b1, {label, ": CLEAR and ENABLE"});
    tof_refuse(REG_TOF_CTRL, 'hFFFF_FFFF, 'hF, 1'b1, {label, ": TOF_CTRL all ones"});
    tof_refuse(REG_TOF_CTRL, 3, 'h1, 1'b1, {label, ": CLEAR and ENABLE, low byte"});
    tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, {label, ": ENABLE 0 while IDLE"});
    tof_write(REG_TOF_CTRL, 'hFFFF_FFFC, 'hF, TOF_ACCEPT, {label, ": TOF_CTRL unused bits"});
    tof_write(REG_TOF_CTRL, TOF_ENABLE, 'h0, TOF_ACCEPT, {label, ": ENABLE without strobes"});
    tof_status({label, ": after writes without an action"}, value);
    if (value != 0) tb_error($sformatf("%s: TOF_STATUS 0x%08h after writes without an action", label, value));

    // TOF_SLOT: START equal to STOP, whole and merged; unused bits
    tof_refuse(tof_slot_addr(0), tof_slot_word(5, 5, 1, 2, 1'b1), 'hF, 1'b1, {label, ": START = STOP"});
    tof_refuse(tof_slot_addr(1), 'h0000_0022, 'h1, 1'b1, {label, ": START = STOP, low byte"});
    tof_refuse(tof_slot_addr(7), 'h0000_00EE, 'hF, 1'b1, {label, ": START = STOP = 14"});
    tof_write(tof_slot_addr(2), 'hFFFE_0045, 'hF, TOF_ACCEPT, {label, ": TOF_SLOT unused bits"});
    tof_write(tof_slot_addr(3), 'h0000_0100, 'h2, TOF_ACCEPT, {label, ": TOF_SLOT class byte"});
    tof_write(tof_slot_addr(4), tof_slot_word(15, 0, 'hF, 'hF, 1'b1), 'hF, TOF_ACCEPT, {label, ": channels 15 and 0"});
    tof_read_back({label, ": slots written"});
    for (int s = 2; s <= 4; s++) tof_write(tof_slot_addr(s), tof_slot_reset(s), 'hF, TOF_ACCEPT, label);

    // TOF_WINDOW: both ends within +-16,384 units
    tof_write(tof_window_addr(0), tof_window_word(-16384, 0), 'hF, TOF_ACCEPT, {label, ": T0 -16384"});
    tof_refuse(tof_window_addr(0), tof_window_word(-16385, 0), 'hF, 1'b1, {label, ": T0 -16385"});
    tof_write(tof_window_addr(0), tof_window_word(16256, 0), 'hF, TOF_ACCEPT, {label, ": end 16384 at W 0"});
    tof_refuse(tof_window_addr(0), tof_window_word(16257, 0), 'hF, 1'b1, {label, ": end 16385 at W 0"});
    tof_write(tof_window_addr(0), tof_window_word(0, 7), 'hF, TOF_ACCEPT, {label, ": end 16384 at W 7"});
    tof_refuse(tof_window_addr(0), tof_window_word(1, 7), 'hF, 1'b1, {label, ": end 16385 at W 7"});
    tof_write(tof_window_addr(0), tof_window_word(-16384, 7), 'hF, TOF_ACCEPT, {label, ": T0 -16384 at W 7"});
    tof_refuse(tof_window_addr(0), tof_window_word(-32768, 0), 'hF, 1'b1, {label, ": T0 -32768"});
    tof_refuse(tof_window_addr(0), tof_window_word(32767, 0), 'hF, 1'b1, {label, ": T0 32767"});
    tof_write(tof_window_addr(0), tof_window_word(16128, 1), 'hF, TOF_ACCEPT, {label, ": end 16384 at W 1"});
    tof_refuse(tof_window_addr(0), tof_window_word(16128, 2), 'hF, 1'b1, {label, ": end 16640 at W 2"});
    tof_write(tof_window_addr(1), 'h0007_0000, 'h4, TOF_ACCEPT, {label, ": W byte"});
    tof_refuse(tof_window_addr(1), 'h0000_0001, 'h1, 1'b1, {label, ": T0 low byte past the end"});
    tof_write(tof_window_addr(1), 'hFFF8_0000 | tof_window_word(-100, 2), 'hF, TOF_ACCEPT, {label, ": TOF_WINDOW unused bits"});
    tof_read_back({label, ": windows written"});
    for (int s = 0; s < 2; s++) tof_write(tof_window_addr(s), 0, 'hF, TOF_ACCEPT, label);

    // Read-only words, the bin window and words around the map
    tof_refuse(REG_TOF_STATUS, 0, 'hF, 1'b0, {label, ": TOF_STATUS write"});
    tof_refuse(tof_bin_addr(0, 0), 1, 'hF, 1'b0, {label, ": bin window write"});
    tof_refuse(tof_bin_addr(7, 127), 'hFFFF_FFFF, 'h8, 1'b0, {label, ": last bin write"});
    tof_read(tof_bin_addr(7, 127), {label, ": last bin"}, value);
    foreach (unmapped[index]) begin
      tof_read(unmapped[index], {label, ": unmapped read"}, value);
      tof_refuse(unmapped[index], 0, 'hF, 1'b0, {label, ": unmapped write"});
    end
    foreach (unaligned[index]) begin
      tof_read(unaligned[index], {label, ": unaligned read"}, value);
      tof_refuse(unaligned[index], 0, 'hF, 1'b0, {label, ": unaligned write"});
    end

    // A clear while IDLE runs its sweep
    tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_ACCEPT, {label, ": CLEAR while IDLE"});
    tof_status({label, ": CLEAR while IDLE"}, value);
    if (value != 'h3) tb_error($sformatf("%s: TOF_STATUS 0x%08h after a clear, CLEARING expected", label, value));
    tof_wait_idle(label);
  endtask

  // The writes that BUSY, DRAINING or CLEARING refuse: CLEAR, ENABLE, a slot,
  // a window, and CLEAR with ENABLE, which is always refused
  localparam int TOF_KINDS = 5;

  function automatic int tof_kind_addr(int kind);
    int addrs[TOF_KINDS] = '{REG_TOF_CTRL, REG_TOF_CTRL, tof_slot_addr(5), tof_window_addr(5), REG_TOF_CTRL};
    return addrs[kind % TOF_KINDS];
  endfunction

  function automatic int unsigned tof_kind_data(int kind);
    case (kind % TOF_KINDS)
      0:       return TOF_CLEAR;
      1:       return TOF_ENABLE;
      2:       return tof_slot_reg[5] ^ 'h0001_0000;
      3:       return tof_window_reg[5] == tof_window_word(-512, 3) ? tof_window_word(0, 2) : tof_window_word(-512, 3);
      default: return TOF_CLEAR | TOF_ENABLE;
    endcase
  endfunction

  // A write of one kind at a planned setup edge. CFG_ERROR must be clear
  // beforehand; what an accepted write starts is run to its end.
  task automatic tof_kind_write(input int kind, input longint setup, input string what);
    int unsigned value;
    tof_write_at(tof_kind_addr(kind), tof_kind_data(kind), setup, TOF_EITHER, what);
    tof_cause_expect(tof_op_error, what);
    if (tof_op_error) tof_cause_clear();
    tof_read(REG_TOF_CTRL, what, value);
    if (kind % TOF_KINDS >= 2 && kind % TOF_KINDS <= 3) tof_read(tof_kind_addr(kind), what, value);
    if (tof_pairing) tof_disable(what);
    tof_wait_idle(what);
  endtask

  // Refusals while PAIRING, with reads of bins and of TOF_STATUS while pairs
  // are formed and while the last ones drain
  task automatic tof_pairing_reads(input string label);
    int unsigned value;
    for (int s = 0; s < TOF_SLOTS; s++) begin
      int shift;
      shift = s % 4 + 4;
      tof_plan_slot[s]   = tof_slot_word(s, (s + 1) % 8, 'hF, 'hF, s != 5);
      tof_plan_window[s] = tof_window_word(-(longint'(64) << shift), shift);
    end
    tof_phase_begin(label);
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 500.0e3);
    for (int kind = 0; kind < TOF_KINDS; kind++) begin
      tof_cause_clear();
      tof_write(tof_kind_addr(kind), tof_kind_data(kind), 'hF, kind == 1 ? TOF_ACCEPT : TOF_REFUSE,
                $sformatf("%s: kind %0d while PAIRING", label, kind));
      tof_cause_expect(kind != 1, $sformatf("%s: kind %0d while PAIRING", label, kind));
      tof_read_back(label);
    end
    tof_cause_clear();
    for (int round = 0; round < 12; round++) begin
      cycles(400);
      for (int index = 0; index < 24; index++) begin
        int s;
        s = prng_range(prng, 0, TOF_SLOTS - 1);
        tof_read(tof_bin_addr(s, prng_range(prng, 40, 90)), {label, ": bin while PAIRING"}, value);
      end
      tof_status(label, value);
    end
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 100);
    tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, label);
    for (int index = 0; index < 6; index++) begin
      tof_read(tof_bin_addr(index, prng_range(prng, 40, 90)), {label, ": bin while DRAINING"}, value);
    end
    tof_compare(label);
  endtask

  // A write of each kind, and a TOF_STATUS read, set up at each edge of the
  // drain from y + 2 to past its end at y + 17
  task automatic tof_drain_refusals(input string label);
    longint off_edge;
    int unsigned value;
    for (int offset = 2; offset <= 20; offset++) begin
      for (int kind = 0; kind <= TOF_KINDS; kind++) begin
        string what;
        what = $sformatf("%s: kind %0d at y + %0d", label, kind, offset);
        tof_cause_clear();
        tof_enable(what);
        if (kind == 0) fire(offset % 8, 1.0, 2000.0, 0);
        cycles(30);
        tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, what);
        off_edge = tof_op_done;
        if (kind == TOF_KINDS) begin
          tof_read_at(REG_TOF_STATUS, off_edge + longint'(offset), what, value);
          tof_wait_idle(what);
        end else begin
          tof_kind_write(kind, off_edge + longint'(offset), what);
        end
      end
    end
    tof_compare(label);
  endtask

  // The same at each edge of a clear sweep, from x + 2 to past its end at x + 137
  task automatic tof_sweep_refusals(input string label);
    longint clear_edge;
    int unsigned value;
    for (int offset = 2; offset <= 140; offset++) begin
      string what;
      what = $sformatf("%s: kind %0d at x + %0d", label, offset % TOF_KINDS, offset);
      tof_cause_clear();
      tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_ACCEPT, what);
      clear_edge = tof_op_done;
      if (offset >= 132 || offset % 16 == 2) begin
        tof_read_at(REG_TOF_STATUS, clear_edge + longint'(offset), {what, " TOF_STATUS"}, value);
        tof_wait_idle(what);
        tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_ACCEPT, what);
        clear_edge = tof_op_done;
      end
      tof_kind_write(offset, clear_edge + longint'(offset), what);
    end
    tof_compare(label);
  endtask

  task automatic tof_registers();
    string label;
    label = "tof_registers";
    tof_active = 1'b1;
    tof_sweep_after_reset(label);
    boot();
    tof_reset_values(label);
    tof_idle_refusals({label, " idle"});
    generator_defaults();
    enable_channels(16'h00FF);
    tof_block_begin("model_one_tree.apb", "", 16'(prng_next(prng)), 0, 1'b0);
    tof_pairing_reads({label, " PAIRING"});
    tof_drain_refusals({label, " DRAINING"});
    tof_sweep_refusals({label, " CLEARING"});
    tb_note($sformatf("%s: writes to the unit's registers %0d refused, %0d accepted, %0d meeting a change of state; %0d bin reads while pairs were formed; states seen 0x%02h",
                      label, tof_outcomes[0], tof_outcomes[1], tof_outcomes[2], tof_busy_reads,
                      tof_states_seen));
    if (tof_states_seen[3:0] != 4'hF) tb_error($sformatf("%s: TOF_STATUS did not show every state (0x%0h)", label, tof_states_seen));
    if (tof_outcomes[2] == 0) tb_error($sformatf("%s: no write met a change of state", label));
    if (tof_busy_reads < 100) tb_error($sformatf("%s: only %0d bin reads while pairs were formed", label, tof_busy_reads));
    stop_run(label, 1'b0);
  endtask

  // ==========================================================================
  // Stored events past the reach
  // ==========================================================================
  // Slow rises with a late CFD level on channel 0 and an early one on
  // channel 1 put channel 1's crossing some tens of units before channel
  // 0's, so a stop on 1 more than 2,048 edges after a start on 0 still lies
  // inside a window ending at +16,384 units, and slot 1 takes the same pair
  // with the roles swapped. Channel 2 then stops exactly the unit's drop age
  // after a start on 0, and a stop on 1 one turn of the 16-bit time after a
  // start on 0 would fall inside slot 3's window if the start were kept.
  task automatic tof_ages();
    longint difference;
    longint reach;
    longint drop;
    longint alias_flight;
    longint start_edge;
    longint stop_edge;
    longint drop_edge;
    longint alias_edge;
    string  label;
    label = "tof_ages";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    pg_set(-1, "tau_rise", 2.0);
    pg_set(-1, "tau_fast", 6.0);
    pg_set(-1, "slow_gamma", 0.0);
    pg_set(-1, "slow_neutron", 0.0);
    enable_channels(16'h0007);
    cm_tb.u_apb.write(ch_reg(0, CH_GATE1), 'hF000_1810);
    cm_tb.u_apb.write(ch_reg(1, CH_GATE1), 'h1000_1810);
    tof_block_begin("model_one_tree.apb", "", 16'hAAAA, 0, 1'b0);
    tof_calibrate(16'h0007, 2000.0, label);
    if (tof_parity(2) != tof_parity(0)) tb_error($sformatf("%s: channels 0 and 2 strobe on edges of different parity", label));

    // Largest age of the stop that keeps T inside the window
    difference = longint'(tof_std_fine[1]) - longint'(tof_std_fine[0]);
    reach      = (TOF_WINDOW_REACH - 1 - difference) / 8;
    if ((reach & 1) != (longint'(tof_parity(1)) ^ longint'(tof_parity(0)))) reach--;
    drop = longint'(TOF_DROP_AGE);
    tb_note($sformatf("%s: fine fields %0d and %0d, stop %0d edges after the start at T %0d units",
                      label, tof_std_fine[0], tof_std_fine[1], reach, 8 * reach + difference));
    if (reach <= TOF_WINDOW_REACH / 8) begin
      tb_error($sformatf("%s: fine fields %0d and %0d are too close for a pair past the reach", label,
                         tof_std_fine[0], tof_std_fine[1]));
    end

    tof_plan_slot   = '{default: tof_slot_word(0, 1, 'hF, 'hF, 1'b0)};
    tof_plan_window = '{default: 0};
    tof_plan_slot[0]   = tof_slot_word(0, 1, 'hF, 'hF, 1'b1);
    tof_plan_window[0] = tof_window_word(0, 7);
    tof_plan_slot[1]   = tof_slot_word(1, 0, 'hF, 'hF, 1'b1);
    tof_plan_window[1] = tof_window_word(-TOF_WINDOW_REACH, 7);
    tof_plan_slot[2]   = tof_slot_word(0, 2, 'hF, 'hF, 1'b1);
    tof_plan_window[2] = tof_window_word(0, 7);
    tof_plan_slot[3]   = tof_slot_word(0, 1, 'hF, 'hF, 1'b1);
    tof_plan_window[3] = tof_window_word(-1024, 4);
    tof_plan_slot[4]   = tof_slot_word(2, 0, 'hF, 'hF, 1'b1);
    tof_plan_window[4] = tof_window_word(-TOF_WINDOW_REACH, 7);
    tof_phase_begin(label);

    // Past the reach, at the drop age, and one turn of the 16-bit time
    start_edge = tof_align(0, tof_ahead(200));
    stop_edge  = start_edge + reach;
    drop_edge  = tof_align(0, stop_edge + 2400);
    alias_edge = tof_align(0, drop_edge + drop + 2400);
    alias_flight = 8 * (tof_align(1, alias_edge + 8192) - alias_edge) + difference;
    tof_strobe_at(0, start_edge, 2000.0);
    tof_strobe_at(1, stop_edge, 2000.0);
    tof_strobe_at(0, drop_edge, 2000.0);
    tof_strobe_at(2, drop_edge + drop, 2000.0);
    tof_strobe_at(0, alias_edge, 2000.0);
    tof_strobe_at(1, tof_align(1, alias_edge + 8192), 2000.0);
    tb_note($sformatf("%s: starts at edges %0d, %0d and %0d; the last stop at T %0d units, %0d in 16 bits",
                      label, start_edge, drop_edge, alias_edge, alias_flight,
                      longint'($signed(16'(alias_flight)))));
    tof_phase_end(label, tof_align(1, alias_edge + 8192));
    tof_expect_sum(label, 0, 1);
    tof_expect_bin(label, 0, 8 * reach + difference, 1);
    tof_expect_sum(label, 1, 1);
    tof_expect_bin(label, 1, -8 * reach - difference, 1);
    for (int s = 2; s <= 4; s++) tof_expect_sum(label, s, 0);
    stop_run(label, 1'b0);
  endtask

  // ==========================================================================
  // Saturation
  // ==========================================================================
  // A bin is brought close to 2^32 - 1 in the block's bin memory and in the
  // model, because 2^32 pairs would take far longer than any run. The unit
  // must be IDLE.
  task automatic tof_preset(input int s, input int bin, input int unsigned value);
    @(posedge cm_tb.clk);
    #(AT_HOST);
`ifndef GATE_LEVEL
    /* verilator lint_off WIDTH */
    case (s)
      0: cm_tb.u_dut.u_tof.g_slot[0].u_slot.u_bins.u_ram.memory_q[bin] = value;
      1: cm_tb.u_dut.u_tof.g_slot[1].u_slot.u_bins.u_ram.memory_q[bin] = value;
      2: cm_tb.u_dut.u_tof.g_slot[2].u_slot.u_bins.u_ram.memory_q[bin] = value;
      3: cm_tb.u_dut.u_tof.g_slot[3].u_slot.u_bins.u_ram.memory_q[bin] = value;
      4: cm_tb.u_dut.u_tof.g_slot[4].u_slot.u_bins.u_ram.memory_q[bin] = value;
      5: cm_tb.u_dut.u_tof.g_slot[5].u_slot.u_bins.u_ram.memory_q[bin] = value;
      6: cm_tb.u_dut.u_tof.g_slot[6].u_slot.u_bins.u_ram.memory_q[bin] = value;
      default: cm_tb.u_dut.u_tof.g_slot[7].u_slot.u_bins.u_ram.memory_q[bin] = value;
    endcase
    /* verilator lint_on WIDTH */
`else
    tb_error("time-of-flight presets need the RTL");
`endif
    cm_tof_preset(s, bin, value);
  endtask

  // One pair on every slot with channel 0 as start and 1 as stop: start at
  // `edge_k`, stop on the next edge
  task automatic tof_saturation_shot(input longint edge_k);
    tof_strobe_at(0, edge_k, 2000.0);
    tof_strobe_at(1, edge_k + 1, 2000.0);
  endtask

  task automatic tof_saturation();
    int unsigned dead;
    int unsigned value;
    longint      flight;
    longint      edge_k;
    string       label;
    label = "tof_saturation";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    tof_short_pulses();
    enable_channels(16'h000F);
    tof_block_begin("model_one_tree.apb", "", 16'hAAAA, 0, 1'b0);
    cm_tb.u_apb.read_ok(ch_reg(0, CH_DEAD_TIME_EFF), dead);
    tof_calibrate(16'h000F, 2000.0, label);
    flight = 8 + (longint'(tof_std_fine[1]) - longint'(tof_std_fine[0]));

    // Slots 0 to 3 bin the pair in bin 64; slot 3's bin 127 is full and never hit
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_plan_slot[s]   = tof_slot_word(0, 1, 'hF, 'hF, s < 4);
      tof_plan_window[s] = tof_window_word(flight - 64, 0);
    end
    tof_clear(label);
    for (int s = 0; s < TOF_SLOTS; s++) tof_set_slot(s, tof_plan_slot[s], tof_plan_window[s], label);
    tof_own_valid = 1'b0;
    tof_preset(0, 64, TOF_FULL - 2);
    tof_preset(1, 64, TOF_FULL - 7);
    tof_preset(3, 127, TOF_FULL);
    tof_compare({label, " presets"});
    tof_expect_bin(label, 0, flight, longint'(TOF_FULL) - 2);
    tof_expect_bin(label, 3, flight + 63, longint'(TOF_FULL));

    // Two pairs bring slot 0 exactly to 2^32 - 1, which is no saturation
    tof_enable(label);
    edge_k = tof_align(0, tof_ahead(200));
    tof_saturation_shot(edge_k);
    tof_saturation_shot(edge_k + 2 * dead);
    tof_wait_strobes(edge_k + 2 * dead + TOF_SATURATE_EDGES + 8);
    tof_status(label, value);
    if (value[TOF_ST_SATURATED]) tb_error($sformatf("%s: SATURATED set by a bin that reached 2^32 - 1 exactly", label));

    // The third passes it: SATURATED is clear before its stop and set 8
    // edges after
    edge_k = tof_align(0, tof_ahead(200));
    tof_saturation_shot(edge_k);
    tof_read_at(REG_TOF_STATUS, edge_k - 8, {label, " before the third pair"}, value);
    if (tof_op_done >= edge_k + 1) tb_error($sformatf("%s: status read ran to edge %0d", label, tof_op_done));
    if (value[TOF_ST_SATURATED]) tb_error($sformatf("%s: SATURATED set before the pair that passes 2^32 - 1", label));
    tof_read_at(REG_TOF_STATUS, edge_k + 1 + TOF_SATURATE_EDGES, {label, " after the third pair"}, value);
    if (!value[TOF_ST_SATURATED]) begin
      tb_error($sformatf("%s: SATURATED clear in TOF_STATUS read from edge %0d, 8 edges after the stop at %0d",
                         label, tof_op_setup, edge_k + 1));
    end
    edge_k = tof_align(0, tof_ahead(200));
    for (int index = 0; index < 5; index++) tof_saturation_shot(edge_k + 2 * longint'(dead) * index);
    tof_phase_end(label, edge_k + 2 * longint'(dead) * 4 + 1);
    tof_status(label, value);
    if (!value[TOF_ST_SATURATED]) tb_error($sformatf("%s: SATURATED clear at the end", label));
    tof_expect_bin(label, 0, flight, longint'(TOF_FULL));
    tof_expect_bin(label, 1, flight, longint'(TOF_FULL));
    tof_expect_bin(label, 2, flight, 8);
    tof_expect_bin(label, 3, flight, 8);
    tof_expect_bin(label, 3, flight + 63, longint'(TOF_FULL));
    tb_note($sformatf("%s: slot 0 bin 64 0x%08h, slot 1 0x%08h, slot 2 %0d, slot 3 bin 127 0x%08h",
                      label, tof_last[0][64], tof_last[1][64], tof_last[2][64], tof_last[3][127]));

    // A clear zeroes every bin and SATURATED, and counting starts again
    tof_clear({label, " clear"});
    tof_status({label, " clear"}, value);
    if (value != 0) tb_error($sformatf("%s: TOF_STATUS 0x%08h after a clear", label, value));
    tof_own_valid = 1'b1;
    tof_own_clear();
    tof_compare({label, " cleared"});
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum({label, " cleared"}, s, 0);
    tof_enable(label);
    edge_k = tof_align(0, tof_ahead(200));
    tof_saturation_shot(edge_k);
    tof_saturation_shot(edge_k + 2 * dead);
    tof_phase_end({label, " after the clear"}, edge_k + 2 * dead + 1);
    for (int s = 0; s < 4; s++) tof_expect_bin({label, " after the clear"}, s, flight, 2);
    host_stop();
    stop_run(label, 1'b0);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Pairing turned on as soon as the reset sweep ends, before the block is
  // idle, then random pulses on channels 0 to 7
  task automatic tof_reset_pairing(input string label);
    tof_wait_idle(label);
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_set_slot(s, tof_slot_word(s, (s + 3) % 8, 'hF, 'hF, s < 6),
                   tof_window_word(-1024 << (s % 3), 4 + s % 3), label);
    end
    tof_enable(label);
    tb_note($sformatf("%s: pairing from edge %0d", label, tof_pair_first));
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h00FF);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 40, 40, 20);
    tof_start_run(label);
    host_start(6000);
    samples(80);
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 400.0e3);
    cycles(20000);
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 300);
    host_stop();
    stop_run(label, 1'b0);
    tof_disable(label);
    tof_compare(label);
  endtask

  task automatic tof_reset();
    int unsigned value;
    string       label;
    label = "tof_reset";
    tof_active = 1'b1;

    // From the start state of the simulator
    tof_sweep_after_reset({label, " first"});
    tof_reset_pairing({label, " pairing after the first reset"});

    // Reset under traffic while PAIRING
    tof_clear(label);
    tof_enable(label);
    tof_start_run(label);
    for (int ch = 0; ch < 4; ch++) pg_set(ch, "rate_cps", 2.0e6);
    cycles(6000);
    while (cm_tb.u_axi.beat == 0) @(posedge cm_tb.clk);
    tb_note($sformatf("%s: reset at edge %0d while PAIRING, with %0d bursts accepted, beat %0d", label,
                      tb_edge, cm_tb.u_axi.bursts, cm_tb.u_axi.beat));
    cm_tb.u_adc.drive_in_reset = 1'b1;
    cm_tb.apply_reset(40);
    cm_tb.u_adc.drive_in_reset = 1'b0;
    pg_set(-1, "rate_cps", 0.0);
    tof_sweep_after_reset({label, " under traffic"});
    tof_read(REG_TOF_CTRL, {label, " after the reset"}, value);
    if (value != 0) tb_error($sformatf("%s: TOF_CTRL 0x%08h after a reset while PAIRING", label, value));
    tof_compare({label, " after the reset"});
    for (int s = 0; s < TOF_SLOTS; s++) tof_expect_sum({label, " after the reset"}, s, 0);
    tof_reset_pairing({label, " pairing after the reset under traffic"});
  endtask

  // ==========================================================================
  // Sustained rate with flight pairs
  // ==========================================================================
  // Sixteen channels of 1 Mcps on the trained model. Channels 0 to 7 take
  // 700 kcps of flight pairs, one flight pair for each of slots 0 to 3, and
  // 300 kcps of Poisson pulses of their own; slots 4 to 7 pair the Poisson
  // pulses of channels 8 to 15. Every record goes to the event ring, and the
  // testbench bins the records' CFD times itself.
  localparam int TOF_FLIGHT_SLOTS = 4;

  real tof_flight_mean [TOF_FLIGHT_SLOTS] = '{12.0, 5.5, -3.0, 30.0};
  int  tof_flight_kind [TOF_FLIGHT_SLOTS] = '{0, 1, 0, 1};
  real tof_flight_sigma = 0.2;
  real tof_flight_rate  = 700.0e3;

  // Events from the ring's records: c = 8 x time base + q, released at the
  // trigger's port edge plus L. TS counts edges, as no sync load is made.
  function automatic void tof_events_from_ring();
    tof_events.delete();
    foreach (cm_tb.u_ring.kept[index]) begin
      logic [63:0] word0;
      logic [63:0] word1;
      longint      base;
      longint      offset;
      tof_event_t  item;
      int          place;
      word0  = cm_tb.u_ring.kept[index][0];
      word1  = cm_tb.u_ring.kept[index][1];
      base   = longint'(word1[51:4]);
      offset = (base - longint'(word0[60:48])) & 8191;
      if (offset >= 4096) offset -= 8192;
      item.edge_k   = base - offset + longint'(latency);
      item.channel  = int'(word0[3:0]);
      item.class_id = int'(word0[5:4]);
      item.time_c   = 8 * base + longint'(word1[3:0]);
      place = tof_events.size();
      while (place > 0 && tof_events[place-1].edge_k > item.edge_k) place--;
      tof_events.insert(place, item);
    end
  endfunction

  // Centroid and width of the peak of one slot, background taken from the
  // bins far from it
  task automatic tof_peak(input int s, input real truth, input string label);
    longint t0;
    longint width;
    int     top;
    real    floor_sum;
    int     floor_bins;
    real    floor_level;
    real    weight;
    real    first;
    real    second;
    real    centroid;
    real    spread;
    t0    = longint'($signed(tof_window_reg[s][15:0]));
    width = longint'(1) << tof_window_reg[s][18:16];
    top   = 0;
    for (int bin = 1; bin < TOF_BINS; bin++) if (tof_last[s][bin] > tof_last[s][top]) top = bin;
    floor_sum  = 0.0;
    floor_bins = 0;
    for (int bin = 0; bin < TOF_BINS; bin++) begin
      if (bin < top - 24 || bin > top + 24) begin
        floor_sum += real'(tof_last[s][bin]);
        floor_bins++;
      end
    end
    floor_level = floor_bins == 0 ? 0.0 : floor_sum / real'(floor_bins);
    weight = 0.0;
    first  = 0.0;
    second = 0.0;
    for (int bin = top - 8; bin <= top + 8; bin++) begin
      real center;
      real net;
      if (bin < 0 || bin >= TOF_BINS) continue;
      center = real'(t0) + (real'(bin) + 0.5) * real'(width);
      net    = real'(tof_last[s][bin]) - floor_level;
      weight += net;
      first  += net * center;
      second += net * center * center;
    end
    centroid = weight > 0.0 ? first / weight : 0.0;
    spread   = weight > 0.0 ? second / weight - centroid * centroid : 0.0;
    spread   = spread > 0.0 ? $sqrt(spread) : 0.0;
    $display("TOF %s slot %0d peak: %0.1f pairs over a floor of %0.2f a bin, centroid %0.2f units (%0.3f cycles), width %0.2f units rms; flight time %0.2f units (%0.3f cycles), difference %0.2f cycles",
             label, s, weight, floor_level, centroid, centroid / 8.0, spread, truth, truth / 8.0,
             (centroid - truth) / 8.0);
    if (weight < 5.0) tb_error($sformatf("%s: slot %0d peak holds %0.1f pairs", label, s, weight));
    if (centroid - truth > 4.0 || truth - centroid > 4.0) begin
      tb_error($sformatf("%s: slot %0d centroid %0.2f units, %0.2f cycles from the flight time %0.2f units",
                         label, s, centroid, (centroid - truth) / 8.0, truth));
    end
  endtask

  task automatic tof_sustained(input int microseconds);
    real    start;
    real    flight;
    real    sums[TOF_FLIGHT_SLOTS];
    int     drawn[TOF_FLIGHT_SLOTS];
    int     starts;
    int     stops;
    string  label;
    label = "tof_sustained";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    enable_channels('1);
    tof_collect = 1'b0;
    cm_tb.u_ring.keep = 1'b1;
    for (int s = 0; s < TOF_SLOTS; s++) begin
      if (s < TOF_FLIGHT_SLOTS) begin
        // Slot 0 takes the reset masks, gamma starts and neutron stops; the
        // others take both classes but pile-up and saturated
        tof_plan_slot[s] = tof_slot_word(2 * s, 2 * s + 1, s == 0 ? 1 : 3, s == 0 ? 2 : 3, 1'b1);
        tof_plan_window[s] = tof_window_word(longint'(tof_flight_mean[s] * 16.0) - 256, 2);
      end else begin
        tof_plan_slot[s]   = tof_slot_word(2 * s, 2 * s + 1, 'hF, 'hF, 1'b1);
        tof_plan_window[s] = tof_window_word(-2048, 5);
      end
    end
    tof_phase_begin(label);
    tof_block_begin("model_trained.apb", "", 16'(prng_next(prng)), 10000, 1'b0);
    for (int k = 0; k < TOF_FLIGHT_SLOTS; k++) begin
      pg_flight_set(k, "kind", real'(tof_flight_kind[k]));
      pg_flight_set(k, "flight_mean", tof_flight_mean[k]);
      pg_flight_set(k, "flight_sigma", tof_flight_sigma);
      pg_flight_set(k, "amp_min", 800.0);
      pg_flight_set(k, "rate_cps", tof_flight_rate);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pg_set(ch, "rate_cps", ch < 8 ? 1.0e6 - tof_flight_rate : 1.0e6);
    cycles(int'(longint'(microseconds) * 53333 / 100));
    pg_set(-1, "rate_cps", 0.0);
    pg_flight_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 400);
    host_stop();
    stop_run(label, 1'b0);
    tof_events_from_ring();
    tb_note($sformatf("%s: %0d records from the event ring", label, tof_events.size()));
    tof_disable(label);
    tof_compare(label);
    cm_tb.u_ring.keep = 1'b0;
    tof_collect       = 1'b1;

    // Flight pairs drawn, and their mean flight time in units
    foreach (sums[k]) begin
      sums[k]  = 0.0;
      drawn[k] = 0;
    end
    for (int index = 0; index < pg_flight_count(); index++) begin
      int k;
      k = pg_flight_truth(index, start, flight);
      if (k >= 0 && k < TOF_FLIGHT_SLOTS) begin
        void'(pg_flight_route(index, starts, stops));
        sums[k] += flight;
        drawn[k]++;
      end
    end
    // The expected T is the flight time on the two channels' sample edges,
    // which lie one edge apart where the channels take different phases
    for (int k = 0; k < TOF_FLIGHT_SLOTS; k++) begin
      $display("TOF %s flight pair %0d: kind %0d, %0d pairs drawn, mean %0.3f samples (%0.3f set), %0d pairs in slot %0d's window",
               label, k, tof_flight_kind[k], drawn[k], drawn[k] == 0 ? 0.0 : sums[k] / real'(drawn[k]),
               tof_flight_mean[k], tof_own_count[k], k);
      tof_peak(k, 16.0 * tof_flight_mean[k] + 8.0 * real'(cm_tb.u_adc.first_edge[2 * k + 1]
                                                         - cm_tb.u_adc.first_edge[2 * k]), label);
    end
  endtask
