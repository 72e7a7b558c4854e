// ============================================================================
// cm_tb_cover.sv : test plan cover points at the block's ports
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_cover
  import cm_pkg::*;
  import cm_tb_pkg::*;
();

  localparam int     RING_COUNT = 2;
  localparam longint BEAT_BYTES = longint'(AXI_DATA_W) / 8;

  // Drop and loss counters, in the order of the drop bins below
  localparam int DROP_FAB_EVENT  = 0;
  localparam int DROP_FAB_WAVE   = 1;
  localparam int DROP_FAB_HIST   = 2;
  localparam int DROP_HIST       = 3;
  localparam int DROP_RING_EVENT = 4;
  localparam int DROP_RING_WAVE  = 5;
  localparam int DROP_LATE       = 6;
  localparam int DROP_LOSS       = 7;
  localparam int DROP_NONE       = -1;

  // Analyzer events of cg_msr
  localparam int MSR_COVER_SAME_EDGE       = 0;
  localparam int MSR_COVER_RA_63           = 1;
  localparam int MSR_COVER_A_63            = 2;
  localparam int MSR_COVER_SATURATED_BIN   = 3;
  localparam int MSR_COVER_SATURATED_TOTAL = 4;
  localparam int MSR_COVER_COUNT_END       = 5;
  localparam int MSR_COVER_HOST_STOP       = 6;
  localparam int MSR_RESULT_BIN_63_RA      = 63;
  localparam int MSR_RESULT_BIN_63_A       = 127;
  localparam int MSR_RESULT_FIRST_TOTAL    = 128;
  localparam int MSR_RESULT_LAST_TOTAL     = 131;

  // ==========================================================================
  // Cover groups
  // ==========================================================================
  covergroup cg_class with function sample (int unsigned channel, int unsigned kind);
    cp_channel: coverpoint channel {bins channel[] = {[0 : 15]};}
    cp_class: coverpoint kind {
      bins gamma     = {CLASS_GAMMA};
      bins neutron   = {CLASS_NEUTRON};
      bins pileup    = {CLASS_PILEUP};
      bins saturated = {CLASS_SATURATED};
    }
    class_on_channel: cross cp_channel, cp_class;
  endgroup

  covergroup cg_release with function sample (int unsigned channels);
    cp_channels: coverpoint channels {
      bins one     = {1};
      bins two     = {2};
      bins several = {[3 : 15]};
      bins all     = {16};
    }
  endgroup

  covergroup cg_node with function sample (bit ratio);
    cp_type: coverpoint ratio {
      bins threshold = {1'b0};
      bins ratio     = {1'b1};
    }
  endgroup

  covergroup cg_ratio with function sample (int unsigned shift, int unsigned constant);
    cp_shift: coverpoint shift {bins k[] = {[0 : 15]};}
    cp_constant: coverpoint constant {
      bins zero = {0};
      bins full = {4095};
    }
  endgroup

  covergroup cg_trees with function sample (int unsigned trees);
    cp_trees: coverpoint trees {
      bins t1  = {1};
      bins t2  = {2};
      bins t3  = {3};
      bins t32 = {32};
      bins t64 = {64};
    }
  endgroup

  covergroup cg_ring_wrap with function sample (int unsigned ring);
    cp_ring: coverpoint ring {
      bins event_ring = {0};
      bins wave_ring  = {1};
    }
  endgroup

  covergroup cg_drops with function sample (int counter);
    cp_counter: coverpoint counter {
      bins fab_drop_event   = {DROP_FAB_EVENT};
      bins fab_drop_wave    = {DROP_FAB_WAVE};
      bins fab_drop_hist    = {DROP_FAB_HIST};
      bins hist_drops       = {DROP_HIST};
      bins event_ring_drops = {DROP_RING_EVENT};
      bins wave_ring_drops  = {DROP_RING_WAVE};
      bins late_count       = {DROP_LATE};
      bins ch_losses        = {DROP_LOSS};
    }
  endgroup

  covergroup cg_irq with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins cfg_error       = {IRQ_CFG_ERROR};
      bins overrun         = {IRQ_OVERRUN};
      bins underrun        = {IRQ_UNDERRUN};
      bins late            = {IRQ_LATE};
      bins event_watermark = {IRQ_EVENT_WATERMARK};
      bins event_error     = {IRQ_EVENT_ERROR};
      bins event_drop      = {IRQ_EVENT_DROP};
      bins wave_watermark  = {7};
      bins wave_error      = {8};
      bins wave_drop       = {9};
      bins fab_drop        = {IRQ_FAB_DROP};
      bins hist_drop       = {11};
      bins loss            = {IRQ_LOSS};
      bins bank_drained    = {IRQ_BANK_DRAINED};
    }
  endgroup

  // 1: a record time within 2^40 cycles below the wrap, 2: a record time
  // within 2^40 cycles past it, after a time below it in the same run
  covergroup cg_timestamp with function sample (int unsigned region);
    cp_region: coverpoint region {
      bins below_wrap = {1};
      bins past_wrap  = {2};
    }
  endgroup

  // Model bank swaps: 1 pulses of both banks in the engine, 2 a drain ended
  // after L edges, 3 a drain ended early by STATUS.IDLE
  covergroup cg_swap with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins both_banks_in_engine = {1};
      bins drain_by_time        = {2};
      bins drain_by_idle        = {3};
    }
  endgroup

  // An accepted ARM = 0 write completing at edge x while ARM reads 1: the
  // swap edge at x + 1 (the swap is made), or one edge later (cancelled)
  covergroup cg_disarm with function sample (int unsigned meeting);
    cp_meeting: coverpoint meeting {
      bins swap_at_next_edge = {3};
      bins swap_one_later    = {4};
    }
  endgroup

  // Multi-class models: the winning model class at each class count n_b
  // (code 4 (n_b - 1) + class), and the events of MULTICLASS_TIE,
  // MULTICLASS_AT_THRESHOLD and MULTICLASS_SWAP; -1 samples neither
  covergroup cg_multiclass with function sample (int winner, int kind);
    cp_winner: coverpoint winner {
      bins n1_class0 = {0};
      bins n1_class1 = {1};
      bins n2_class0 = {4};
      bins n2_class1 = {5};
      bins n3_class0 = {8};
      bins n3_class1 = {9};
      bins n3_class2 = {10};
      bins n4_class0 = {12};
      bins n4_class1 = {13};
      bins n4_class2 = {14};
      bins n4_class3 = {15};
    }
    cp_kind: coverpoint kind {
      bins tie_best_other      = {MULTICLASS_TIE};
      bins margin_at_threshold = {MULTICLASS_AT_THRESHOLD};
      bins swap_counts_differ  = {MULTICLASS_SWAP};
    }
  endgroup

  // Multiplicity analyzer: the events below, and each refusal of START
  // (code 0), CLEAR (1) or a configuration write (2) in the state that
  // cm_regs checked it against; -1 samples neither
  covergroup cg_msr with function sample (int kind, int refusal, int state);
    cp_kind: coverpoint kind {
      bins same_edge_at_p0 = {MSR_COVER_SAME_EDGE};
      bins ra_bin_63       = {MSR_COVER_RA_63};
      bins a_bin_63        = {MSR_COVER_A_63};
      bins saturated_bin   = {MSR_COVER_SATURATED_BIN};
      bins saturated_total = {MSR_COVER_SATURATED_TOTAL};
      bins count_time_end  = {MSR_COVER_COUNT_END};
      bins host_stop       = {MSR_COVER_HOST_STOP};
    }
    cp_refusal: coverpoint refusal {
      bins start  = {0};
      bins clear  = {1};
      bins configuration = {2};
    }
    cp_state: coverpoint state {
      bins clearing = {MSR_ST_CLEARING};
      bins filling  = {MSR_ST_FILLING};
      bins counting = {MSR_ST_COUNTING};
      bins draining = {MSR_ST_DRAINING};
    }
    refusal_in_state: cross cp_refusal, cp_state;
  endgroup

  cg_class     u_class = new;
  cg_release   u_release = new;
  cg_node      u_node = new;
  cg_ratio     u_ratio = new;
  cg_trees     u_trees = new;
  cg_ring_wrap u_ring_wrap = new;
  cg_drops     u_drops = new;
  cg_irq       u_irq = new;
  cg_timestamp u_timestamp = new;
  cg_swap      u_swap = new;
  cg_disarm    u_disarm = new;
  cg_multiclass u_multiclass = new;
  cg_msr       u_msr = new;

  // ==========================================================================
  // Decision strobes
  // ==========================================================================
  always @(posedge cm_tb.clk) begin
    int unsigned channels;
    channels = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (cm_tb.decision_gamma[ch] === 1'b1) u_class.sample(ch, int'(CLASS_GAMMA));
      if (cm_tb.decision_neutron[ch] === 1'b1) u_class.sample(ch, int'(CLASS_NEUTRON));
      if (cm_tb.decision_pileup[ch] === 1'b1) u_class.sample(ch, int'(CLASS_PILEUP));
      if (cm_tb.decision_saturated[ch] === 1'b1) u_class.sample(ch, int'(CLASS_SATURATED));
      if ((cm_tb.decision_gamma[ch] | cm_tb.decision_neutron[ch] | cm_tb.decision_pileup[ch] |
           cm_tb.decision_saturated[ch]) === 1'b1) begin
        channels++;
      end
    end
    if (channels != 0) u_release.sample(channels);
  end

  // ==========================================================================
  // APB transfers
  // ==========================================================================
  int unsigned trees;
  int unsigned ring_base[RING_COUNT];
  int unsigned ring_size[RING_COUNT];

  // Class counts and thresholds of each bank as accepted over APB. A bank's
  // records are judged with its settings when the host reads them, which
  // holds because no test rewrites a bank before its records are read.
  int          bank_sel;
  int          active_seen;
  int          class_count[NUM_BANKS];
  logic [23:0] threshold[NUM_BANKS][NUM_CHANNELS];

  function automatic int drop_counter(int unsigned addr);
    case (addr)
      REG_FAB_DROP_EVENT:      return DROP_FAB_EVENT;
      REG_FAB_DROP_WAVE:       return DROP_FAB_WAVE;
      REG_FAB_DROP_HIST:       return DROP_FAB_HIST;
      REG_HIST_DROPS:          return DROP_HIST;
      RING_EVENT + RING_DROPS: return DROP_RING_EVENT;
      RING_WAVE + RING_DROPS:  return DROP_RING_WAVE;
      REG_LATE_COUNT:          return DROP_LATE;
      default: begin
        if (addr >= CH_BASE && addr < CH_BASE + NUM_CHANNELS * CH_STRIDE &&
            (addr - CH_BASE) % CH_STRIDE == CH_LOSSES) begin
          return DROP_LOSS;
        end
        return DROP_NONE;
      end
    endcase
  endfunction

  // Model window writes are node words below the leaf offset of each tree
  function automatic void sample_write(int unsigned addr, logic [APB_DATA_W-1:0] data);
    if (addr >= MODEL_WINDOW && (addr - MODEL_WINDOW) % MODEL_TREE_STRIDE < MODEL_LEAF_OFFSET) begin
      u_node.sample(data[24]);
      if (data[24]) u_ratio.sample(int'(data[17:14]), int'(data[13:2]));
    end
    if (addr == REG_MODEL) trees = int'(data[6:0]);
    sample_class_write(addr, data);
    if (addr == REG_CTRL && data[0]) u_trees.sample(trees);
    for (int ring = 0; ring < RING_COUNT; ring++) begin
      int unsigned offset;
      offset = ring == 0 ? RING_EVENT : RING_WAVE;
      if (addr == offset + RING_BASE) ring_base[ring] = {data[31:3], 3'b000};
      if (addr == offset + RING_SIZE) ring_size[ring] = {data[31:3], 3'b000};
    end
  endfunction

  function automatic void sample_read(int unsigned addr, logic [APB_DATA_W-1:0] data);
    int counter;
    counter = drop_counter(addr);
    if (counter != DROP_NONE && data != 0) u_drops.sample(counter);
    if (addr == REG_IRQ_STATUS) begin
      for (int cause = 0; cause <= IRQ_BANK_DRAINED; cause++) begin
        if (data[cause]) u_irq.sample(cause);
      end
      if (data[IRQ_BANK_DRAINED]) sample_drain();
    end
    if (addr == REG_BANK_STATUS && int'(data[0]) != active_seen) begin
      active_seen = int'(data[0]);
      if (class_count[0] != class_count[1]) u_multiclass.sample(-1, MULTICLASS_SWAP);
    end
  endfunction

  // The block shows a finished drain, and the model tells how it ended
  int drains_seen;

  function automatic void sample_drain();
    longint first;
    longint last;
    int     count;
    count = cm_model_swap_count();
    if (count > drains_seen) begin
      case (cm_model_drain_end(count - 1, first, last))
        1: u_swap.sample(2);
        2: u_swap.sample(3);
        default: ;
      endcase
      drains_seen = count;
    end
  endfunction

  // A transfer completes at an edge with PSEL, PENABLE and PREADY high
  always @(posedge cm_tb.clk or negedge cm_tb.rst_n) begin
    if (cm_tb.rst_n !== 1'b1) begin
      drains_seen = 0;
      trees     = 1;
      bank_sel    = 0;
      active_seen = 0;
      class_count = '{1, 1};
      threshold   = '{default: 0};
      ring_base = '{default: 0};
      ring_size = '{default: 0};
    end else if (cm_tb.psel && cm_tb.penable && cm_tb.pready && cm_tb.pslverr === 1'b0) begin
      if (cm_tb.pwrite) sample_write(int'(cm_tb.paddr), cm_tb.pwdata);
      else sample_read(int'(cm_tb.paddr), cm_tb.prdata);
    end
  end

  // ==========================================================================
  // Model classes
  // ==========================================================================
  function automatic void sample_class_write(int unsigned addr, logic [APB_DATA_W-1:0] data);
    logic [31:0] merged;
    int          ch;
    if (addr == REG_BANK_SEL && cm_tb.pstrb[0]) bank_sel = int'(data[0]);
    if (addr == REG_CLASSES && cm_tb.pstrb[0]) class_count[bank_sel] = int'(data[2:0]);
    if (addr >= CH_BASE && addr < CH_BASE + NUM_CHANNELS * CH_STRIDE
        && (addr - CH_BASE) % CH_STRIDE == CH_SCORE_THRESHOLD) begin
      ch = int'((addr - CH_BASE) / CH_STRIDE);
      merged = 32'(threshold[bank_sel][ch]);
      for (int lane = 0; lane < 3; lane++) begin
        if (cm_tb.pstrb[lane]) merged[8*lane+:8] = data[8*lane+:8];
      end
      threshold[bank_sel][ch] = merged[23:0];
    end
  endfunction

  // Winner and margin of every event record the host has read
  int unsigned class_entries_seen;

  always @(posedge cm_tb.clk) begin
    if (cm_tb.u_ring.entries.size() < class_entries_seen) class_entries_seen = 0;
    while (class_entries_seen < cm_tb.u_ring.entries.size()) begin
      logic [63:0] word;
      int          bank;
      int          winner;
      word   = cm_tb.u_ring.entries[class_entries_seen][0];
      bank   = int'(word[6]);
      winner = int'(word[62:61]);
      u_multiclass.sample(4 * (class_count[bank] - 1) + winner, -1);
      if (winner == 0 && word[47:24] == threshold[bank][word[3:0]]) begin
        u_multiclass.sample(-1, MULTICLASS_AT_THRESHOLD);
      end
      class_entries_seen++;
    end
  end

  // ==========================================================================
  // Disarm at the swap edge
  // ==========================================================================
  longint disarm_seen = -1;

  always @(posedge cm_tb.clk) begin
    longint disarm_edge;
    int     meeting;
    meeting = cm_model_last_disarm(disarm_edge);
    if (disarm_edge != disarm_seen) begin
      disarm_seen = disarm_edge;
      if (meeting != 0) u_disarm.sample(meeting);
    end
  end

  // ==========================================================================
  // Both banks in the engine
  // ==========================================================================
  // Records in engine order that change bank within 28 issue edges overlap
  // in the engine, whatever their T_b, because a decision leaves at least 28
  // edges after its pulse's first tree.
  int unsigned records_seen;

  always @(posedge cm_tb.clk) begin
    if (cm_tb.u_ring.records.size() < records_seen) records_seen = 0;
    if (records_seen == 0 && cm_tb.u_ring.records.size() > 0) records_seen = 1;
    while (records_seen < cm_tb.u_ring.records.size()) begin
      if (cm_tb.u_ring.records[records_seen].entry[0][6] !== cm_tb.u_ring.records[records_seen-1].entry[0][6]
          && cm_tb.u_ring.records[records_seen].edge_issue
             - cm_tb.u_ring.records[records_seen-1].edge_issue <= 28) begin
        u_swap.sample(1);
      end
      records_seen++;
    end
  end

  // ==========================================================================
  // Ring wrap
  // ==========================================================================
  // A burst that ends at the ring end moves the write pointer back to the base
  always @(posedge cm_tb.clk) begin
    if (cm_tb.rst_n === 1'b1 && cm_tb.awvalid === 1'b1 && cm_tb.awready === 1'b1 &&
        int'(cm_tb.awid) < RING_COUNT) begin
      int     ring;
      longint burst_end;
      longint ring_end;
      ring      = int'(cm_tb.awid);
      burst_end = longint'(cm_tb.awaddr) + (longint'(cm_tb.awlen) + 1) * BEAT_BYTES;
      ring_end  = longint'(ring_base[ring]) + longint'(ring_size[ring]);
      if (ring_size[ring] != 0 && burst_end == ring_end) u_ring_wrap.sample(ring);
    end
  end

  // ==========================================================================
  // Timestamp wrap
  // ==========================================================================
  // Event records as the host has read them from ring memory
  int unsigned entries_seen;
  bit          below_seen;

  always @(posedge cm_tb.clk) begin
    if (cm_tb.u_ring.entries.size() < entries_seen) begin
      entries_seen = 0;
      below_seen   = 1'b0;
    end
    while (entries_seen < cm_tb.u_ring.entries.size()) begin
      logic [47:0] time_base;
      time_base = cm_tb.u_ring.entries[entries_seen][1][51:4];
      if (time_base[47:40] == '1) begin
        below_seen = 1'b1;
        u_timestamp.sample(1);
      end else if (time_base[47:40] == '0 && below_seen) begin
        u_timestamp.sample(2);
      end
      entries_seen++;
    end
  end

  // ==========================================================================
  // Multiplicity analyzer
  // ==========================================================================
  // The state comes from the analyzer's status port, which shows the state
  // of the edge before. A transfer completing at x was checked in the cycle
  // ending with x - 1, so the status of that cycle is the one it met.
  msr_status_t         msr_status_q;
  logic [NUM_CHANNELS-1:0] msr_strobe_q;
  logic [NUM_CHANNELS-1:0] msr_channels;
  logic [ NUM_CLASSES-1:0] msr_classes;
  int unsigned         msr_predelay;
  bit                  msr_stopped;
  int                  msr_low_result;
  bit                  msr_low_full;

  function automatic int msr_state(msr_status_t status);
    if (status.clearing) return MSR_ST_CLEARING;
    if (status.filling) return MSR_ST_FILLING;
    if (status.counting) return MSR_ST_COUNTING;
    if (status.draining) return MSR_ST_DRAINING;
    return -1;
  endfunction

  function automatic void msr_write(int unsigned addr, logic [APB_DATA_W-1:0] data, bit refused);
    bit config_write;
    config_write = addr == REG_MSR_SELECT || addr == REG_MSR_GATE || addr == REG_MSR_DELAY ||
                   addr == REG_MSR_COUNT_LO || addr == REG_MSR_COUNT_HI;
    if (refused && msr_status_q.busy) begin
      if (addr == REG_MSR_CTRL && data[2:0] == 3'b001) u_msr.sample(-1, 0, msr_state(msr_status_q));
      if (addr == REG_MSR_CTRL && data[2:0] == 3'b100) u_msr.sample(-1, 1, msr_state(msr_status_q));
      if (config_write) u_msr.sample(-1, 2, msr_state(msr_status_q));
    end
    if (!refused) begin
      if (addr == REG_MSR_SELECT) begin
        msr_channels = data[NUM_CHANNELS-1:0];
        msr_classes  = data[16+:NUM_CLASSES];
      end
      if (addr == REG_MSR_GATE) msr_predelay = int'(data[9:0]);
      if (addr == REG_MSR_CTRL && data[0]) msr_stopped = 1'b0;
      if (addr == REG_MSR_CTRL && data[1] && (msr_status_q.filling || msr_status_q.counting)) begin
        msr_stopped = 1'b1;
      end
    end
  endfunction

  // A result is read whole by its low word and then its high word
  function automatic void msr_read(int unsigned addr, logic [APB_DATA_W-1:0] data);
    int result;
    if (addr < MSR_WINDOW || addr >= MSR_WINDOW + 8 * MSR_RESULTS) return;
    result = int'((addr - MSR_WINDOW) / 8);
    if ((addr - MSR_WINDOW) % 8 == 0) begin
      if (result == MSR_RESULT_BIN_63_RA && data != 0) u_msr.sample(MSR_COVER_RA_63, -1, -1);
      if (result == MSR_RESULT_BIN_63_A && data != 0) u_msr.sample(MSR_COVER_A_63, -1, -1);
      msr_low_result = result;
      msr_low_full   = data == '1;
    end else if (result == msr_low_result && msr_low_full && data[15:0] == '1) begin
      if (result < MSR_RESULT_FIRST_TOTAL) u_msr.sample(MSR_COVER_SATURATED_BIN, -1, -1);
      else if (result <= MSR_RESULT_LAST_TOTAL) u_msr.sample(MSR_COVER_SATURATED_TOTAL, -1, -1);
    end
  endfunction

  // The analyzer's status is a net inside cm_top, which a netlist does not
  // keep, so the gate-level build samples none of these points
`ifndef GATE_LEVEL
  always @(posedge cm_tb.clk or negedge cm_tb.rst_n) begin
    if (cm_tb.rst_n !== 1'b1) begin
      msr_status_q   = '0;
      msr_strobe_q   = '0;
      msr_channels   = MSR_CHANNELS_RESET;
      msr_classes    = MSR_CLASSES_RESET;
      msr_predelay   = int'(MSR_PREDELAY_RESET);
      msr_stopped    = 1'b0;
      msr_low_result = -1;
      msr_low_full   = 1'b0;
    end else begin
      int unsigned events;
      msr_status_t status;
      status = cm_tb.u_dut.msr_regs_status;

      // The edge before was counted when the status now shows COUNTING
      events = $countones(msr_strobe_q);
      if (status.counting && msr_predelay == 0 && events >= 2) begin
        u_msr.sample(MSR_COVER_SAME_EDGE, -1, -1);
      end
      if (status.done_event) begin
        u_msr.sample(msr_stopped ? MSR_COVER_HOST_STOP : MSR_COVER_COUNT_END, -1, -1);
      end

      if (cm_tb.psel && cm_tb.penable && cm_tb.pready) begin
        if (cm_tb.pwrite) msr_write(int'(cm_tb.paddr), cm_tb.pwdata, cm_tb.pslverr === 1'b1);
        else if (cm_tb.pslverr === 1'b0) msr_read(int'(cm_tb.paddr), cm_tb.prdata);
      end

      msr_strobe_q = '0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (msr_channels[ch] &&
            ((msr_classes[CLASS_GAMMA] && cm_tb.decision_gamma[ch] === 1'b1) ||
             (msr_classes[CLASS_NEUTRON] && cm_tb.decision_neutron[ch] === 1'b1) ||
             (msr_classes[CLASS_PILEUP] && cm_tb.decision_pileup[ch] === 1'b1) ||
             (msr_classes[CLASS_SATURATED] && cm_tb.decision_saturated[ch] === 1'b1))) begin
          msr_strobe_q[ch] = 1'b1;
        end
      end
      msr_status_q = status;
    end
  end
`endif

  // ==========================================================================
  // Time of flight
  // ==========================================================================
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
