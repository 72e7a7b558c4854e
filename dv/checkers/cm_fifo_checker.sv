// ============================================================================
// cm_fifo_checker.sv : handshake and occupancy assertions for cm_fifo
// ============================================================================

module cm_fifo_checker #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input logic               in_ready_o,
    input logic               out_valid_o,
    input logic               out_ready_i,
    input logic [  WIDTH-1:0] out_data_o,
    input logic [COUNT_W-1:0] count_o
);

  logic push;
  logic pop;
  logic active;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // The disable condition reads current values, so a reset released on a
  // clock edge would not stop the attempt there. Properties that look back
  // also need the sampled reset high in both cycles.
  assign active = rst_ni;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The reset is sampled on the clock here to see that no
  // transfer is offered while it is asserted. The first edge of a reset is
  // skipped, because from a random start state the reset takes hold there.
  /* verilator lint_off SYNCASYNCNET */
  assert_no_ready_in_reset :
  assert property (disable iff (1'b0) !active ##1 !active |-> !in_ready_o && !out_valid_o);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Flags follow the count
  // ==========================================================================
  assert_count_range :
  assert property (count_o <= COUNT_W'(DEPTH));

  assert_flags_known :
  assert property (!$isunknown({in_ready_o, out_valid_o}));

  assert_valid_when_occupied :
  assert property (active |-> out_valid_o == (count_o != '0));

  // Ready rises one cycle after reset is released
  assert_ready_when_room :
  assert property (active && $past(active) |-> in_ready_o == (count_o != COUNT_W'(DEPTH)));

  assert_count_step :
  assert property (active && $past(active) |-> count_o == $past(count_o + push - pop));

  // ==========================================================================
  // Output handshake
  // ==========================================================================
  assert_out_held :
  assert property (out_valid_o && !out_ready_i |=> !active || out_valid_o && $stable(out_data_o));

endmodule

bind cm_fifo cm_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_cm_fifo_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
);
