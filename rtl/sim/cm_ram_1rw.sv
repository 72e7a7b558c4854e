// ============================================================================
// cm_ram_1rw.sv : single-port RAM, behavioural model
// ============================================================================

module cm_ram_1rw #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  if (DEPTH < 2 || ADDR_W < $clog2(DEPTH)) begin : gen_shape_error
    $error("cm_ram_1rw: DEPTH %0d with ADDR_W %0d is not supported", DEPTH, ADDR_W);
  end

  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (enable_i && write_i) begin
      memory_q[addr_i] <= wdata_i;
    end
  end

  // A write cycle returns the old word, and an idle cycle returns X
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      rdata_q <= memory_q[addr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

endmodule
