// ============================================================================
// cm_rst_sync.sv : reset synchronizer, asynchronous assert, synchronous release
// ============================================================================

module cm_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  // Release after two rising edges with rst_ni high, so the third is the
  // first active edge of the logic behind rst_no
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

endmodule
