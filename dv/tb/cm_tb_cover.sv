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

  // Rising-edge events of cg_front
  localparam int FRONT_STEP_LOSS        = 0;
  localparam int FRONT_CLOSE_PAIR       = 1;
  localparam int FRONT_FALL_STEP_LOSS   = 2;
  localparam int FRONT_STEP_COMPLETION  = 3;
  localparam int FRONT_DERIV_COMPLETION = 4;
  localparam int FRONT_REPEAT_SKIP      = 5;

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

  covergroup cg_front with function sample (int kind);
    cp_kind: coverpoint kind {
      bins step_rule_loss       = {FRONT_STEP_LOSS};
      bins close_pair_pileup    = {FRONT_CLOSE_PAIR};
      bins fall_step_loss       = {FRONT_FALL_STEP_LOSS};
      bins step_completes_deriv = {FRONT_STEP_COMPLETION};
      bins deriv_completes_step = {FRONT_DERIV_COMPLETION};
      bins repeat_skipped       = {FRONT_REPEAT_SKIP};
    }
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
  cg_front     u_front = new;

  // ==========================================================================
  // Rising edges
  // ==========================================================================
  // The model names the edges and the ports show their outcome. A counted
  // loss at a step crossing that is no derivative crossing, and one of those
  // on the fall of another pulse, are seen once the channel's CH_LOSSES reads
  // non-zero. A crossing that completes the edge before it, and a sample
  // whose outcome is set by leaving a repeated sample out, are seen at a read
  // of the channel's CH_TRIGGERS. A pile-up strobe is seen when its pulse has
  // two rising edges fewer than LAG samples apart in its long gate.
  logic [NUM_CHANNELS-1:0] pileup_q;

  always @(posedge cm_tb.clk) pileup_q <= cm_tb.decision_pileup;

  initial begin
    forever begin
      @(posedge cm_tb.clk);
      #(AT_CHECK + 2);
      if (!tb_in_reset && tb_edge >= 0) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (pileup_q[ch] === 1'b1 && cm_model_strobe_close(ch, tb_edge) != 0) begin
            u_front.sample(FRONT_CLOSE_PAIR);
          end
        end
      end
    end
  end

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
    int channel;
    counter = drop_counter(addr);
    if (counter != DROP_NONE && data != 0) u_drops.sample(counter);
    if (counter == DROP_LOSS && data != 0) begin
      channel = int'((addr - CH_BASE) / CH_STRIDE);
      if (cm_model_counter(channel, 6) != 0) u_front.sample(FRONT_STEP_LOSS);
      if (cm_model_counter(channel, 7) != 0) u_front.sample(FRONT_FALL_STEP_LOSS);
    end
    if (addr >= CH_BASE && addr < CH_BASE + NUM_CHANNELS * CH_STRIDE
        && (addr - CH_BASE) % CH_STRIDE == CH_TRIGGERS) begin
      channel = int'((addr - CH_BASE) / CH_STRIDE);
      if (cm_model_counter(channel, 8) != 0) u_front.sample(FRONT_STEP_COMPLETION);
      if (cm_model_counter(channel, 9) != 0) u_front.sample(FRONT_DERIV_COMPLETION);
      if (cm_model_counter(channel, 10) != 0) u_front.sample(FRONT_REPEAT_SKIP);
    end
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

endmodule
