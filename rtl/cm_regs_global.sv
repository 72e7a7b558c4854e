// ============================================================================
// cm_regs_global.sv : global registers, block status and interrupts
// ============================================================================

module cm_regs_global
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Global register access, offset in words
    input  logic [           5:0] offset_i,
    input  logic                  decode_i,
    input  logic                  write_i,
    input  logic                  commit_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    input  logic [APB_DATA_W-1:0] set_i,
    output logic                  hit_o,
    output logic [APB_DATA_W-1:0] rdata_o,
    output logic                  read_only_o,
    output logic                  idle_only_o,
    output logic                  range_error_o,
    output logic                  hold_o,
    output logic                  latency_write_o,
    output logic                  run_start_o,

    // Block state
    input logic               datapath_busy_i,
    input logic               calc_busy_i,
    input logic [LATENCY_W:0] latency_min_i,
    input logic               gates_ok_i,
    input logic [   TS_W-1:0] ts_i,
    input logic               hist_clearing_i,
    input logic               event_stopped_i,
    input logic               wave_stopped_i,

    // Configuration
    output logic                      run_o,
    output logic      [LATENCY_W-1:0] latency_o,
    output logic      [     TS_W-1:0] sync_value_o,
    output logic                      idle_o,
    output hist_cfg_t                 hist_cfg_o,
    output logic                      hist_bank_o,
    output logic                      hist_clear_o,

    // Interrupt causes
    input  logic          cfg_error_i,
    input  channel_mask_t overrun_i,
    input  channel_mask_t underrun_i,
    input  channel_mask_t loss_i,
    input  logic          late_i,
    input  ring_event_t   event_ring_i,
    input  ring_event_t   wave_ring_i,
    input  logic          fab_drop_event_i,
    input  logic          fab_drop_wave_i,
    input  logic          fab_drop_hist_i,
    input  logic          hist_drop_i,
    input  logic          bank_drained_i,
    input  logic          msr_done_i,
    input  logic          gain_limit_i,
    output logic          irq_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4350_5344;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0006_0000;
  localparam int unsigned IRQ_W = 16;
  localparam int unsigned LMIN_W = LATENCY_W + 1;

  typedef enum logic [5:0] {
    G_ID          = 6'd0,
    G_VERSION     = 6'd1,
    G_CTRL        = 6'd2,
    G_STATUS      = 6'd3,
    G_LATENCY     = 6'd4,
    G_LATENCY_MIN = 6'd5,
    G_SYNC_LO     = 6'd8,
    G_SYNC_HI     = 6'd9,
    G_TS_LO       = 6'd10,
    G_TS_HI       = 6'd11,
    G_IRQ_STATUS  = 6'd12,
    G_IRQ_ENABLE  = 6'd13,
    G_HIST_CTRL   = 6'd21,
    G_HIST_SCORE  = 6'd22,
    G_HIST_ENERGY = 6'd23
  } global_reg_e;

  typedef enum int unsigned {
    IRQ_CFG_ERROR       = 0,
    IRQ_OVERRUN         = 1,
    IRQ_UNDERRUN        = 2,
    IRQ_LATE            = 3,
    IRQ_EVENT_WATERMARK = 4,
    IRQ_EVENT_ERROR     = 5,
    IRQ_EVENT_DROP      = 6,
    IRQ_WAVE_WATERMARK  = 7,
    IRQ_WAVE_ERROR      = 8,
    IRQ_WAVE_DROP       = 9,
    IRQ_FAB_DROP        = 10,
    IRQ_HIST_DROP       = 11,
    IRQ_LOSS            = 12,
    IRQ_BANK_DRAINED    = 13,
    IRQ_MSR_DONE        = 14,
    IRQ_GAIN_LIMIT      = 15
  } irq_bit_e;

  global_reg_e offset;
  assign offset = global_reg_e'(offset_i);

  // Set bits above the causes are unused, and the ring registers keep the error responses
  logic unused_inputs;
  assign unused_inputs = ^{set_i[APB_DATA_W-1:IRQ_W], event_ring_i.error_resp, wave_ring_i.error_resp};

  always_comb begin
    unique case (offset)
      G_ID, G_VERSION, G_CTRL, G_STATUS, G_LATENCY, G_LATENCY_MIN, G_SYNC_LO, G_SYNC_HI,
      G_TS_LO, G_TS_HI, G_IRQ_STATUS, G_IRQ_ENABLE, G_HIST_CTRL, G_HIST_SCORE, G_HIST_ENERGY:
      hit_o = 1'b1;
      default: hit_o = 1'b0;
    endcase
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic                      run_q;
  logic      [LATENCY_W-1:0] latency_q;
  logic      [     TS_W-1:0] sync_value_q;
  logic      [    TS_W-33:0] ts_high_q;
  logic      [    IRQ_W-1:0] irq_enable_q;
  hist_cfg_t                 hist_cfg_q;
  logic                      hist_bank_q;
  logic                      hist_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      latency_q    <= LATENCY_RESET;
      sync_value_q <= '0;
      irq_enable_q <= '0;
      hist_cfg_q   <= '0;
      hist_bank_q  <= 1'b0;
    end else if (commit_i) begin
      unique case (offset)
        G_CTRL:       run_q <= wdata_i[0];
        G_LATENCY:    latency_q <= wdata_i[LATENCY_W-1:0];
        G_HIST_CTRL:  hist_bank_q <= wdata_i[4];
        G_SYNC_LO:    sync_value_q[31:0] <= wdata_i;
        G_SYNC_HI:    sync_value_q[TS_W-1:32] <= wdata_i[TS_W-33:0];
        G_IRQ_ENABLE: irq_enable_q <= wdata_i[IRQ_W-1:0];
        G_HIST_SCORE: begin
          hist_cfg_q.score_offset <= wdata_i[SCORE_W-1:0];
          hist_cfg_q.score_shift  <= wdata_i[28:24];
        end
        G_HIST_ENERGY: begin
          hist_cfg_q.energy_offset <= wdata_i[FEATURE_W-1:0];
          hist_cfg_q.energy_shift  <= wdata_i[28:24];
        end
        default:      ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_clear_q <= 1'b0;
    end else begin
      hist_clear_q <= commit_i && (offset == G_HIST_CTRL) && set_i[0];
    end
  end

  // A TS_LO read returns the live low half at the edge that keeps the high half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_high_q <= '0;
    end else if (decode_i && (offset == G_TS_LO) && !write_i) begin
      ts_high_q <= ts_i[TS_W-1:32];
    end
  end

  assign run_o           = run_q;
  assign latency_o       = latency_q;
  assign sync_value_o    = sync_value_q;
  assign hist_cfg_o      = hist_cfg_q;
  assign hist_bank_o     = hist_bank_q;
  assign hist_clear_o    = hist_clear_q;
  assign latency_write_o = commit_i && (offset == G_LATENCY);
  assign run_start_o     = commit_i && (offset == G_CTRL) && wdata_i[0] && !run_q;

  // ==========================================================================
  // Idle
  // ==========================================================================
  // A clear request still on its way to the histogram counts as a sweep
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !run_q && !hist_clear_q && !hist_clearing_i && !datapath_busy_i;
    end
  end

  assign idle_o = idle_q;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [IRQ_W-1:0] irq_cause;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_q;
  logic             irq_q;

  always_comb begin
    irq_cause = '0;
    irq_cause[IRQ_CFG_ERROR] = cfg_error_i;
    irq_cause[IRQ_OVERRUN] = |overrun_i;
    irq_cause[IRQ_UNDERRUN] = |underrun_i;
    irq_cause[IRQ_LATE] = late_i;
    irq_cause[IRQ_EVENT_WATERMARK] = event_ring_i.watermark;
    irq_cause[IRQ_EVENT_ERROR] = event_ring_i.error;
    irq_cause[IRQ_EVENT_DROP] = event_ring_i.drop;
    irq_cause[IRQ_WAVE_WATERMARK] = wave_ring_i.watermark;
    irq_cause[IRQ_WAVE_ERROR] = wave_ring_i.error;
    irq_cause[IRQ_WAVE_DROP] = wave_ring_i.drop;
    irq_cause[IRQ_FAB_DROP] = fab_drop_event_i || fab_drop_wave_i || fab_drop_hist_i;
    irq_cause[IRQ_HIST_DROP] = hist_drop_i;
    irq_cause[IRQ_LOSS] = |loss_i;
    irq_cause[IRQ_BANK_DRAINED] = bank_drained_i;
    irq_cause[IRQ_MSR_DONE] = msr_done_i;
    irq_cause[IRQ_GAIN_LIMIT] = gain_limit_i;
  end

  assign irq_clear = (commit_i && (offset == G_IRQ_STATUS)) ? set_i[IRQ_W-1:0] : '0;

  // A cause at the clearing edge wins over the clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_cause;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Read back
  // ==========================================================================
  logic [APB_DATA_W-1:0] status_word;

  always_comb begin
    status_word    = '0;
    status_word[0] = idle_q;
    status_word[1] = run_q;
    status_word[2] = calc_busy_i;
    status_word[4] = event_stopped_i;
    status_word[5] = wave_stopped_i;
    status_word[6] = hist_clearing_i;
  end

  always_comb begin
    rdata_o = '0;
    unique case (offset)
      G_ID:          rdata_o = ID_VALUE;
      G_VERSION:     rdata_o = VERSION_VALUE;
      G_CTRL:        rdata_o[0] = run_q;
      G_STATUS:      rdata_o = status_word;
      G_LATENCY:     rdata_o[LATENCY_W-1:0] = latency_q;
      G_LATENCY_MIN: rdata_o[LMIN_W-1:0] = latency_min_i;
      G_SYNC_LO:     rdata_o = sync_value_q[31:0];
      G_SYNC_HI:     rdata_o[TS_W-33:0] = sync_value_q[TS_W-1:32];
      G_TS_LO:       rdata_o = ts_i[31:0];
      G_TS_HI:       rdata_o[TS_W-33:0] = ts_high_q;
      G_IRQ_STATUS:  rdata_o[IRQ_W-1:0] = irq_status_q;
      G_IRQ_ENABLE:  rdata_o[IRQ_W-1:0] = irq_enable_q;
      G_HIST_CTRL: begin
        rdata_o[0] = hist_clear_q || hist_clearing_i;
        rdata_o[4] = hist_bank_q;
      end
      G_HIST_SCORE: begin
        rdata_o[SCORE_W-1:0] = hist_cfg_q.score_offset;
        rdata_o[28:24]       = hist_cfg_q.score_shift;
      end
      G_HIST_ENERGY: begin
        rdata_o[FEATURE_W-1:0] = hist_cfg_q.energy_offset;
        rdata_o[28:24]         = hist_cfg_q.energy_shift;
      end
      default:       ;
    endcase
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  // Writes of CTRL and LATENCY wait while the latency computation runs
  logic run_request;

  assign run_request = set_i[0];
  assign hold_o      = write_i && calc_busy_i && ((offset == G_CTRL) || (offset == G_LATENCY));

  always_comb begin
    read_only_o   = 1'b0;
    idle_only_o   = 1'b0;
    range_error_o = 1'b0;
    unique case (offset)
      G_ID, G_VERSION, G_STATUS, G_LATENCY_MIN, G_TS_LO, G_TS_HI: read_only_o = 1'b1;
      G_CTRL: begin
        range_error_o = run_request &&
                        (!idle_q || (LMIN_W'(latency_q) < latency_min_i) || !gates_ok_i);
      end
      G_LATENCY: begin
        idle_only_o   = 1'b1;
        range_error_o = LMIN_W'(wdata_i[LATENCY_W-1:0]) < latency_min_i;
      end
      default: ;
    endcase
  end

endmodule
