// ============================================================================
// cm_regs_ring.sv : host registers of one DMA ring
// ============================================================================

module cm_regs_ring
  import cm_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic      [           2:0] offset_i,
    input  logic                       commit_i,
    input  logic      [APB_DATA_W-1:0] wdata_i,
    input  logic                       enable_request_i,
    input  logic      [AXI_ADDR_W-1:0] write_ptr_i,
    input  logic                       stopped_i,
    input  logic                       draining_i,
    input  logic                       drop_i,
    input  logic                       error_i,
    input  logic      [           1:0] error_resp_i,
    output ring_cfg_t                  cfg_o,
    output logic                       restart_o,
    output logic      [APB_DATA_W-1:0] rdata_o,
    output logic                       read_only_o,
    output logic                       refuse_o
);

  // ==========================================================================
  // Register offsets, in words
  // ==========================================================================
  typedef enum logic [2:0] {
    RING_CTRL   = 3'd0,
    RING_STATUS = 3'd1,
    RING_BASE   = 3'd2,
    RING_SIZE   = 3'd3,
    RING_WPTR   = 3'd4,
    RING_RPTR   = 3'd5,
    RING_WMARK  = 3'd6,
    RING_DROPS  = 3'd7
  } ring_reg_e;

  localparam logic [AXI_ADDR_W-1:0] SIZE_MIN = AXI_ADDR_W'(64);
  localparam logic [AXI_ADDR_W-1:0] ALIGN_MASK = ~AXI_ADDR_W'(7);

  ring_reg_e offset;
  assign offset = ring_reg_e'(offset_i);

  // ==========================================================================
  // Configuration
  // ==========================================================================
  ring_cfg_t cfg_q;
  logic      restart_q;
  logic      restart;

  // Re-enabling a running ring changes nothing, so only a disabled or
  // stopped ring gets the restart pulse
  assign restart = commit_i && (offset == RING_CTRL) && enable_request_i &&
                   (!cfg_q.enable || stopped_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (commit_i) begin
      unique case (offset)
        RING_CTRL:  cfg_q.enable <= wdata_i[0];
        RING_BASE:  cfg_q.base <= wdata_i & ALIGN_MASK;
        RING_SIZE:  cfg_q.size <= wdata_i & ALIGN_MASK;
        RING_RPTR:  cfg_q.read_ptr <= wdata_i & ALIGN_MASK;
        RING_WMARK: cfg_q.watermark <= wdata_i;
        default:    ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= restart;
    end
  end

  assign cfg_o     = cfg_q;
  assign restart_o = restart_q;

  // ==========================================================================
  // Status
  // ==========================================================================
  logic [          1:0] error_resp_q;
  logic [COUNTER_W-1:0] drops;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_resp_q <= '0;
    end else if (error_i) begin
      error_resp_q <= error_resp_i;
    end
  end

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_drops (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == RING_DROPS)),
      .count_i(drop_i),
      .value_o(drops)
  );

  // ==========================================================================
  // Read back
  // ==========================================================================
  always_comb begin
    rdata_o = '0;
    unique case (offset)
      RING_CTRL: rdata_o[0] = cfg_q.enable;
      RING_STATUS: begin
        rdata_o[0]   = cfg_q.enable;
        rdata_o[1]   = stopped_i;
        rdata_o[2]   = draining_i;
        rdata_o[5:4] = error_resp_q;
      end
      RING_BASE:  rdata_o = cfg_q.base;
      RING_SIZE:  rdata_o = cfg_q.size;
      RING_WPTR:  rdata_o = write_ptr_i;
      RING_RPTR:  rdata_o = cfg_q.read_ptr;
      RING_WMARK: rdata_o = cfg_q.watermark;
      RING_DROPS: rdata_o = drops;
      default:    ;
    endcase
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  assign read_only_o = (offset == RING_STATUS) || (offset == RING_WPTR);

  always_comb begin
    refuse_o = 1'b0;
    unique case (offset)
      // A smaller RING_SIZE may have been written below the read pointer
      RING_CTRL:
      refuse_o = enable_request_i &&
          (draining_i || (cfg_q.size < SIZE_MIN) || (cfg_q.read_ptr >= cfg_q.size));
      RING_BASE, RING_SIZE: refuse_o = cfg_q.enable || draining_i;
      RING_RPTR: refuse_o = (wdata_i & ALIGN_MASK) >= cfg_q.size;
      default: ;
    endcase
  end

endmodule
