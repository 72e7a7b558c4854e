// ============================================================================
// cm_tb_test_msr.svh : multiplicity analyzer state, monitor and expected outcomes
// ============================================================================

  localparam longint MSR_TS_MASK     = (longint'(1) << 48) - 1;
  localparam longint MSR_FULL        = (longint'(1) << 48) - 1;
  localparam int     MSR_RESULTS_ALL = 133;
  localparam int     MSR_R_A         = 64;
  localparam int     MSR_R_TRIGGERS  = 128;
  localparam int     MSR_R_RA_SUM    = 129;
  localparam int     MSR_R_A_SUM     = 130;
  localparam int     MSR_R_EDGES     = 131;
  localparam int     MSR_R_START_TS  = 132;
  localparam longint MSR_DRAIN_EDGES = 48;
  localparam longint MSR_SWEEP_EDGES = 80;
  // MSR_DONE sets its bit of IRQ_STATUS one edge after the run is IDLE
  localparam longint MSR_DONE_EDGES = MSR_DRAIN_EDGES + 1;
  localparam int     MSR_READ_BOUND  = 64;
  localparam time    AT_MSR          = AT_CHECK + 5;

  localparam int MSR_START = 1;
  localparam int MSR_STOP  = 2;
  localparam int MSR_CLEAR = 4;

  localparam int MSR_SELECT_RESET = 'h0002_FFFF;
  localparam int MSR_GATE_RESET   = 'h0040_0008;
  localparam int MSR_DELAY_RESET  = 'h0000_0800;

  localparam int MSR_ACCEPT = 0;
  localparam int MSR_REFUSE = 1;
  localparam int MSR_EITHER = -1;

  // ==========================================================================
  // Analyzer state of the tests
  // ==========================================================================
  int unsigned msr_select;
  int unsigned msr_gate;
  int unsigned msr_delay;
  int unsigned msr_count_lo;
  int unsigned msr_count_hi;

  longint      msr_run_n0;
  longint      msr_run_c0;
  longint      msr_run_u;
  bit          msr_run_open;
  int          msr_runs;
  int          msr_runs_ended;

  bit          msr_tally_on;
  longint      msr_tally_bin  [2 * MSR_BINS];
  longint      msr_tally_total[MSR_TOTALS];
  longint      msr_tally_ts;
  longint      msr_event_edge [$];
  longint      msr_event_sum  [$];

  longint      msr_last       [MSR_RESULTS_ALL];

  // ==========================================================================
  // Strobe and timestamp monitor
  // ==========================================================================
  // Every edge from edge 0 goes to the model with the strobes sampled at the
  // ports and TS as the testbench knows it. Strobes are also kept for the
  // testbench's own count of the last run.
  longint      msr_next_edge;
  longint      msr_ts;
  logic        msr_sync_now;
  logic        msr_sync_before;
  longint      msr_sync_value;
  longint      msr_load_edge   [$];
  longint      msr_load_value  [$];
  longint      msr_segment_edge[$];
  longint      msr_segment_ts  [$];
  longint      msr_strobe_edge [$];
  logic [63:0] msr_strobe_bits [$];

  always @(posedge cm_tb.clk) msr_sync_now <= cm_tb.sync;

  function automatic longint msr_ts_at(longint edge_k);
    for (int index = msr_segment_edge.size() - 1; index >= 0; index--) begin
      if (edge_k >= msr_segment_edge[index]) begin
        return (msr_segment_ts[index] + edge_k - msr_segment_edge[index]) & MSR_TS_MASK;
      end
    end
    return edge_k & MSR_TS_MASK;
  endfunction

  function automatic void msr_monitor_restart();
    msr_next_edge   = 0;
    msr_ts          = 0;
    msr_sync_before = 1'b1;
    msr_sync_value  = 0;
    msr_load_edge.delete();
    msr_load_value.delete();
    msr_segment_edge.delete();
    msr_segment_ts.delete();
    msr_segment_edge.push_back(0);
    msr_segment_ts.push_back(0);
    msr_strobe_edge.delete();
    msr_strobe_bits.delete();
    msr_state_reset();
  endfunction

  function automatic void msr_monitor_edge(longint edge_k);
    logic [NUM_CHANNELS-1:0] strobes[NUM_CLASSES];
    int unsigned             low;
    int unsigned             high;
    if (edge_k != msr_next_edge) begin
      tb_error($sformatf("analyzer monitor: edge %0d given after edge %0d", edge_k, msr_next_edge - 1));
    end

    // Timestamp
    if (edge_k > 0) msr_ts = (msr_ts + 1) & MSR_TS_MASK;
    if (msr_load_edge.size() > 0 && msr_load_edge[0] == edge_k) begin
      msr_ts = msr_load_value[0];
      void'(msr_load_edge.pop_front());
      void'(msr_load_value.pop_front());
      msr_segment_edge.push_back(edge_k);
      msr_segment_ts.push_back(msr_ts);
    end
    if (msr_sync_now === 1'b1 && msr_sync_before !== 1'b1 && edge_k > 0) begin
      msr_load_edge.push_back(edge_k + 4);
      msr_load_value.push_back(msr_sync_value);
    end
    msr_sync_before = msr_sync_now;

    // Strobes of the edge
    foreach (strobes[c]) strobes[c] = cm_tb.u_strobes.seen[c];
    cm_msr_edge(edge_k, 32'(strobes[CLASS_NEUTRON]), 32'(strobes[CLASS_GAMMA]),
                32'(strobes[CLASS_PILEUP]), 32'(strobes[CLASS_SATURATED]), msr_ts);
    if ((strobes[0] | strobes[1] | strobes[2] | strobes[3]) != '0) begin
      msr_strobe_edge.push_back(edge_k);
      msr_strobe_bits.push_back({strobes[3], strobes[2], strobes[1], strobes[0]});
    end

    // SYNC value seen by the next edge
    void'(cm_model_apb_read(REG_SYNC_LO, low));
    void'(cm_model_apb_read(REG_SYNC_HI, high));
    msr_sync_value = longint'({high[15:0], low});
    msr_next_edge  = edge_k + 1;
  endfunction

  initial begin : p_msr_monitor
    msr_next_edge = -1;
    msr_monitor_restart();
    forever begin
      @(posedge cm_tb.clk);
      #(AT_CHECK);
      if (tb_in_reset || tb_edge < 0) begin
        if (msr_next_edge != 0) msr_monitor_restart();
      end else begin
        msr_monitor_edge(tb_edge);
      end
    end
  end

  // ==========================================================================
  // Register shadows, runs and the testbench's own count
  // ==========================================================================
  function automatic int msr_predelay();
    return int'(msr_gate[9:0]);
  endfunction

  function automatic int msr_gate_length();
    return int'(msr_gate[27:16]);
  endfunction

  function automatic int msr_long_delay();
    return int'(msr_delay[12:0]);
  endfunction

  function automatic longint msr_count_time();
    return longint'({msr_count_hi[15:0], msr_count_lo});
  endfunction

  function automatic void msr_tally_clear();
    foreach (msr_tally_bin[index]) msr_tally_bin[index] = 0;
    foreach (msr_tally_total[index]) msr_tally_total[index] = 0;
    msr_tally_ts = 0;
  endfunction

  function automatic void msr_state_reset();
    msr_select     = MSR_SELECT_RESET;
    msr_gate       = MSR_GATE_RESET;
    msr_delay      = MSR_DELAY_RESET;
    msr_count_lo   = 0;
    msr_count_hi   = 0;
    msr_run_open   = 1'b0;
    msr_run_n0     = -1;
    msr_run_c0     = -1;
    msr_run_u      = -1;
    msr_runs       = 0;
    msr_runs_ended = 0;
    msr_tally_on   = 1'b1;
    msr_tally_clear();
  endfunction

  // Events of an edge: channels enabled in CHANNELS whose strobe has a class
  // enabled in CLASSES
  function automatic int msr_events(logic [63:0] bits);
    logic [NUM_CHANNELS-1:0] hit;
    hit = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (msr_select[16+c]) hit |= bits[NUM_CHANNELS*c+:NUM_CHANNELS];
    end
    return $countones(hit & msr_select[15:0]);
  endfunction

  // First index of msr_event_edge at or after edge_k
  function automatic int msr_event_index(longint edge_k);
    int low;
    int high;
    low  = 0;
    high = msr_event_edge.size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (msr_event_edge[middle] < edge_k) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function automatic longint msr_events_between(longint first, longint last);
    if (last < first) return 0;
    return msr_event_sum[msr_event_index(last + 1)] - msr_event_sum[msr_event_index(first)];
  endfunction

  // The run's updates by the formulas of the specification, from the strobes
  // the monitor saw
  function automatic void msr_tally_run();
    longint p;
    longint g;
    longint d;
    longint counts[$];
    msr_event_edge.delete();
    msr_event_sum.delete();
    msr_event_sum.push_back(0);
    foreach (msr_strobe_edge[index]) begin
      int e;
      if (msr_strobe_edge[index] <= msr_run_n0 || msr_strobe_edge[index] >= msr_run_u) continue;
      e = msr_events(msr_strobe_bits[index]);
      if (e == 0) continue;
      msr_event_edge.push_back(msr_strobe_edge[index]);
      counts.push_back(longint'(e));
      msr_event_sum.push_back(msr_event_sum[$] + longint'(e));
    end
    p = longint'(msr_predelay());
    g = longint'(msr_gate_length());
    d = longint'(msr_long_delay());
    foreach (msr_event_edge[index]) begin
      longint n;
      longint e;
      longint ra;
      longint a;
      n = msr_event_edge[index];
      e = counts[index];
      if (n < msr_run_c0) continue;
      ra = msr_events_between(n - p - g + 1, n - p) - (p == 0 ? 1 : 0);
      a  = msr_events_between(n - d - g + 1, n - d);
      msr_tally_bin[ra > 63 ? 63 : int'(ra)] += e;
      msr_tally_bin[MSR_R_A+(a > 63 ? 63 : int'(a))] += e;
      msr_tally_total[0] += e;
      msr_tally_total[1] += e * ra;
      msr_tally_total[2] += e * a;
    end
    if (msr_run_u > msr_run_c0) begin
      msr_tally_total[3] += msr_run_u - msr_run_c0;
      msr_tally_ts = msr_ts_at(msr_run_c0);
    end
  endfunction

  // A run whose end edge has passed is counted once
  function automatic void msr_close_run();
    if (msr_run_open && msr_run_u >= 0 && tb_edge >= msr_run_u) begin
      if (msr_tally_on) msr_tally_run();
      msr_run_open = 1'b0;
      msr_runs_ended++;
    end
  endfunction

  // ==========================================================================
  // Expected outcome of a write
  // ==========================================================================
  function automatic bit msr_register(int addr);
    return addr >= REG_MSR_CTRL && addr <= REG_MSR_COUNT_HI && addr[1:0] == 0;
  endfunction

  function automatic bit msr_window(int addr);
    return addr >= MSR_WINDOW && addr < MSR_WINDOW + 8 * MSR_RESULTS_ALL;
  endfunction

  function automatic bit msr_unmapped(int addr);
    return (addr >= 'h021C && addr < 'h0400) || (addr >= MSR_WINDOW + 8 * MSR_RESULTS_ALL && addr < 'h4000);
  endfunction

  function automatic int unsigned msr_fields(int addr);
    case (addr)
      REG_MSR_SELECT:   return 'h000F_FFFF;
      REG_MSR_GATE:     return 'h0FFF_03FF;
      REG_MSR_DELAY:    return 'h0000_1FFF;
      REG_MSR_COUNT_LO: return 'hFFFF_FFFF;
      REG_MSR_COUNT_HI: return 'h0000_FFFF;
      default:          return 0;
    endcase
  endfunction

  function automatic int unsigned msr_shadow(int addr);
    case (addr)
      REG_MSR_SELECT:   return msr_select;
      REG_MSR_GATE:     return msr_gate;
      REG_MSR_DELAY:    return msr_delay;
      REG_MSR_COUNT_LO: return msr_count_lo;
      REG_MSR_COUNT_HI: return msr_count_hi;
      default:          return 0;
    endcase
  endfunction

  // 1 refused, 0 accepted, -1 either (a write that meets the end of BUSY);
  // cause tells whether a refusal raises CFG_ERROR
  function automatic int msr_refusal(int addr, int unsigned data, int strb, int busy,
                                     output bit cause);
    int unsigned merged;
    int unsigned bits;
    bit          bad;
    cause = 1'b0;
    if (addr[1:0] != 0 || msr_unmapped(addr) || msr_window(addr)) return MSR_REFUSE;
    if (addr == REG_MSR_STATUS) return MSR_REFUSE;
    if (!msr_register(addr)) return MSR_ACCEPT;
    merged = strobe_merge(msr_shadow(addr), data, strb) & msr_fields(addr);
    bad    = 1'b0;
    case (addr)
      REG_MSR_CTRL: begin
        bits = strobe_merge(0, data, strb) & 'h7;
        if ($countones(bits) > 1) begin
          cause = 1'b1;
          return MSR_REFUSE;
        end
        if ((bits & (MSR_START | MSR_CLEAR)) == 0) return MSR_ACCEPT;
      end
      REG_MSR_GATE: begin
        bad = merged[27:16] == 0 || 32'(merged[9:0]) + 32'(merged[27:16]) > 32'(msr_delay[12:0]);
      end
      REG_MSR_DELAY: begin
        bad = 32'(merged[12:0]) < 32'(msr_gate[9:0]) + 32'(msr_gate[27:16]);
      end
      default: ;
    endcase
    cause = 1'b1;
    if (bad || busy == 1) return MSR_REFUSE;
    if (busy < 0) return MSR_EITHER;
    cause = 1'b0;
    return MSR_ACCEPT;
  endfunction

  function automatic void msr_accepted(int addr, int unsigned data, int strb, longint done);
    int unsigned merged;
    int unsigned bits;
    msr_close_run();
    merged = strobe_merge(msr_shadow(addr), data, strb) & msr_fields(addr);
    case (addr)
      REG_MSR_SELECT:   msr_select = merged;
      REG_MSR_GATE:     msr_gate = merged;
      REG_MSR_DELAY:    msr_delay = merged;
      REG_MSR_COUNT_LO: msr_count_lo = merged;
      REG_MSR_COUNT_HI: msr_count_hi = merged;
      REG_MSR_CTRL: begin
        bits = strobe_merge(0, data, strb) & 'h7;
        if (bits == MSR_START) begin
          msr_close_run();
          msr_run_n0   = done + 1;
          msr_run_c0   = msr_run_n0 + longint'(msr_long_delay()) + longint'(msr_gate_length());
          msr_run_u    = msr_count_time() == 0 ? -1 : msr_run_c0 + msr_count_time();
          msr_run_open = 1'b1;
          msr_runs++;
          while (msr_strobe_edge.size() > 0 && msr_strobe_edge[0] < msr_run_n0) begin
            void'(msr_strobe_edge.pop_front());
            void'(msr_strobe_bits.pop_front());
          end
        end else if (bits == MSR_STOP) begin
          if (msr_run_open && (msr_run_u < 0 || done + 1 < msr_run_u)) msr_run_u = done + 1;
        end else if (bits == MSR_CLEAR) begin
          msr_close_run();
          msr_tally_clear();
        end
      end
      default: ;
    endcase
  endfunction
