// ============================================================================
// cm_dma_axi.sv : AXI4 write port shared by the two rings
// ============================================================================

module cm_dma_axi
  import cm_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = 2,
    parameter int unsigned ORDER_DEPTH = 16,
    parameter int unsigned BEAT_W      = $clog2(AXI_MAX_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Burst requests
    input  logic [NUM_RINGS-1:0]                 ring_axi_aw_valid_i,
    input  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_axi_aw_addr_i,
    input  logic [NUM_RINGS-1:0][    BEAT_W-1:0] ring_axi_aw_len_i,
    output logic [NUM_RINGS-1:0]                 axi_ring_aw_take_o,
    input  logic [NUM_RINGS-1:0]                 ring_axi_deliver_i,

    // Write data
    input  logic [NUM_RINGS-1:0]                 ring_axi_w_valid_i,
    input  logic [NUM_RINGS-1:0][AXI_DATA_W-1:0] ring_axi_w_data_i,
    output logic [NUM_RINGS-1:0]                 axi_ring_w_take_o,

    // Write responses
    output logic [NUM_RINGS-1:0] axi_ring_b_valid_o,
    output logic [          1:0] axi_ring_b_resp_o,

    // AXI4 write master
    output logic [  AXI_ID_W-1:0] axi_awid_o,
    output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] axi_awlen_o,
    output logic [           2:0] axi_awsize_o,
    output logic [           1:0] axi_awburst_o,
    output logic                  axi_awlock_o,
    output logic [           3:0] axi_awcache_o,
    output logic [           2:0] axi_awprot_o,
    output logic                  axi_awvalid_o,
    input  logic                  axi_awready_i,
    output logic [AXI_DATA_W-1:0] axi_wdata_o,
    output logic [AXI_STRB_W-1:0] axi_wstrb_o,
    output logic                  axi_wlast_o,
    output logic                  axi_wvalid_o,
    input  logic                  axi_wready_i,
    input  logic [  AXI_ID_W-1:0] axi_bid_i,
    input  logic [           1:0] axi_bresp_i,
    input  logic                  axi_bvalid_i,
    output logic                  axi_bready_o
);

  localparam int unsigned RING_W = $clog2(NUM_RINGS);
  localparam int unsigned RING_EVENT = 0;
  localparam int unsigned RING_WAVE = 1;

  // ==========================================================================
  // Fixed attributes
  // ==========================================================================
  localparam logic [2:0] AW_SIZE = 3'd3;
  localparam logic [1:0] AW_BURST = 2'b01;
  localparam logic [3:0] AW_CACHE = 4'b0011;

  assign axi_awsize_o  = AW_SIZE;
  assign axi_awburst_o = AW_BURST;
  assign axi_awlock_o  = 1'b0;
  assign axi_awcache_o = AW_CACHE;
  assign axi_awprot_o  = 3'b000;
  assign axi_wstrb_o   = '1;

  if (NUM_RINGS != 2) begin : gen_rings_error
    $error("cm_dma_axi: the round robin is written for two rings");
  end

  // ==========================================================================
  // AW round robin
  // ==========================================================================
  // Bursts are taken from the rings into a two-entry buffer whose free slot
  // is a flop, so the ring side never waits on AWREADY. A turn is spent at
  // the take, because every taken burst is issued and in take order.
  typedef struct packed {
    logic [RING_W-1:0]     ring;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEAT_W-1:0]     len;
  } aw_entry_t;

  aw_entry_t              aw_in;
  aw_entry_t              aw_out_q;
  aw_entry_t              aw_skid_q;
  logic                   aw_out_valid_q;
  logic                   aw_skid_valid_q;
  logic      [RING_W-1:0] last_taken_q;
  logic      [RING_W-1:0] preferred;
  logic      [RING_W-1:0] grant;
  logic                   aw_take;
  logic                   aw_handshake;
  logic                   aw_out_free;
  logic                   aw_out_load;

  // ==========================================================================
  // Event ring pacing
  // ==========================================================================
  // While the waveform ring delivers an entry, the event ring is granted at
  // most one burst between two waveform bursts. A waveform burst is requested
  // only once its sixteen words are queued, and without this limit a
  // backlogged event ring fills every such gap, so the drain of a staged
  // entry would have no bound.
  logic                 event_turn_q;
  logic                 wave_deliver;
  logic [NUM_RINGS-1:0] aw_request;

  assign wave_deliver           = ring_axi_deliver_i[RING_WAVE];
  assign aw_request[RING_WAVE]  = ring_axi_aw_valid_i[RING_WAVE];
  assign aw_request[RING_EVENT] = ring_axi_aw_valid_i[RING_EVENT]
      && (event_turn_q || !wave_deliver);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_turn_q <= 1'b1;
    end else if (axi_ring_aw_take_o[RING_WAVE] || !wave_deliver) begin
      event_turn_q <= 1'b1;
    end else if (axi_ring_aw_take_o[RING_EVENT]) begin
      event_turn_q <= 1'b0;
    end
  end

  // Grant
  assign preferred    = ~last_taken_q;
  assign grant        = aw_request[preferred] ? preferred : ~preferred;
  assign aw_take      = !aw_skid_valid_q && |aw_request;
  assign aw_handshake = aw_out_valid_q && axi_awready_i;
  assign aw_out_free  = !aw_out_valid_q || axi_awready_i;
  assign aw_out_load  = aw_out_free && (aw_skid_valid_q || aw_take);

  assign aw_in.ring   = grant;
  assign aw_in.addr   = ring_axi_aw_addr_i[grant];
  assign aw_in.len    = ring_axi_aw_len_i[grant];

  always_comb begin
    axi_ring_aw_take_o = '0;
    if (aw_take) begin
      axi_ring_aw_take_o[grant] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_out_valid_q  <= 1'b0;
      aw_skid_valid_q <= 1'b0;
      last_taken_q    <= RING_W'(NUM_RINGS - 1);
    end else begin
      if (aw_out_free) begin
        aw_out_valid_q <= aw_skid_valid_q || aw_take;
      end
      if (aw_out_free) begin
        aw_skid_valid_q <= 1'b0;
      end else if (aw_take) begin
        aw_skid_valid_q <= 1'b1;
      end
      if (aw_take) begin
        last_taken_q <= grant;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_out_q  <= '0;
      aw_skid_q <= '0;
    end else begin
      if (aw_out_load) begin
        aw_out_q <= aw_skid_valid_q ? aw_skid_q : aw_in;
      end
      if (aw_take && !aw_out_free) begin
        aw_skid_q <= aw_in;
      end
    end
  end

  assign axi_awvalid_o = aw_out_valid_q;
  assign axi_awid_o    = AXI_ID_W'(aw_out_q.ring);
  assign axi_awaddr_o  = aw_out_q.addr;
  assign axi_awlen_o   = AXI_LEN_W'(aw_out_q.len);

  // ==========================================================================
  // W order
  // ==========================================================================
  // Every accepted AW enters the order queue at its handshake, so no W beat
  // can precede its AW. The queue holds every burst the rings can have
  // outstanding, so it is never full at a handshake.
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [BEAT_W-1:0] len;
  } order_t;

  localparam int unsigned ORDER_W = $bits(order_t);

  order_t                             order_in;
  logic                               order_in_ready;
  logic                               order_out_valid;
  logic   [              ORDER_W-1:0] order_out_bits;
  order_t                             order_out;
  logic                               order_pop;
  logic   [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  assign order_in.ring = aw_out_q.ring;
  assign order_in.len  = aw_out_q.len;

  cm_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_handshake),
      .in_ready_o (order_in_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_out_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_out_bits),
      .count_o    (order_count)
  );

  assign order_out = order_out_bits;

  // ==========================================================================
  // W data
  // ==========================================================================
  // Beats pass through a two-entry buffer like the AW requests, so the take
  // from the ring and the order queue pop do not depend on WREADY.
  typedef struct packed {
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } w_entry_t;

  w_entry_t              w_in;
  w_entry_t              w_out_q;
  w_entry_t              w_skid_q;
  logic                  w_out_valid_q;
  logic                  w_skid_valid_q;
  logic     [BEAT_W-1:0] w_beat_q;
  logic                  w_take;
  logic                  w_out_free;
  logic                  w_out_load;
  logic                  w_last;

  assign w_take     = !w_skid_valid_q && order_out_valid && ring_axi_w_valid_i[order_out.ring];
  assign w_last     = w_beat_q == order_out.len;
  assign order_pop  = w_take && w_last;
  assign w_out_free = !w_out_valid_q || axi_wready_i;
  assign w_out_load = w_out_free && (w_skid_valid_q || w_take);

  assign w_in.last  = w_last;
  assign w_in.data  = ring_axi_w_data_i[order_out.ring];

  always_comb begin
    axi_ring_w_take_o = '0;
    if (w_take) begin
      axi_ring_w_take_o[order_out.ring] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_out_valid_q  <= 1'b0;
      w_skid_valid_q <= 1'b0;
      w_beat_q       <= '0;
    end else begin
      if (w_out_free) begin
        w_out_valid_q <= w_skid_valid_q || w_take;
      end
      if (w_out_free) begin
        w_skid_valid_q <= 1'b0;
      end else if (w_take) begin
        w_skid_valid_q <= 1'b1;
      end
      if (w_take) begin
        w_beat_q <= w_last ? '0 : w_beat_q + BEAT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_out_load) begin
      w_out_q <= w_skid_valid_q ? w_skid_q : w_in;
    end
    if (w_take && !w_out_free) begin
      w_skid_q <= w_in;
    end
  end

  assign axi_wvalid_o = w_out_valid_q;
  assign axi_wdata_o  = w_out_q.data;
  assign axi_wlast_o  = w_out_q.last;

  // ==========================================================================
  // B
  // ==========================================================================
  // Responses are registered before they reach the rings, and bready is a
  // flop so that it is low through reset.
  logic              b_ready_q;
  logic              b_valid_q;
  logic [RING_W-1:0] b_ring_q;
  logic [       1:0] b_resp_q;
  logic              b_known;

  assign b_known = axi_bid_i < AXI_ID_W'(NUM_RINGS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_ring_q  <= '0;
      b_resp_q  <= '0;
    end else begin
      b_ready_q <= 1'b1;
      b_valid_q <= axi_bvalid_i && b_ready_q && b_known;
      if (axi_bvalid_i && b_ready_q) begin
        b_ring_q <= axi_bid_i[RING_W-1:0];
        b_resp_q <= axi_bresp_i;
      end
    end
  end

  assign axi_bready_o = b_ready_q;

  always_comb begin
    axi_ring_b_valid_o = '0;
    if (b_valid_q) begin
      axi_ring_b_valid_o[b_ring_q] = 1'b1;
    end
  end

  assign axi_ring_b_resp_o = b_resp_q;

  logic unused_order;
  assign unused_order = ^{order_in_ready, order_count, axi_bid_i, ring_axi_deliver_i[RING_EVENT]};

endmodule
