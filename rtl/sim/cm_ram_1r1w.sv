// ============================================================================
// cm_ram_1r1w.sv : one-read one-write RAM, behavioural model
// ============================================================================

module cm_ram_1r1w #(
    parameter int unsigned DEPTH       = 64,
    parameter int unsigned WIDTH       = 64,
    parameter int unsigned ADDR_W      = $clog2(DEPTH),
    // Steers only the macro build
    /* verilator lint_off UNUSEDPARAM */
    parameter bit          FORCE_MACRO = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic              clk_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  if (DEPTH < 2 || ADDR_W < $clog2(DEPTH)) begin : gen_shape_error
    $error("cm_ram_1r1w: DEPTH %0d with ADDR_W %0d is not supported", DEPTH, ADDR_W);
  end

  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      memory_q[waddr_i] <= wdata_i;
    end
  end

  // A read returns the old word on a same-address write, and X after an idle cycle
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      rdata_q <= memory_q[raddr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

endmodule
