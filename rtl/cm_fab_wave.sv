// ============================================================================
// cm_fab_wave.sv : capture requests, window reads and lane realignment
// ============================================================================

module cm_fab_wave
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests
    input decision_t        tree_fab_decision_i,
    input logic             fab_wave_route_i,
    input channel_cfg_vec_t regs_fab_channel_i,

    // Write position of the pair buffers
    input logic         [  STAMP_W-1:0] time_fab_cycle_i,
    input pair_sample_t [NUM_PAIRS-1:0] adc_fab_sample_i,

    // Pair buffer reads
    output wbuf_read_t [NUM_PAIRS-1:0] fab_wbuf_read_o,
    input  wbuf_data_t [NUM_PAIRS-1:0] wbuf_fab_data_i,

    // Staging buffer
    input  logic                            stage_wave_room_i,
    output logic                            wave_stage_start_o,
    output wave_header_t                    wave_stage_header_o,
    output logic                            wave_stage_write_o,
    output logic         [WAVE_INDEX_W-1:0] wave_stage_index_o,
    output logic         [  AXI_DATA_W-1:0] wave_stage_data_o,
    output logic                            wave_stage_done_o,

    // Counting and status
    output logic wave_regs_drop_o,
    output logic wave_busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned LANES = AXI_DATA_W / 16;
  localparam int unsigned LANE_W = AXI_DATA_W / LANES;
  localparam int unsigned LANE_IDX_W = $clog2(LANES);
  localparam int unsigned REQUEST_DEPTH = 8;
  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUEST_DEPTH + 1);
  localparam int unsigned DISTANCE_W = STAMP_W - 1;
  localparam int unsigned REACH_W = DISTANCE_W + 1;
  localparam int unsigned SPAN_W = CAPTURE_LEN_W + 1;
  localparam int unsigned READ_WORDS_W = WAVE_WORDS_W;
  localparam int unsigned DROP_COUNT_W = 4;

  // Head evaluation: seven register stages, one of them waiting up to one
  // cycle for a sample of the request's channel
  localparam int unsigned SETTLE = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // A served window is read within WAVE_READ_BOUND cycles of the live sample
  // its start was decided on (65 words in six slots of eight, plus the
  // evaluation delay). The first word of the window is rewritten when the
  // sample 4 WORDS + 3 places after its lane 0 is written, so a request is
  // dropped once fewer than WAVE_READ_BOUND / 2 samples remain before that.
  localparam int unsigned LATE_REACH = WAVE_LATE_REACH;

  typedef struct packed {
    wave_header_t       header;
    logic [STAMP_W-1:0] stamp;
  } request_t;

  localparam int unsigned REQUEST_W = $bits(request_t);

  // ==========================================================================
  // Request queue
  // ==========================================================================
  // A routed record is registered with its capture length before it enters
  // the queue, so the table lookups stay off the queue's write path.
  request_t                       request_in;
  request_t                       arrival_q;
  logic                           arrival_valid_q;
  request_t                       head;
  logic     [      REQUEST_W-1:0] head_bits;
  logic                           request_room;
  logic                           head_valid;
  logic                           head_pop;
  logic     [REQUEST_COUNT_W-1:0] request_count;
  logic     [      CHANNEL_W-1:0] record_channel;

  assign record_channel                 = tree_fab_decision_i.pulse.channel;

  assign request_in.header.channel      = record_channel;
  assign request_in.header.class_id     = tree_fab_decision_i.class_id;
  assign request_in.header.model_class  = tree_fab_decision_i.model_class;
  assign request_in.header.bank         = tree_fab_decision_i.bank;
  assign request_in.header.seq          = tree_fab_decision_i.pulse.seq;
  assign request_in.header.score        = tree_fab_decision_i.score;
  assign request_in.header.time_stamp   = tree_fab_decision_i.pulse.time_stamp;
  assign request_in.header.flags        =
      tree_fab_decision_i.pulse.features[FEAT_FLAGS][WAVE_FLAGS_W-1:0];
  assign request_in.header.capture_len  = regs_fab_channel_i[record_channel].capture_len;
  assign request_in.stamp               = tree_fab_decision_i.pulse.stamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_valid_q <= 1'b0;
    end else begin
      arrival_valid_q <= fab_wave_route_i;
    end
  end

  always_ff @(posedge clk_i) begin
    arrival_q <= request_in;
  end

  cm_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(REQUEST_DEPTH)
  ) u_request_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (arrival_valid_q),
      .in_ready_o (request_room),
      .in_data_i  (arrival_q),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head_bits),
      .count_o    (request_count)
  );

  assign head = head_bits;

  // ==========================================================================
  // Head settling
  // ==========================================================================
  logic [SETTLE_W-1:0] settle_q;
  logic                settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (head_pop || !head_valid) begin
      settle_q <= '0;
    end else if (settle_q != SETTLE_W'(SETTLE)) begin
      settle_q <= settle_q + SETTLE_W'(1);
    end
  end

  assign settled = head_valid && settle_q == SETTLE_W'(SETTLE);

  // ==========================================================================
  // Window position
  // ==========================================================================
  // The trigger sample was taken at the first slot edge of its channel after
  // its stamp. The gate start was taken 2 PRE cycles earlier, and the distance
  // from it to the live sample of the channel, in samples, is half the cycle
  // difference. The live sample's index minus that distance is the gate
  // start's index. The 13-bit cycle difference is exact while the head is
  // younger than 8,192 cycles, which the late drop below ensures.
  // Stage 0: head fields, away from the queue's read multiplexer
  logic [    CHANNEL_W-1:0] head_channel_0_q;
  logic [      STAMP_W-1:0] head_stamp_0_q;
  logic [CAPTURE_LEN_W-1:0] head_len_0_q;
  logic [       PAIR_W-1:0] head_pair;

  always_ff @(posedge clk_i) begin
    head_channel_0_q <= head.header.channel;
    head_stamp_0_q   <= head.stamp;
    head_len_0_q     <= head.header.capture_len;
  end

  assign head_pair = head_channel_0_q[CHANNEL_W-1:1];

  // Stage 1: configuration, slot edge of the trigger sample and live sample
  // of the head's pair
  logic [               4:0] pre_1_q;
  logic [       STAMP_W-1:0] trigger_slot_1_q;
  logic                      live_valid_1_q;
  logic                      live_odd_1_q;
  logic [SAMPLE_INDEX_W-1:0] live_index_1_q;
  logic [       STAMP_W-1:0] live_slot_1_q;
  logic                      trigger_age_two;

  assign trigger_age_two = head_stamp_0_q[0] ~^ head_channel_0_q[0];

  always_ff @(posedge clk_i) begin
    pre_1_q          <= regs_fab_channel_i[head_channel_0_q].pre_trigger;
    trigger_slot_1_q <= head_stamp_0_q + STAMP_W'(1) + STAMP_W'(trigger_age_two);
    live_valid_1_q   <= adc_fab_sample_i[head_pair].valid;
    live_odd_1_q     <= adc_fab_sample_i[head_pair].odd;
    live_index_1_q   <= adc_fab_sample_i[head_pair].index;
    live_slot_1_q    <= time_fab_cycle_i - STAMP_W'(1);
  end

  // Stage 2: slot edge of the gate start
  logic [STAMP_W-1:0] gate_slot_2_q;

  always_ff @(posedge clk_i) begin
    gate_slot_2_q <= trigger_slot_1_q - STAMP_W'({pre_1_q, 1'b0});
  end

  // Stage 3: distance to the live sample, taken in the cycles that show the
  // head's channel
  logic [STAMP_W-1:0]        slot_difference;
  logic [DISTANCE_W-1:0]     distance_3_q;
  logic [SAMPLE_INDEX_W-1:0] live_index_3_q;
  logic                      live_3_q;

  assign slot_difference = live_slot_1_q - gate_slot_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_3_q <= 1'b0;
    end else if (live_odd_1_q == head_channel_0_q[0]) begin
      live_3_q <= live_valid_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (live_odd_1_q == head_channel_0_q[0]) begin
      distance_3_q   <= slot_difference[STAMP_W-1:1];
      live_index_3_q <= live_index_1_q;
    end
  end

  // Stage 4: index of the gate start
  logic [SAMPLE_INDEX_W-1:0] start_index_4_q;
  logic [    DISTANCE_W-1:0] distance_4_q;
  logic                      live_4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_4_q <= 1'b0;
    end else begin
      live_4_q <= live_3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    start_index_4_q <= live_index_3_q - distance_3_q[SAMPLE_INDEX_W-1:0];
    distance_4_q    <= distance_3_q;
  end

  // Stage 5: reach and span. The reach counts the samples from lane 0 of the
  // first word to the live sample, and the span from there to lane 3 of the
  // last word, whose write completes the window.
  logic [  LANE_IDX_W-1:0] start_lane;
  logic [     SPAN_W-1:0]  lane_plus_len;
  logic [    REACH_W-1:0]  reach_5_q;
  logic [     SPAN_W-1:0]  span_5_q;
  logic                    live_5_q;
  logic [WBUF_WORD_ADDR_W-1:0] word_5_q;
  logic [  LANE_IDX_W-1:0] lane_5_q;
  logic [READ_WORDS_W-1:0] read_words_5_q;

  assign start_lane    = start_index_4_q[LANE_IDX_W-1:0];
  assign lane_plus_len = SPAN_W'(head_len_0_q) + SPAN_W'(start_lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_5_q <= 1'b0;
    end else begin
      live_5_q <= live_4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    reach_5_q      <= REACH_W'(distance_4_q) + REACH_W'(start_lane);
    span_5_q       <= lane_plus_len | SPAN_W'(LANES - 1);
    word_5_q       <= start_index_4_q[SAMPLE_INDEX_W-1:LANE_IDX_W];
    lane_5_q       <= start_lane;
    read_words_5_q <= READ_WORDS_W'(lane_plus_len >> LANE_IDX_W) + READ_WORDS_W'(1);
  end

  // Stage 6: completeness and lateness
  logic                        complete_6_q;
  logic                        late_6_q;
  logic [WBUF_WORD_ADDR_W-1:0] word_6_q;
  logic [      LANE_IDX_W-1:0] lane_6_q;
  logic [    READ_WORDS_W-1:0] read_words_6_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_6_q <= 1'b0;
      late_6_q     <= 1'b0;
    end else begin
      complete_6_q <= reach_5_q >= REACH_W'(span_5_q);
      late_6_q     <= !live_5_q || reach_5_q >= REACH_W'(LATE_REACH);
    end
  end

  always_ff @(posedge clk_i) begin
    word_6_q       <= word_5_q;
    lane_6_q       <= lane_5_q;
    read_words_6_q <= read_words_5_q;
  end

  // ==========================================================================
  // Serve or drop the head
  // ==========================================================================
  // A request is served only when the reader is free and the staging buffer
  // has a slot for its whole entry, so its turn is spent only then. A late
  // head is dropped without waiting for either, which also bounds the age of
  // every request behind it.
  logic read_busy_q;
  logic serve;
  logic drop_late;

  assign drop_late = settled && late_6_q;
  assign serve     = settled && !late_6_q && complete_6_q && !read_busy_q && stage_wave_room_i;
  assign head_pop  = serve || drop_late;

  assign wave_stage_start_o  = serve;
  assign wave_stage_header_o = head.header;

  // ==========================================================================
  // Pair buffer reads
  // ==========================================================================
  logic [          PAIR_W-1:0] read_pair_q;
  logic                        read_odd_q;
  logic [WBUF_WORD_ADDR_W-1:0] read_addr_q;
  logic [    READ_WORDS_W-1:0] read_left_q;
  logic [    READ_WORDS_W-1:0] read_words_q;
  logic [      LANE_IDX_W-1:0] read_lane_q;
  logic [   CAPTURE_LEN_W-1:0] read_len_q;
  logic                        read_request;
  logic                        read_take;
  logic                        finish;

  // Capture slots are predicted from the pair stream, so a read is asked for
  // only in a cycle the macro is free and the take never waits on the pair
  // buffer's answer. The macro is written in the cycle that shows the
  // channel's lane 3 and read for the feature stream in the cycle after, and
  // the channel's next sample comes two cycles after its last, one index on.
  // The lane flop can still hold the previous capture's channel in the cycle
  // of a serve, so the cycle after it is never taken as a slot.
  logic [    PAIR_W-1:0] slot_pair;
  logic                  slot_odd;
  logic                  slot_valid;
  logic [LANE_IDX_W-1:0] slot_lane;
  logic                  slot_shows;
  logic              slot_write_now;
  logic              slot_write_next;
  logic              lane_two_q;
  logic              slot_free_q;

  assign slot_pair       = read_busy_q ? read_pair_q : head_pair;
  assign slot_odd        = read_busy_q ? read_odd_q : head_channel_0_q[0];
  assign slot_valid      = adc_fab_sample_i[slot_pair].valid;
  assign slot_lane       = adc_fab_sample_i[slot_pair].index[LANE_IDX_W-1:0];
  assign slot_shows      = adc_fab_sample_i[slot_pair].odd == slot_odd;
  assign slot_write_now  = slot_shows && slot_valid && slot_lane == LANE_IDX_W'(LANES - 1);
  assign slot_write_next = !slot_shows && lane_two_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_two_q  <= 1'b0;
      slot_free_q <= 1'b0;
    end else begin
      if (slot_shows) begin
        lane_two_q <= slot_valid && slot_lane == LANE_IDX_W'(LANES - 2);
      end
      slot_free_q <= !(slot_write_now || slot_write_next) && !serve;
    end
  end

  assign read_request = read_busy_q && read_left_q != '0 && slot_free_q;
  assign read_take    = read_request;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      fab_wbuf_read_o[pair].valid = read_request && read_pair_q == PAIR_W'(pair);
      fab_wbuf_read_o[pair].odd   = read_odd_q;
      fab_wbuf_read_o[pair].addr  = read_addr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_left_q <= '0;
    end else if (serve) begin
      read_busy_q <= 1'b1;
      read_left_q <= read_words_6_q;
    end else begin
      if (finish) begin
        read_busy_q <= 1'b0;
      end
      if (read_take) begin
        read_left_q <= read_left_q - READ_WORDS_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (serve) begin
      read_pair_q  <= head_pair;
      read_odd_q   <= head_channel_0_q[0];
      read_addr_q  <= word_6_q;
      read_words_q <= read_words_6_q;
      read_lane_q  <= lane_6_q;
      read_len_q   <= head_len_0_q;
    end else if (read_take) begin
      read_addr_q <= read_addr_q + WBUF_WORD_ADDR_W'(1);
    end
  end

  // ==========================================================================
  // Returned words
  // ==========================================================================
  logic                    return_valid_q;
  logic [  AXI_DATA_W-1:0] return_data_q;
  logic [READ_WORDS_W-1:0] received_q;
  logic                    first_return;
  logic                    last_return;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= 1'b0;
    end else begin
      return_valid_q <= read_busy_q && wbuf_fab_data_i[read_pair_q].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    return_data_q <= wbuf_fab_data_i[read_pair_q].data;
  end

  assign first_return = received_q == '0;
  assign last_return  = received_q == read_words_q - READ_WORDS_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= '0;
    end else if (serve) begin
      received_q <= '0;
    end else if (return_valid_q) begin
      received_q <= received_q + READ_WORDS_W'(1);
    end
  end

  // ==========================================================================
  // Lane realignment
  // ==========================================================================
  // Sample word k takes the lanes from the window's start lane up of buffer
  // word k and the lanes below it of word k + 1. It is formed when word k + 1
  // returns, and the last one after the last return when the window ends in
  // buffer word k itself. Whether the next word is the last is kept in a flop
  // to keep the compare off the data path.
  logic [        AXI_DATA_W-1:0] previous_q;
  logic                          flush_q;
  logic [        AXI_DATA_W-1:0] upper;
  logic [    2*AXI_DATA_W-1:0] joined;
  logic [        AXI_DATA_W-1:0] aligned;
  logic [        AXI_DATA_W-1:0] masked;
  logic                          emit;
  logic [      WAVE_INDEX_W-1:0] emit_index_q;
  logic [      WAVE_INDEX_W-1:0] last_index;
  logic                          at_last_q;
  logic                          emit_last;
  logic [READ_WORDS_W-1:0]       sample_words;

  assign sample_words = READ_WORDS_W'(read_len_q >> LANE_IDX_W) + READ_WORDS_W'(1);
  assign last_index   = WAVE_INDEX_W'(read_len_q >> LANE_IDX_W);
  assign emit         = (return_valid_q && !first_return) || flush_q;
  assign emit_last    = emit && at_last_q;
  assign upper        = flush_q ? '0 : return_data_q;
  assign joined       = {upper, previous_q};
  assign aligned      = joined[LANE_W*read_lane_q+:AXI_DATA_W];

  // Lanes past the last sample of the window read as zero
  always_comb begin
    masked = aligned;
    for (int lane = 0; lane < LANES; lane++) begin
      if (at_last_q && LANE_IDX_W'(lane) > read_len_q[LANE_IDX_W-1:0]) begin
        masked[LANE_W*lane+:LANE_W] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q      <= 1'b0;
      emit_index_q <= '0;
      at_last_q    <= 1'b0;
    end else begin
      flush_q <= return_valid_q && last_return && sample_words == read_words_q;
      if (serve) begin
        emit_index_q <= '0;
        at_last_q    <= (head_len_0_q >> LANE_IDX_W) == '0;
      end else if (emit) begin
        emit_index_q <= emit_index_q + WAVE_INDEX_W'(1);
        at_last_q    <= emit_index_q + WAVE_INDEX_W'(1) == last_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_valid_q) begin
      previous_q <= return_data_q;
    end
  end

  // ==========================================================================
  // Staging writes
  // ==========================================================================
  logic                    stage_write_q;
  logic                    stage_done_q;
  logic [WAVE_INDEX_W-1:0] stage_index_q;
  logic [  AXI_DATA_W-1:0] stage_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_write_q <= 1'b0;
      stage_done_q  <= 1'b0;
    end else begin
      stage_write_q <= emit;
      stage_done_q  <= emit_last;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_index_q <= emit_index_q;
    stage_data_q  <= masked;
  end

  // The reader is free from the cycle its last word is written
  assign finish             = emit_last;

  assign wave_stage_write_o = stage_write_q;
  assign wave_stage_index_o = stage_index_q;
  assign wave_stage_data_o  = stage_data_q;
  assign wave_stage_done_o  = stage_done_q;

  // ==========================================================================
  // Drops and status
  // ==========================================================================
  // A full queue and a late head can drop in one cycle, so late drops wait
  // in a count and leave in cycles without a full-queue drop.
  logic                    drop_full;
  logic                    drop_q;
  logic [DROP_COUNT_W-1:0] late_pending_q;
  logic                    late_emit;

  assign drop_full = arrival_valid_q && !request_room;
  assign late_emit = late_pending_q != '0 && !drop_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q         <= 1'b0;
      late_pending_q <= '0;
    end else begin
      drop_q         <= drop_full || late_emit;
      late_pending_q <= late_pending_q + DROP_COUNT_W'(drop_late) - DROP_COUNT_W'(late_emit);
    end
  end

  assign wave_regs_drop_o = drop_q;

  // Both slot edges are of the head's channel, so the difference is even, and
  // the pair buffers' ready only confirms the predicted slots
  logic unused_bits;
  assign unused_bits = ^{
    tree_fab_decision_i.valid,
    slot_difference[0],
    wbuf_fab_data_i[0].ready
  };

  assign wave_busy_o = arrival_valid_q || (request_count != '0) || read_busy_q || stage_write_q ||
      (late_pending_q != '0) || drop_q;

endmodule
