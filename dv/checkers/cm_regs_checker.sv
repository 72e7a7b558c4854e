// ============================================================================
// cm_regs_checker.sv : APB4 protocol and window request assertions
// ============================================================================

module cm_regs_checker
  import cm_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic                  pready_o,
    input logic [APB_DATA_W-1:0] prdata_o,
    input logic                  pslverr_o,
    input logic                  model_valid,
    input logic                  hist_read_valid,
    input logic                  idle_q,
    input logic                  calc_start,
    input logic                  calc_busy,
    input logic                  irq_o
);

  localparam int unsigned TRANSFER_BOUND = 64;
  localparam int unsigned CALC_BOUND = 40;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is sampled on the clock to see the outputs quiet in reset. The first edge of a reset is
  // skipped, since flops reset by a low level at power-up settle only there.
  /* verilator lint_off SYNCASYNCNET */
  assert_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_ni ##1 !rst_ni |-> !pready_o && !irq_o);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Master duties
  // ==========================================================================
  assert_setup_then_access :
  assert property (psel_i && !penable_i |=> psel_i && penable_i);

  assert_access_held :
  assert property (psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  // ==========================================================================
  // Slave responses
  // ==========================================================================
  assert_ready_in_access :
  assert property (pready_o |-> psel_i && penable_i);

  assert_error_with_ready :
  assert property (pslverr_o |-> pready_o);

  assert_read_data_known :
  assert property (pready_o && !pwrite_i |-> !$isunknown(prdata_o));

  assert_outputs_known :
  assert property (!$isunknown({pready_o, pslverr_o, irq_o, model_valid, hist_read_valid}));

  int unsigned transfer_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_wait <= 0;
    end else if (psel_i && penable_i && !pready_o) begin
      transfer_wait <= transfer_wait + 1;
    end else begin
      transfer_wait <= 0;
    end
  end

  assert_transfer_bound :
  assert property (transfer_wait < TRANSFER_BOUND);

  // ==========================================================================
  // Window requests
  // ==========================================================================
  assert_model_one_cycle :
  assert property (model_valid |=> !model_valid);

  assert_model_only_idle :
  assert property (model_valid |-> idle_q);

  assert_model_in_transfer :
  assert property (model_valid |-> psel_i && penable_i);

  assert_hist_one_cycle :
  assert property (hist_read_valid |=> !hist_read_valid);

  assert_hist_in_read :
  assert property (hist_read_valid |-> psel_i && penable_i && !pwrite_i);

  // ==========================================================================
  // Latency computation
  // ==========================================================================
  // Counted from the latest write that restarts it
  int unsigned calc_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_length <= 0;
    end else if (calc_start) begin
      calc_length <= 0;
    end else if (calc_busy) begin
      calc_length <= calc_length + 1;
    end else begin
      calc_length <= 0;
    end
  end

  assert_calc_bound :
  assert property (calc_length <= CALC_BOUND);

endmodule

bind cm_regs cm_regs_checker u_cm_regs_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pready_o       (pready_o),
    .prdata_o       (prdata_o),
    .pslverr_o      (pslverr_o),
    .model_valid    (regs_tree_model_o.valid),
    .hist_read_valid(regs_hist_read_o.valid),
    .idle_q         (idle_q),
    .calc_start     (calc_start),
    .calc_busy      (calc_busy),
    .irq_o          (irq_o)
);
