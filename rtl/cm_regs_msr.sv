// ============================================================================
// cm_regs_msr.sv : multiplicity analyzer registers and result snapshot
// ============================================================================

module cm_regs_msr
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Analyzer register access, offset in words from 0x0200
    input  logic [           5:0] offset_i,
    input  logic                  commit_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    output logic                  hit_o,
    output logic [APB_DATA_W-1:0] rdata_o,
    output logic                  read_only_o,
    output logic                  refuse_o,

    // Analyzer
    input  msr_status_t                               status_i,
    input  msr_rdata_t                                rdata_i,
    output logic         [MSR_VALUE_W-APB_DATA_W-1:0] snapshot_o,
    output msr_cfg_t                                  cfg_o,
    output msr_command_t                              command_o,
    output logic                                      done_o
);

  // ==========================================================================
  // Register offsets, in words
  // ==========================================================================
  typedef enum logic [5:0] {
    M_CTRL     = 6'd0,
    M_STATUS   = 6'd1,
    M_SELECT   = 6'd2,
    M_GATE     = 6'd3,
    M_DELAY    = 6'd4,
    M_COUNT_LO = 6'd5,
    M_COUNT_HI = 6'd6
  } msr_reg_e;

  // Field positions
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_STOP = 1;
  localparam int unsigned CTRL_CLEAR = 2;
  localparam int unsigned CLASSES_LSB = 16;
  localparam int unsigned GATE_LSB = 16;
  localparam int unsigned COUNT_HI_W = TS_W - APB_DATA_W;
  localparam int unsigned HIGH_W = MSR_VALUE_W - APB_DATA_W;
  localparam int unsigned SPAN_W = MSR_DELAY_W + 1;

  msr_reg_e offset;
  assign offset = msr_reg_e'(offset_i);

  always_comb begin
    unique case (offset)
      M_CTRL, M_STATUS, M_SELECT, M_GATE, M_DELAY, M_COUNT_LO, M_COUNT_HI: hit_o = 1'b1;
      default: hit_o = 1'b0;
    endcase
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================
  msr_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '{
          channels: MSR_CHANNELS_RESET,
          classes: MSR_CLASSES_RESET,
          predelay: MSR_PREDELAY_RESET,
          gate: MSR_GATE_RESET,
          delay: MSR_DELAY_RESET,
          count_time: '0
      };
    end else if (commit_i) begin
      unique case (offset)
        M_SELECT: begin
          cfg_q.channels <= wdata_i[NUM_CHANNELS-1:0];
          cfg_q.classes  <= wdata_i[CLASSES_LSB+:NUM_CLASSES];
        end
        M_GATE: begin
          cfg_q.predelay <= wdata_i[MSR_PREDELAY_W-1:0];
          cfg_q.gate     <= wdata_i[GATE_LSB+:MSR_GATE_W];
        end
        M_DELAY:    cfg_q.delay <= wdata_i[MSR_DELAY_W-1:0];
        M_COUNT_LO: cfg_q.count_time[APB_DATA_W-1:0] <= wdata_i;
        M_COUNT_HI: cfg_q.count_time[TS_W-1:APB_DATA_W] <= wdata_i[COUNT_HI_W-1:0];
        default:    ;
      endcase
    end
  end

  assign cfg_o = cfg_q;

  // ==========================================================================
  // Commands
  // ==========================================================================
  msr_command_t command_q;
  logic         ctrl_commit;

  assign ctrl_commit = commit_i && (offset == M_CTRL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_q <= '0;
    end else begin
      command_q <= '{
          start: ctrl_commit && wdata_i[CTRL_START],
          stop: ctrl_commit && wdata_i[CTRL_STOP],
          clear: ctrl_commit && wdata_i[CTRL_CLEAR]
      };
    end
  end

  assign command_o = command_q;

  // ==========================================================================
  // Result snapshot
  // ==========================================================================
  // Every response answers a low-word read, so each one loads the high half
  logic [HIGH_W-1:0] snapshot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= '0;
    end else if (rdata_i.valid) begin
      snapshot_q <= rdata_i.data[MSR_VALUE_W-1:APB_DATA_W];
    end
  end

  assign snapshot_o = snapshot_q;

  // ==========================================================================
  // Status
  // ==========================================================================
  assign done_o = status_i.done_event;

  // ==========================================================================
  // Read back
  // ==========================================================================
  logic [APB_DATA_W-1:0] status_word;

  always_comb begin
    status_word    = '0;
    status_word[0] = status_i.busy;
    status_word[1] = status_i.clearing;
    status_word[2] = status_i.filling;
    status_word[3] = status_i.counting;
    status_word[4] = status_i.draining;
    status_word[8] = status_i.done;
    status_word[9] = status_i.saturated;
  end

  always_comb begin
    rdata_o = '0;
    unique case (offset)
      M_STATUS:   rdata_o = status_word;
      M_SELECT: begin
        rdata_o[NUM_CHANNELS-1:0]         = cfg_q.channels;
        rdata_o[CLASSES_LSB+:NUM_CLASSES] = cfg_q.classes;
      end
      M_GATE: begin
        rdata_o[MSR_PREDELAY_W-1:0]   = cfg_q.predelay;
        rdata_o[GATE_LSB+:MSR_GATE_W] = cfg_q.gate;
      end
      M_DELAY:    rdata_o[MSR_DELAY_W-1:0] = cfg_q.delay;
      M_COUNT_LO: rdata_o = cfg_q.count_time[APB_DATA_W-1:0];
      M_COUNT_HI: rdata_o[COUNT_HI_W-1:0] = cfg_q.count_time[TS_W-1:APB_DATA_W];
      default:    ;
    endcase
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  // BUSY comes straight from the analyzer's status port, which shows the
  // state of the edge before. The check cycle thus sees the state of edge
  // x - 2 of a transfer completing at x, the edge the refusal rules use.
  logic                      busy;
  logic [               2:0] command_bits;
  logic                      command_several;
  logic [MSR_PREDELAY_W-1:0] new_predelay;
  logic [    MSR_GATE_W-1:0] new_gate;
  logic [   MSR_DELAY_W-1:0] new_delay;
  logic [        SPAN_W-1:0] new_span;
  logic [        SPAN_W-1:0] span;

  assign busy            = status_i.busy;
  assign command_bits    = wdata_i[CTRL_CLEAR:CTRL_START];
  assign command_several = $countones(command_bits) > 1;

  assign new_predelay    = wdata_i[MSR_PREDELAY_W-1:0];
  assign new_gate        = wdata_i[GATE_LSB+:MSR_GATE_W];
  assign new_delay       = wdata_i[MSR_DELAY_W-1:0];
  assign new_span        = SPAN_W'(new_predelay) + SPAN_W'(new_gate);
  assign span            = SPAN_W'(cfg_q.predelay) + SPAN_W'(cfg_q.gate);

  always_comb begin
    read_only_o = 1'b0;
    refuse_o    = 1'b0;
    unique case (offset)
      M_CTRL: begin
        refuse_o = command_several ||
                   (busy && (command_bits[CTRL_START] || command_bits[CTRL_CLEAR]));
      end
      M_STATUS:                         read_only_o = 1'b1;
      M_SELECT, M_COUNT_LO, M_COUNT_HI: refuse_o = busy;
      M_GATE: begin
        refuse_o = busy || (new_gate == '0) || (new_span > SPAN_W'(cfg_q.delay));
      end
      M_DELAY:                          refuse_o = busy || (SPAN_W'(new_delay) < span);
      default:                          ;
    endcase
  end

endmodule
