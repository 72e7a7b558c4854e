// ============================================================================
// tb_cm_fifo.sv : random push and pop test of cm_fifo
// ============================================================================

module tb_cm_fifo;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 20000;

  logic               clk;
  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  cm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Reference queue and scoreboard
  // ==========================================================================
  logic        [WIDTH-1:0] expected    [$];
  int unsigned             errors;
  bit                      released;
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             full_cycles;
  int unsigned             both_cycles;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) begin
        $display("TEST FAILED at %0t: %s", $time, message);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check(count == COUNT_W'(expected.size()), $sformatf(
            "count %0d, expected %0d", count, expected.size()));
      check(in_ready == (expected.size() < DEPTH) || released,
            "in_ready does not follow occupancy");
      check(out_valid == (expected.size() > 0), "out_valid does not follow occupancy");
      if (out_valid && out_ready) begin
        check(out_data == expected[0], $sformatf("popped %h, expected %h", out_data, expected[0]));
        void'(expected.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        pushes++;
      end
      full_cycles += !in_ready;
      both_cycles += in_valid && in_ready && out_valid && out_ready;
      released = 1'b0;
    end else begin
      released = 1'b1;
      check(!in_ready && !out_valid, "transfer offered in reset");
      expected.delete();
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned seed;
  int unsigned push_percent;
  int unsigned pop_percent;

  // Upstream holds valid and data until accepted
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_data  <= '0;
    end else begin
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < push_percent);
        in_data  <= WIDTH'($urandom());
      end
      out_ready <= ($urandom_range(99) < pop_percent);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors       = 0;
    released     = 1'b1;
    pushes       = 0;
    pops         = 0;
    full_cycles  = 0;
    both_cycles  = 0;
    push_percent = 50;
    pop_percent  = 50;
    out_ready    = 1'b0;

    // Registers start from random values, so reset needs a falling edge
    rst_n        = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Phases of traffic, with a reset under traffic in the middle
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % 1000 == 0) begin
        push_percent = $urandom_range(100, 10);
        pop_percent  = $urandom_range(100, 10);
      end
      if (cycle == CYCLES / 2) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    // Drain
    push_percent = 0;
    pop_percent  = 100;
    repeat (2 * DEPTH + 2) @(posedge clk);
    check(expected.size() == 0, "FIFO did not drain");
    check(full_cycles > 0 && both_cycles > 0, "traffic never filled the FIFO or overlapped");

    $display("pushes %0d pops %0d full cycles %0d", pushes, pops, full_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
