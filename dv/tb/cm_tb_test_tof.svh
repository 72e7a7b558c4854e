// ============================================================================
// cm_tb_test_tof.svh : time-of-flight state, strobe monitor and pairing rule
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
