// ============================================================================
// cm_tb_cover_tof.sv : test plan cover points of the time of flight
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_cover_tof
  import cm_pkg::*;
  import cm_tb_pkg::*;
();

  // Pairs are formed here from the strobes at the block's ports, the model's
  // fine fields and the slot settings accepted over APB, and the unit's state
  // follows from the accepted writes. Queue depths of the release stage come
  // from the decisions at its input, a net inside cm_top that a netlist does
  // not keep, so the gate-level build has none of these points.
`ifndef GATE_LEVEL
  // Pair and unit events of cg_tof
  localparam int TOF_COVER_SAME_EDGE     = 0;
  localparam int TOF_COVER_AT_START      = 1;
  localparam int TOF_COVER_BELOW_START   = 2;
  localparam int TOF_COVER_AT_END        = 3;
  localparam int TOF_COVER_PAST_END      = 4;
  localparam int TOF_COVER_BOUND_UPPER   = 5;
  localparam int TOF_COVER_BOUND_LOWER   = 6;
  localparam int TOF_COVER_BEYOND_BOUND  = 7;
  localparam int TOF_COVER_PAST_REACH    = 8;
  localparam int TOF_COVER_AT_DROP_AGE   = 9;
  localparam int TOF_COVER_ALIASED       = 10;
  localparam int TOF_COVER_REFILLS       = 11;
  localparam int TOF_COVER_SATURATED     = 12;
  localparam int TOF_COVER_ENABLE_AT     = 13;
  localparam int TOF_COVER_ENABLE_AFTER  = 14;
  localparam int TOF_COVER_DISABLE_AT    = 15;
  localparam int TOF_COVER_DISABLE_AFTER = 16;

  // A refusal is coded as 3 x kind + state
  localparam int TOF_KIND_CLEAR  = 0;
  localparam int TOF_KIND_ENABLE = 1;
  localparam int TOF_KIND_SLOT   = 2;
  localparam int TOF_KIND_WINDOW = 3;
  localparam int TOF_IN_CLEARING = 0;
  localparam int TOF_IN_PAIRING  = 1;
  localparam int TOF_IN_DRAINING = 2;
  localparam int TOF_IN_IDLE     = 3;

  localparam int TOF_CTRL_ADDR   = 'h300;
  localparam int TOF_STATUS_ADDR = 'h304;
  localparam int TOF_SLOT_ADDR   = 'h320;
  localparam int TOF_SLOT_STRIDE = 8;
  localparam int TOF_SATURATED   = 8;

  localparam int unsigned TOF_SLOT_FIELDS   = 'h0001_FFFF;
  localparam int unsigned TOF_WINDOW_FIELDS = 'h0007_FFFF;

  // Edges whose state a refused write is judged against, and the reach of a
  // window in edges
  localparam longint TOF_HISTORY     = 128;
  localparam longint TOF_REACH_EDGES = longint'(TOF_REACH) / 8;
  localparam longint TOF_FOREVER     = longint'(1) << 62;

  // Pair events, and the refusals made only because the unit is busy, each
  // in the one state that every edge of its transfer shows; -1 samples
  // neither
  covergroup cg_tof with function sample (int kind, int refusal);
    cp_kind: coverpoint kind {
      bins same_edge_pair      = {TOF_COVER_SAME_EDGE};
      bins at_window_start     = {TOF_COVER_AT_START};
      bins below_window_start  = {TOF_COVER_BELOW_START};
      bins at_window_end       = {TOF_COVER_AT_END};
      bins past_window_end     = {TOF_COVER_PAST_END};
      bins bound_upper         = {TOF_COVER_BOUND_UPPER};
      bins bound_lower         = {TOF_COVER_BOUND_LOWER};
      bins beyond_bound_skip   = {TOF_COVER_BEYOND_BOUND};
      bins counted_past_reach  = {TOF_COVER_PAST_REACH};
      bins partner_at_drop_age = {TOF_COVER_AT_DROP_AGE};
      bins aliased_past_drop   = {TOF_COVER_ALIASED};
      bins sixteen_refills     = {TOF_COVER_REFILLS};
      bins saturated_flag      = {TOF_COVER_SATURATED};
      bins enable_at_write     = {TOF_COVER_ENABLE_AT};
      bins enable_after_write  = {TOF_COVER_ENABLE_AFTER};
      bins disable_at_write    = {TOF_COVER_DISABLE_AT};
      bins disable_after_write = {TOF_COVER_DISABLE_AFTER};
    }
    cp_refusal: coverpoint refusal {
      bins clear_in_clearing  = {3 * TOF_KIND_CLEAR + TOF_IN_CLEARING};
      bins clear_in_pairing   = {3 * TOF_KIND_CLEAR + TOF_IN_PAIRING};
      bins clear_in_draining  = {3 * TOF_KIND_CLEAR + TOF_IN_DRAINING};
      bins enable_in_clearing = {3 * TOF_KIND_ENABLE + TOF_IN_CLEARING};
      bins enable_in_draining = {3 * TOF_KIND_ENABLE + TOF_IN_DRAINING};
      bins slot_in_clearing   = {3 * TOF_KIND_SLOT + TOF_IN_CLEARING};
      bins slot_in_pairing    = {3 * TOF_KIND_SLOT + TOF_IN_PAIRING};
      bins slot_in_draining   = {3 * TOF_KIND_SLOT + TOF_IN_DRAINING};
      bins window_in_clearing = {3 * TOF_KIND_WINDOW + TOF_IN_CLEARING};
      bins window_in_pairing  = {3 * TOF_KIND_WINDOW + TOF_IN_PAIRING};
      bins window_in_draining = {3 * TOF_KIND_WINDOW + TOF_IN_DRAINING};
    }
  endgroup

  cg_tof u_tof = new;

  // Bus, strobes and decisions as sampled at each edge
  logic                    tof_setup_q;
  logic                    tof_done_q;
  logic                    tof_write_q;
  logic [  APB_ADDR_W-1:0] tof_addr_q;
  logic [  APB_DATA_W-1:0] tof_wdata_q;
  logic [APB_DATA_W/8-1:0] tof_strb_q;
  logic [  APB_DATA_W-1:0] tof_rdata_q;
  logic                    tof_error_q;
  logic [NUM_CHANNELS-1:0] tof_strobe_q[NUM_CLASSES];
  decision_t               tof_decision_q;

  always @(posedge cm_tb.clk) begin
    tof_setup_q                   <= cm_tb.psel === 1'b1 && cm_tb.penable !== 1'b1;
    tof_done_q                    <= cm_tb.psel === 1'b1 && cm_tb.penable === 1'b1 && cm_tb.pready === 1'b1;
    tof_write_q                   <= cm_tb.pwrite;
    tof_addr_q                    <= cm_tb.paddr;
    tof_wdata_q                   <= cm_tb.pwdata;
    tof_strb_q                    <= cm_tb.pstrb;
    tof_rdata_q                   <= cm_tb.prdata;
    tof_error_q                   <= cm_tb.pslverr;
    tof_strobe_q[CLASS_GAMMA]     <= cm_tb.decision_gamma;
    tof_strobe_q[CLASS_NEUTRON]   <= cm_tb.decision_neutron;
    tof_strobe_q[CLASS_PILEUP]    <= cm_tb.decision_pileup;
    tof_strobe_q[CLASS_SATURATED] <= cm_tb.decision_saturated;
    tof_decision_q                <= cm_tb.u_dut.u_rel.tree_rel_decision_i;
  end

  // Settings accepted over APB
  int unsigned tof_slot_reg   [TOF_SLOTS];
  int unsigned tof_window_reg [TOF_SLOTS];
  int unsigned tof_dead_time  [NUM_CHANNELS];
  int unsigned tof_long       [NUM_CHANNELS];
  int unsigned tof_pre        [NUM_CHANNELS];
  int unsigned tof_peak_window[NUM_CHANNELS];
  int unsigned tof_tree_max;
  int unsigned tof_latency;

  // Unit states
  longint      tof_clear_last;
  longint      tof_pair_first;
  longint      tof_pair_last;
  longint      tof_drain_last;
  int          tof_states[TOF_HISTORY];
  longint      tof_setup_edge;
  longint      tof_enable_due;
  longint      tof_disable_due;

  // Latest and second latest stored event of each role and slot
  typedef struct {
    bit     valid;
    longint edge_k;
    longint time_c;
    bit     earlier_valid;
    longint earlier_time;
  } tof_stored_t;

  tof_stored_t tof_start[TOF_SLOTS];
  tof_stored_t tof_stop [TOF_SLOTS];

  // Presentation edges of the decisions queued on each channel
  longint      tof_queued[NUM_CHANNELS][$];

  function automatic void tof_forget();
    foreach (tof_start[s]) begin
      tof_start[s] = '{valid: 1'b0, edge_k: 0, time_c: 0, earlier_valid: 1'b0, earlier_time: 0};
      tof_stop[s]  = '{valid: 1'b0, edge_k: 0, time_c: 0, earlier_valid: 1'b0, earlier_time: 0};
    end
  endfunction

  function automatic void tof_cover_reset();
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_slot_reg[s]   = 'h0000_2110 + 'h22 * s;
      tof_window_reg[s] = 0;
    end
    tof_dead_time   = '{default: 0};
    tof_long        = '{default: 64};
    tof_pre         = '{default: 8};
    tof_peak_window = '{default: 8};
    tof_tree_max    = 1;
    tof_latency     = 1024;
    tof_clear_last  = longint'(TOF_SWEEP) - 1;
    tof_pair_first  = -1;
    tof_pair_last   = -1;
    tof_drain_last  = -1;
    tof_states      = '{default: TOF_IN_IDLE};
    tof_setup_edge  = -1;
    tof_enable_due  = -1;
    tof_disable_due = -1;
    tof_forget();
    foreach (tof_queued[ch]) tof_queued[ch].delete();
  endfunction

  function automatic int tof_state_at(longint edge_k);
    if (edge_k <= tof_clear_last) return TOF_IN_CLEARING;
    if (tof_pair_first >= 0 && edge_k >= tof_pair_first && edge_k <= tof_pair_last) return TOF_IN_PAIRING;
    if (edge_k <= tof_drain_last) return TOF_IN_DRAINING;
    return TOF_IN_IDLE;
  endfunction

  function automatic logic [31:0] tof_merge(logic [31:0] current, logic [31:0] data,
                                            logic [3:0] strobes);
    logic [31:0] merged;
    merged = current;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobes[lane]) merged[8*lane+:8] = data[8*lane+:8];
    end
    return merged;
  endfunction

  // Effective dead time
  function automatic longint tof_dead(int ch);
    longint wait_bound;
    longint dead;
    wait_bound = 15 * longint'(tof_tree_max) + (tof_tree_max > 2 ? longint'(tof_tree_max) - 1 : 1);
    dead       = longint'(tof_dead_time[ch]);
    if (longint'(tof_long[ch]) > dead) dead = longint'(tof_long[ch]);
    if ((wait_bound + 2) / 2 > dead) dead = (wait_bound + 2) / 2;
    if ((longint'(tof_latency) + 15) / 16 > dead) dead = (longint'(tof_latency) + 15) / 16;
    return dead;
  endfunction

  // E of the exactly-once rule
  function automatic longint tof_bound(int start_channel, int stop_channel);
    longint dead;
    longint peak_window;
    longint pre;
    longint spread;
    dead        = tof_dead(start_channel);
    peak_window = longint'(tof_peak_window[start_channel]);
    pre         = longint'(tof_pre[start_channel]);
    if (tof_dead(stop_channel) < dead) dead = tof_dead(stop_channel);
    if (longint'(tof_peak_window[stop_channel]) > peak_window) peak_window = longint'(tof_peak_window[stop_channel]);
    if (longint'(tof_pre[stop_channel]) > pre) pre = longint'(tof_pre[stop_channel]);
    spread = 16 * (peak_window - 2) + 15;
    if (spread < 0) spread = 0;
    spread += 16 * pre;
    return 8 * (2 * dead - 1) - spread;
  endfunction

  function automatic bit tof_in_window(int s, longint flight);
    longint low;
    longint width;
    low   = longint'($signed(tof_window_reg[s][15:0]));
    width = longint'(1) << tof_window_reg[s][18:16];
    return flight >= low && flight < low + longint'(TOF_BINS) * width;
  endfunction

  // A pair of slot s formed at an edge, its partner `age` edges older
  function automatic void tof_pair(int s, longint flight, longint age, bit same_edge);
    longint low;
    longint high;
    longint bound;
    low   = longint'($signed(tof_window_reg[s][15:0]));
    high  = low + longint'(TOF_BINS) * (longint'(1) << tof_window_reg[s][18:16]);
    bound = tof_bound(int'(tof_slot_reg[s][3:0]), int'(tof_slot_reg[s][7:4]));
    if (tof_in_window(s, flight)) begin
      if (same_edge) u_tof.sample(TOF_COVER_SAME_EDGE, -1);
      if (flight == low) u_tof.sample(TOF_COVER_AT_START, -1);
      if (flight == high - 1) u_tof.sample(TOF_COVER_AT_END, -1);
      if (bound > 0 && high == bound && flight >= high - 16) u_tof.sample(TOF_COVER_BOUND_UPPER, -1);
      if (bound > 0 && low == 1 - bound && flight < low + 16) u_tof.sample(TOF_COVER_BOUND_LOWER, -1);
      if (age > TOF_REACH_EDGES) u_tof.sample(TOF_COVER_PAST_REACH, -1);
    end else begin
      if (flight == low - 1) u_tof.sample(TOF_COVER_BELOW_START, -1);
      if (flight == high) u_tof.sample(TOF_COVER_PAST_END, -1);
    end

    // Partners at and past the drop age. Past it, a pair counts as aliased
    // when its 16-bit difference would fall inside the window had the unit
    // kept the partner.
    if (age == longint'(TOF_DROP_AGE)) u_tof.sample(TOF_COVER_AT_DROP_AGE, -1);
    if (age >= longint'(TOF_DROP_AGE) && tof_in_window(s, longint'($signed(16'(flight))))) begin
      u_tof.sample(TOF_COVER_ALIASED, -1);
    end
  endfunction

  function automatic void tof_store(ref tof_stored_t stored, input longint edge_k, input longint time_c);
    stored.earlier_valid = stored.valid;
    stored.earlier_time  = stored.time_c;
    stored.valid         = 1'b1;
    stored.edge_k        = edge_k;
    stored.time_c        = time_c;
  endfunction

  function automatic logic [NUM_CLASSES-1:0] tof_classes(int ch);
    logic [NUM_CLASSES-1:0] classes;
    for (int c = 0; c < NUM_CLASSES; c++) classes[c] = tof_strobe_q[c][ch] === 1'b1;
    return classes;
  endfunction

  // A strobe at this edge that an enabled slot takes as an event
  function automatic bit tof_slot_strobe();
    for (int s = 0; s < TOF_SLOTS; s++) begin
      if (!tof_slot_reg[s][16]) continue;
      if ((tof_classes(int'(tof_slot_reg[s][3:0])) & tof_slot_reg[s][11:8]) != '0) return 1'b1;
      if ((tof_classes(int'(tof_slot_reg[s][7:4])) & tof_slot_reg[s][15:12]) != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Events of every enabled slot at an edge with pairing on
  function automatic void tof_pair_edge(longint edge_k);
    for (int s = 0; s < TOF_SLOTS; s++) begin
      int     start_channel;
      int     stop_channel;
      bit     start_now;
      bit     stop_now;
      int     fine;
      longint start_time;
      longint stop_time;
      if (!tof_slot_reg[s][16]) continue;
      start_channel = int'(tof_slot_reg[s][3:0]);
      stop_channel  = int'(tof_slot_reg[s][7:4]);
      start_now     = (tof_classes(start_channel) & tof_slot_reg[s][11:8]) != '0;
      stop_now      = (tof_classes(stop_channel) & tof_slot_reg[s][15:12]) != '0;
      void'(cm_model_strobe_fine(start_channel, edge_k, fine));
      start_time = 8 * edge_k + longint'(fine);
      void'(cm_model_strobe_fine(stop_channel, edge_k, fine));
      stop_time = 8 * edge_k + longint'(fine);

      // A lone event pairs with the latest of the other role; the one before
      // that would have paired but for the event between them
      if (start_now && stop_now) begin
        tof_pair(s, stop_time - start_time, 0, 1'b1);
      end else if (start_now && tof_stop[s].valid) begin
        tof_pair(s, tof_stop[s].time_c - start_time, edge_k - tof_stop[s].edge_k, 1'b0);
        if (tof_stop[s].earlier_valid && tof_in_window(s, tof_stop[s].earlier_time - start_time)) begin
          u_tof.sample(TOF_COVER_BEYOND_BOUND, -1);
        end
      end else if (stop_now && tof_start[s].valid) begin
        tof_pair(s, stop_time - tof_start[s].time_c, edge_k - tof_start[s].edge_k, 1'b0);
        if (tof_start[s].earlier_valid && tof_in_window(s, stop_time - tof_start[s].earlier_time)) begin
          u_tof.sample(TOF_COVER_BEYOND_BOUND, -1);
        end
      end
      if (start_now) tof_store(tof_start[s], edge_k, start_time);
      if (stop_now) tof_store(tof_stop[s], edge_k, stop_time);
    end
  endfunction

  // Sixteen releases at one edge, each with two more decisions queued behind
  // it. Only decisions presented three or more edges before count as
  // queued, whatever the edge at which the release stage takes them.
  function automatic void tof_releases(longint edge_k);
    bit all_refill;
    all_refill = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int behind;
      if (tof_classes(ch) == '0) begin
        all_refill = 1'b0;
        continue;
      end
      behind = 0;
      for (int index = 1; index < tof_queued[ch].size(); index++) begin
        if (tof_queued[ch][index] <= edge_k - 3) behind++;
      end
      if (tof_queued[ch].size() == 0 || behind < 2) all_refill = 1'b0;
      if (tof_queued[ch].size() > 0) void'(tof_queued[ch].pop_front());
    end
    if (all_refill) u_tof.sample(TOF_COVER_REFILLS, -1);
  endfunction

  // Late decisions are dropped, never queued
  function automatic void tof_present(longint edge_k);
    logic [STAMP_W-1:0] lead;
    if (tof_decision_q.valid !== 1'b1) return;
    lead = tof_decision_q.pulse.stamp + STAMP_W'(tof_latency) - STAMP_W'(edge_k);
    if (lead >= STAMP_W'(RELEASE_SETUP) && lead <= STAMP_W'(4095)) begin
      tof_queued[int'(tof_decision_q.pulse.channel)].push_back(edge_k);
    end
  endfunction

  // A write refused only because the unit is busy, as its kind, else -1
  function automatic int tof_busy_kind(int unsigned addr, logic [31:0] data, logic [3:0] strobes);
    logic [31:0] merged;
    int          s;
    if (addr[1:0] != 0) return -1;
    if (addr == TOF_CTRL_ADDR) begin
      merged = tof_merge({31'b0, tof_pair_last == TOF_FOREVER}, data, strobes);
      if (merged[1:0] == 2'b10) return TOF_KIND_CLEAR;
      if (merged[1:0] == 2'b01) return TOF_KIND_ENABLE;
      return -1;
    end
    if (addr < TOF_SLOT_ADDR || addr >= TOF_SLOT_ADDR + TOF_SLOTS * TOF_SLOT_STRIDE) return -1;
    s = int'((addr - TOF_SLOT_ADDR) / TOF_SLOT_STRIDE);
    if (addr % TOF_SLOT_STRIDE == 0) begin
      merged = tof_merge(tof_slot_reg[s], data, strobes);
      return merged[3:0] != merged[7:4] ? TOF_KIND_SLOT : -1;
    end
    merged = tof_merge(tof_window_reg[s], data, strobes);
    if (longint'($signed(merged[15:0])) >= -longint'(TOF_REACH) &&
        longint'($signed(merged[15:0])) + (longint'(TOF_BINS) << merged[18:16]) <= longint'(TOF_REACH)) begin
      return TOF_KIND_WINDOW;
    end
    return -1;
  endfunction

  function automatic void tof_refused(longint edge_k);
    int kind;
    int state;
    kind = tof_busy_kind(int'(tof_addr_q), tof_wdata_q, tof_strb_q);
    if (kind < 0 || tof_setup_edge < 0 || edge_k - tof_setup_edge >= TOF_HISTORY) return;
    state = tof_states[int'(tof_setup_edge % TOF_HISTORY)];
    for (longint other = tof_setup_edge; other <= edge_k; other++) begin
      if (tof_states[int'(other % TOF_HISTORY)] != state) return;
    end
    if (state == TOF_IN_IDLE || (kind == TOF_KIND_ENABLE && state == TOF_IN_PAIRING)) return;
    u_tof.sample(-1, 3 * kind + state);
  endfunction

  function automatic void tof_accepted(longint edge_k);
    int unsigned addr;
    logic [31:0] merged;
    int          ch;
    int          s;
    addr = int'(tof_addr_q);
    if (addr == REG_CTRL && tof_strb_q[0] && tof_wdata_q[0]) tof_forget();
    if (addr == REG_TREE_MAX && tof_strb_q[0]) tof_tree_max = int'(tof_wdata_q[6:0]);
    if (addr == REG_LATENCY) tof_latency = int'(tof_merge(32'(tof_latency), tof_wdata_q, tof_strb_q) & 'hFFF);
    if (addr >= CH_BASE && addr < CH_BASE + NUM_CHANNELS * CH_STRIDE) begin
      ch = int'((addr - CH_BASE) / CH_STRIDE);
      if ((addr - CH_BASE) % CH_STRIDE == CH_DEAD_TIME) begin
        merged            = tof_merge(32'(tof_dead_time[ch]), tof_wdata_q, tof_strb_q);
        tof_dead_time[ch] = int'(merged[11:0]);
      end
      if ((addr - CH_BASE) % CH_STRIDE == CH_GATE0) begin
        merged = tof_merge({3'b0, 5'(tof_peak_window[ch]), 8'(tof_long[ch]), 11'b0, 5'(tof_pre[ch])},
                           tof_wdata_q, tof_strb_q);
        tof_pre[ch]         = int'(merged[4:0]);
        tof_long[ch]        = int'(merged[23:16]);
        tof_peak_window[ch] = int'(merged[28:24]);
      end
    end
    if (addr >= TOF_SLOT_ADDR && addr < TOF_SLOT_ADDR + TOF_SLOTS * TOF_SLOT_STRIDE && addr[1:0] == 0) begin
      s = int'((addr - TOF_SLOT_ADDR) / TOF_SLOT_STRIDE);
      if (addr % TOF_SLOT_STRIDE == 0) begin
        tof_slot_reg[s] = tof_merge(tof_slot_reg[s], tof_wdata_q, tof_strb_q) & TOF_SLOT_FIELDS;
      end else begin
        tof_window_reg[s] = tof_merge(tof_window_reg[s], tof_wdata_q, tof_strb_q) & TOF_WINDOW_FIELDS;
      end
    end
    if (addr != TOF_CTRL_ADDR) return;

    // CLEAR, or ENABLE turned on or off
    merged = tof_merge({31'b0, tof_pair_last == TOF_FOREVER}, tof_wdata_q, tof_strb_q);
    if (merged[1]) begin
      tof_clear_last = edge_k + longint'(TOF_SWEEP);
    end else if (merged[0] && tof_pair_last != TOF_FOREVER) begin
      tof_pair_first = edge_k + 1;
      tof_pair_last  = TOF_FOREVER;
      tof_forget();
      if (tof_slot_strobe()) u_tof.sample(TOF_COVER_ENABLE_AT, -1);
      tof_enable_due = edge_k + 1;
    end else if (!merged[0] && tof_pair_last == TOF_FOREVER) begin
      tof_pair_last  = edge_k;
      tof_drain_last = edge_k + longint'(TOF_DRAIN);
      if (tof_slot_strobe()) u_tof.sample(TOF_COVER_DISABLE_AT, -1);
      tof_disable_due = edge_k + 1;
    end
  endfunction

  function automatic void tof_cover_edge(longint edge_k);
    tof_states[int'(edge_k % TOF_HISTORY)] = tof_state_at(edge_k);
    if (tof_setup_q) tof_setup_edge = edge_k;

    // Strobes of this edge
    tof_releases(edge_k);
    if (tof_state_at(edge_k) == TOF_IN_PAIRING) tof_pair_edge(edge_k);
    if (edge_k == tof_enable_due && tof_slot_strobe()) u_tof.sample(TOF_COVER_ENABLE_AFTER, -1);
    if (edge_k == tof_disable_due && tof_slot_strobe()) u_tof.sample(TOF_COVER_DISABLE_AFTER, -1);

    // Transfer completing at this edge, in effect from the next
    if (tof_done_q && tof_write_q === 1'b1 && tof_error_q === 1'b1) tof_refused(edge_k);
    if (tof_done_q && tof_write_q === 1'b1 && tof_error_q === 1'b0) tof_accepted(edge_k);
    if (tof_done_q && tof_write_q === 1'b0 && tof_error_q === 1'b0 && int'(tof_addr_q) == TOF_STATUS_ADDR &&
        tof_rdata_q[TOF_SATURATED] === 1'b1) begin
      u_tof.sample(TOF_COVER_SATURATED, -1);
    end

    tof_present(edge_k);
  endfunction

  initial begin : p_tof_cover
    tof_cover_reset();
    forever begin
      @(posedge cm_tb.clk);
      #(AT_CHECK + 4);
      if (tb_in_reset || tb_edge < 0) tof_cover_reset();
      else tof_cover_edge(tb_edge);
    end
  end
`endif

endmodule
