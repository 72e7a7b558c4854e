// ============================================================================
// cm_gate_ram_1r1w.sv : register-file macro model for gate-level simulation
// ============================================================================

module cm_gate_ram_1r1w #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned WIDTH  = 46,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (wdata_in & wmask_in) | (memory_q[waddr_in] & ~wmask_in);
    end
  end

  // Read data follows the RTL memory model: the old word on a same-address
  // write, and X after a cycle without a read.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
