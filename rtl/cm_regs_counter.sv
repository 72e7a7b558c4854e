// ============================================================================
// cm_regs_counter.sv : event counter cleared by a host write
// ============================================================================

module cm_regs_counter #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             count_i,
    output logic [WIDTH-1:0] value_o
);

  logic [WIDTH-1:0] value_q;

  // A clear and an increment on one edge leave the counter at 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else if (clear_i) begin
      value_q <= '0;
    end else if (count_i) begin
      value_q <= value_q + 1'b1;
    end
  end

  assign value_o = value_q;

endmodule
