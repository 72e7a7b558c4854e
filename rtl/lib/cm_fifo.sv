// ============================================================================
// cm_fifo.sv : flop FIFO with valid/ready ports
// ============================================================================

module cm_fifo #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_data_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_depth_error
    $error("cm_fifo: DEPTH must be a power of two of at least 2");
  end

  if (COUNT_W < $clog2(DEPTH + 1)) begin : gen_count_error
    $error("cm_fifo: COUNT_W too narrow for DEPTH");
  end

  // ==========================================================================
  // Pointers and flags
  // ==========================================================================
  logic               push;
  logic               pop;
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count_q;
  logic               in_ready_q;
  logic               out_valid_q;

  assign push    = in_valid_i && in_ready_q;
  assign pop     = out_valid_q && out_ready_i;
  assign count_d = count_q + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= write_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= read_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      in_ready_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      count_q     <= count_d;
      in_ready_q  <= count_d != COUNT_W'(DEPTH);
      out_valid_q <= count_d != '0;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [WIDTH-1:0] storage_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = storage_q[read_ptr_q];
  assign count_o     = count_q;

endmodule
