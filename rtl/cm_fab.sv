// ============================================================================
// cm_fab.sv : record fabric, sink decode and per-sink queues
// ============================================================================

module cm_fab
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Decision records from the engine
    input decision_t        tree_fab_decision_i,
    input channel_cfg_vec_t regs_fab_channel_i,
    input logic             regs_fab_hist_bank_i,

    // Write position of the pair buffers
    input logic         [  STAMP_W-1:0] time_fab_cycle_i,
    input pair_sample_t [NUM_PAIRS-1:0] adc_fab_sample_i,

    // Event sink
    output decision_t fab_dma_event_o,
    input  logic      dma_fab_event_ready_i,

    // Waveform sink
    output wave_word_t                 fab_dma_wave_o,
    input  logic                       dma_fab_wave_ready_i,
    output wbuf_read_t [NUM_PAIRS-1:0] fab_wbuf_read_o,
    input  wbuf_data_t [NUM_PAIRS-1:0] wbuf_fab_data_i,

    // Histogram sink
    output hist_hit_t fab_hist_hit_o,
    input  logic      hist_fab_ready_i,

    // Counting and status
    output logic fab_regs_drop_event_o,
    output logic fab_regs_drop_wave_o,
    output logic fab_regs_drop_hist_o,
    output logic fab_regs_busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned HIT_W = $bits(hist_hit_t) - 1;
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned HIST_DEPTH = 4;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned HIST_COUNT_W = $clog2(HIST_DEPTH + 1);

  // ==========================================================================
  // Decode at the source
  // ==========================================================================
  logic [SINK_TABLE_W-1:0] sink_table;
  logic [   NUM_SINKS-1:0] route;
  logic [   NUM_SINKS-1:0] bank_pass;

  assign sink_table = regs_fab_channel_i[tree_fab_decision_i.pulse.channel].sink_table;

  // Histogram bank filter
  always_comb begin
    bank_pass                 = '1;
    bank_pass[SINK_HISTOGRAM] = tree_fab_decision_i.bank == regs_fab_hist_bank_i;
  end

  always_comb begin
    for (int sink = 0; sink < NUM_SINKS; sink++) begin
      route[sink] = tree_fab_decision_i.valid && bank_pass[sink]
          && sink_table[NUM_SINKS*int'(tree_fab_decision_i.class_id)+sink];
    end
  end

  // ==========================================================================
  // Event queue
  // ==========================================================================
  // Flops, because the formatter reads the 8 x 296-bit head directly
  // and a 1R1W macro would add a read stage. The event record has no field
  // for the crossing offset, so the offset is not queued.
  typedef struct packed {
    class_e                    class_id;
    logic [MODEL_CLASS_W-1:0]  model_class;
    logic                      bank;
    logic signed [SCORE_W-1:0] score;
    logic [CHANNEL_W-1:0]      channel;
    feature_vec_t              features;
    logic [STAMP_W-1:0]        stamp;
    logic [TIME_W-1:0]         time_stamp;
    logic [SAMPLE_W-1:0]       baseline;
    logic [SEQ_W-1:0]          seq;
  } event_record_t;

  localparam int unsigned RECORD_W = $bits(event_record_t);

  event_record_t                     event_in_record;
  event_record_t                     event_out_record;
  logic                              event_in_ready;
  logic                              event_out_valid;
  logic          [EVENT_COUNT_W-1:0] event_count;

  assign event_in_record = '{
          class_id: tree_fab_decision_i.class_id,
          model_class: tree_fab_decision_i.model_class,
          bank: tree_fab_decision_i.bank,
          score: tree_fab_decision_i.score,
          channel: tree_fab_decision_i.pulse.channel,
          features: tree_fab_decision_i.pulse.features,
          stamp: tree_fab_decision_i.pulse.stamp,
          time_stamp: tree_fab_decision_i.pulse.time_stamp,
          baseline: tree_fab_decision_i.pulse.baseline,
          seq: tree_fab_decision_i.pulse.seq
      };

  cm_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(EVENT_DEPTH)
  ) u_event_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (route[SINK_EVENT]),
      .in_ready_o (event_in_ready),
      .in_data_i  (event_in_record),
      .out_valid_o(event_out_valid),
      .out_ready_i(dma_fab_event_ready_i),
      .out_data_o (event_out_record),
      .count_o    (event_count)
  );

  assign fab_dma_event_o = '{
          valid: event_out_valid,
          class_id: event_out_record.class_id,
          model_class: event_out_record.model_class,
          bank: event_out_record.bank,
          score: event_out_record.score,
          pulse: '{
              channel: event_out_record.channel,
              features: event_out_record.features,
              stamp: event_out_record.stamp,
              time_stamp: event_out_record.time_stamp,
              cfd_offset: '0,
              baseline: event_out_record.baseline,
              seq: event_out_record.seq
          }
      };

  // ==========================================================================
  // Histogram queue
  // ==========================================================================
  hist_hit_t                    hit_in;
  logic                         hist_in_ready;
  logic                         hist_out_valid;
  logic      [       HIT_W-1:0] hist_out_hit;
  logic      [HIST_COUNT_W-1:0] hist_count;

  assign hit_in.valid  = route[SINK_HISTOGRAM];
  assign hit_in.score  = tree_fab_decision_i.score;
  assign hit_in.energy = tree_fab_decision_i.pulse.features[FEAT_ENERGY];

  cm_fifo #(
      .WIDTH(HIT_W),
      .DEPTH(HIST_DEPTH)
  ) u_hist_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hit_in.valid),
      .in_ready_o (hist_in_ready),
      .in_data_i  (hit_in[HIT_W-1:0]),
      .out_valid_o(hist_out_valid),
      .out_ready_i(hist_fab_ready_i),
      .out_data_o (hist_out_hit),
      .count_o    (hist_count)
  );

  assign fab_hist_hit_o = {hist_out_valid, hist_out_hit};

  // ==========================================================================
  // Waveform sink
  // ==========================================================================
  wave_header_t                    wave_stage_header;
  logic                            stage_wave_room;
  logic                            wave_stage_start;
  logic                            wave_stage_write;
  logic         [WAVE_INDEX_W-1:0] wave_stage_index;
  logic         [  AXI_DATA_W-1:0] wave_stage_data;
  logic                            wave_stage_done;
  logic                            wave_drop;
  logic                            wave_busy;
  logic                            stage_busy;

  cm_fab_wave u_wave (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tree_fab_decision_i(tree_fab_decision_i),
      .fab_wave_route_i   (route[SINK_WAVEFORM]),
      .regs_fab_channel_i (regs_fab_channel_i),
      .time_fab_cycle_i   (time_fab_cycle_i),
      .adc_fab_sample_i   (adc_fab_sample_i),
      .fab_wbuf_read_o    (fab_wbuf_read_o),
      .wbuf_fab_data_i    (wbuf_fab_data_i),
      .stage_wave_room_i  (stage_wave_room),
      .wave_stage_start_o (wave_stage_start),
      .wave_stage_header_o(wave_stage_header),
      .wave_stage_write_o (wave_stage_write),
      .wave_stage_index_o (wave_stage_index),
      .wave_stage_data_o  (wave_stage_data),
      .wave_stage_done_o  (wave_stage_done),
      .wave_regs_drop_o   (wave_drop),
      .wave_busy_o        (wave_busy)
  );

  cm_fab_stage u_stage (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .stage_wave_room_o   (stage_wave_room),
      .wave_stage_start_i  (wave_stage_start),
      .wave_stage_header_i (wave_stage_header),
      .wave_stage_write_i  (wave_stage_write),
      .wave_stage_index_i  (wave_stage_index),
      .wave_stage_data_i   (wave_stage_data),
      .wave_stage_done_i   (wave_stage_done),
      .fab_dma_wave_o      (fab_dma_wave_o),
      .dma_fab_wave_ready_i(dma_fab_wave_ready_i),
      .stage_busy_o        (stage_busy)
  );

  // ==========================================================================
  // Drop pulses and status
  // ==========================================================================
  logic drop_event_q;
  logic drop_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_event_q <= 1'b0;
      drop_hist_q  <= 1'b0;
    end else begin
      drop_event_q <= route[SINK_EVENT] && !event_in_ready;
      drop_hist_q  <= route[SINK_HISTOGRAM] && !hist_in_ready;
    end
  end

  assign fab_regs_drop_event_o = drop_event_q;
  assign fab_regs_drop_wave_o = wave_drop;
  assign fab_regs_drop_hist_o = drop_hist_q;

  // The arriving record counts as busy so that idle never flickers between
  // the engine output and the queue write.
  assign fab_regs_busy_o = tree_fab_decision_i.valid || (event_count != '0) || (hist_count != '0) ||
      wave_busy || stage_busy;

endmodule
