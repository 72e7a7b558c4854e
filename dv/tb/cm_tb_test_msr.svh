// ============================================================================
// cm_tb_test_msr.svh : multiplicity analyzer tests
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

  // ==========================================================================
  // Analyzer access
  // ==========================================================================
  // Every analyzer access is served by one process, so that the bus and check
  // sequences exist once. The bus is driven directly, as the bank tests do, so
  // that each transfer's setup and completion edges are known; writes still
  // go to the model through cm_model_apb_write, whose PSLVERR must match.
  localparam int MSR_OP_WRITE   = 0;
  localparam int MSR_OP_READ    = 1;
  localparam int MSR_OP_RESULT  = 2;
  localparam int MSR_OP_COMPARE = 3;

  bit          msr_op_busy;
  bit          msr_op_request;
  bit          msr_op_response;
  int          msr_op_kind;
  int          msr_op_addr;
  int unsigned msr_op_data;
  int          msr_op_strb;
  int          msr_op_expect;
  longint      msr_op_target;
  string       msr_op_label;
  int unsigned msr_op_rdata;
  bit          msr_op_error;
  bit          msr_op_cause;
  longint      msr_op_value;
  longint      msr_op_setup;
  longint      msr_op_done;
  int          msr_op_mismatches;

  task automatic msr_op(input int kind, input int addr, input int unsigned data, input int strb,
                        input int expect_refused, input longint target, input string label);
    while (msr_op_busy) #(CLOCK_PERIOD);
    msr_op_busy    = 1'b1;
    msr_op_kind    = kind;
    msr_op_addr    = addr;
    msr_op_data    = data;
    msr_op_strb    = strb;
    msr_op_expect  = expect_refused;
    msr_op_target  = target;
    msr_op_label   = label;
    msr_op_request = 1'b1;
    wait (msr_op_response);
    msr_op_response = 1'b0;
    msr_op_busy     = 1'b0;
  endtask

  // One transfer; setup is the edge of its setup phase, done its completion
  task automatic msr_bus(input bit write, input int addr, input int unsigned data, input int strb,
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

  // MSR_STATUS as read over a transfer, against the model at its edges
  function automatic void msr_status_judge(int unsigned value, longint setup, longint done,
                                           string label);
    bit found;
    if (value[0] != |value[4:1] || $countones(value[4:1]) > 1 || (value & ~32'h0000_031F) != 0) begin
      tb_error($sformatf("%s: MSR_STATUS 0x%08h is not a state of section 18.2", label, value));
    end
    found = 1'b0;
    for (longint edge_k = setup; edge_k <= done; edge_k++) begin
      if (cm_msr_status(edge_k) == value) found = 1'b1;
    end
    tb_reads_checked++;
    if (!found) begin
      tb_error($sformatf("%s: MSR_STATUS 0x%08h, model 0x%08h to 0x%08h over edges %0d to %0d",
                         label, value, cm_msr_status(setup), cm_msr_status(done), setup, done));
    end
  endfunction

  task automatic msr_serve_write();
    int unsigned unused;
    bit          error;
    bit          cause;
    longint      setup;
    longint      done;
    int          model_error;
    int          busy;
    int          spec;
    msr_bus(1'b1, msr_op_addr, msr_op_data, msr_op_strb, msr_op_target, unused, error, setup, done);
    // The block's idle state is not read here, so the model is told nothing of
    // it. It is told the transfer, so that a write meeting the end of BUSY
    // takes the outcome the block gave.
    cm_model_apb_transfer(setup, int'(error), 0);
    model_error = cm_model_apb_write(msr_op_addr, msr_op_data, msr_op_strb, done, 0);
    #(AT_MSR - AT_HOST);
    busy = msr_register(msr_op_addr) ? cm_msr_busy_window(setup, done) : 0;
    spec = msr_refusal(msr_op_addr, msr_op_data, msr_op_strb, busy, cause);
    if (model_error != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h: PSLVERR %0d, model %0d", msr_op_label,
                         msr_op_addr, msr_op_data, msr_op_strb, error, model_error));
    end
    if (spec != MSR_EITHER && spec != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h at edges %0d to %0d: PSLVERR %0d, %0d expected (busy %0d)",
                         msr_op_label, msr_op_addr, msr_op_data, msr_op_strb, setup, done, error,
                         spec, busy));
    end
    if (msr_op_expect != MSR_EITHER && msr_op_expect != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h at edges %0d to %0d %s, the test needs it %s (busy %0d)",
                         msr_op_label, msr_op_addr, msr_op_data, setup, done,
                         error ? "refused" : "accepted", msr_op_expect != 0 ? "refused" : "accepted",
                         busy));
    end
    if (msr_register(msr_op_addr) && int'(cause && error) != cm_msr_cfg_error()) begin
      tb_error($sformatf("%s: write 0x%04h: CFG_ERROR %0d expected, model %0d", msr_op_label,
                         msr_op_addr, cause && error, cm_msr_cfg_error()));
    end
    if (!error) msr_accepted(msr_op_addr, msr_op_data, msr_op_strb, done);
    msr_op_error = error;
    msr_op_cause = cause && error;
    msr_op_setup = setup;
    msr_op_done  = done;
  endtask

  task automatic msr_serve_read();
    int unsigned value;
    bit          error;
    longint      setup;
    longint      done;
    int          model_error;
    msr_bus(1'b0, msr_op_addr, 0, 0, msr_op_target, value, error, setup, done);
    #(AT_MSR - AT_HOST);
    if (msr_op_addr[1:0] != 0 || msr_unmapped(msr_op_addr)) begin
      model_error = cm_model_apb_read_error(msr_op_addr, 1);
      tb_reads_checked++;
      if (!error) tb_error($sformatf("%s: read 0x%04h accepted, PSLVERR expected", msr_op_label, msr_op_addr));
      if (model_error != int'(error)) begin
        tb_error($sformatf("%s: read 0x%04h PSLVERR %0d, model %0d", msr_op_label, msr_op_addr,
                           error, model_error));
      end
    end else if (error) begin
      tb_error($sformatf("%s: read 0x%04h refused", msr_op_label, msr_op_addr));
    end else if (msr_op_addr == REG_MSR_STATUS) begin
      msr_status_judge(value, setup, done, msr_op_label);
    end else if (msr_register(msr_op_addr)) begin
      tb_reads_checked++;
      if (value != msr_shadow(msr_op_addr) || value != cm_msr_register(msr_op_addr)) begin
        tb_error($sformatf("%s: 0x%04h reads 0x%08h, 0x%08h written, model 0x%08h", msr_op_label,
                           msr_op_addr, value, msr_shadow(msr_op_addr),
                           cm_msr_register(msr_op_addr)));
      end
    end
    msr_op_rdata = value;
    msr_op_error = error;
    msr_op_setup = setup;
    msr_op_done  = done;
  endtask

  // Low word then high word. While idle the value is exact; while a run is
  // in progress it is the model's after some edge m from the setup edge
  // minus 64 to the completion edge; while clearing it is 0.
  task automatic msr_serve_result();
    int unsigned low;
    int unsigned high;
    bit          error;
    bit          high_error;
    longint      setup;
    longint      done;
    longint      unused_setup;
    longint      unused_done;
    longint      value;
    longint      expected;
    longint      first;
    int          r;
    int          busy;
    bit          clearing;
    bit          found;
    r = msr_op_addr;
    msr_bus(1'b0, MSR_WINDOW + 8 * r, 0, 0, msr_op_target, low, error, setup, done);
    msr_bus(1'b0, MSR_WINDOW + 8 * r + 4, 0, 0, -1, high, high_error, unused_setup, unused_done);
    #(AT_MSR - AT_HOST);
    value = longint'({high[15:0], low});
    tb_reads_checked++;
    if (error || high_error) begin
      tb_error($sformatf("%s: result %0d read refused", msr_op_label, r));
    end else if (high[31:16] != 0) begin
      tb_error($sformatf("%s: result %0d high word 0x%08h has bits above 47", msr_op_label, r, high));
    end
    busy     = cm_msr_busy_window(setup, done);
    clearing = 1'b1;
    for (longint edge_k = setup; edge_k <= done; edge_k++) begin
      int unsigned status;
      status = cm_msr_status(edge_k);
      if (!status[MSR_ST_CLEARING]) clearing = 1'b0;
    end
    if (busy == 0) begin
      expected = longint'(cm_msr_result(r));
      if (value != expected) begin
        msr_op_mismatches++;
        tb_error($sformatf("%s: result %0d is %0d (0x%012h), model %0d (0x%012h)", msr_op_label,
                           r, value, value, expected, expected));
      end
    end else if (clearing && r != MSR_R_START_TS) begin
      if (value != 0) begin
        msr_op_mismatches++;
        tb_error($sformatf("%s: result %0d is %0d while CLEARING", msr_op_label, r, value));
      end
    end else begin
      first = setup - longint'(MSR_READ_BOUND);
      if (first < 0) first = 0;
      if (first < cm_msr_last_edge() - 1000) first = cm_msr_last_edge() - 1000;
      found = 1'b0;
      for (longint edge_k = done; edge_k >= first && !found; edge_k--) begin
        if (longint'(cm_msr_result_at(r, edge_k)) == value) found = 1'b1;
      end
      if (!found) begin
        msr_op_mismatches++;
        tb_error($sformatf("%s: result %0d read %0d while busy, model %0d at edge %0d to %0d at edge %0d",
                           msr_op_label, r, value, cm_msr_result_at(r, first), first,
                           cm_msr_result_at(r, done), done));
      end
    end
    msr_op_value = value;
    msr_op_setup = setup;
    msr_op_done  = done;
  endtask

  // Every result against the model once BUSY reads 0, with the sums of the
  // histograms and the testbench's own count
  task automatic msr_serve_compare();
    int unsigned status;
    bit          error;
    longint      setup;
    longint      done;
    longint      start;
    longint      values[MSR_RESULTS_ALL];
    longint      ra_bins;
    longint      a_bins;
    longint      n0;
    longint      c0;
    longint      u;
    int          runs;
    int          wrong;
    int          tally_wrong;
    start = tb_edge;
    do begin
      msr_bus(1'b0, REG_MSR_STATUS, 0, 0, -1, status, error, setup, done);
      #(AT_MSR - AT_HOST);
      msr_status_judge(status, setup, done, {msr_op_label, " wait"});
      if (status[MSR_ST_BUSY]) cycles(16);
    end while (status[MSR_ST_BUSY] && tb_edge - start < 4000000);
    if (status[MSR_ST_BUSY]) begin
      tb_error($sformatf("%s: MSR_STATUS.BUSY still set %0d edges on", msr_op_label, tb_edge - start));
      return;
    end
    msr_close_run();

    // Run edges by the testbench and by the model
    cm_msr_run(n0, c0, u, runs);
    if (msr_runs > 0 && (n0 != msr_run_n0 || c0 != msr_run_c0 || u != msr_run_u)) begin
      tb_error($sformatf("%s: run edges n0 %0d, c0 %0d, u %0d, model %0d, %0d, %0d", msr_op_label,
                         msr_run_n0, msr_run_c0, msr_run_u, n0, c0, u));
    end
    if (cm_msr_done_count() != msr_runs_ended) begin
      tb_error($sformatf("%s: %0d runs ended, model %0d", msr_op_label, msr_runs_ended,
                         cm_msr_done_count()));
    end

    wrong = msr_op_mismatches;
    for (int r = 0; r < MSR_RESULTS_ALL; r++) begin
      msr_op_addr   = r;
      msr_op_target = -1;
      msr_serve_result();
      values[r] = msr_op_value;
    end
    wrong = msr_op_mismatches - wrong;

    ra_bins = 0;
    a_bins  = 0;
    for (int b = 0; b < MSR_BINS; b++) begin
      ra_bins += values[b];
      a_bins  += values[MSR_R_A+b];
    end
    if (msr_tally_on && !status[MSR_ST_SATURATED] && (ra_bins != values[MSR_R_TRIGGERS] || a_bins != values[MSR_R_TRIGGERS])) begin
      tb_error($sformatf("%s: R+A bins hold %0d and A bins %0d triggers, TRIGGERS %0d", msr_op_label,
                         ra_bins, a_bins, values[MSR_R_TRIGGERS]));
    end

    tally_wrong = 0;
    if (msr_tally_on) begin
      for (int r = 0; r < MSR_R_START_TS; r++) begin
        longint expected;
        expected = r < 2 * MSR_BINS ? msr_tally_bin[r] : msr_tally_total[r-2*MSR_BINS];
        if (values[r] != expected) begin
          tally_wrong++;
          if (tally_wrong <= 10) begin
            tb_error($sformatf("%s: result %0d is %0d, %0d by the formulas of section 18 from the strobes",
                               msr_op_label, r, values[r], expected));
          end
        end
      end
      if (msr_tally_ts != 0 && values[MSR_R_START_TS] != msr_tally_ts) begin
        tb_error($sformatf("%s: START_TS 0x%012h, TS(c0) 0x%012h", msr_op_label,
                           values[MSR_R_START_TS], msr_tally_ts));
      end
    end

    tb_note($sformatf("%s: TRIGGERS %0d, RA_SUM %0d, A_SUM %0d, EDGES %0d, START_TS 0x%012h, MSR_STATUS 0x%03h; %0d results differ from the model, %0d from the formulas%s",
                      msr_op_label, values[MSR_R_TRIGGERS], values[MSR_R_RA_SUM],
                      values[MSR_R_A_SUM], values[MSR_R_EDGES], values[MSR_R_START_TS], status,
                      wrong, tally_wrong, msr_tally_on ? "" : " (not counted)"));
    for (int r = 0; r < MSR_RESULTS_ALL; r++) msr_last[r] = values[r];
  endtask

  initial begin : p_msr_server
    msr_op_busy       = 1'b0;
    msr_op_request    = 1'b0;
    msr_op_response   = 1'b0;
    msr_op_mismatches = 0;
    forever begin
      wait (msr_op_request);
      msr_op_request = 1'b0;
      case (msr_op_kind)
        MSR_OP_WRITE:  msr_serve_write();
        MSR_OP_READ:   msr_serve_read();
        MSR_OP_RESULT: msr_serve_result();
        default:       msr_serve_compare();
      endcase
      msr_op_response = 1'b1;
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================
  task automatic msr_write(input int addr, input int unsigned data, input int strb,
                           input int expect_refused, input string what);
    msr_op(MSR_OP_WRITE, addr, data, strb, expect_refused, -1, what);
  endtask

  // Write whose setup edge is planned
  task automatic msr_write_at(input int addr, input int unsigned data, input longint setup,
                              input int expect_refused, input string what);
    msr_op(MSR_OP_WRITE, addr, data, 'hF, expect_refused, setup, what);
    if (msr_op_setup != setup) begin
      tb_error($sformatf("%s: write set up at edge %0d, planned %0d", what, msr_op_setup, setup));
    end
  endtask

  task automatic msr_read(input int addr, input string what, output int unsigned value);
    msr_op(MSR_OP_READ, addr, 0, 0, MSR_EITHER, -1, what);
    value = msr_op_rdata;
  endtask

  // Read whose setup edge is planned
  task automatic msr_read_at(input int addr, input longint setup, input string what,
                             output int unsigned value);
    msr_op(MSR_OP_READ, addr, 0, 0, MSR_EITHER, setup, what);
    value = msr_op_rdata;
    if (msr_op_setup != setup) begin
      tb_error($sformatf("%s: read set up at edge %0d, planned %0d", what, msr_op_setup, setup));
    end
  endtask

  task automatic msr_result(input int r, input string what, output longint value);
    msr_op(MSR_OP_RESULT, r, 0, 0, MSR_EITHER, -1, what);
    value = msr_op_value;
  endtask

  task automatic msr_compare(input string label);
    msr_op(MSR_OP_COMPARE, 0, 0, 0, MSR_EITHER, -1, label);
  endtask

  task automatic msr_wait_edge(input longint edge_k);
    while (tb_edge < edge_k) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
  endtask

  task automatic msr_status(input string what, output int unsigned status);
    msr_read(REG_MSR_STATUS, what, status);
  endtask

  task automatic msr_wait_idle(input string what);
    int unsigned status;
    longint      start;
    start = tb_edge;
    do begin
      msr_status(what, status);
      if (status[MSR_ST_BUSY]) cycles(8);
    end while (status[MSR_ST_BUSY] && tb_edge - start < 4000000);
    if (status[MSR_ST_BUSY]) tb_error($sformatf("%s: analyzer busy %0d edges on", what, tb_edge - start));
  endtask

  task automatic msr_irq_status(input string what, output int unsigned value);
    msr_read(REG_IRQ_STATUS, what, value);
  endtask

  task automatic msr_cause_expect(input int cause, input bit set, input string what);
    int unsigned value;
    msr_irq_status(what, value);
    tb_reads_checked++;
    if (value[cause] != set) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h, cause %0d expected %0d", what, value, cause, set));
    end
  endtask

  task automatic msr_cause_clear(input int cause);
    msr_write(REG_IRQ_STATUS, 1 << cause, 'hF, MSR_ACCEPT, "IRQ_STATUS clear");
  endtask

  // Every analyzer register against the values written and the model
  task automatic msr_read_back(input string what);
    int unsigned value;
    int          addrs[5] = '{REG_MSR_SELECT, REG_MSR_GATE, REG_MSR_DELAY, REG_MSR_COUNT_LO,
                              REG_MSR_COUNT_HI};
    foreach (addrs[index]) msr_read(addrs[index], what, value);
    msr_read(REG_MSR_CTRL, what, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: MSR_CTRL reads 0x%08h", what, value));
  endtask

  // P, G and D written in an order that every intermediate value allows
  task automatic msr_setup(input int p, input int g, input int d, input longint count,
                           input int unsigned select, input string what);
    msr_write(REG_MSR_DELAY, 8191, 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_GATE, (g << 16) | p, 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_DELAY, d, 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_COUNT_LO, count[31:0], 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_COUNT_HI, 32'(count[47:32]), 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_SELECT, select, 'hF, MSR_ACCEPT, what);
  endtask

  task automatic msr_start(input string what);
    msr_write(REG_MSR_CTRL, MSR_START, 'hF, MSR_ACCEPT, what);
    tb_note($sformatf("%s: run from edge %0d, counted from %0d%s, P %0d, G %0d, D %0d", what,
                      msr_run_n0, msr_run_c0,
                      msr_run_u < 0 ? " until a stop" : $sformatf(" to %0d", msr_run_u - 1),
                      msr_predelay(), msr_gate_length(), msr_long_delay()));
  endtask

  task automatic msr_stop(input string what);
    msr_write(REG_MSR_CTRL, MSR_STOP, 'hF, MSR_ACCEPT, what);
  endtask

  task automatic msr_clear(input string what);
    msr_write(REG_MSR_CTRL, MSR_CLEAR, 'hF, MSR_ACCEPT, what);
    msr_wait_idle(what);
  endtask

  // Refused write with CFG_ERROR as given and every register unchanged
  task automatic msr_refuse(input int addr, input int unsigned data, input int strb, input bit cause,
                            input string what);
    msr_cause_clear(IRQ_CFG_ERROR);
    msr_write(addr, data, strb, MSR_REFUSE, what);
    msr_cause_expect(IRQ_CFG_ERROR, cause, what);
    msr_read_back(what);
  endtask

  // A refusal of each kind while the analyzer is busy
  function automatic int msr_busy_addr(int kind);
    int addrs[7] = '{REG_MSR_CTRL, REG_MSR_CTRL, REG_MSR_SELECT, REG_MSR_GATE, REG_MSR_DELAY,
                     REG_MSR_COUNT_LO, REG_MSR_COUNT_HI};
    return addrs[kind % 7];
  endfunction

  function automatic int unsigned msr_busy_data(int kind);
    case (kind % 7)
      0:       return MSR_START;
      1:       return MSR_CLEAR;
      2:       return msr_select ^ 'h000F_00FF;
      3:       return msr_gate[27:16] > 1 ? msr_gate - 'h0001_0000 : msr_gate + 'h0001_0000;
      4:       return msr_delay[12:0] < 8191 ? msr_delay + 1 : msr_delay;
      5:       return msr_count_lo ^ 'h0000_1234;
      default: return msr_count_hi ^ 'h0000_0005;
    endcase
  endfunction

  // Refused at a planned setup edge while BUSY holds at every edge of the
  // transfer; CFG_ERROR must be clear beforehand
  task automatic msr_busy_refusal(input int kind, input longint setup, input string what);
    int unsigned value;
    msr_write_at(msr_busy_addr(kind), msr_busy_data(kind), setup, MSR_REFUSE, what);
    if (cm_msr_busy_window(msr_op_setup, msr_op_done) != 1) begin
      tb_error($sformatf("%s: write at edges %0d to %0d is not inside BUSY", what, msr_op_setup, msr_op_done));
    end
    msr_cause_expect(IRQ_CFG_ERROR, 1'b1, what);
    if (kind % 7 >= 2) msr_read(msr_busy_addr(kind), what, value);
  endtask

  // irq_o against MSR_DONE at u + 49, delayed by at most two cycles
  task automatic msr_watch_irq(input longint u, input bit enabled, input string what);
    longint rise;
    rise = -1;
    msr_wait_edge(u + 40);
    for (longint edge_k = u + 40; edge_k <= u + 56; edge_k++) begin
      msr_wait_edge(edge_k);
      #(AT_CHECK + 3 - AT_HOST);
      if (rise < 0 && cm_tb.irq_at_edge === 1'b1) rise = edge_k;
      if (edge_k < u + MSR_DONE_EDGES && cm_tb.irq_at_edge !== 1'b0) begin
        tb_error($sformatf("%s: irq_o high at edge %0d, before MSR_DONE at %0d", what, edge_k,
                           u + MSR_DONE_EDGES));
      end
      if (edge_k >= u + MSR_DONE_EDGES + 2 && cm_tb.irq_at_edge !== enabled) begin
        tb_error($sformatf("%s: irq_o %b at edge %0d, MSR_DONE raised at %0d with its enable %0d",
                           what, cm_tb.irq_at_edge, edge_k, u + MSR_DONE_EDGES, enabled));
      end
    end
    if (enabled) tb_note($sformatf("%s: irq_o first high at u + %0d", what, rise - u));
  endtask

  // IRQ_STATUS read set up at u + 49 holds MSR_DONE, one done by u + 48 not
  task automatic msr_watch_cause(input longint u, input string what);
    int unsigned value;
    msr_read_at(REG_IRQ_STATUS, u + 40, what, value);
    tb_reads_checked++;
    if (msr_op_done >= u + MSR_DONE_EDGES) begin
      tb_error($sformatf("%s: IRQ_STATUS read from u + 40 completed at u + %0d", what, msr_op_done - u));
    end else if (value[IRQ_MSR_DONE]) begin
      tb_error($sformatf("%s: MSR_DONE set at edge %0d, before u + 49 = %0d", what, msr_op_done,
                         u + MSR_DONE_EDGES));
    end
    msr_read_at(REG_IRQ_STATUS, u + MSR_DONE_EDGES, what, value);
    tb_reads_checked++;
    if (!value[IRQ_MSR_DONE]) begin
      tb_error($sformatf("%s: MSR_DONE clear in IRQ_STATUS read over edges %0d to %0d, raised at u + 49 = %0d",
                         what, msr_op_setup, msr_op_done, u + MSR_DONE_EDGES));
    end
  endtask

  // Block set-up shared by the tests: every channel, identical pulses on one
  // edge when fired together
  task automatic msr_block_begin(input string model, input string second_model,
                                 input bit [NUM_CHANNELS-1:0] channels, input int host_period);
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels(channels);
    swap_reset();
    load_model(model);
    bank_trees[0] = tree_count;
    if (second_model != "") begin
      load_bank(1, second_model, 1'b0);
      cm_tb.u_apb.write(REG_BANK_SEL, 0);
    end
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    start_run();
    if (host_period > 0) host_start(host_period);
    samples(80);
  endtask

  // Pulse offset for fire_at, from one calibration pulse on channel 0
  task automatic msr_calibrate();
    real    placed;
    real    unused;
    longint previous;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    previous = cm_model_trigger_edge(0);
    fire(0, 4.0, 2000.0, 0);
    void'(pg_truth(0, pg_count(0) - 1, placed, unused));
    samples(400);
    if (cm_model_trigger_edge(0) == previous) begin
      tb_error("analyzer calibration pulse did not trigger");
      pulse_offset = 0;
      return;
    end
    pulse_offset = cm_model_trigger_edge(0) - (cm_tb.u_adc.first_edge[0] + 2 * longint'(placed));
  endtask

  // Strobe of channel ch at port edge `strobe`, which must have its parity
  task automatic msr_strobe_at(input int ch, input longint strobe, input real height);
    fire_at(ch, strobe - longint'(latency), height);
  endtask

  // Every channel samples on even edges, so strobes land on edges of the
  // parity of L
  function automatic bit msr_parity();
    return 1'(latency % 2);
  endfunction

  // Most channels with a strobe on one edge since the last start
  function automatic int msr_widest_edge();
    int widest;
    widest = 0;
    foreach (msr_strobe_bits[index]) begin
      logic [NUM_CHANNELS-1:0] any;
      any = '0;
      for (int c = 0; c < NUM_CLASSES; c++) any |= msr_strobe_bits[index][NUM_CHANNELS*c+:NUM_CHANNELS];
      if ($countones(any) > widest) widest = $countones(any);
    end
    return widest;
  endfunction

  // Result r summed into a value for a report
  function automatic longint msr_bin_sum(int first, int count);
    longint sum;
    sum = 0;
    for (int b = first; b < first + count; b++) sum += msr_last[b];
    return sum;
  endfunction

  // ==========================================================================
  // Reset sweep
  // ==========================================================================
  // From edge 0: the reset value of MSR_STATUS, a high word before any
  // capture, refused START and configuration writes, bins read as 0
  task automatic msr_sweep_after_reset(input string label);
    int unsigned value;
    longint      result;
    msr_status({label, " reset sweep"}, value);
    tb_reads_checked++;
    if (value != 'h3) tb_error($sformatf("%s: MSR_STATUS 0x%08h in the reset sweep, 0x00000003 expected", label, value));
    msr_read(MSR_WINDOW + 8 * MSR_R_A_SUM + 4, {label, " high word after reset"}, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: high word 0x%08h before any low-word read", label, value));
    msr_cause_expect(IRQ_CFG_ERROR, 1'b0, {label, " reset sweep"});
    msr_write(REG_MSR_CTRL, MSR_START, 'hF, MSR_REFUSE, {label, " START in the reset sweep"});
    msr_cause_expect(IRQ_CFG_ERROR, 1'b1, {label, " START in the reset sweep"});
    msr_write(REG_MSR_GATE, 'h0020_0004, 'hF, MSR_REFUSE, {label, " MSR_GATE in the reset sweep"});
    msr_result(5, {label, " bin in the reset sweep"}, result);
    msr_result(MSR_R_TRIGGERS, {label, " total in the reset sweep"}, result);
    if (msr_op_done > 79) tb_error($sformatf("%s: reset sweep checks ran to edge %0d", label, msr_op_done));
    msr_cause_clear(IRQ_CFG_ERROR);
    msr_wait_idle({label, " reset sweep"});
    msr_read_back({label, " after the reset sweep"});
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================
  task automatic msr_reset_values(input string label);
    int unsigned value;
    int          addrs[7] = '{REG_MSR_CTRL, REG_MSR_STATUS, REG_MSR_SELECT, REG_MSR_GATE, REG_MSR_DELAY,
                              REG_MSR_COUNT_LO, REG_MSR_COUNT_HI};
    int unsigned resets[7] = '{0, 0, MSR_SELECT_RESET, MSR_GATE_RESET, MSR_DELAY_RESET, 0, 0};
    foreach (addrs[index]) begin
      msr_read(addrs[index], {label, " reset value"}, value);
      tb_reads_checked++;
      if (value != resets[index]) begin
        tb_error($sformatf("%s: 0x%04h reads 0x%08h after reset, 0x%08h expected", label,
                           addrs[index], value, resets[index]));
      end
    end
    msr_compare({label, " reset values"});
    foreach (msr_last[r]) begin
      if (msr_last[r] != 0) tb_error($sformatf("%s: result %0d is %0d after reset", label, r, msr_last[r]));
    end
  endtask

  // Field rules, read-only words, the window and its neighbours, while idle
  task automatic msr_idle_refusals(input string label);
    int unsigned value;
    int unsigned multiple[4] = '{3, 5, 6, 7};
    int          unmapped[4] = '{'h021C, 'h03FC, 'h0C28, 'h0FFC};
    int          unaligned[3] = '{'h0202, 'h0805, 'h0C26};

    // MSR_CTRL: one action at a time; no action, unused bits and no strobe are accepted
    foreach (multiple[index]) begin
      msr_refuse(REG_MSR_CTRL, multiple[index], 'hF, 1'b1, $sformatf("%s: MSR_CTRL 0x%0h", label, multiple[index]));
    end
    msr_write(REG_MSR_CTRL, 0, 'hF, MSR_ACCEPT, {label, ": MSR_CTRL 0"});
    msr_write(REG_MSR_CTRL, 'hFFFF_FFF8, 'hF, MSR_ACCEPT, {label, ": MSR_CTRL unused bits"});
    msr_write(REG_MSR_CTRL, MSR_START, 'h0, MSR_ACCEPT, {label, ": START without strobes"});
    msr_write(REG_MSR_CTRL, MSR_STOP, 'hF, MSR_ACCEPT, {label, ": STOP while idle"});
    msr_status({label, ": after writes without an action"}, value);
    if (value != 0) tb_error($sformatf("%s: MSR_STATUS 0x%08h after writes without an action", label, value));

    // G of 0, P + G above D, and D = P + G
    msr_refuse(REG_MSR_GATE, 'h0000_0008, 'hF, 1'b1, {label, ": G 0"});
    msr_refuse(REG_MSR_GATE, (2000 << 16) | 1023, 'hF, 1'b1, {label, ": P + G above D"});
    msr_write(REG_MSR_GATE, (2000 << 16) | 48, 'hF, MSR_ACCEPT, {label, ": P + G at D"});
    msr_refuse(REG_MSR_DELAY, 2047, 'hF, 1'b1, {label, ": D below P + G"});
    msr_write(REG_MSR_DELAY, 2048, 'hF, MSR_ACCEPT, {label, ": D at P + G"});
    msr_read_back({label, ": gates at their limit"});

    // Ranges on the merged word
    msr_write(REG_MSR_GATE, MSR_GATE_RESET, 'hF, MSR_ACCEPT, {label, ": MSR_GATE reset value"});
    msr_refuse(REG_MSR_GATE, 0, 'h4, 1'b1, {label, ": G low byte 0"});
    msr_refuse(REG_MSR_GATE, 'h0F00_0000, 'h8, 1'b1, {label, ": G high bits past D"});
    msr_write(REG_MSR_GATE, 'h0000_00FF, 'h1, MSR_ACCEPT, {label, ": P low byte"});
    msr_refuse(REG_MSR_DELAY, 0, 'h2, 1'b1, {label, ": D high byte 0"});
    msr_read_back({label, ": merged writes"});

    // Every field at its largest, P + G raised above D by a MSR_DELAY write first
    msr_write(REG_MSR_DELAY, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_DELAY all ones"});
    msr_write(REG_MSR_GATE, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_GATE all ones"});
    msr_refuse(REG_MSR_DELAY, 5117, 'hF, 1'b1, {label, ": D below the largest P + G"});
    msr_write(REG_MSR_DELAY, 5118, 'hF, MSR_ACCEPT, {label, ": D at the largest P + G"});
    msr_write(REG_MSR_SELECT, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_SELECT all ones"});
    msr_write(REG_MSR_COUNT_LO, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_COUNT_LO all ones"});
    msr_write(REG_MSR_COUNT_HI, 'hFFFF_FFFF, 'hF, MSR_ACCEPT, {label, ": MSR_COUNT_HI all ones"});
    msr_read_back({label, ": fields at their largest"});
    msr_write(REG_MSR_SELECT, 0, 'hF, MSR_ACCEPT, {label, ": MSR_SELECT 0"});
    msr_write(REG_MSR_COUNT_HI, 0, 'hC, MSR_ACCEPT, {label, ": MSR_COUNT_HI upper bytes"});
    msr_read_back({label, ": MSR_SELECT 0"});
    msr_setup(8, 64, 2048, 0, MSR_SELECT_RESET, {label, ": reset values again"});
    msr_read_back({label, ": reset values again"});

    // Read-only words and the window
    msr_refuse(REG_MSR_STATUS, 0, 'hF, 1'b0, {label, ": MSR_STATUS write"});
    msr_refuse(MSR_WINDOW, 0, 'hF, 1'b0, {label, ": window write, R+A bin 0"});
    msr_refuse(MSR_WINDOW + 8 * MSR_R_A + 4, 'hFFFF_FFFF, 'hF, 1'b0, {label, ": window write, A bin 0 high"});
    msr_refuse(MSR_WINDOW + 8 * MSR_R_START_TS + 4, 1, 'h1, 1'b0, {label, ": window write, START_TS high"});
    msr_read(MSR_WINDOW + 8 * MSR_R_START_TS + 4, {label, ": last window word"}, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: START_TS high word 0x%08h after reset", label, value));

    // Unmapped neighbours and unaligned addresses
    foreach (unmapped[index]) begin
      msr_read(unmapped[index], {label, ": unmapped read"}, value);
      msr_refuse(unmapped[index], 0, 'hF, 1'b0, {label, ": unmapped write"});
    end
    foreach (unaligned[index]) begin
      msr_read(unaligned[index], {label, ": unaligned read"}, value);
      msr_refuse(unaligned[index], 0, 'hF, 1'b0, {label, ": unaligned write"});
    end
  endtask

  // A refused write set up at each edge of a clear sweep from x + 2
  task automatic msr_clearing_refusals(input string label);
    longint clear_edge;
    for (int offset = 0; offset < 73; offset++) begin
      msr_cause_clear(IRQ_CFG_ERROR);
      msr_write(REG_MSR_CTRL, MSR_CLEAR, 'hF, MSR_ACCEPT, {label, ": clear"});
      clear_edge = msr_op_done;
      msr_busy_refusal(offset, clear_edge + 2 + longint'(offset),
                       $sformatf("%s: kind %0d at clear + %0d", label, offset % 7, 2 + offset));
      msr_wait_idle(label);
    end
    msr_compare({label, ": after the sweeps"});
  endtask

  // Refusals while FILLING and COUNTING, reads while running, then a stop
  task automatic msr_run_refusals(input string label);
    longint value;
    int     results[12] = '{0, 1, 2, 3, 64, 65, 66, MSR_R_TRIGGERS, MSR_R_RA_SUM, MSR_R_A_SUM,
                            MSR_R_EDGES, MSR_R_START_TS};
    msr_setup(10, 100, 8000, 0, 'h000F_FFFF, label);
    msr_start(label);
    for (int kind = 0; kind < 7; kind++) begin
      msr_cause_clear(IRQ_CFG_ERROR);
      msr_busy_refusal(kind, tb_edge + 4, $sformatf("%s: kind %0d while FILLING", label, kind));
    end
    foreach (results[index]) msr_result(results[index], {label, ": read while FILLING"}, value);

    // Pulses through the fill and the counting
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 300.0e3);
    msr_wait_edge(msr_run_c0 + 200);
    for (int kind = 0; kind < 7; kind++) begin
      msr_cause_clear(IRQ_CFG_ERROR);
      msr_busy_refusal(kind, tb_edge + 4, $sformatf("%s: kind %0d while COUNTING", label, kind));
    end
    for (int round = 0; round < 4; round++) begin
      foreach (results[index]) msr_result(results[index], {label, ": read while COUNTING"}, value);
      cycles(500);
    end
    msr_stop(label);
    foreach (results[index]) msr_result(results[index], {label, ": read while DRAINING"}, value);
    pg_set(-1, "rate_cps", 0.0);
    msr_compare(label);
    samples(400);
  endtask

  // A refused write set up at each edge of the drain after a stop, from y + 2
  task automatic msr_draining_refusals(input string label);
    longint stop_edge;
    msr_setup(0, 1, 1, 0, 'h000F_FFFF, label);
    for (int offset = 0; offset < 43; offset++) begin
      msr_cause_clear(IRQ_CFG_ERROR);
      msr_write(REG_MSR_CTRL, MSR_START, 'hF, MSR_ACCEPT, {label, ": start"});
      if (offset % 4 == 0) fire(offset % 8, 1.0, amplitude(500, 4000), 0);
      cycles(30);
      msr_stop({label, ": stop"});
      stop_edge = msr_op_done;
      if (offset == 42) begin
        msr_write_at(REG_MSR_CTRL, MSR_STOP, stop_edge + 10, MSR_ACCEPT, {label, ": STOP while DRAINING"});
      end else begin
        msr_busy_refusal(offset, stop_edge + 2 + longint'(offset),
                         $sformatf("%s: kind %0d at stop + %0d", label, offset % 7, 2 + offset));
      end
      msr_wait_idle(label);
    end
    msr_compare(label);
  endtask

  // Writes whose transfers meet the end of a clear sweep or of a drain, set
  // up at each edge from before the transfer can reach the end to after it.
  // The block may accept or refuse those that meet it, and the model and the
  // register shadows follow its outcome.
  task automatic msr_busy_end_writes(input string label);
    int          addrs[5] = '{REG_MSR_CTRL, REG_MSR_CTRL, REG_MSR_SELECT, REG_MSR_DELAY,
                              REG_MSR_COUNT_LO};
    int          outcomes[2];
    longint      latency_w;
    longint      idle_edge;
    int unsigned data;
    string       name;
    msr_setup(0, 1, 1, 30, 'h000F_FFFF, label);
    latency_w = msr_write_latency();
    outcomes  = '{0, 0};
    for (int at_drain = 0; at_drain < 2; at_drain++) begin
      for (int kind = 0; kind < 5; kind++) begin
        for (longint offset = -latency_w - 2; offset <= 1; offset++) begin
          name = $sformatf("%s: kind %0d set up %0d edges from the end of %s", label, kind, offset,
                           at_drain != 0 ? "the drain" : "the sweep");
          if (at_drain != 0) begin
            msr_start(name);
            idle_edge = msr_run_u + MSR_DRAIN_EDGES;
          end else begin
            msr_write(REG_MSR_CTRL, MSR_CLEAR, 'hF, MSR_ACCEPT, name);
            idle_edge = msr_op_done + MSR_SWEEP_EDGES + 1;
          end
          case (kind)
            0:       data = MSR_START;
            1:       data = MSR_CLEAR;
            2:       data = msr_select ^ 'h0000_00FF;
            3:       data = msr_delay == 1 ? 2 : 1;
            default: data = msr_count_lo == 30 ? 31 : 30;
          endcase
          msr_write_at(addrs[kind], data, idle_edge + offset, MSR_EITHER, name);
          if (cm_msr_busy_window(msr_op_setup, msr_op_done) < 0) outcomes[msr_op_error]++;
          msr_wait_idle(name);
          msr_read_back(name);
        end
      end
    end
    tb_note($sformatf("%s: %0d writes met the end of BUSY, %0d accepted and %0d refused", label,
                      outcomes[0] + outcomes[1], outcomes[0], outcomes[1]));
    if (outcomes[0] + outcomes[1] == 0) tb_error($sformatf("%s: no write met the end of BUSY", label));
    msr_compare(label);
  endtask

  // START_TS far from the other results after a sync load, and the high
  // word following the last low-word read of any result
  task automatic msr_snapshot(input string label);
    int unsigned value;
    longint      expected;
    cm_tb.u_apb.write(REG_SYNC_LO, 'h1234_5678);
    cm_tb.u_apb.write(REG_SYNC_HI, 'hABCD);
    cm_tb.pulse_sync(2);
    cycles(20);
    msr_setup(8, 64, 2048, 500, 'h000F_FFFF, label);
    msr_start(label);
    msr_wait_edge(msr_run_c0 - longint'(latency));
    for (int ch = 0; ch < 4; ch++) fire(ch, 1.0 + 30 * ch, 2000.0, 0);
    msr_compare(label);
    if (msr_last[MSR_R_START_TS][47:32] != 'hABCD) begin
      tb_error($sformatf("%s: START_TS 0x%012h after a sync load of 0xABCD12345678", label,
                         msr_last[MSR_R_START_TS]));
    end

    msr_read(MSR_WINDOW + 8 * MSR_R_START_TS, {label, ": START_TS low"}, value);
    msr_read(MSR_WINDOW + 8 * MSR_R_EDGES, {label, ": EDGES low"}, value);
    msr_read(MSR_WINDOW + 8 * MSR_R_START_TS + 4, {label, ": START_TS high after EDGES low"}, value);
    expected = msr_last[MSR_R_EDGES] >> 32;
    tb_reads_checked++;
    if (longint'(value) != expected) begin
      tb_error($sformatf("%s: high word 0x%08h after a read of EDGES low, 0x%08h expected", label,
                         value, expected));
    end
    msr_read(MSR_WINDOW + 8 * MSR_R_EDGES, {label, ": EDGES low"}, value);
    msr_read(MSR_WINDOW + 8 * MSR_R_START_TS, {label, ": START_TS low"}, value);
    tb_reads_checked++;
    if (value != msr_last[MSR_R_START_TS][31:0]) begin
      tb_error($sformatf("%s: START_TS low 0x%08h, 0x%08h expected", label, value,
                         msr_last[MSR_R_START_TS][31:0]));
    end
    msr_read(REG_MSR_STATUS, {label, ": status between the words"}, value);
    msr_read(REG_MSR_SELECT, {label, ": select between the words"}, value);
    msr_read(MSR_WINDOW + 8 * MSR_R_EDGES + 4, {label, ": EDGES high after START_TS low"}, value);
    tb_reads_checked++;
    if (value != 'hABCD) begin
      tb_error($sformatf("%s: high word 0x%08h after a read of START_TS low, 0x0000ABCD expected", label, value));
    end
  endtask

  // MSR_DONE with and without its enable, and DONE until the next start or clear
  task automatic msr_done_interrupt(input string label);
    int unsigned value;
    longint      end_edge;
    msr_cause_clear(IRQ_MSR_DONE);
    msr_write(REG_IRQ_ENABLE, 1 << IRQ_MSR_DONE, 'hF, MSR_ACCEPT, label);
    msr_setup(0, 1, 1, 300, 'h000F_FFFF, label);
    msr_start(label);
    end_edge = msr_run_u;
    msr_watch_irq(end_edge, 1'b1, {label, ": enabled"});
    msr_status(label, value);
    if (!value[MSR_ST_DONE] || value[MSR_ST_BUSY]) tb_error($sformatf("%s: MSR_STATUS 0x%03h after the run", label, value));
    msr_cause_expect(IRQ_MSR_DONE, 1'b1, label);

    // Clearing the cause lowers irq_o, DONE stays
    msr_cause_clear(IRQ_MSR_DONE);
    cycles(4);
    if (cm_tb.irq !== 1'b0) tb_error($sformatf("%s: irq_o still high after MSR_DONE was cleared", label));
    msr_status(label, value);
    if (!value[MSR_ST_DONE]) tb_error($sformatf("%s: DONE cleared with the cause", label));

    // Without its enable the cause is raised and irq_o stays low
    msr_write(REG_IRQ_ENABLE, 0, 'hF, MSR_ACCEPT, label);
    msr_start(label);
    end_edge = msr_run_u;
    msr_status({label, ": next start"}, value);
    if (value[MSR_ST_DONE]) tb_error($sformatf("%s: DONE still set after a start", label));
    msr_watch_cause(end_edge, {label, ": disabled"});
    cycles(4);
    if (cm_tb.irq !== 1'b0) tb_error($sformatf("%s: irq_o high with MSR_DONE disabled", label));
    msr_compare(label);
    msr_clear(label);
    msr_status({label, ": clear"}, value);
    if (value[MSR_ST_DONE]) tb_error($sformatf("%s: DONE still set after a clear", label));
    msr_cause_clear(IRQ_MSR_DONE);
  endtask

  task automatic msr_registers();
    msr_sweep_after_reset("msr_registers");
    boot();
    msr_reset_values("msr_registers");
    msr_idle_refusals("msr_registers idle");
    msr_block_begin("model_one_tree.apb", "", 16'h00FF, 0);
    msr_clearing_refusals("msr_registers CLEARING");
    msr_run_refusals("msr_registers run");
    msr_draining_refusals("msr_registers DRAINING");
    msr_busy_end_writes("msr_registers end of BUSY");
    msr_snapshot("msr_registers snapshot");
    msr_done_interrupt("msr_registers MSR_DONE");
    stop_run("msr_registers", 1'b0);
  endtask

  // ==========================================================================
  // Gates at their limits
  // ==========================================================================
  // Write latency of the analyzer registers, from the last write
  function automatic longint msr_write_latency();
    return msr_op_done - msr_op_setup;
  endfunction

  // Strobes on the first edges of runs at the smallest lags, with START
  // written so that it completes at a planned edge. The runs alternate the
  // parity of n0 against that of the strobes.
  task automatic msr_first_edges(input string label);
    int counts[6] = '{2, 1, 3, 1, 2, 2};
    for (int pass = 0; pass < 4; pass++) begin
      longint start_edge;
      longint first;
      longint latency_w;
      int     gate;
      int     ch;
      int     slot;
      string  name;
      gate = pass < 2 ? 1 : 2;
      name = $sformatf("%s P 0 G %0d D %0d, pass %0d", label, gate, gate, pass);
      msr_setup(0, gate, gate, 40, 'h000F_FFFF, name);
      latency_w  = msr_write_latency();
      start_edge = tb_edge + longint'(latency) + 400;
      if (start_edge[0] != (1'(pass % 2) ^ msr_parity())) start_edge++;
      first = start_edge + 1;
      ch    = 0;
      slot  = 0;
      for (longint edge_k = first + 1; edge_k <= first + 12; edge_k++) begin
        if (edge_k[0] != msr_parity()) continue;
        for (int index = 0; index < counts[slot]; index++) begin
          msr_strobe_at(ch, edge_k, 2000.0);
          ch++;
        end
        slot++;
      end
      msr_write_at(REG_MSR_CTRL, MSR_START, start_edge - latency_w, MSR_ACCEPT, name);
      if (msr_op_done != start_edge) begin
        tb_error($sformatf("%s: START completed at edge %0d, planned %0d", name, msr_op_done, start_edge));
      end
      msr_compare(name);
    end
  endtask

  // Sixteen strobes on one edge, pairs, and neighbours two edges apart,
  // each run ended by a host stop
  task automatic msr_same_edge(input string label);
    for (int pass = 0; pass < 2; pass++) begin
      string name;
      int    gate;
      gate = pass + 1;
      name = $sformatf("%s P 0 G %0d D %0d", label, gate, gate);
      msr_setup(0, gate, gate, 0, 'h000F_FFFF, name);
      msr_start(name);
      for (int round = 0; round < 4; round++) begin
        real    height;
        longint edge_k;
        height = 1500.0 + 400.0 * round;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0, height, round % 2);
        samples(300);
        for (int ch = 0; ch < 8; ch += 2) begin
          fire(ch, 1.0, height, 0);
          fire(ch + 1, 1.0, height, 1);
        end
        samples(300);
        #(AT_HOST);
        edge_k = tb_edge + longint'(latency) + 300;
        if (edge_k[0] != msr_parity()) edge_k++;
        msr_strobe_at(8, edge_k, 2000.0);
        msr_strobe_at(9, edge_k + 2, 2000.0);
        msr_strobe_at(10, edge_k + 2, 2000.0);
        msr_strobe_at(11, edge_k + 4, 2000.0);
        msr_strobe_at(12, edge_k + 4, 2000.0);
        msr_strobe_at(13, edge_k + 4, 2000.0);
        samples(300);
      end
      samples(latency / 2 + 200);
      msr_stop(name);
      msr_compare(name);
      if (msr_widest_edge() != NUM_CHANNELS) begin
        tb_error($sformatf("%s: at most %0d strobes on one edge, sixteen planned", name, msr_widest_edge()));
      end
    end
  endtask

  // P 1023, G 4095 and D 8191, the largest D + G, with sixteen strobes every
  // 600 edges so that both gates hold 63 events or more
  task automatic msr_deep_gates(input string label);
    msr_setup(1023, 4095, 8191, 12000, 'h000F_FFFF, label);
    msr_start(label);
    while (tb_edge < msr_run_u - longint'(latency) - 400) begin
      real height;
      height = amplitude(600, 5000);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0, height, coin());
      samples(300);
    end
    msr_compare(label);
    tb_note($sformatf("%s: R+A bin 63 %0d, A bin 63 %0d", label, msr_last[63], msr_last[MSR_R_A+63]));
    if (msr_last[63] == 0 || msr_last[MSR_R_A+63] == 0) begin
      tb_error($sformatf("%s: the 63-or-more bins were not reached (%0d and %0d)", label, msr_last[63],
                         msr_last[MSR_R_A+63]));
    end
  endtask

  // A count time of 3,000 edges, strobes on the edges around c0 and around
  // the end edge u; the two runs put the strobe parity on both sides of each
  task automatic msr_count_end(input string label);
    for (int pass = 0; pass < 2; pass++) begin
      longint start_edge;
      longint edges_before;
      longint latency_w;
      string  name;
      int     ch;
      name = $sformatf("%s run %0d", label, pass);
      msr_setup(8, 64, 2048, 3000, 'h000F_FFFF, name);
      latency_w  = msr_write_latency();
      edges_before = msr_last[MSR_R_EDGES];
      start_edge = tb_edge + 200;
      if (start_edge[0] != (1'(pass) ^ msr_parity())) start_edge++;
      msr_write_at(REG_MSR_CTRL, MSR_START, start_edge - latency_w, MSR_ACCEPT, name);
      if (msr_op_done != start_edge) begin
        tb_error($sformatf("%s: START completed at edge %0d, planned %0d", name, msr_op_done, start_edge));
      end
      ch = 0;
      for (longint edge_k = msr_run_c0 - 2; edge_k <= msr_run_c0 + 1; edge_k++) begin
        if (edge_k[0] != msr_parity()) continue;
        msr_strobe_at(ch, edge_k, 2000.0);
        msr_strobe_at(ch + 1, edge_k, 2000.0);
        ch += 2;
      end
      for (int index = 0; index < 20; index++) begin
        fire(8 + index % 8, 1.0, amplitude(400, 5000), coin());
        samples(60);
      end
      msr_wait_edge(msr_run_u - longint'(latency) - 300);
      for (longint edge_k = msr_run_u - 2; edge_k <= msr_run_u + 1; edge_k++) begin
        if (edge_k[0] != msr_parity()) continue;
        msr_strobe_at(ch, edge_k, 2000.0);
        msr_strobe_at(ch + 1, edge_k, 2000.0);
        ch += 2;
      end
      msr_compare(name);
      if (msr_last[MSR_R_EDGES] - edges_before != 3000) begin
        tb_error($sformatf("%s: EDGES gained %0d, count time 3000", name, msr_last[MSR_R_EDGES] - edges_before));
      end
    end
  endtask

  // A stop during FILLING counts nothing and keeps START_TS; a stop while
  // idle changes nothing
  task automatic msr_fill_stop(input string label);
    longint      kept[MSR_RESULTS_ALL];
    int unsigned status_kept;
    int unsigned status_seen;
    msr_setup(8, 64, 8191, 0, 'h000F_FFFF, label);
    kept = msr_last;
    msr_start(label);
    for (int ch = 0; ch < 4; ch++) fire(ch, 1.0 + 20 * ch, amplitude(400, 5000), 0);
    cycles(latency + 1000);
    msr_stop(label);
    msr_compare(label);
    foreach (kept[r]) begin
      if (msr_last[r] != kept[r]) begin
        tb_error($sformatf("%s: result %0d changed from %0d to %0d by a run stopped while FILLING",
                           label, r, kept[r], msr_last[r]));
      end
    end
    msr_status(label, status_kept);
    msr_stop({label, ": STOP while idle"});
    msr_status({label, ": STOP while idle"}, status_seen);
    if (status_seen != status_kept) begin
      tb_error($sformatf("%s: STOP while idle changed MSR_STATUS from 0x%03h to 0x%03h", label,
                         status_kept, status_seen));
    end
  endtask

  // A bank swap under Poisson pulses while the analyzer counts
  task automatic msr_bank_swap(input string label);
    msr_setup(8, 64, 2048, 0, 'h000F_FFFF, label);
    msr_start(label);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pg_set(ch, "rate_cps", 300.0e3);
    cycles(4000);
    arm_swap(tb_edge + SWAP_MARGIN);
    wait_swap(label);
    wait_drained(label);
    cycles(4000);
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 400);
    msr_stop(label);
    msr_compare(label);
  endtask

  task automatic msr_edges();
    int counts[2];
    boot();
    msr_block_begin("model_one_tree.apb", "model_random_T8.apb", '1, 0);
    msr_calibrate();
    msr_first_edges("msr_edges first edges");
    msr_same_edge("msr_edges same edge");
    msr_clear("msr_edges clear");
    msr_compare("msr_edges after a clear");
    foreach (msr_last[r]) begin
      if (msr_last[r] != 0 && r != MSR_R_START_TS) tb_error($sformatf("msr_edges: result %0d is %0d after a clear", r, msr_last[r]));
    end
    msr_deep_gates("msr_edges P 1023 G 4095 D 8191");
    msr_count_end("msr_edges count time");
    msr_fill_stop("msr_edges stop while FILLING");
    msr_bank_swap("msr_edges bank swap");
    // Sixteen records on one edge at T = 1 leave the engine faster than the
    // event ring takes them, so the event queue may drop; each drop is counted
    stop_run("msr_edges", 1'b1);
    check_record_banks("msr_edges", counts);
    if (counts[0] == 0 || counts[1] == 0) tb_error("msr_edges: records of one bank only");
  endtask

  // ==========================================================================
  // Saturation
  // ==========================================================================
  // A bin or total is brought close to 2^48 - 1 in the block and in the
  // model, because 2^48 triggers would take far longer than any run. The
  // analyzer must be IDLE.
  task automatic msr_preset(input int r, input longint value);
    logic [MSR_VALUE_W-1:0] word;
    word = value[MSR_VALUE_W-1:0];
    @(posedge cm_tb.clk);
    #(AT_HOST);
`ifndef GATE_LEVEL
    /* verilator lint_off WIDTH */
    if (r < MSR_R_A) cm_tb.u_dut.u_msr.u_bins_ra.u_ram.memory_q[r] = word;
    else if (r < MSR_R_TRIGGERS) cm_tb.u_dut.u_msr.u_bins_a.u_ram.memory_q[r-MSR_R_A] = word;
    else cm_tb.u_dut.u_msr.u_totals.total_q[r-MSR_R_TRIGGERS] = word;
    /* verilator lint_on WIDTH */
`else
    tb_error("analyzer presets need the RTL");
`endif
    cm_msr_preset(r, value);
  endtask

  // Eight strobes 80 edges apart give A = 1 from the second on and R+A = 0;
  // a pair on one edge gives R+A = 1 (P 0, G 64, D 64)
  task automatic msr_train();
    for (int ch = 0; ch < 8; ch++) fire(ch, 1.0 + 40.0 * ch, 2000.0, 0);
    samples(600);
    fire(0, 1.0, 2500.0, 0);
    fire(1, 1.0, 2500.0, 0);
    samples(400);
  endtask

  task automatic msr_saturation();
    int unsigned status;
    int          presets[7] = '{0, 1, MSR_R_A, MSR_R_A + 1, MSR_R_TRIGGERS, MSR_R_RA_SUM, MSR_R_A_SUM};
    longint      margins[7] = '{5, 3, 7, 4, 20, 2, 10};
    boot();
    msr_block_begin("model_one_tree.apb", "", 16'h00FF, 0);
    msr_tally_on = 1'b0;
    msr_setup(0, 64, 64, 2000, 'h000F_FFFF, "msr_saturation");

    // EDGES brought exactly to 2^48 - 1 does not saturate
    msr_preset(MSR_R_EDGES, MSR_FULL - 2000);
    msr_start("msr_saturation EDGES to full");
    msr_compare("msr_saturation EDGES to full");
    msr_status("msr_saturation EDGES to full", status);
    if (msr_last[MSR_R_EDGES] != MSR_FULL) tb_error($sformatf("msr_saturation: EDGES 0x%012h", msr_last[MSR_R_EDGES]));
    if (status[MSR_ST_SATURATED]) tb_error("msr_saturation: SATURATED set by a total that reached 2^48 - 1 exactly");

    // Bins and totals just below full, hit across it
    foreach (presets[index]) msr_preset(presets[index], MSR_FULL - margins[index]);
    msr_compare("msr_saturation presets");
    msr_write(REG_MSR_COUNT_LO, 0, 'hF, MSR_ACCEPT, "msr_saturation");
    msr_start("msr_saturation");
    for (int round = 0; round < 3; round++) msr_train();
    samples(latency / 2 + 200);
    msr_stop("msr_saturation");
    msr_compare("msr_saturation saturated");
    msr_status("msr_saturation saturated", status);
    if (!status[MSR_ST_SATURATED]) tb_error("msr_saturation: SATURATED not set");
    foreach (presets[index]) begin
      tb_note($sformatf("msr_saturation: result %0d preset to 2^48 - 1 - %0d, now 0x%012h", presets[index],
                        margins[index], msr_last[presets[index]]));
    end
    if (msr_last[0] != MSR_FULL || msr_last[MSR_R_TRIGGERS] != MSR_FULL || msr_last[MSR_R_EDGES] != MSR_FULL) begin
      tb_error("msr_saturation: R+A bin 0, TRIGGERS or EDGES not held at 2^48 - 1");
    end

    // A clear zeroes every bin, total and SATURATED, and counting starts again
    msr_clear("msr_saturation clear");
    msr_compare("msr_saturation cleared");
    msr_status("msr_saturation cleared", status);
    if (status[MSR_ST_SATURATED]) tb_error("msr_saturation: SATURATED set after a clear");
    foreach (msr_last[r]) begin
      if (r != MSR_R_START_TS && msr_last[r] != 0) tb_error($sformatf("msr_saturation: result %0d is %0d after a clear", r, msr_last[r]));
    end
    msr_tally_on = 1'b1;
    msr_start("msr_saturation after the clear");
    msr_train();
    samples(latency / 2 + 200);
    msr_stop("msr_saturation after the clear");
    msr_compare("msr_saturation after the clear");
    stop_run("msr_saturation", 1'b0);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic msr_reset_run(input string label, input int pass);
    msr_wait_idle(label);
    msr_setup(8, 64, 2048, 40000, 'h000F_FFFF, label);
    msr_start(label);
    boot();
    if (pass == 0) begin
      msr_block_begin("model_one_tree.apb", "", 16'h00FF, 0);
    end else begin
      generator_defaults();
      cm_tb.u_adc.set_phase(16'(prng_next(prng)));
      cm_tb.u_adc.start();
      enable_channels(16'h00FF);
      load_model("model_one_tree.apb");
      safe_latency();
      cm_tb.u_ring.configure(RING_ADDR, 'h40000);
      cm_tb.u_axi.configure_delays(prng_next(prng), 40, 40, 20);
      start_run();
      samples(80);
    end
    while (tb_edge < msr_run_u - longint'(latency) - 600) begin
      fire(prng_range(prng, 0, 7), 1.0, amplitude(400, 5000), coin());
      if (coin() != 0) fire(prng_range(prng, 0, 7), 1.0 + prng_range(prng, 0, 3), amplitude(400, 5000), coin());
      samples(prng_range(prng, 40, 200));
    end
    msr_compare(label);
    stop_run(label, 1'b0);
  endtask

  task automatic msr_reset();
    // From the start state of the simulator
    msr_sweep_after_reset("msr_reset first");
    msr_reset_run("msr_reset run after the first reset", 0);

    // Reset under traffic while COUNTING
    msr_setup(8, 64, 2048, 0, 'h000F_FFFF, "msr_reset traffic");
    msr_start("msr_reset traffic");
    start_run();
    pg_set(0, "rate_cps", 2.0e6);
    pg_set(1, "rate_cps", 2.0e6);
    msr_wait_edge(msr_run_c0 + 3000);
    while (cm_tb.u_axi.beat == 0) @(posedge cm_tb.clk);
    tb_note($sformatf("msr_reset: reset at edge %0d while COUNTING, with %0d bursts accepted, beat %0d",
                      tb_edge, cm_tb.u_axi.bursts, cm_tb.u_axi.beat));
    cm_tb.u_adc.drive_in_reset = 1'b1;
    cm_tb.apply_reset(40);
    cm_tb.u_adc.drive_in_reset = 1'b0;
    pg_set(-1, "rate_cps", 0.0);
    msr_sweep_after_reset("msr_reset under traffic");
    msr_cause_expect(IRQ_MSR_DONE, 1'b0, "msr_reset under traffic");
    msr_compare("msr_reset after the reset");
    foreach (msr_last[r]) begin
      if (msr_last[r] != 0) tb_error($sformatf("msr_reset: result %0d is %0d after the reset", r, msr_last[r]));
    end
    msr_reset_run("msr_reset run after the reset under traffic", 1);
  endtask

  // ==========================================================================
  // Sustained rate with correlated bursts
  // ==========================================================================
  // The settings come from plusargs so that they can follow a separate study.
  // At 16 x 1 Mcps about half the pulses fall in a channel's dead time or
  // pile up, so few pairs of a burst survive; an efficiency of 1 and a gate
  // of twice the die-away keep the excess of reals above five standard
  // deviations within 320,000 edges a run.
  real    msr_burst_rate;
  real    msr_efficiency;
  real    msr_die_away;
  real    msr_poisson;
  real    msr_sigma_needed;
  int     msr_plus_p;
  int     msr_plus_g;
  int     msr_plus_d;
  int     msr_plus_classes;
  longint msr_plus_count;

  task automatic msr_sustained_settings();
    if (!$value$plusargs("burst_rate=%f", msr_burst_rate)) msr_burst_rate = 2.0e6;
    if (!$value$plusargs("efficiency=%f", msr_efficiency)) msr_efficiency = 1.0;
    if (!$value$plusargs("die_away=%f", msr_die_away)) msr_die_away = 8.0;
    if (!$value$plusargs("poisson_rate=%f", msr_poisson)) msr_poisson = 1.0e6;
    if (!$value$plusargs("msr_sigma=%f", msr_sigma_needed)) msr_sigma_needed = 5.0;
    if (!$value$plusargs("msr_p=%d", msr_plus_p)) msr_plus_p = 0;
    if (!$value$plusargs("msr_g=%d", msr_plus_g)) msr_plus_g = 32;
    if (!$value$plusargs("msr_d=%d", msr_plus_d)) msr_plus_d = 2048;
    if (!$value$plusargs("msr_classes=%d", msr_plus_classes)) msr_plus_classes = 2;
    if (!$value$plusargs("msr_count=%d", msr_plus_count)) msr_plus_count = 320000;
  endtask

  // Reals per trigger and the estimate of its standard deviation
  function automatic void msr_reals(longint triggers, longint ra_sum, longint a_sum, string what,
                                    output real reals, output real sigma);
    reals = triggers == 0 ? 0.0 : real'(ra_sum - a_sum) / real'(triggers);
    sigma = triggers == 0 ? 0.0 : $sqrt(real'(ra_sum + a_sum)) / real'(triggers);
    $display("MSR %s: S %0d, RA_SUM %0d, A_SUM %0d, reals per trigger %0.5f, sigma %0.5f",
             what, triggers, ra_sum, a_sum, reals, sigma);
  endfunction

  task automatic msr_sustained();
    longint      first[MSR_RESULTS_ALL];
    longint      both[MSR_RESULTS_ALL];
    real         reals[3];
    real         sigma[3];
    real         unused_reals;
    real         unused_sigma;
    real         difference;
    real         spread;
    real         start;
    int          detected;
    int          pulses;
    string       label;
    label = "msr_sustained";
    msr_sustained_settings();
    $display("MSR settings: Poisson %0.0f cps per channel, bursts %0.0f per second, efficiency %0.3f, die-away %0.2f samples, P %0d, G %0d, D %0d, CLASSES 0x%0h, count time %0d edges, %0.1f sigma needed",
             msr_poisson, msr_burst_rate, msr_efficiency, msr_die_away, msr_plus_p, msr_plus_g,
             msr_plus_d, msr_plus_classes, msr_plus_count, msr_sigma_needed);
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_model("model_trained.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    start_run();
    host_start(10000);
    samples(80);
    msr_setup(msr_plus_p, msr_plus_g, msr_plus_d, msr_plus_count, (msr_plus_classes << 16) | 'hFFFF, label);
    msr_clear(label);

    // Poisson pulses on every channel and correlated bursts across them
    pg_burst_set("efficiency", msr_efficiency);
    pg_burst_set("die_away", msr_die_away);
    pg_burst_set("amp_min", 200.0);
    pg_burst_set("amp_max", 4000.0);
    pg_burst_set("rate_cps", msr_burst_rate);
    pg_set(-1, "rate_cps", msr_poisson);
    cycles(4000);

    // Two runs added up, every result read between them
    msr_start({label, " run 1"});
    msr_compare({label, " run 1"});
    first = msr_last;
    msr_start({label, " run 2"});
    msr_compare({label, " runs 1 and 2"});
    both = msr_last;

    // The same settings on Poisson pulses alone
    pg_burst_set("rate_cps", 0.0);
    cycles(4000);
    msr_clear({label, " Poisson only"});
    msr_start({label, " Poisson only"});
    msr_compare({label, " Poisson only"});

    pg_set(-1, "rate_cps", 0.0);
    samples(400);
    host_stop();
    stop_run(label, 1'b0);

    pulses = 0;
    for (int index = 0; index < pg_burst_count(); index++) begin
      if (pg_burst_truth(index, start, detected) >= 0) pulses += detected;
    end
    $display("MSR bursts: %0d drawn, %0d pulses from them", pg_burst_count(), pulses);
    msr_reals(first[MSR_R_TRIGGERS], first[MSR_R_RA_SUM], first[MSR_R_A_SUM], "correlated run 1",
              unused_reals, unused_sigma);
    msr_reals(both[MSR_R_TRIGGERS] - first[MSR_R_TRIGGERS], both[MSR_R_RA_SUM] - first[MSR_R_RA_SUM],
              both[MSR_R_A_SUM] - first[MSR_R_A_SUM], "correlated run 2", unused_reals, unused_sigma);
    msr_reals(both[MSR_R_TRIGGERS], both[MSR_R_RA_SUM], both[MSR_R_A_SUM], "correlated runs 1 and 2",
              reals[0], sigma[0]);
    msr_reals(msr_last[MSR_R_TRIGGERS], msr_last[MSR_R_RA_SUM], msr_last[MSR_R_A_SUM], "Poisson only",
              reals[1], sigma[1]);
    difference = reals[0] - reals[1];
    spread     = $sqrt(sigma[0] * sigma[0] + sigma[1] * sigma[1]);
    $display("MSR excess reals per trigger %0.5f, sigma %0.5f (%0.2f sigma); each sigma is sqrt(RA_SUM + A_SUM) / S, the two combined in quadrature",
             difference, spread, spread > 0.0 ? difference / spread : 0.0);
    if (msr_sigma_needed <= 0.0) begin
      $display("MSR comparison with the Poisson-only run skipped on this line (+msr_sigma=0); every result was still checked against the model");
    end else if (spread <= 0.0 || difference < msr_sigma_needed * spread) begin
      tb_error($sformatf("%s: correlated reals per trigger exceed the Poisson-only ones by %0.5f, below %0.1f sigma of %0.5f",
                         label, difference, msr_sigma_needed, spread));
    end
  endtask
