// ============================================================================
// cm_fab_stage.sv : waveform staging buffer and entry output
// ============================================================================

module cm_fab_stage
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Captures from the reader
    output logic                            stage_wave_room_o,
    input  logic                            wave_stage_start_i,
    input  wave_header_t                    wave_stage_header_i,
    input  logic                            wave_stage_write_i,
    input  logic         [WAVE_INDEX_W-1:0] wave_stage_index_i,
    input  logic         [  AXI_DATA_W-1:0] wave_stage_data_i,
    input  logic                            wave_stage_done_i,

    // Entries to the waveform ring
    output wave_word_t fab_dma_wave_o,
    input  logic       dma_fab_wave_ready_i,

    output logic stage_busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Two slots of the largest entry, headers in flops and sample words in a
  // 128 x 64 macro
  localparam int unsigned SLOTS = 2;
  localparam int unsigned STAGE_DEPTH = SLOTS * WAVE_SAMPLE_WORDS_MAX;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_W = $bits(wave_word_t) - 1;
  localparam int unsigned LANE_IDX_W = 2;

  typedef enum logic [1:0] {
    DRAIN_HEADER0,
    DRAIN_HEADER1,
    DRAIN_SAMPLES
  } drain_state_e;

  typedef struct packed {
    logic                      spare_high;
    logic [MODEL_CLASS_W-1:0]  model_class;
    logic [3:0]                spare_low;
    logic [8:0]                samples;
    logic signed [SCORE_W-1:0] score;
    logic [SEQ_W-1:0]          seq;
    logic                      reserved;
    logic                      bank;
    class_e                    class_id;
    logic [CHANNEL_W-1:0]      channel;
  } header_word0_t;

  typedef struct packed {
    logic [2:0]              spare;
    logic [WAVE_FLAGS_W-1:0] flags;
    logic [TIME_W-1:0]       time_stamp;
  } header_word1_t;

  // ==========================================================================
  // Slot fill
  // ==========================================================================
  logic         [SLOTS-1:0] full_q;
  logic         [SLOTS-1:0] complete_q;
  wave_header_t             header_q    [SLOTS];
  logic                     fill_slot_q;
  logic                     write_slot_q;
  logic                     drain_slot_q;
  logic                     slot_free;

  assign stage_wave_room_o = !full_q[fill_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_slot_q  <= 1'b0;
      write_slot_q <= 1'b0;
    end else if (wave_stage_start_i) begin
      fill_slot_q  <= !fill_slot_q;
      write_slot_q <= fill_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wave_stage_start_i) begin
      header_q[fill_slot_q] <= wave_stage_header_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q     <= '0;
      complete_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (wave_stage_start_i && fill_slot_q == slot[0]) begin
          full_q[slot] <= 1'b1;
        end else if (slot_free && drain_slot_q == slot[0]) begin
          full_q[slot] <= 1'b0;
        end
        if (wave_stage_done_i && write_slot_q == slot[0]) begin
          complete_q[slot] <= 1'b1;
        end else if (slot_free && drain_slot_q == slot[0]) begin
          complete_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Sample RAM
  // ==========================================================================
  logic                    ram_read;
  logic [STAGE_ADDR_W-1:0] ram_raddr;
  logic [  AXI_DATA_W-1:0] ram_rdata;
  logic [WAVE_INDEX_W-1:0] drain_index_q;

  assign ram_raddr = {drain_slot_q, drain_index_q};

  cm_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_samples (
      .clk_i  (clk_i),
      .read_i (ram_read),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .write_i(wave_stage_write_i),
      .waddr_i({write_slot_q, wave_stage_index_i}),
      .wdata_i(wave_stage_data_i)
  );

  // ==========================================================================
  // Drain
  // ==========================================================================
  // One word is issued per cycle while the output queue, counting the word
  // issued in the cycle before, has room. A slot is freed when its last
  // sample word is read, after its header words have left.
  drain_state_e                   drain_state_q;
  logic                           drain_ready;
  logic                           issue;
  logic                           issue_last;
  logic         [OUT_COUNT_W-1:0] out_count;
  logic                           issue_q;
  drain_state_e                   issue_state_q;
  logic                           issue_slot_q;
  logic                           issue_last_q;
  logic         [WAVE_INDEX_W-1:0] drain_last_index;

  assign drain_ready      = full_q[drain_slot_q] && complete_q[drain_slot_q];
  assign drain_last_index = WAVE_INDEX_W'(header_q[drain_slot_q].capture_len >> LANE_IDX_W);
  assign issue            = drain_ready && (OUT_COUNT_W'(out_count) + OUT_COUNT_W'(issue_q)
      < OUT_COUNT_W'(OUT_DEPTH));
  assign issue_last       = drain_state_q == DRAIN_SAMPLES && drain_index_q == drain_last_index;
  assign ram_read         = issue && drain_state_q == DRAIN_SAMPLES;
  assign slot_free        = issue && issue_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_state_q <= DRAIN_HEADER0;
      drain_slot_q  <= 1'b0;
      drain_index_q <= '0;
    end else if (issue) begin
      unique case (drain_state_q)
        DRAIN_HEADER0: drain_state_q <= DRAIN_HEADER1;
        DRAIN_HEADER1: drain_state_q <= DRAIN_SAMPLES;
        default: begin
          if (issue_last) begin
            drain_state_q <= DRAIN_HEADER0;
            drain_slot_q  <= !drain_slot_q;
            drain_index_q <= '0;
          end else begin
            drain_index_q <= drain_index_q + WAVE_INDEX_W'(1);
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      issue_state_q <= drain_state_q;
      issue_slot_q  <= drain_slot_q;
      issue_last_q  <= issue_last;
    end
  end

  // ==========================================================================
  // Header words and output queue
  // ==========================================================================
  wave_header_t  issue_header;
  header_word0_t word0;
  header_word1_t word1;
  wave_word_t    out_in;
  logic [OUT_W-1:0] out_bits;
  logic          out_valid;
  logic          out_room;

  assign issue_header     = header_q[issue_slot_q];

  assign word0.spare_high  = '0;
  assign word0.model_class = issue_header.model_class;
  assign word0.spare_low   = '0;
  assign word0.samples     = 9'(issue_header.capture_len) + 9'd1;
  assign word0.score       = issue_header.score;
  assign word0.seq         = issue_header.seq;
  assign word0.reserved    = '0;
  assign word0.bank        = issue_header.bank;
  assign word0.class_id    = issue_header.class_id;
  assign word0.channel     = issue_header.channel;

  assign word1.spare      = '0;
  assign word1.flags      = issue_header.flags;
  assign word1.time_stamp = issue_header.time_stamp;

  assign out_in.valid     = issue_q;
  assign out_in.first     = issue_state_q == DRAIN_HEADER0;
  assign out_in.last      = issue_state_q == DRAIN_SAMPLES && issue_last_q;
  assign out_in.words     = WAVE_WORDS_W'(issue_header.capture_len >> LANE_IDX_W)
      + WAVE_WORDS_W'(WAVE_HEADER_WORDS + 1);

  always_comb begin
    unique case (issue_state_q)
      DRAIN_HEADER0: out_in.data = word0;
      DRAIN_HEADER1: out_in.data = word1;
      default:       out_in.data = ram_rdata;
    endcase
  end

  cm_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_in.valid),
      .in_ready_o (out_room),
      .in_data_i  (out_in[OUT_W-1:0]),
      .out_valid_o(out_valid),
      .out_ready_i(dma_fab_wave_ready_i),
      .out_data_o (out_bits),
      .count_o    (out_count)
  );

  assign fab_dma_wave_o = {out_valid, out_bits};
  assign stage_busy_o   = (full_q != '0) || issue_q || (out_count != '0);

  logic unused_room;
  assign unused_room = out_room;

endmodule
