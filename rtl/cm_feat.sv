// ============================================================================
// cm_feat.sv : pair feature extraction from the readback stream
// ============================================================================

module cm_feat
  import cm_pkg::*;
#(
    parameter int unsigned PAIR          = 0,
    parameter int unsigned CONTEXT_DEPTH = 4,
    parameter int unsigned PILEUP_DEPTH  = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  trigger_t                      front_feat_trigger_i,
    input  gate_end_t                     front_feat_gate_end_i,
    input  readback_t                     wbuf_feat_readback_i,
    input  channel_cfg_t    [        1:0] regs_feat_channel_i,
    output cfd_request_t                  feat_time_cfd_o,
    input  cfd_result_t                   time_feat_cfd_i,
    input  logic            [STAMP_W-1:0] time_feat_cycle_i,
    output feature_record_t               feat_arb_record_o,
    output logic                          feat_regs_busy_o
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================
  // CONTEXT_DEPTH covers the worst legal case: at T = 1 the dead time can be
  // as short as 10 samples, so four triggers of one channel can wait inside
  // the 40-sample readback delay while a fifth pulse is in its gate.
  localparam int unsigned CONTEXT_CNT_W = $clog2(CONTEXT_DEPTH + 1);
  localparam int unsigned PENDING_W = CONTEXT_CNT_W + 1;
  localparam int unsigned PILEUP_CNT_W = $clog2(PILEUP_DEPTH + 1);

  localparam int unsigned LEVEL_W = 23;
  localparam int unsigned TEN_W = SIGNED_W + 4;
  localparam int unsigned SCALED_W = SIGNED_W + BASELINE_FRAC + 1;
  localparam int unsigned WINDOW_W = 5;
  localparam int unsigned RISE_W = 5;
  localparam int unsigned OFFSET_W = CFD_OFFSET_W;
  localparam int unsigned TS_LOW_W = 24;
  localparam int unsigned TS_HIGH_W = TS_W - TS_LOW_W;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned PRODUCT_HI_W = FEATURE_W + 1;
  localparam int unsigned PRODUCT_W = PRODUCT_HI_W + GAIN_W;
  localparam int unsigned CLAMP_W = FEATURE_W + 2;
  localparam int unsigned ENERGY_SUM_W = CLAMP_W + 1;

  // A waiting gate start lies less than READ_DELAY samples ahead of the
  // readback, so its low bits identify it
  localparam int unsigned START_W = $clog2(READ_DELAY + 1);

  // The record is held F(ch) = 2 (LONG - PRE) + FEATURE_BASE edges after the
  // trigger slot edge, and the port edge is one or two edges before that slot
  // edge. The stamp is rebuilt one cycle before the record, where the cycle
  // counter reads the holding edge less one.
  localparam int unsigned STAMP_BACK = FEATURE_BASE;

  // Token stages count from the cycle after the last gate sample's results
  // are registered (three cycles after the readback presented it)
  localparam int unsigned FINISH_DELAY = 3;
  localparam int unsigned STAGE_OUTPUT = FEAT_LATENCY - FINISH_DELAY;
  localparam int unsigned STAGE_MULT = GAIN_W;
  localparam int unsigned STAGE_SHIFT = STAGE_OUTPUT - 1;
  localparam int unsigned TOKEN_STAGES = STAGE_OUTPUT + 1;

  // The product stays in its channel's registers until the next finish, so
  // the shift waits for the record and the energy is never held
  if (STAGE_SHIFT < STAGE_MULT + 1) begin : g_latency_error
    $error("cm_feat: FEAT_LATENCY %0d is too short for the energy pipeline", FEAT_LATENCY);
  end

  typedef logic signed [SIGNED_W-1:0] value_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Stamps and sequence numbers are not queued. The stamp keeps its low bit,
  // which gives the port age, and the sequence numbers of a channel follow
  // each other.
  typedef struct packed {
    logic [START_W-1:0]  gate_start;
    logic                stamp_low;
    logic [TS_W-1:0]     timestamp;
    logic [SAMPLE_W-1:0] baseline;
    value_t              peak;
  } context_t;

  typedef struct packed {
    logic                stamp_low;
    logic [TS_W-1:0]     timestamp;
    logic [SAMPLE_W-1:0] baseline;
    value_t              peak;
    logic [LEVEL_W-1:0]  level;
  } active_t;

  typedef struct packed {
    logic valid;
    logic odd;
  } token_t;

  function automatic feature_t saturate(input logic signed [ENERGY_SUM_W-1:0] value);
    if (value > ENERGY_SUM_W'(2 ** (FEATURE_W - 1) - 1)) begin
      return feature_t'(2 ** (FEATURE_W - 1) - 1);
    end else if (value < -ENERGY_SUM_W'(2 ** (FEATURE_W - 1))) begin
      return feature_t'(-(2 ** (FEATURE_W - 1)));
    end
    return value[FEATURE_W-1:0];
  endfunction

  // ==========================================================================
  // Readback register
  // ==========================================================================
  logic      readback_valid_q;
  readback_t readback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_valid_q <= 1'b0;
    end else begin
      readback_valid_q <= wbuf_feat_readback_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    readback_q.odd       <= wbuf_feat_readback_i.odd;
    readback_q.index     <= wbuf_feat_readback_i.index;
    readback_q.code      <= wbuf_feat_readback_i.code;
    readback_q.saturated <= wbuf_feat_readback_i.saturated;
    readback_q.repeated  <= wbuf_feat_readback_i.repeated;
  end

  assign readback_q.valid = readback_valid_q;

  // ==========================================================================
  // Token pipeline
  // ==========================================================================
  token_t [TOKEN_STAGES-1:0] token_q;
  logic                      finish;
  logic                      finish_odd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= {token_q[TOKEN_STAGES-2:0], token_t'{valid: finish, odd: finish_odd}};
    end
  end

  // ==========================================================================
  // Channel state
  // ==========================================================================
  context_t [         1:0]                    head;
  active_t  [         1:0]                    active;
  logic     [         1:0]                    active_q;
  logic     [         1:0]                    start;
  logic     [         1:0]                    in_gate;
  logic     [         1:0][       GATE_W-1:0] position;
  logic                                       last_live;
  logic     [         1:0][CONTEXT_CNT_W-1:0] context_count;
  logic     [         1:0]                    pileup_head;
  logic     [         1:0][ PILEUP_CNT_W-1:0] pileup_count;
  logic     [         1:0][        SEQ_W-1:0] next_seq_q;
  logic     [ LEVEL_W-1:0]                    start_level;

  logic                                       stage2_valid;
  logic                                       stage2_odd;
  logic                                       stage2_first;
  logic                                       stage2_last;
  logic                                       stage2_rise;
  logic     [OFFSET_W-1:0]                    stage2_offset;
  value_t                                     stage2_value;
  logic                                       stage2_short_end;
  logic                                       stage2_tail1_mark;
  logic                                       stage2_tail2_mark;
  sum_t                                       stage2_long_base;
  logic     [  RISE_W-1:0]                    stage2_rise_base;
  logic                                       stage2_found_ten_base;
  logic                                       stage2_found_ninety_base;
  logic                                       stage2_crossed_base;
  logic                                       stage2_saturated;
  logic                                       stage2_underrun;

  sum_t     [         1:0]                    short_sum_q;
  sum_t     [         1:0]                    long_sum_q;
  sum_t     [         1:0]                    tail1_sum_q;
  sum_t     [         1:0]                    tail2_sum_q;
  logic     [         1:0][       RISE_W-1:0] rise_q;
  logic     [         1:0]                    found_ten_q;
  logic     [         1:0]                    found_ninety_q;
  logic     [         1:0]                    crossed_q;
  logic     [         1:0]                    early_q;
  logic     [         1:0][     OFFSET_W-1:0] time_offset_q;
  value_t   [         1:0]                    cross_below_q;
  value_t   [         1:0]                    cross_above_q;
  logic     [         1:0]                    saturated_q;
  logic     [         1:0]                    underrun_q;

  sum_t                                       long_next;
  sum_t                                       tail1_next;
  sum_t                                       tail2_next;
  logic     [  RISE_W-1:0]                    rise_next;
  logic                                       found_ten;
  logic                                       found_ninety;
  logic                                       crossing;
  logic                                       crossed_next;

  logic     [         1:0]                    mult_busy_q;
  logic     [         1:0][ PRODUCT_HI_W-1:0] product_high_q;
  logic     [         1:0][       GAIN_W-1:0] product_low_q;

  logic     [         1:0][    FEATURE_W-1:0] hold_long;

  for (genvar ch = 0; ch < 2; ch++) begin : g_channel
    logic live;
    logic trigger_push;
    logic context_pop;

    assign live = readback_q.valid && (readback_q.odd == ch[0]);

    // ------------------------------------------------------------------------
    // Pending trigger contexts
    // ------------------------------------------------------------------------
    // The queue shifts toward entry 0 at every pop, so the head is a register
    context_t [CONTEXT_DEPTH-1:0] context_q;
    logic     [CONTEXT_CNT_W-1:0] context_slot;
    context_t                     pushed;

    assign context_pop = start[ch];
    assign trigger_push = front_feat_trigger_i.valid && (front_feat_trigger_i.odd == ch[0]) &&
        ((context_count[ch] != CONTEXT_CNT_W'(CONTEXT_DEPTH)) || context_pop);

    assign pushed.gate_start = front_feat_trigger_i.gate_start[START_W-1:0];
    assign pushed.stamp_low = front_feat_trigger_i.stamp[0];
    assign pushed.timestamp = front_feat_trigger_i.timestamp;
    assign pushed.baseline = front_feat_trigger_i.baseline;
    assign pushed.peak = front_feat_trigger_i.peak;

    assign context_slot = context_pop ? context_count[ch] - CONTEXT_CNT_W'(1) : context_count[ch];

    for (genvar entry = 0; entry < CONTEXT_DEPTH; entry++) begin : g_context
      logic load;

      assign load = trigger_push && (context_slot == CONTEXT_CNT_W'(entry));

      always_ff @(posedge clk_i) begin
        if (load) begin
          context_q[entry] <= pushed;
        end else if (context_pop && entry < CONTEXT_DEPTH - 1) begin
          context_q[entry] <= context_q[(entry+1)%CONTEXT_DEPTH];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        context_count[ch] <= '0;
      end else if (trigger_push != context_pop) begin
        context_count[ch] <= trigger_push ? context_count[ch] + CONTEXT_CNT_W'(1) :
            context_count[ch] - CONTEXT_CNT_W'(1);
      end
    end

    assign head[ch] = context_q[0];

    // ------------------------------------------------------------------------
    // Sequence number of the next record
    // ------------------------------------------------------------------------
    // A trigger that finds no earlier pulse of its channel before its record
    // sets the number, and every record counts it up.
    logic [PENDING_W-1:0] pending_q;
    logic                 record_here;
    logic                 seq_load;

    assign record_here = token_q[STAGE_OUTPUT].valid && (token_q[STAGE_OUTPUT].odd == ch[0]);
    assign seq_load = trigger_push &&
        ((pending_q == '0) || (pending_q == PENDING_W'(1) && record_here));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
      end else if (trigger_push != record_here) begin
        pending_q <= trigger_push ? pending_q + PENDING_W'(1) : pending_q - PENDING_W'(1);
      end
    end

    always_ff @(posedge clk_i) begin
      if (seq_load) begin
        next_seq_q[ch] <= front_feat_trigger_i.seq;
      end else if (record_here) begin
        next_seq_q[ch] <= next_seq_q[ch] + SEQ_W'(1);
      end
    end

    // ------------------------------------------------------------------------
    // Gate position
    // ------------------------------------------------------------------------
    logic [GATE_W-1:0] position_q;

    assign start[ch]    = live && !active_q[ch] && (context_count[ch] != '0) &&
        (readback_q.index[START_W-1:0] == head[ch].gate_start);
    assign in_gate[ch] = start[ch] || (live && active_q[ch]);
    assign position[ch] = start[ch] ? '0 : position_q;

    // A channel is in its gate only on its own readback samples, so the
    // last-sample test of the presented channel serves both
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[ch] <= 1'b0;
        position_q   <= '0;
      end else if (in_gate[ch]) begin
        active_q[ch] <= !last_live;
        position_q   <= position[ch] + GATE_W'(1);
      end
    end

    // A gate starts only on its own channel's sample, so the level product
    // of the presented channel serves both
    always_ff @(posedge clk_i) begin
      if (start[ch]) begin
        active[ch].stamp_low <= head[ch].stamp_low;
        active[ch].timestamp <= head[ch].timestamp;
        active[ch].baseline  <= head[ch].baseline;
        active[ch].peak      <= head[ch].peak;
        active[ch].level     <= start_level;
      end
    end

    // ------------------------------------------------------------------------
    // Pile-up results
    // ------------------------------------------------------------------------
    logic [PILEUP_DEPTH-1:0] pileup_q;
    logic [PILEUP_CNT_W-1:0] pileup_slot;
    logic                    pileup_push;
    logic                    pileup_pop;

    assign pileup_pop = token_q[0].valid && (token_q[0].odd == ch[0]) && (pileup_count[ch] != '0);
    assign pileup_push = front_feat_gate_end_i.valid && (front_feat_gate_end_i.odd == ch[0]) &&
        ((pileup_count[ch] != PILEUP_CNT_W'(PILEUP_DEPTH)) || pileup_pop);
    assign pileup_slot = pileup_pop ? pileup_count[ch] - PILEUP_CNT_W'(1) : pileup_count[ch];

    // Shifts toward entry 0 at every pop, like the contexts
    for (genvar entry = 0; entry < PILEUP_DEPTH; entry++) begin : g_pileup
      always_ff @(posedge clk_i) begin
        if (pileup_push && pileup_slot == PILEUP_CNT_W'(entry)) begin
          pileup_q[entry] <= front_feat_gate_end_i.pileup;
        end else if (pileup_pop && entry < PILEUP_DEPTH - 1) begin
          pileup_q[entry] <= pileup_q[(entry+1)%PILEUP_DEPTH];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pileup_count[ch] <= '0;
      end else if (pileup_push != pileup_pop) begin
        pileup_count[ch] <= pileup_push ? pileup_count[ch] + PILEUP_CNT_W'(1) :
            pileup_count[ch] - PILEUP_CNT_W'(1);
      end
    end

    assign pileup_head[ch] = pileup_q[0];

    // ------------------------------------------------------------------------
    // Gate sums, rise and crossing
    // ------------------------------------------------------------------------
    logic update;

    assign update = stage2_valid && (stage2_odd == ch[0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        found_ten_q[ch]    <= 1'b0;
        found_ninety_q[ch] <= 1'b0;
        crossed_q[ch]      <= 1'b0;
      end else if (update) begin
        found_ten_q[ch]    <= found_ten;
        found_ninety_q[ch] <= found_ninety;
        crossed_q[ch]      <= crossed_next;
      end
    end

    always_ff @(posedge clk_i) begin
      if (update) begin
        long_sum_q[ch]  <= long_next;
        rise_q[ch]      <= rise_next;
        saturated_q[ch] <= stage2_saturated;
        underrun_q[ch]  <= stage2_underrun;
      end
      if (update && stage2_short_end) begin
        short_sum_q[ch] <= long_next;
      end
    end

    // A tail register takes the long sum before its start and the difference
    // at the last sample. A tail starting at sample 0 is never marked, so the
    // gate start clears it.
    always_ff @(posedge clk_i) begin
      if (update && stage2_tail1_mark) begin
        tail1_sum_q[ch] <= long_next;
      end else if (update && stage2_last) begin
        tail1_sum_q[ch] <= tail1_next;
      end else if (update && stage2_first) begin
        tail1_sum_q[ch] <= '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (update && stage2_tail2_mark) begin
        tail2_sum_q[ch] <= long_next;
      end else if (update && stage2_last) begin
        tail2_sum_q[ch] <= tail2_next;
      end else if (update && stage2_first) begin
        tail2_sum_q[ch] <= '0;
      end
    end

    // The sample before the crossing is kept until the crossing is found
    always_ff @(posedge clk_i) begin
      if (update && !stage2_crossed_base && !crossing) begin
        cross_below_q[ch] <= stage2_value;
      end
      if (update && crossing) begin
        early_q[ch]       <= stage2_first;
        time_offset_q[ch] <= stage2_offset;
        cross_above_q[ch] <= stage2_value;
      end
    end

    // ------------------------------------------------------------------------
    // Energy multiplier
    // ------------------------------------------------------------------------
    // Shift-add over the 16 gain bits, one per cycle: a channel finishes at
    // most one pulse per 20 cycles, so a serial multiplier per channel is
    // smaller than a pipelined 21x16 array per pair.
    logic                           mult_start;
    logic                           mult_stop;
    logic signed [PRODUCT_HI_W-1:0] partial;

    assign mult_start = token_q[0].valid && (token_q[0].odd == ch[0]);
    assign mult_stop = token_q[STAGE_MULT].valid && (token_q[STAGE_MULT].odd == ch[0]);
    assign partial = $signed(
        product_high_q[ch]
    ) + (product_low_q[ch][0] ? $signed(
        PRODUCT_HI_W'($signed(hold_long[ch]))
    ) : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mult_busy_q[ch] <= 1'b0;
      end else if (mult_start || mult_stop) begin
        mult_busy_q[ch] <= mult_start;
      end
    end

    always_ff @(posedge clk_i) begin
      if (mult_start) begin
        product_high_q[ch] <= '0;
        product_low_q[ch]  <= regs_feat_channel_i[ch].energy_gain;
      end else if (mult_busy_q[ch]) begin
        product_high_q[ch] <= PRODUCT_HI_W'(partial >>> 1);
        product_low_q[ch]  <= {partial[0], product_low_q[ch][GAIN_W-1:1]};
      end
    end
  end

  // ==========================================================================
  // Stage 1: gate position, baseline subtraction, stage 2 operands
  // ==========================================================================
  // A channel's samples are two cycles apart, so its long sum and flags are
  // already updated by its previous stage 2 when stage 1 reads them. Stage 1
  // clears them at the gate start, which leaves a bare add in stage 2.
  logic                       odd_live;
  logic                       first_live;
  logic        [SAMPLE_W-1:0] signal;
  logic        [SAMPLE_W-1:0] baseline_live;
  logic        [  GATE_W-1:0] position_live;
  logic        [  GATE_W-1:0] rise_end;
  logic                       short_end;
  logic                       tail1_mark;
  logic                       tail2_mark;
  value_t                     value_live;
  logic signed [OFFSET_W-1:0] offset_live;

  assign odd_live = readback_q.odd;
  assign first_live = start[odd_live];
  assign signal = regs_feat_channel_i[odd_live].polarity ? ~readback_q.code : readback_q.code;
  assign baseline_live = first_live ? head[odd_live].baseline : active[odd_live].baseline;
  assign position_live = position[odd_live];
  assign rise_end      = GATE_W'(regs_feat_channel_i[odd_live].pre_trigger) + GATE_W'(regs_feat_channel_i[odd_live].peak_window);
  assign last_live = (position_live == regs_feat_channel_i[odd_live].long_len - GATE_W'(1));
  assign short_end = (position_live == regs_feat_channel_i[odd_live].short_len - GATE_W'(1));
  assign tail1_mark = (position_live == regs_feat_channel_i[odd_live].tail1_start - GATE_W'(1));
  assign tail2_mark = (position_live == regs_feat_channel_i[odd_live].tail2_start - GATE_W'(1));
  assign value_live = $signed({1'b0, signal}) - $signed({1'b0, baseline_live});

  // Level of a gate starting on this sample
  assign start_level = LEVEL_W'(regs_feat_channel_i[odd_live].cfd_fraction) *
      LEVEL_W'(head[odd_live].peak[SAMPLE_W-1:0]);

  // Offset o of a crossing at this sample, in samples from the trigger
  always_comb begin
    if (first_live) begin
      offset_live = -OFFSET_W'(regs_feat_channel_i[odd_live].pre_trigger);
    end else begin
      offset_live = OFFSET_W'(position_live[WINDOW_W-1:0]) - OFFSET_W'(1) -
          OFFSET_W'(regs_feat_channel_i[odd_live].pre_trigger);
    end
  end

  // The channel of stage 2 selects the record's channel and holds between
  // gates. The other stage 2 fields are used only with stage2_valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= in_gate[odd_live];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_odd <= 1'b0;
    end else if (in_gate[odd_live]) begin
      stage2_odd <= odd_live;
    end
  end

  always_ff @(posedge clk_i) begin
    stage2_first      <= first_live;
    stage2_last       <= last_live;
    stage2_rise       <= (position_live < rise_end);
    stage2_offset     <= offset_live;
    stage2_value      <= value_live;
    stage2_short_end  <= short_end;
    stage2_tail1_mark <= tail1_mark;
    stage2_tail2_mark <= tail2_mark;
  end

  // Running sums and flags, cleared at the gate start
  always_ff @(posedge clk_i) begin
    stage2_long_base         <= first_live ? '0 : long_sum_q[odd_live];
    stage2_rise_base         <= first_live ? '0 : rise_q[odd_live];
    stage2_found_ten_base    <= found_ten_q[odd_live] && !first_live;
    stage2_found_ninety_base <= found_ninety_q[odd_live] && !first_live;
    stage2_crossed_base      <= crossed_q[odd_live] && !first_live;
    stage2_saturated         <= (saturated_q[odd_live] && !first_live) || readback_q.saturated;
    stage2_underrun          <= (underrun_q[odd_live] && !first_live) || readback_q.repeated;
  end

  // ==========================================================================
  // Stage 2: gate sums, rise and crossing of the presented channel
  // ==========================================================================
  value_t                     peak2;
  logic signed [   TEN_W-1:0] nine_peak2;
  logic        [ LEVEL_W-1:0] level2;
  logic signed [   TEN_W-1:0] ten_value;
  logic signed [SCALED_W-1:0] scaled_value;
  logic                       above_ten;
  logic                       above_ninety;
  logic                       above_level;

  assign peak2 = active[stage2_odd].peak;
  assign nine_peak2 = (TEN_W'(peak2) <<< 3) + TEN_W'(peak2);
  assign level2 = active[stage2_odd].level;
  assign ten_value = (TEN_W'(stage2_value) <<< 3) + (TEN_W'(stage2_value) <<< 1);
  assign scaled_value = SCALED_W'(stage2_value) <<< BASELINE_FRAC;

  assign above_ten = ten_value >= TEN_W'(peak2);
  assign above_ninety = ten_value >= nine_peak2;
  assign above_level = scaled_value >= $signed({1'b0, level2});

  assign found_ten = stage2_found_ten_base || (stage2_rise && above_ten);
  assign found_ninety = stage2_found_ninety_base || (stage2_rise && above_ninety);
  assign crossing = stage2_rise && above_level && !stage2_crossed_base;
  assign crossed_next = crossing || stage2_crossed_base;

  // At the last sample a tail is the long sum less the sum before its start
  assign long_next = stage2_long_base + SUM_W'(stage2_value);
  assign tail1_next = stage2_long_base + SUM_W'(stage2_value) -
      (stage2_first ? '0 : tail1_sum_q[stage2_odd]);
  assign tail2_next = stage2_long_base + SUM_W'(stage2_value) -
      (stage2_first ? '0 : tail2_sum_q[stage2_odd]);
  assign rise_next = stage2_rise_base + RISE_W'(stage2_rise && found_ten && !found_ninety);

  assign finish = stage2_valid && stage2_last;
  assign finish_odd = stage2_odd;

  // ==========================================================================
  // Finish: shift and saturate sums, time base, CFD request
  // ==========================================================================
  logic                       done_odd;
  feature_t                   short_done;
  feature_t                   long_done;
  feature_t                   tail1_done;
  feature_t                   tail2_done;
  feature_t                   flags_done;
  logic signed [OFFSET_W-1:0] time_offset;
  logic signed [  OFFSET_W:0] base_offset;
  logic        [  TS_LOW_W:0] ts_low_sum;
  logic                       ts_increment;
  logic                       ts_decrement;

  assign done_odd = token_q[0].odd;

  function automatic feature_t shift_saturate(input sum_t sum, input logic [2:0] shift);
    sum_t shifted;
    shifted = sum >>> shift;
    return saturate(ENERGY_SUM_W'(shifted));
  endfunction

  always_comb begin
    short_done = shift_saturate(short_sum_q[done_odd], regs_feat_channel_i[done_odd].sum_shift);
    long_done = shift_saturate(long_sum_q[done_odd], regs_feat_channel_i[done_odd].sum_shift);
    tail1_done = shift_saturate(tail1_sum_q[done_odd], regs_feat_channel_i[done_odd].sum_shift);
    tail2_done = shift_saturate(tail2_sum_q[done_odd], regs_feat_channel_i[done_odd].sum_shift);

    flags_done = '0;
    flags_done[FLAG_SATURATED] = saturated_q[done_odd];
    flags_done[FLAG_PILEUP] = pileup_head[done_odd];
    flags_done[FLAG_NEG_TAIL] = tail1_sum_q[done_odd][SUM_W-1];
    flags_done[FLAG_CFD_EARLY] = early_q[done_odd];
    flags_done[FLAG_UNDERRUN] = underrun_q[done_odd];
  end

  assign time_offset = time_offset_q[done_odd];
  assign base_offset = {time_offset, 1'b0};

  // The 48-bit add is split: the low half and its carry here, the high half
  // one cycle later
  assign ts_low_sum   = {1'b0, active[done_odd].timestamp[TS_LOW_W-1:0]} +
      {1'b0, TS_LOW_W'(base_offset)};
  assign ts_increment = ts_low_sum[TS_LOW_W] && !time_offset[OFFSET_W-1];
  assign ts_decrement = !ts_low_sum[TS_LOW_W] && time_offset[OFFSET_W-1];

  // CFD request to the pair's lane
  logic         cfd_valid_q;
  cfd_request_t cfd_request_q;

  assign cfd_request_q.valid = cfd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfd_valid_q <= 1'b0;
    end else begin
      cfd_valid_q <= token_q[0].valid && crossed_q[done_odd] && !early_q[done_odd];
    end
  end

  // The crossing values are read in the request cycle, because the next gate
  // of the channel writes them at the end of that cycle at the earliest. Its
  // start replaces the level in the cycle before, so the level is registered.
  // Both registers are read only in the cycle after a finish and load at
  // every edge.
  logic               cfd_odd_q;
  logic [LEVEL_W-1:0] cfd_level_q;

  always_ff @(posedge clk_i) begin
    cfd_odd_q   <= done_odd;
    cfd_level_q <= active[done_odd].level;
  end

  assign cfd_request_q.odd = cfd_odd_q;
  assign cfd_request_q.below = cross_below_q[cfd_odd_q];
  assign cfd_request_q.above = cross_above_q[cfd_odd_q];
  assign cfd_request_q.level = cfd_level_q;

  assign feat_time_cfd_o = cfd_request_q;

  // ==========================================================================
  // Energy: shift and clamp, then offset and saturate into the record
  // ==========================================================================
  logic                        shift_odd;
  logic                        record_odd;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [PRODUCT_W-1:0] product_shifted;
  logic signed [  CLAMP_W-1:0] clamped;
  logic signed [  CLAMP_W-1:0] clamped_q;
  feature_t                    energy;

  assign shift_odd       = token_q[STAGE_SHIFT].odd;
  assign record_odd      = token_q[STAGE_OUTPUT].odd;
  assign product         = {product_high_q[shift_odd], product_low_q[shift_odd]};
  assign product_shifted = product >>> regs_feat_channel_i[shift_odd].energy_shift;

  always_comb begin
    if (product_shifted > PRODUCT_W'(2 ** (CLAMP_W - 1) - 1)) begin
      clamped = CLAMP_W'(2 ** (CLAMP_W - 1) - 1);
    end else if (product_shifted < -PRODUCT_W'(2 ** (CLAMP_W - 1))) begin
      clamped = CLAMP_W'(-(2 ** (CLAMP_W - 1)));
    end else begin
      clamped = product_shifted[CLAMP_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    clamped_q <= clamped;
  end

  assign energy = saturate(
      ENERGY_SUM_W'(clamped_q) + ENERGY_SUM_W'(regs_feat_channel_i[record_odd].energy_offset)
  );

  // ==========================================================================
  // Result holding, one record per channel
  // ==========================================================================
  // A channel's next pulse finishes at least 20 cycles after this one, and
  // its first write here comes after this record has been presented.
  logic [1:0][  FEAT_RISE:0][FEATURE_W-1:0] hold_features_q;
  logic [1:0][FEATURE_W-1:0]                hold_flags_q;
  logic [1:0]                               hold_stamp_low_q;
  logic [1:0][ SAMPLE_W-1:0]                hold_baseline_q;
  logic [1:0][ TS_LOW_W-1:0]                hold_ts_low_q;
  logic [1:0][TS_HIGH_W-1:0]                hold_ts_high_q;
  logic [1:0]                               hold_increment_q;
  logic [1:0]                               hold_decrement_q;
  logic [1:0][   FRAC_W-1:0]                hold_fraction_q;
  logic [1:0][ OFFSET_W-1:0]                hold_offset_q;

  for (genvar ch = 0; ch < 2; ch++) begin : g_hold
    logic finish_here;
    logic carry_here;
    logic fraction_here;

    assign finish_here   = token_q[0].valid && (done_odd == ch[0]);
    assign carry_here    = token_q[1].valid && (token_q[1].odd == ch[0]);
    assign fraction_here = time_feat_cfd_i.valid && (time_feat_cfd_i.odd == ch[0]);

    assign hold_long[ch] = hold_features_q[ch][FEAT_LONG];

    always_ff @(posedge clk_i) begin
      if (finish_here) begin
        hold_features_q[ch][FEAT_SHORT] <= short_done;
        hold_features_q[ch][FEAT_LONG]  <= long_done;
        hold_features_q[ch][FEAT_TAIL1] <= tail1_done;
        hold_features_q[ch][FEAT_TAIL2] <= tail2_done;
        hold_features_q[ch][FEAT_PEAK]  <= FEATURE_W'(active[ch].peak);
        hold_features_q[ch][FEAT_RISE]  <= FEATURE_W'(rise_q[ch]);
        hold_flags_q[ch]                <= flags_done;
        hold_stamp_low_q[ch]            <= active[ch].stamp_low;
        hold_baseline_q[ch]             <= active[ch].baseline;
        hold_ts_low_q[ch]               <= ts_low_sum[TS_LOW_W-1:0];
        hold_ts_high_q[ch]              <= active[ch].timestamp[TS_W-1:TS_LOW_W];
        hold_offset_q[ch]               <= time_offset;
        hold_increment_q[ch]            <= ts_increment;
        hold_decrement_q[ch]            <= ts_decrement;
      end else if (carry_here) begin
        hold_ts_high_q[ch] <= hold_ts_high_q[ch] + TS_HIGH_W'(hold_increment_q[ch]) -
            TS_HIGH_W'(hold_decrement_q[ch]);
      end

      if (finish_here) begin
        hold_fraction_q[ch] <= '0;
      end else if (fraction_here) begin
        hold_fraction_q[ch] <= time_feat_cfd_i.fraction;
      end
    end
  end

  // ==========================================================================
  // Record
  // ==========================================================================
  logic               stamp_odd;
  logic [ GATE_W-1:0] stamp_gates;
  logic [STAMP_W-1:0] stamp_base;
  logic [STAMP_W-1:0] record_stamp_q;

  // Stamp of the record: the port edge at an age of one, less one more where
  // the low bit shows an age of two
  assign stamp_odd = token_q[STAGE_OUTPUT-1].odd;
  assign stamp_gates = regs_feat_channel_i[stamp_odd].long_len -
      GATE_W'(regs_feat_channel_i[stamp_odd].pre_trigger);
  assign stamp_base = time_feat_cycle_i - (STAMP_W'(stamp_gates) <<< 1) - STAMP_W'(STAMP_BACK);

  // Read only with the record, so it loads at every edge
  always_ff @(posedge clk_i) begin
    record_stamp_q <= stamp_base - STAMP_W'(stamp_base[0] ^ hold_stamp_low_q[stamp_odd]);
  end

  always_comb begin
    feat_arb_record_o.valid = token_q[STAGE_OUTPUT].valid;
    feat_arb_record_o.pulse.channel = CHANNEL_W'(2 * PAIR) + CHANNEL_W'(record_odd);
    feat_arb_record_o.pulse.features[FEAT_RISE:0] = hold_features_q[record_odd];
    feat_arb_record_o.pulse.features[FEAT_ENERGY] = energy;
    feat_arb_record_o.pulse.features[FEAT_FLAGS] = hold_flags_q[record_odd];
    feat_arb_record_o.pulse.stamp = record_stamp_q;
    feat_arb_record_o.pulse.time_stamp = {
      hold_ts_high_q[record_odd], hold_ts_low_q[record_odd], hold_fraction_q[record_odd]
    };
    feat_arb_record_o.pulse.cfd_offset = hold_offset_q[record_odd];
    feat_arb_record_o.pulse.baseline = hold_baseline_q[record_odd];
    feat_arb_record_o.pulse.seq = next_seq_q[record_odd];
  end

  // ==========================================================================
  // Busy
  // ==========================================================================
  logic [TOKEN_STAGES-1:0] token_valid;
  logic                    tokens_busy;

  for (genvar stage = 0; stage < TOKEN_STAGES; stage++) begin : g_token
    assign token_valid[stage] = token_q[stage].valid;
  end

  assign tokens_busy = |token_valid;

  assign feat_regs_busy_o = (context_count[0] != '0) || (context_count[1] != '0) ||
      (pileup_count[0] != '0) || (pileup_count[1] != '0) || (|active_q) || stage2_valid ||
      tokens_busy;

  // ==========================================================================
  // Unused configuration
  // ==========================================================================
  logic unused_trigger;
  assign unused_trigger = ^{
    front_feat_trigger_i.gate_start[SAMPLE_INDEX_W-1:START_W],
    front_feat_trigger_i.stamp[STAMP_W-1:1]
  };

  logic unused_cfg;
  assign unused_cfg = ^{
    regs_feat_channel_i[0].enable,
    regs_feat_channel_i[0].baseline_shift,
    regs_feat_channel_i[0].deriv_lag,
    regs_feat_channel_i[0].sat_low,
    regs_feat_channel_i[0].sat_high,
    regs_feat_channel_i[0].trig_threshold,
    regs_feat_channel_i[0].rearm_threshold,
    regs_feat_channel_i[0].pileup_threshold,
    regs_feat_channel_i[0].dead_time,
    regs_feat_channel_i[0].score_threshold,
    regs_feat_channel_i[0].sink_table,
    regs_feat_channel_i[1].enable,
    regs_feat_channel_i[1].baseline_shift,
    regs_feat_channel_i[1].deriv_lag,
    regs_feat_channel_i[1].sat_low,
    regs_feat_channel_i[1].sat_high,
    regs_feat_channel_i[1].trig_threshold,
    regs_feat_channel_i[1].rearm_threshold,
    regs_feat_channel_i[1].pileup_threshold,
    regs_feat_channel_i[1].dead_time,
    regs_feat_channel_i[1].score_threshold,
    regs_feat_channel_i[1].sink_table
  };

endmodule
