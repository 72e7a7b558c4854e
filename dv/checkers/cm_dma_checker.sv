// ============================================================================
// cm_dma_checker.sv : AXI4 write rules and ring pointers of cm_dma
// ============================================================================

// Checkers look at a few fields of the structs they are given
/* verilator lint_off UNUSEDSIGNAL */
module cm_dma_checker
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ring_cfg_t          regs_dma_event_ring_i,
    input ring_cfg_t          regs_dma_wave_ring_i,
    input logic         [1:0] regs_dma_restart_i,
    input ring_status_t       dma_regs_event_status_o,
    input ring_status_t       dma_regs_wave_status_o,
    input logic               dma_regs_busy_o,

    input logic [  AXI_ID_W-1:0] axi_awid_o,
    input logic [AXI_ADDR_W-1:0] axi_awaddr_o,
    input logic [ AXI_LEN_W-1:0] axi_awlen_o,
    input logic [           2:0] axi_awsize_o,
    input logic [           1:0] axi_awburst_o,
    input logic                  axi_awlock_o,
    input logic [           3:0] axi_awcache_o,
    input logic [           2:0] axi_awprot_o,
    input logic                  axi_awvalid_o,
    input logic                  axi_awready_i,
    input logic [AXI_DATA_W-1:0] axi_wdata_o,
    input logic [AXI_STRB_W-1:0] axi_wstrb_o,
    input logic                  axi_wlast_o,
    input logic                  axi_wvalid_o,
    input logic                  axi_wready_i,
    input logic [  AXI_ID_W-1:0] axi_bid_i,
    input logic                  axi_bvalid_i,
    input logic                  axi_bready_o,

    input logic order_push,
    input logic order_in_ready,

    input logic [1:0] ring_restart,
    input logic [1:0] ring_aw_take,
    input logic [1:0] ring_b_valid,
    input logic [1:0] ring_deliver,
    input logic [1:0] ring_aw_valid
);

  localparam int unsigned ORDER_DEPTH = 64;
  localparam int unsigned PAGE_BYTES = 4096;

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is sampled on the clock to see the port quiet in reset.
  // The first edge of a reset is skipped, because from a random start state
  // the reset takes hold there.
  /* verilator lint_off SYNCASYNCNET */
  assert_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !axi_awvalid_o && !axi_wvalid_o && !axi_bready_o);
  /* verilator lint_on SYNCASYNCNET */

  assert_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {axi_awvalid_o, axi_wvalid_o, axi_bready_o}
  ));

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  assert_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o
      && $stable(
      {axi_awid_o, axi_awaddr_o, axi_awlen_o}
  ));

  assert_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o && $stable(
      {axi_wdata_o, axi_wlast_o}
  ));

  // ==========================================================================
  // Fixed attributes and burst shape
  // ==========================================================================
  logic [AXI_ADDR_W:0] burst_bytes;
  logic [AXI_ADDR_W:0] burst_end;

  assign burst_bytes = (AXI_ADDR_W + 1)'(axi_awlen_o + 1) << 3;
  assign burst_end   = {1'b0, axi_awaddr_o} + burst_bytes;

  assert_aw_attributes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o |-> axi_awsize_o == 3'd3 && axi_awburst_o == 2'b01 && !axi_awlock_o
      && axi_awcache_o == 4'b0011 && axi_awprot_o == 3'b000 && axi_awaddr_o[2:0] == 3'b000);

  assert_wstrb_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wvalid_o |-> axi_wstrb_o == '1);

  assert_aw_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o |-> axi_awlen_o < AXI_LEN_W'(AXI_MAX_BEATS));

  assert_aw_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_awvalid_o |-> axi_awid_o < 2);

  assert_no_page_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o |-> (AXI_ADDR_W + 1)'(axi_awaddr_o[11:0]) + burst_bytes
      <= (AXI_ADDR_W + 1)'(PAGE_BYTES));

  // ==========================================================================
  // Bursts stay inside their ring
  // ==========================================================================
  ring_cfg_t                ring;
  logic      [AXI_ADDR_W:0] ring_end;

  assign ring     = (axi_awid_o == '0) ? regs_dma_event_ring_i : regs_dma_wave_ring_i;
  assign ring_end = {1'b0, ring.base} + {1'b0, ring.size};

  assert_inside_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o |-> axi_awaddr_o >= ring.base && burst_end <= ring_end);

  // ==========================================================================
  // W order and WLAST
  // ==========================================================================
  logic        [AXI_LEN_W-1:0] order_len_q   [ORDER_DEPTH];
  int unsigned                 order_head_q;
  int unsigned                 order_tail_q;
  int unsigned                 beat_q;
  logic                        aw_handshake;
  logic                        w_handshake;
  logic                        order_waiting;
  logic                        expected_last;

  assign aw_handshake  = axi_awvalid_o && axi_awready_i;
  assign w_handshake   = axi_wvalid_o && axi_wready_i;
  assign order_waiting = order_tail_q != order_head_q;
  assign expected_last = beat_q == int'(order_len_q[order_head_q%ORDER_DEPTH]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q <= 0;
      order_tail_q <= 0;
      beat_q       <= 0;
    end else begin
      if (aw_handshake) begin
        order_len_q[order_tail_q%ORDER_DEPTH] <= axi_awlen_o;
        order_tail_q                          <= order_tail_q + 1;
      end
      if (w_handshake && order_waiting) begin
        if (axi_wlast_o) begin
          order_head_q <= order_head_q + 1;
          beat_q       <= 0;
        end else begin
          beat_q <= beat_q + 1;
        end
      end
    end
  end

  assert_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wvalid_o |-> order_waiting);

  assert_wlast_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wvalid_o && order_waiting |-> axi_wlast_o == expected_last);

  // The order queue push has no back-pressure, so it must never find the
  // queue full.
  assert_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_push |-> order_in_ready);

  assert_order_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_tail_q - order_head_q < ORDER_DEPTH);

  // ==========================================================================
  // B only for outstanding bursts
  // ==========================================================================
  int unsigned outstanding_q[2];
  logic        b_handshake;

  assign b_handshake = axi_bvalid_i && axi_bready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q[0] <= 0;
      outstanding_q[1] <= 0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        outstanding_q[id] <= outstanding_q[id]
            + ((aw_handshake && axi_awid_o == AXI_ID_W'(id)) ? 1 : 0)
            - ((b_handshake && axi_bid_i == AXI_ID_W'(id)) ? 1 : 0);
      end
    end
  end

  // A B response with an unknown ID, or for a ring with nothing
  // outstanding, would be dropped without a trace.
  assert_b_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_handshake |-> axi_bid_i < 2);

  assert_b_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_handshake |-> axi_bid_i < 2 && outstanding_q[axi_bid_i[0]] != 0);

  // ==========================================================================
  // Idle with nothing on the bus
  // ==========================================================================
  // A reset of the block alone is allowed while it is idle, so no burst may
  // then wait for its AW, W or B handshake.
  assert_idle_bus_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dma_regs_busy_o |-> !axi_awvalid_o && !axi_wvalid_o && !order_waiting
      && outstanding_q[0] == 0 && outstanding_q[1] == 0);

  // ==========================================================================
  // Responses never cross a restart
  // ==========================================================================
  // Each burst is tagged with its ring's restart count when the AXI port
  // takes it, and its response, passed to the ring in take order, must
  // carry the count the ring has then.
  int unsigned restarts_q [2];
  int unsigned taken_q    [2][$];
  logic        [1:0] response_current;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      response_current[r] = taken_q[r].size() != 0 && taken_q[r][0] == restarts_q[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < 2; r++) begin
        restarts_q[r] <= 0;
        taken_q[r].delete();
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (ring_b_valid[r] && taken_q[r].size() != 0) begin
          void'(taken_q[r].pop_front());
        end
        if (ring_aw_take[r]) begin
          taken_q[r].push_back(restarts_q[r]);
        end
        if (ring_restart[r]) begin
          restarts_q[r] <= restarts_q[r] + 1;
        end
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_ring
    assert_response_after_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_b_valid[r] |-> response_current[r]);
  end

  // ==========================================================================
  // Event ring pacing
  // ==========================================================================
  // While the waveform ring delivers an entry, the event ring takes at most
  // one burst between two waveform bursts, and a waiting waveform burst is
  // never passed by more than one event burst
  int unsigned event_run_q;
  int unsigned wave_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_run_q   <= 0;
      wave_passed_q <= 0;
    end else begin
      if (ring_aw_take[1] || !ring_deliver[1]) begin
        event_run_q <= 0;
      end else if (ring_aw_take[0]) begin
        event_run_q <= event_run_q + 1;
      end
      if (!ring_aw_valid[1] || ring_aw_take[1]) begin
        wave_passed_q <= 0;
      end else if (ring_aw_take[0]) begin
        wave_passed_q <= wave_passed_q + 1;
      end
    end
  end

  assert_event_paced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_aw_take[0] && ring_deliver[1] |-> event_run_q == 0);

  assert_wave_passed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wave_passed_q <= 1);

  // ==========================================================================
  // Write pointers
  // ==========================================================================
  // Outside a restart the write pointer moves only forward by whole event
  // records, wrapping at the ring end.
  logic [AXI_ADDR_W-1:0] event_wptr_prev_q;
  logic                  event_restart_prev_q;
  logic [  AXI_ADDR_W:0] event_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_wptr_prev_q    <= '0;
      event_restart_prev_q <= 1'b0;
    end else begin
      event_wptr_prev_q    <= dma_regs_event_status_o.write_ptr;
      event_restart_prev_q <= regs_dma_restart_i[0];
    end
  end

  assign event_advance = (dma_regs_event_status_o.write_ptr >= event_wptr_prev_q)
      ? {1'b0, dma_regs_event_status_o.write_ptr} - {1'b0, event_wptr_prev_q}
      : {1'b0, dma_regs_event_status_o.write_ptr} + {1'b0, regs_dma_event_ring_i.size}
        - {1'b0, event_wptr_prev_q};

  assert_event_wptr_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !event_restart_prev_q && dma_regs_event_status_o.write_ptr != event_wptr_prev_q
      |-> event_advance % (AXI_ADDR_W + 1)'(EVENT_BYTES) == 0 && event_advance < (AXI_ADDR_W + 1)'(regs_dma_event_ring_i.size));

  assert_wptr_below_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_dma_event_ring_i.enable && !regs_dma_restart_i[0]
      |=> dma_regs_event_status_o.write_ptr < regs_dma_event_ring_i.size
        || regs_dma_event_ring_i.size == '0);

  assert_wave_wptr_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dma_regs_wave_status_o.write_ptr[2:0] == 3'b000);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cm_dma cm_dma_checker u_cm_dma_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .regs_dma_event_ring_i  (regs_dma_event_ring_i),
    .regs_dma_wave_ring_i   (regs_dma_wave_ring_i),
    .regs_dma_restart_i     (regs_dma_restart_i),
    .dma_regs_event_status_o(dma_regs_event_status_o),
    .dma_regs_wave_status_o (dma_regs_wave_status_o),
    .dma_regs_busy_o        (dma_regs_busy_o),
    .axi_awid_o             (axi_awid_o),
    .axi_awaddr_o           (axi_awaddr_o),
    .axi_awlen_o            (axi_awlen_o),
    .axi_awsize_o           (axi_awsize_o),
    .axi_awburst_o          (axi_awburst_o),
    .axi_awlock_o           (axi_awlock_o),
    .axi_awcache_o          (axi_awcache_o),
    .axi_awprot_o           (axi_awprot_o),
    .axi_awvalid_o          (axi_awvalid_o),
    .axi_awready_i          (axi_awready_i),
    .axi_wdata_o            (axi_wdata_o),
    .axi_wstrb_o            (axi_wstrb_o),
    .axi_wlast_o            (axi_wlast_o),
    .axi_wvalid_o           (axi_wvalid_o),
    .axi_wready_i           (axi_wready_i),
    .axi_bid_i              (axi_bid_i),
    .axi_bvalid_i           (axi_bvalid_i),
    .axi_bready_o           (axi_bready_o),
    .order_push             (u_axi.aw_handshake),
    .order_in_ready         (u_axi.order_in_ready),
    .ring_restart           ({u_wave_ring.restart, u_event_ring.restart}),
    .ring_aw_take           (axi_ring_aw_take),
    .ring_b_valid           (axi_ring_b_valid),
    .ring_deliver           (ring_axi_deliver),
    .ring_aw_valid          (ring_axi_aw_valid)
);
