// ============================================================================
// cm_regs_apb.sv : APB4 transfer sequencer and window requests
// ============================================================================

module cm_regs_apb
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,

    // Request to the register file
    output logic [APB_ADDR_W-1:0] request_addr_o,
    output logic                  request_write_o,
    output logic [APB_DATA_W-1:0] request_wdata_o,
    output logic [APB_DATA_W-1:0] request_mask_o,
    output logic                  request_full_o,
    output logic                  decode_o,
    output logic                  commit_o,
    output logic                  cfg_error_o,
    input  logic [APB_DATA_W-1:0] read_word_i,
    output logic [APB_DATA_W-1:0] current_o,

    // Check result, valid in the check cycle
    input logic check_hold_i,
    input logic check_error_i,
    input logic check_cfg_error_i,
    input logic check_model_i,
    input logic check_hist_i,
    input logic check_msr_i,
    input logic check_tof_i,

    // Windows
    input  logic                           model_bank_i,
    output model_access_t                  regs_tree_model_o,
    input  logic                           tree_regs_model_ready_i,
    input  logic          [APB_DATA_W-1:0] tree_regs_model_rdata_i,
    output hist_read_t                     regs_hist_read_o,
    input  hist_rdata_t                    hist_regs_rdata_i,
    output msr_read_t                      regs_msr_read_o,
    input  msr_rdata_t                     msr_regs_rdata_i,
    output tof_read_t                      regs_tof_read_o,
    input  tof_rdata_t                     tof_regs_rdata_i
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned NODE_WORDS = (1 << TREE_DEPTH) - 1;

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  typedef enum logic [2:0] {
    APB_IDLE,
    APB_DECODE,
    APB_CHECK,
    APB_MODEL,
    APB_HIST,
    APB_MSR,
    APB_RESPOND,
    APB_TOF
  } apb_state_e;

  apb_state_e                  state_q;
  apb_state_e                  state_d;
  logic                        setup;
  logic       [APB_ADDR_W-1:0] addr_q;
  logic                        write_q;
  logic       [APB_DATA_W-1:0] wdata_q;
  logic       [    STRB_W-1:0] strb_q;
  logic       [APB_DATA_W-1:0] current_q;
  logic                        error_q;
  logic                        cfg_error_q;
  logic                        pready_q;
  logic       [APB_DATA_W-1:0] prdata_q;
  logic                        pslverr_q;

  assign setup = (state_q == APB_IDLE) && psel_i && !penable_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      APB_IDLE:    if (setup) state_d = APB_DECODE;
      APB_DECODE:  state_d = APB_CHECK;
      APB_CHECK: begin
        if (check_hold_i) begin
          state_d = APB_CHECK;
        end else if (check_error_i) begin
          state_d = APB_RESPOND;
        end else if (check_model_i) begin
          state_d = APB_MODEL;
        end else if (check_hist_i) begin
          state_d = APB_HIST;
        end else if (check_msr_i) begin
          state_d = APB_MSR;
        end else if (check_tof_i) begin
          state_d = APB_TOF;
        end else begin
          state_d = APB_RESPOND;
        end
      end
      APB_MODEL:   if (tree_regs_model_ready_i) state_d = APB_RESPOND;
      APB_HIST:    if (hist_regs_rdata_i.valid) state_d = APB_RESPOND;
      APB_MSR:     if (msr_regs_rdata_i.valid) state_d = APB_RESPOND;
      APB_TOF:     if (tof_regs_rdata_i.valid) state_d = APB_RESPOND;
      APB_RESPOND: state_d = APB_IDLE;
      default:     state_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= APB_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ==========================================================================
  // Request capture
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q  <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strb_q  <= '0;
    end else if (setup) begin
      addr_q  <= paddr_i;
      write_q <= pwrite_i;
      wdata_q <= pwdata_i;
      strb_q  <= pwrite_i ? pstrb_i : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
    end else if (state_q == APB_DECODE) begin
      current_q <= read_word_i;
    end
  end

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      request_mask_o[8*b+:8] = {8{strb_q[b]}};
    end
  end

  assign request_addr_o  = addr_q;
  assign request_write_o = write_q;
  assign request_wdata_o = wdata_q;
  assign request_full_o  = &strb_q;
  assign current_o       = current_q;
  assign decode_o        = (state_q == APB_DECODE);

  // ==========================================================================
  // Check result
  // ==========================================================================
  logic check_done;

  assign check_done = (state_q == APB_CHECK) && !check_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q     <= 1'b0;
      cfg_error_q <= 1'b0;
    end else if (check_done) begin
      error_q     <= check_error_i;
      cfg_error_q <= check_error_i && check_cfg_error_i;
    end
  end

  // Register writes take effect at the completion edge
  assign commit_o    = (state_q == APB_RESPOND) && write_q && !error_q;
  assign cfg_error_o = (state_q == APB_RESPOND) && cfg_error_q;

  // ==========================================================================
  // Windows
  // ==========================================================================
  model_access_t model_q;
  hist_read_t    hist_read_q;
  msr_read_t     msr_read_q;
  tof_read_t     tof_read_q;
  logic          model_go;
  logic          hist_go;
  logic          msr_go;
  logic          tof_go;
  logic          window_wait;

  assign model_go = check_done && !check_error_i && check_model_i;
  assign hist_go = check_done && !check_error_i && !check_model_i && check_hist_i;
  assign msr_go = check_done && !check_error_i && !check_model_i && !check_hist_i && check_msr_i;
  assign tof_go = check_done && !check_error_i && !check_model_i && !check_hist_i && !check_msr_i &&
                  check_tof_i;
  assign window_wait = check_model_i || check_hist_i || check_msr_i || check_tof_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= '0;
    end else if (model_go) begin
      model_q <= '{
          valid: 1'b1,
          write: write_q,
          bank: model_bank_i,
          tree: addr_q[9+:TREE_W],
          word: addr_q[2+:7],
          data: wdata_q
      };
    end else begin
      model_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_read_q <= '0;
    end else if (hist_go) begin
      hist_read_q <= '{valid: 1'b1, bin: addr_q[2+:2*HIST_BINS_W]};
    end else begin
      hist_read_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msr_read_q <= '0;
    end else if (msr_go) begin
      msr_read_q <= '{valid: 1'b1, result: addr_q[3+:MSR_RESULT_W]};
    end else begin
      msr_read_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tof_read_q <= '0;
    end else if (tof_go) begin
      tof_read_q <= '{valid: 1'b1, slot: addr_q[9+:TOF_SLOT_W], bin: addr_q[2+:TOF_BIN_W]};
    end else begin
      tof_read_q.valid <= 1'b0;
    end
  end

  assign regs_tree_model_o = model_q;
  assign regs_hist_read_o  = hist_read_q;
  assign regs_msr_read_o   = msr_read_q;
  assign regs_tof_read_o   = tof_read_q;

  // ==========================================================================
  // Response
  // ==========================================================================
  logic [APB_DATA_W-1:0] model_word;

  // Node words are 25 bits wide and read back with the upper bits clear
  always_comb begin
    model_word = tree_regs_model_rdata_i;
    if (addr_q[2+:7] < 7'(NODE_WORDS)) begin
      model_word[APB_DATA_W-1:NODE_W] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q <= (state_d == APB_RESPOND);
      if (check_done && (check_error_i || !window_wait)) begin
        pslverr_q <= check_error_i;
        prdata_q  <= (check_error_i || write_q) ? '0 : current_q;
      end else if (state_q == APB_MODEL && tree_regs_model_ready_i) begin
        pslverr_q <= 1'b0;
        prdata_q  <= write_q ? '0 : model_word;
      end else if (state_q == APB_HIST && hist_regs_rdata_i.valid) begin
        pslverr_q <= 1'b0;
        prdata_q  <= APB_DATA_W'(hist_regs_rdata_i.data);
      end else if (state_q == APB_MSR && msr_regs_rdata_i.valid) begin
        pslverr_q <= 1'b0;
        prdata_q  <= msr_regs_rdata_i.data[APB_DATA_W-1:0];
      end else if (state_q == APB_TOF && tof_regs_rdata_i.valid) begin
        pslverr_q <= 1'b0;
        prdata_q  <= tof_regs_rdata_i.data;
      end else if (state_q == APB_RESPOND) begin
        pslverr_q <= 1'b0;
        prdata_q  <= '0;
      end
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

endmodule
