// ============================================================================
// cm_fab_wave_checker.sv : capture order, window reads and staging
// ============================================================================

// Checkers look at a few fields of the structs they are given, and the
// reference positions are 64-bit integers indexed modulo their array sizes
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module cm_fab_wave_checker
  import cm_pkg::*;
#(
    parameter int unsigned READ_BOUND = WAVE_READ_BOUND,
    parameter int unsigned LATE_REACH = WAVE_LATE_REACH
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             [  STAMP_W-1:0] time_fab_cycle_i,
    input pair_sample_t     [NUM_PAIRS-1:0] adc_fab_sample_i,
    input channel_cfg_vec_t                 regs_fab_channel_i,

    // Request queue and head
    input logic                             record_bank,
    input logic         [MODEL_CLASS_W-1:0] record_model_class,
    input logic                             route,
    input logic                             request_room,
    input wave_header_t                     request_header,
    input logic         [      STAMP_W-1:0] request_stamp,
    input logic                             head_pop,
    input wave_header_t                     head_header,
    input logic                             serve,
    input logic                             drop_late,
    input logic                             read_busy_q,
    input logic                             stage_room,
    input logic                             complete_6_q,
    input logic         [              3:0] late_pending_q,
    input logic                             late_emit,

    // Pair buffer reads
    input wbuf_read_t [NUM_PAIRS-1:0] fab_wbuf_read_o,
    input wbuf_data_t [NUM_PAIRS-1:0] wbuf_fab_data_i,
    input logic                       read_take,

    // Staging
    input logic                    stage_write,
    input logic [WAVE_INDEX_W-1:0] stage_index,
    input logic [  AXI_DATA_W-1:0] stage_data,
    input logic                    stage_done,
    input logic [             1:0] full_q,
    input logic [             1:0] complete_q,
    input logic                    fill_slot_q,
    input logic                    write_slot_q,
    input logic                    drain_slot_q,
    input logic                    ram_read,
    input logic                    issue_q,
    input logic                    out_room,

    // Output
    input wave_word_t fab_dma_wave_o,
    input logic       dma_fab_wave_ready_i,
    input logic       fab_regs_drop_wave_o,
    input logic       fab_regs_busy_o
);

  localparam int unsigned HISTORY = 4096;
  localparam longint HEAD_AGE_BOUND = 3520;
  localparam int unsigned WORDS = 2 ** WBUF_WORD_ADDR_W;

  typedef struct {
    int unsigned channel;
    logic        bank;
    int unsigned model_class;
    int unsigned seq;
    int unsigned samples;
    longint      gate;
    longint      gate_slot;
  } request_t;

  // ==========================================================================
  // Reference positions
  // ==========================================================================
  // Each channel's samples are numbered from reset in the checker, with the
  // slot edge and contents of the last HISTORY of them. The index space X
  // adds the channel's fixed offset between that number and the buffer index.
  longint               epoch_q;
  longint               now;
  longint               sample_count_q[NUM_CHANNELS];
  longint               last_x_q      [NUM_CHANNELS];
  int unsigned          offset_q      [NUM_CHANNELS];
  longint               slot_of_q     [NUM_CHANNELS] [HISTORY];
  logic        [  15:0] lane_of_q     [NUM_CHANNELS] [HISTORY];

  assign now = epoch_q * longint'(2 ** STAMP_W) + longint'(time_fab_cycle_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        sample_count_q[ch] <= 0;
        last_x_q[ch]       <= -1;
        offset_q[ch]       <= 0;
      end
    end else begin
      if (time_fab_cycle_i == '1) begin
        epoch_q <= epoch_q + 1;
      end
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        automatic pair_sample_t sample = adc_fab_sample_i[pair];
        automatic int ch = 2 * pair + int'(sample.odd);
        automatic longint number = sample_count_q[ch];
        automatic int unsigned offset = (int'(sample.index) - int'(number % 1024) + 1024) % 1024;
        if (sample.valid) begin
          sample_count_q[ch]                       <= number + 1;
          offset_q[ch]                             <= offset;
          last_x_q[ch]                             <= number + longint'(offset);
          slot_of_q[ch][number%HISTORY]            <= now - 1;
          lane_of_q[ch][number%HISTORY]            <= {sample.repeated, sample.saturated, sample.code};
        end
      end
    end
  end

  // ==========================================================================
  // Requests in record order
  // ==========================================================================
  request_t    waiting_q    [$];
  request_t    served_q     [$];
  request_t    current_q;
  longint      serve_cycle_q;
  longint      first_word_q;
  int unsigned read_words_q;
  int unsigned reads_q;
  int unsigned writes_q;
  logic        [AXI_DATA_W-1:0] staged_q[$];
  int unsigned delivered_q;
  int unsigned entry_words_q;
  longint      drops_expected_q;
  longint      drops_seen_q;
  logic        record_bank_q;
  logic        [MODEL_CLASS_W-1:0] record_model_class_q;

  function automatic longint gate_sample(wave_header_t header, logic [STAMP_W-1:0] stamp);
    automatic int unsigned ch = int'(header.channel);
    automatic longint port = now - longint'((int'(time_fab_cycle_i) - int'(stamp) + 2 ** STAMP_W) %
                                            (2 ** STAMP_W));
    automatic longint slot = (((port + 1) % 2) == longint'(ch % 2)) ? port + 1 : port + 2;
    automatic longint last = sample_count_q[ch] - 1;
    automatic longint trigger = last - (slot_of_q[ch][last%HISTORY] - slot) / 2;
    if (trigger < 0 || slot_of_q[ch][trigger%HISTORY] != slot) begin
      $error("cm_fab_wave_checker: no sample of channel %0d at slot edge %0d", ch, slot);
    end
    return trigger - longint'(regs_fab_channel_i[ch].pre_trigger);
  endfunction

  function automatic longint reach_of(request_t request);
    automatic longint start_x = request.gate + longint'(offset_q[request.channel]);
    return last_x_q[request.channel] - 4 * (start_x / 4);
  endfunction

  // ==========================================================================
  // Checks of the cycle
  // ==========================================================================
  request_t                   head;
  request_t                   delivered_head;
  logic                       order_ok;
  logic                       drop_needed;
  logic                       serve_in_time;
  longint                     read_word;
  wbuf_read_t                 read;
  logic                       read_at_word;
  logic                       read_counted;
  logic                       read_complete;
  logic                       read_fresh;
  logic                       read_in_time;
  logic      [AXI_DATA_W-1:0] expected_stage;
  logic                       done_exact;
  logic                       header_ok;
  logic                       sample_ok;
  logic                       framing_ok;
  logic      [AXI_DATA_W-1:0] delivered;
  int unsigned                entry_words;

  always_comb begin
    head           = '{default: 0};
    delivered_head = '{default: 0};
    if (waiting_q.size() != 0) head = waiting_q[0];
    if (served_q.size() != 0) delivered_head = served_q[0];

    order_ok = waiting_q.size() != 0 && int'(head_header.channel) == head.channel &&
        int'(head_header.seq) == head.seq;
    drop_needed   = reach_of(head) >= longint'(LATE_REACH);
    serve_in_time = reach_of(head) < longint'(LATE_REACH) + 4;

    read_word     = first_word_q + longint'(reads_q);
    read          = fab_wbuf_read_o[current_q.channel/2];
    read_at_word  = read.valid && read.odd == current_q.channel[0] &&
        int'(read.addr) == int'(read_word % WORDS);
    read_counted  = reads_q < read_words_q;
    read_complete = last_x_q[current_q.channel] >= 4 * read_word + 3;
    read_fresh    = last_x_q[current_q.channel] < 4 * (read_word + WORDS) + 3;
    read_in_time  = now - serve_cycle_q <= longint'(READ_BOUND) - 5;

    expected_stage = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (longint'(4 * writes_q + lane) < longint'(current_q.samples)) begin
        expected_stage[16*lane+:16] =
            lane_of_q[current_q.channel][(current_q.gate+4*writes_q+lane)%HISTORY];
      end
    end
    done_exact = stage_write && writes_q + 1 == (current_q.samples + 3) / 4 &&
        reads_q == read_words_q;

    delivered   = fab_dma_wave_o.data;
    entry_words = (delivered_q == 0) ? WAVE_HEADER_WORDS + (delivered_head.samples + 3) / 4
                                     : entry_words_q;
    header_ok   = served_q.size() != 0 && fab_dma_wave_o.first &&
        int'(delivered[3:0]) == delivered_head.channel &&
        int'(delivered[23:8]) == delivered_head.seq &&
        int'(delivered[56:48]) == delivered_head.samples && delivered[6] == delivered_head.bank &&
        int'(delivered[62:61]) == delivered_head.model_class && delivered[7] == 1'b0 &&
        delivered[63] == 1'b0 && delivered[60:57] == '0 &&
        int'(fab_dma_wave_o.words) == entry_words;
    sample_ok   = staged_q.size() != 0 && staged_q[0] == delivered;
    framing_ok  = fab_dma_wave_o.last == (delivered_q + 1 == entry_words) &&
        (fab_dma_wave_o.first == (delivered_q == 0)) &&
        (delivered_q != 1 || delivered[63:61] == '0);
  end

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q.delete();
      served_q.delete();
      staged_q.delete();
      reads_q          <= 0;
      writes_q         <= 0;
      read_words_q     <= 0;
      delivered_q      <= 0;
      entry_words_q    <= 0;
      drops_expected_q <= 0;
      drops_seen_q     <= 0;
      serve_cycle_q    <= 0;
      first_word_q     <= 0;
      current_q        <= '{default: 0};
      record_bank_q        <= 1'b0;
      record_model_class_q <= '0;
    end else begin
      if (route && request_room) begin
        automatic request_t request;
        request.channel     = int'(request_header.channel);
        request.bank        = record_bank_q;
        request.model_class = int'(record_model_class_q);
        request.seq         = int'(request_header.seq);
        request.samples     = int'(request_header.capture_len) + 1;
        request.gate        = gate_sample(request_header, request_stamp);
        request.gate_slot   = request.gate < 0 ? now : slot_of_q[request.channel][request.gate%HISTORY];
        waiting_q.push_back(request);
      end

      if (head_pop && waiting_q.size() != 0) begin
        void'(waiting_q.pop_front());
      end

      if (serve) begin
        automatic longint start_x = head.gate + longint'(offset_q[head.channel]);
        current_q     <= head;
        serve_cycle_q <= now;
        first_word_q  <= start_x / 4;
        read_words_q  <= int'((start_x % 4 + longint'(head.samples) - 1) / 4) + 1;
        served_q.push_back(head);
        reads_q  <= 0;
        writes_q <= 0;
      end else begin
        if (read_take) reads_q <= reads_q + 1;
        if (stage_write) writes_q <= writes_q + 1;
      end

      if (stage_write) begin
        staged_q.push_back(stage_data);
      end

      if (fab_dma_wave_o.valid && dma_fab_wave_ready_i) begin
        entry_words_q <= entry_words;
        if (delivered_q >= WAVE_HEADER_WORDS && staged_q.size() != 0) begin
          void'(staged_q.pop_front());
        end
        if (fab_dma_wave_o.last) begin
          delivered_q <= 0;
          if (served_q.size() != 0) void'(served_q.pop_front());
        end else begin
          delivered_q <= delivered_q + 1;
        end
      end

      record_bank_q        <= record_bank;
      record_model_class_q <= record_model_class;
      drops_expected_q     <= drops_expected_q + longint'(route && !request_room) +
          longint'(drop_late);
      drops_seen_q         <= drops_seen_q + longint'(fab_regs_drop_wave_o);
    end
  end

  // ==========================================================================
  // Request order and window reads
  // ==========================================================================
  logic deliver;

  assign deliver = fab_dma_wave_o.valid && dma_fab_wave_ready_i;

  assert_request_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop |-> order_ok);

  // The head's 13-bit gate distance is exact only while the request is
  // younger than 8,192 cycles, and the derived bound is far below that
  assert_head_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting_q.size() != 0 |-> now - 1 - head.gate_slot < HEAD_AGE_BOUND);

  assert_drop_needed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_late |-> drop_needed);

  assert_serve_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) serve |-> serve_in_time);

  // The predicted capture slot is the pair buffer's own
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    assert_slot_predicted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_wbuf_read_o[pair].valid |-> wbuf_fab_data_i[pair].ready);
  end

  assert_read_next_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_take |-> read_at_word && read_counted);

  assert_read_complete_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_take |-> read_complete);

  assert_read_not_rewritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_take |-> read_fresh);

  assert_read_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_take |-> read_in_time);

  assert_stage_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_write |-> int'(stage_index) == int'(writes_q) && stage_data == expected_stage);

  assert_stage_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_done |-> done_exact);

  // ==========================================================================
  // Entries to the waveform ring
  // ==========================================================================
  assert_entry_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deliver && delivered_q == 0 |-> header_ok);

  assert_entry_samples :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deliver && delivered_q >= WAVE_HEADER_WORDS |-> sample_ok);

  assert_entry_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deliver |-> framing_ok);

  // ==========================================================================
  // Turns, staging and drops
  // ==========================================================================
  assert_turn_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    serve |-> !read_busy_q && stage_room && complete_6_q && !drop_late);

  assert_pop_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop == (serve || drop_late));

  assert_stage_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) serve |-> !full_q[fill_slot_q]);

  assert_stage_write_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_write |-> full_q[write_slot_q] && !complete_q[write_slot_q]);

  assert_stage_drain_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_read |-> full_q[drain_slot_q] && complete_q[drain_slot_q]);

  assert_out_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_q |-> out_room);

  assert_late_count_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_late && !late_emit |-> late_pending_q != '1);

  // Every drop leaves as one pulse, late ones after the count they wait in
  assert_drops_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drops_seen_q <= drops_expected_q
      && drops_expected_q - drops_seen_q <= longint'(late_pending_q) + 1);

  assert_busy_with_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (waiting_q.size() != 0 || served_q.size() != 0) |-> fab_regs_busy_o);

  assert_wave_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fab_dma_wave_o.valid && !dma_fab_wave_ready_i |=> fab_dma_wave_o.valid && $stable(
      fab_dma_wave_o
  ));

endmodule
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */

bind cm_fab cm_fab_wave_checker u_cm_fab_wave_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .time_fab_cycle_i    (time_fab_cycle_i),
    .adc_fab_sample_i    (adc_fab_sample_i),
    .regs_fab_channel_i  (regs_fab_channel_i),
    .record_bank         (tree_fab_decision_i.bank),
    .record_model_class  (tree_fab_decision_i.model_class),
    .route               (u_wave.arrival_valid_q),
    .request_room        (u_wave.request_room),
    .request_header      (u_wave.arrival_q.header),
    .request_stamp       (u_wave.arrival_q.stamp),
    .head_pop            (u_wave.head_pop),
    .head_header         (u_wave.head.header),
    .serve               (u_wave.serve),
    .drop_late           (u_wave.drop_late),
    .read_busy_q         (u_wave.read_busy_q),
    .stage_room          (u_wave.stage_wave_room_i),
    .complete_6_q        (u_wave.complete_6_q),
    .late_pending_q      (u_wave.late_pending_q),
    .late_emit           (u_wave.late_emit),
    .fab_wbuf_read_o     (fab_wbuf_read_o),
    .wbuf_fab_data_i     (wbuf_fab_data_i),
    .read_take           (u_wave.read_take),
    .stage_write         (u_wave.wave_stage_write_o),
    .stage_index         (u_wave.wave_stage_index_o),
    .stage_data          (u_wave.wave_stage_data_o),
    .stage_done          (u_wave.wave_stage_done_o),
    .full_q              (u_stage.full_q),
    .complete_q          (u_stage.complete_q),
    .fill_slot_q         (u_stage.fill_slot_q),
    .write_slot_q        (u_stage.write_slot_q),
    .drain_slot_q        (u_stage.drain_slot_q),
    .ram_read            (u_stage.ram_read),
    .issue_q             (u_stage.issue_q),
    .out_room            (u_stage.out_room),
    .fab_dma_wave_o      (fab_dma_wave_o),
    .dma_fab_wave_ready_i(dma_fab_wave_ready_i),
    .fab_regs_drop_wave_o(fab_regs_drop_wave_o),
    .fab_regs_busy_o     (fab_regs_busy_o)
);
