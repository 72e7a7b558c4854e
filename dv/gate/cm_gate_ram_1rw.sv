// ============================================================================
// cm_gate_ram_1rw.sv : single-port macro model for gate-level simulation
// ============================================================================

module cm_gate_ram_1rw #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
  end

  // Read data follows the RTL memory model: the old word on a write, and X
  // after a cycle without an access, so the netlist is held to the same rule.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
