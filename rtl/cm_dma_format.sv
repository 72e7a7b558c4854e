// ============================================================================
// cm_dma_format.sv : decision record to five event-ring words
// ============================================================================

module cm_dma_format
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  decision_t fab_dma_event_i,
    output logic      dma_fab_event_ready_o,

    output wave_word_t format_ring_word_o,
    input  logic       ring_format_ready_i
);

  localparam int unsigned WORD_INDEX_W = $clog2(EVENT_WORDS);
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(EVENT_WORDS - 1);

  // ==========================================================================
  // Record words
  // ==========================================================================
  typedef struct packed {
    logic                      spare;
    logic [MODEL_CLASS_W-1:0]  model_class;
    logic [STAMP_W-1:0]        stamp;
    logic signed [SCORE_W-1:0] score;
    logic [SEQ_W-1:0]          seq;
    logic                      reserved;
    logic                      bank;
    class_e                    class_id;
    logic [CHANNEL_W-1:0]      channel;
  } header_word_t;

  typedef struct packed {
    logic [11:0]       spare;
    logic [TIME_W-1:0] time_stamp;
  } time_word_t;

  typedef struct packed {
    logic     spare;
    feature_t high;
    feature_t middle;
    feature_t low;
  } feature_word_t;

  typedef struct packed {
    logic [7:0]          spare;
    logic [SAMPLE_W-1:0] baseline;
    feature_t            flags;
    feature_t            energy;
  } last_word_t;

  pulse_t                         pulse;
  header_word_t                   header_word;
  time_word_t                     time_word;
  feature_word_t                  first_feature_word;
  feature_word_t                  second_feature_word;
  last_word_t                     last_word;
  logic          [AXI_DATA_W-1:0] words               [EVENT_WORDS];

  assign pulse                      = fab_dma_event_i.pulse;

  assign header_word.spare          = '0;
  assign header_word.model_class    = fab_dma_event_i.model_class;
  assign header_word.stamp          = pulse.stamp;
  assign header_word.score          = fab_dma_event_i.score;
  assign header_word.seq            = pulse.seq;
  assign header_word.reserved       = '0;
  assign header_word.bank           = fab_dma_event_i.bank;
  assign header_word.class_id       = fab_dma_event_i.class_id;
  assign header_word.channel        = pulse.channel;

  assign time_word.spare            = '0;
  assign time_word.time_stamp       = pulse.time_stamp;

  assign first_feature_word.spare   = 1'b0;
  assign first_feature_word.high    = pulse.features[FEAT_TAIL1];
  assign first_feature_word.middle  = pulse.features[FEAT_LONG];
  assign first_feature_word.low     = pulse.features[FEAT_SHORT];

  assign second_feature_word.spare  = 1'b0;
  assign second_feature_word.high   = pulse.features[FEAT_RISE];
  assign second_feature_word.middle = pulse.features[FEAT_PEAK];
  assign second_feature_word.low    = pulse.features[FEAT_TAIL2];

  assign last_word.spare            = '0;
  assign last_word.baseline         = pulse.baseline;
  assign last_word.flags            = pulse.features[FEAT_FLAGS];
  assign last_word.energy           = pulse.features[FEAT_ENERGY];

  assign words[0]                   = header_word;
  assign words[1]                   = time_word;
  assign words[2]                   = first_feature_word;
  assign words[3]                   = second_feature_word;
  assign words[4]                   = last_word;

  // ==========================================================================
  // Word sequencing
  // ==========================================================================
  // The record stays at the head of the fabric queue until its last word is
  // taken, so no copy of it is kept here.
  logic [WORD_INDEX_W-1:0] word_index_q;
  logic                    word_take;
  logic                    last;

  assign last      = word_index_q == LAST_WORD;
  assign word_take = fab_dma_event_i.valid && ring_format_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_index_q <= '0;
    end else if (word_take) begin
      word_index_q <= last ? '0 : word_index_q + WORD_INDEX_W'(1);
    end
  end

  // Word select, with the unused index values kept out of the array
  logic [AXI_DATA_W-1:0] word_data;

  always_comb begin
    word_data = '0;
    for (int index = 0; index < EVENT_WORDS; index++) begin
      if (word_index_q == WORD_INDEX_W'(index)) begin
        word_data = words[index];
      end
    end
  end

  assign format_ring_word_o.valid = fab_dma_event_i.valid;
  assign format_ring_word_o.first = word_index_q == '0;
  assign format_ring_word_o.last  = last;
  assign format_ring_word_o.words = WAVE_WORDS_W'(EVENT_WORDS);
  assign format_ring_word_o.data  = word_data;

  assign dma_fab_event_ready_o    = ring_format_ready_i && last;

  // ==========================================================================
  // Fields not in the event record
  // ==========================================================================
  logic unused_pulse;
  assign unused_pulse = ^pulse.cfd_offset;

endmodule
