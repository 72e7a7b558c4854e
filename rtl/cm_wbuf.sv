// ============================================================================
// cm_wbuf.sv : pair sample buffer, feature readback, capture reads
// ============================================================================

module cm_wbuf
  import cm_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  pair_sample_t adc_wbuf_sample_i,
    output readback_t    wbuf_feat_readback_o,
    input  wbuf_read_t   fab_wbuf_read_i,
    output wbuf_data_t   wbuf_fab_data_o
);

  // ==========================================================================
  // Word layout
  // ==========================================================================
  // A 64-bit word holds samples 4w to 4w + 3 of one channel, sample 4w + l in
  // bits 16 l + 15 to 16 l. Each sample is {repeated, saturated, code}.
  localparam int unsigned LANES = AXI_DATA_W / 16;
  localparam int unsigned LANE_W = AXI_DATA_W / LANES;
  localparam int unsigned LANE_IDX_W = $clog2(LANES);
  localparam int unsigned WORDS = 2 ** WBUF_WORD_ADDR_W;
  localparam int unsigned FILL_W = $clog2(READ_DELAY + 1);
  localparam int unsigned DELAY_WORDS = READ_DELAY / LANES;

  localparam logic [LANE_IDX_W-1:0] LAST_LANE = LANE_IDX_W'(LANES - 1);

  // The readback word of the next frame is fetched right after the write of
  // the current one, one word less far back than the delay
  localparam logic [WBUF_WORD_ADDR_W-1:0] NEXT_READ_BACK = WBUF_WORD_ADDR_W'(DELAY_WORDS - 1);

  typedef struct packed {
    logic                repeated;
    logic                saturated;
    logic [SAMPLE_W-1:0] code;
  } lane_t;

  if (READ_DELAY % LANES != 0 || DELAY_WORDS < 2) begin : g_delay_error
    $error("cm_wbuf: READ_DELAY must be a multiple of %0d and at least two words", LANES);
  end

  // ==========================================================================
  // Live sample
  // ==========================================================================
  lane_t                        live_lane;
  logic  [      LANE_IDX_W-1:0] live_position;
  logic  [WBUF_WORD_ADDR_W-1:0] live_word;

  assign live_lane.repeated  = adc_wbuf_sample_i.repeated;
  assign live_lane.saturated = adc_wbuf_sample_i.saturated;
  assign live_lane.code      = adc_wbuf_sample_i.code;
  assign live_position       = adc_wbuf_sample_i.index[LANE_IDX_W-1:0];
  assign live_word           = adc_wbuf_sample_i.index[SAMPLE_INDEX_W-1:LANE_IDX_W];

  // ==========================================================================
  // Out of reset
  // ==========================================================================
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Channel buffers
  // ==========================================================================
  // Each channel macro runs an eight-cycle frame set by its own samples:
  // lane 3 is written in the cycle it is presented, the readback word of the
  // next frame is read in the cycle after, and the other six cycles are
  // capture slots.
  lane_t [1:0] readback_lane;
  logic [1:0] readback_valid;
  logic [1:0] capture_free;
  logic [1:0] capture_take;
  logic [1:0][AXI_DATA_W-1:0] ram_rdata;

  for (genvar ch = 0; ch < 2; ch++) begin : g_channel
    logic                                    live;
    logic                                    live_valid;
    logic                                    write;
    logic                                    read_q;
    logic                                    fetched_q;
    logic [           LANES-2:0][LANE_W-1:0] assembly_n_q;
    logic [           LANES-2:0][LANE_W-1:0] buffer_q;
    logic [WBUF_WORD_ADDR_W-1:0]             read_word_q;
    logic [          FILL_W-1:0]             fill_q;
    logic                                    ram_enable;
    logic [WBUF_WORD_ADDR_W-1:0]             ram_addr;
    logic [      AXI_DATA_W-1:0]             ram_wdata;

    assign live       = (adc_wbuf_sample_i.odd == ch[0]);
    assign live_valid = live && adc_wbuf_sample_i.valid;
    assign write      = live_valid && (live_position == LAST_LANE);

    // Write assembly, held inverted so that the inverting-output flops drive
    // the macro data without an inverter per bit
    always_ff @(posedge clk_i) begin
      for (int unsigned lane = 0; lane < LANES - 1; lane++) begin
        if (live_valid && live_position == LANE_IDX_W'(lane)) begin
          assembly_n_q[lane] <= ~live_lane;
        end
      end
    end

    assign ram_wdata = {live_lane, ~assembly_n_q};

    // Readback fetch
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q    <= 1'b0;
        fetched_q <= 1'b0;
      end else begin
        read_q    <= write;
        fetched_q <= read_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write) begin
        read_word_q <= live_word - NEXT_READ_BACK;
      end
    end

    // Lane 0 is taken straight from the macro output in the cycle after the
    // fetch. The other lanes are held here, because a capture read in that
    // cycle changes the macro output afterwards.
    always_ff @(posedge clk_i) begin
      if (fetched_q) begin
        buffer_q <= ram_rdata[ch][AXI_DATA_W-1:LANE_W];
      end
    end

    logic [LANES-1:0][LANE_W-1:0] readback_word;

    assign readback_word     = {buffer_q, ram_rdata[ch][LANE_W-1:0]};
    assign readback_lane[ch] = readback_word[live_position];

    // Samples written since the channel was enabled
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q <= '0;
      end else if (live && !adc_wbuf_sample_i.valid) begin
        fill_q <= '0;
      end else if (live_valid && fill_q != FILL_W'(READ_DELAY)) begin
        fill_q <= fill_q + FILL_W'(1);
      end
    end

    assign readback_valid[ch] = live_valid && (fill_q == FILL_W'(READ_DELAY));

    // Capture slots
    assign capture_free[ch] = alive_q && !write && !read_q;
    assign capture_take[ch] = fab_wbuf_read_i.valid && (fab_wbuf_read_i.odd == ch[0]) &&
        capture_free[ch];

    // Macro port
    assign ram_enable = write || read_q || capture_take[ch];

    always_comb begin
      if (write) begin
        ram_addr = live_word;
      end else if (read_q) begin
        ram_addr = read_word_q;
      end else begin
        ram_addr = fab_wbuf_read_i.addr;
      end
    end

    cm_ram_1rw #(
        .DEPTH(WORDS),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .clk_i   (clk_i),
        .enable_i(ram_enable),
        .write_i (write),
        .addr_i  (ram_addr),
        .wdata_i (ram_wdata),
        .rdata_o (ram_rdata[ch])
    );
  end

  // ==========================================================================
  // Feature stream
  // ==========================================================================
  logic  channel;
  lane_t readback_sample;

  assign channel                        = adc_wbuf_sample_i.odd;
  assign readback_sample                = readback_valid[channel] ? readback_lane[channel] : '0;

  assign wbuf_feat_readback_o.valid     = readback_valid[channel];
  assign wbuf_feat_readback_o.odd       = adc_wbuf_sample_i.odd;
  assign wbuf_feat_readback_o.index     = adc_wbuf_sample_i.index - SAMPLE_INDEX_W'(READ_DELAY);
  assign wbuf_feat_readback_o.code      = readback_sample.code;
  assign wbuf_feat_readback_o.saturated = readback_sample.saturated;
  assign wbuf_feat_readback_o.repeated  = readback_sample.repeated;

  // ==========================================================================
  // Capture return
  // ==========================================================================
  // The macro output goes out unregistered in the cycle after acceptance,
  // and the shared reader in cm_fab registers it, so no pair holds a copy.
  logic capture_read_q;
  logic capture_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_read_q <= 1'b0;
    end else begin
      capture_read_q <= |capture_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|capture_take) begin
      capture_odd_q <= fab_wbuf_read_i.odd;
    end
  end

  assign wbuf_fab_data_o.ready = |capture_take;
  assign wbuf_fab_data_o.valid = capture_read_q;
  assign wbuf_fab_data_o.odd   = capture_odd_q;
  assign wbuf_fab_data_o.data  = ram_rdata[capture_odd_q];

  logic unused_sample;
  assign unused_sample = adc_wbuf_sample_i.age_two;

endmodule
