// ============================================================================
// cm_msr_totals.sv : saturating trigger, multiplicity and edge totals
// ============================================================================

module cm_msr_totals
  import cm_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          clear_i,
    input  msr_update_t                                   update_i,
    output logic        [MSR_TOTALS-1:0][MSR_VALUE_W-1:0] total_o,
    output logic                                          saturate_o,
    output logic                                          busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned PRODUCT_W = MSR_EVENT_W + MSR_WINDOW_W;
  localparam int unsigned TOTAL_SUM_W = MSR_VALUE_W + 1;

  localparam int unsigned TOTAL_TRIGGERS = 0;
  localparam int unsigned TOTAL_RA_SUM = 1;
  localparam int unsigned TOTAL_A_SUM = 2;
  localparam int unsigned TOTAL_EDGES = 3;

  typedef logic [TOTAL_SUM_W-1:0] sum_t;

  typedef struct packed {
    logic [MSR_EVENT_W-1:0] events;
    logic [PRODUCT_W-1:0]   product_ra;
    logic [PRODUCT_W-1:0]   product_a;
  } product_stage_t;

  // ==========================================================================
  // Products
  // ==========================================================================
  logic           product_valid_q;
  product_stage_t product_q;
  logic           update_take;

  assign update_take = update_i.valid && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= update_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_take) begin
      product_q.events     <= update_i.events;
      product_q.product_ra <= PRODUCT_W'(update_i.events) * PRODUCT_W'(update_i.mult_ra);
      product_q.product_a  <= PRODUCT_W'(update_i.events) * PRODUCT_W'(update_i.mult_a);
    end
  end

  assign busy_o = product_valid_q;

  // ==========================================================================
  // Saturating adds
  // ==========================================================================
  logic [MSR_TOTALS-1:0][MSR_VALUE_W-1:0] total_q;
  logic [MSR_TOTALS-1:0][MSR_VALUE_W-1:0] addend;
  sum_t [MSR_TOTALS-1:0]                  sum;
  logic [MSR_TOTALS-1:0]                  sum_carry;
  logic [MSR_TOTALS-1:0][MSR_VALUE_W-1:0] total_next;

  always_comb begin
    addend[TOTAL_TRIGGERS] = MSR_VALUE_W'(product_q.events);
    addend[TOTAL_RA_SUM]   = MSR_VALUE_W'(product_q.product_ra);
    addend[TOTAL_A_SUM]    = MSR_VALUE_W'(product_q.product_a);
    addend[TOTAL_EDGES]    = MSR_VALUE_W'(1);
  end

  for (genvar total = 0; total < MSR_TOTALS; total++) begin : gen_add
    assign sum[total]        = TOTAL_SUM_W'(total_q[total]) + TOTAL_SUM_W'(addend[total]);
    assign sum_carry[total]  = sum[total][MSR_VALUE_W];
    assign total_next[total] = sum_carry[total] ? '1 : sum[total][MSR_VALUE_W-1:0];
  end

  // A clear drops an update in flight, as the bin sweep clears one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
    end else if (clear_i) begin
      total_q <= '0;
    end else if (product_valid_q) begin
      total_q <= total_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= 1'b0;
    end else begin
      saturate_o <= product_valid_q && !clear_i && (sum_carry != '0);
    end
  end

  assign total_o = total_q;

endmodule
