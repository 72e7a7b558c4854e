// ============================================================================
// tb_cm_ram_1r1w.sv : ASAP7 one-read one-write RAM against a reference
// ============================================================================

module tb_cm_ram_1r1w;

  // ==========================================================================
  // Shapes
  // ==========================================================================
  // The first five are the shapes of cm_top, the rest the further tilings
  localparam int unsigned SHAPES = 14;

  localparam int unsigned DEPTH      [SHAPES] = '{ 32, 128,  64, 128, 128, 256, 512,  64,  96, 128,  32,  16, 128,  64};
  localparam int unsigned WIDTH      [SHAPES] = '{105,  64,  48,  10,  32,  64,  64, 130,  46,  10,   8,   8, 100,  65};
  localparam bit          FORCE_MACRO[SHAPES] = '{  0,   0,   0,   1,   0,   0,   0,   0,   0,   0,   0,   1,   0,   0};

  // Expected choice: macro depth and width, banks, columns and flop build.
  // The shapes of cm_top take theirs from the Design Description, section 6.
  // A flop build still names the macro that its rule weighed.
  localparam int unsigned CHOSEN_DEPTH  [SHAPES] = '{ 32, 128,  64, 128, 128, 128, 128,  64, 128, 128,  32,  32, 128,  64};
  localparam int unsigned CHOSEN_WIDTH  [SHAPES] = '{ 46,  64,  64,  64,  64,  64,  64,  64,  64,  64,  46,  46,  64,  64};
  localparam int unsigned CHOSEN_BANKS  [SHAPES] = '{  1,   1,   1,   1,   1,   2,   4,   1,   1,   1,   1,   1,   1,   1};
  localparam int unsigned CHOSEN_COLUMNS[SHAPES] = '{  3,   1,   1,   1,   1,   1,   1,   3,   1,   1,   1,   1,   2,   2};
  localparam bit          CHOSEN_FLOPS  [SHAPES] = '{  0,   0,   0,   0,   0,   0,   0,   0,   0,   1,   1,   0,   0,   0};

  // A shape takes 8 DEPTH + 4,004 edges, 8,100 at the largest
  localparam int unsigned WATCHDOG_EDGES = 20000;

  // Instance of cm_top or special case
  function automatic string usage(int unsigned index);
    case (index)
      0:       return "cm_tree";
      1:       return "cm_fab_stage";
      2:       return "cm_msr";
      3:       return "forced cm_rel";
      4:       return "cm_tof_slot";
      8:       return "partly used";
      11:      return "forced";
      default: return "";
    endcase
  endfunction

  function automatic string chosen_macro(int unsigned index);
    string macro = $sformatf("fakeregfile_%0dx%0d %0d x %0d", CHOSEN_DEPTH[index],
                             CHOSEN_WIDTH[index], CHOSEN_BANKS[index], CHOSEN_COLUMNS[index]);
    return CHOSEN_FLOPS[index] ? {"flops (", macro, ")"} : macro;
  endfunction

  function automatic string padded(string text, int unsigned length);
    string result = text;
    while (result.len() < length) begin
      result = {result, " "};
    end
    return result;
  endfunction

  // ==========================================================================
  // Clock and seed
  // ==========================================================================
  logic        clk;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
  end

  // ==========================================================================
  // One wrapper and its reference per shape
  // ==========================================================================
  logic        shape_reported[SHAPES];
  int unsigned shape_errors  [SHAPES];
  int unsigned shape_writes  [SHAPES];
  int unsigned shape_reads   [SHAPES];

  for (genvar index = 0; index < SHAPES; index++) begin : g_shape

    // A bank is one macro deep, or the whole array where it is built in
    // flops, so the last bank of a shape may be partly used
    localparam int unsigned WORDS      = DEPTH[index];
    localparam int unsigned BITS       = WIDTH[index];
    localparam int unsigned BANK_WORDS = CHOSEN_FLOPS[index] ? WORDS : CHOSEN_DEPTH[index];
    localparam int unsigned BANKS      = (WORDS + BANK_WORDS - 1) / BANK_WORDS;
    localparam int unsigned ADDR_W     = $clog2(WORDS);
    localparam int unsigned CHUNKS     = (BITS + 31) / 32;
    localparam int unsigned TRAFFIC    = 4000 + 4 * WORDS;

    // Floors of the counts, well below what the stimulus gives. Three passes
    // compare every word, about four random cycles in five read, and about
    // one in six reads the address it writes. The floors across banks apply
    // only to shapes of more than one bank.
    localparam int unsigned READ_FLOOR      = 3 * WORDS + TRAFFIC / 2;
    localparam int unsigned COLLISION_FLOOR = WORDS + TRAFFIC / 20;
    localparam int unsigned PAIR_FLOOR      = TRAFFIC / 20;
    localparam int unsigned CROSSING_FLOOR  = TRAFFIC / 100;
    localparam int unsigned EDGE_FLOOR      = TRAFFIC / 20;
    localparam int unsigned IDLE_FLOOR      = TRAFFIC / 50;
    localparam int unsigned CONSTANT_FLOOR  = 10;

    logic              read;
    logic [ADDR_W-1:0] raddr;
    logic [  BITS-1:0] rdata;
    logic              write;
    logic [ADDR_W-1:0] waddr;
    logic [  BITS-1:0] wdata;
    logic              done;

    cm_ram_1r1w #(
        .DEPTH      (WORDS),
        .WIDTH      (BITS),
        .FORCE_MACRO(FORCE_MACRO[index])
    ) u_ram (
        .clk_i  (clk),
        .read_i (read),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .write_i(write),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );

    // ========================================================================
    // Words and addresses
    // ========================================================================
    // Every 32-bit slice holds the address, the shape and the slice number,
    // so no two words, banks or columns of a shape hold the same pattern
    function automatic logic [BITS-1:0] pattern(int unsigned address);
      logic [32*CHUNKS-1:0] word;
      for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
        word[32*chunk+:32] = {8'(chunk), 8'(index), 16'(address)};
      end
      return word[BITS-1:0];
    endfunction

    function automatic logic [BITS-1:0] random_word();
      logic [32*CHUNKS-1:0] word;
      for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
        word[32*chunk+:32] = $urandom();
      end
      return word[BITS-1:0];
    endfunction

    function automatic logic [BITS-1:0] data_word();
      int unsigned choice = $urandom_range(99);
      if (choice < 10) begin
        return '0;
      end
      if (choice < 20) begin
        return '1;
      end
      return random_word();
    endfunction

    function automatic int unsigned bank_of(int unsigned address);
      return address / BANK_WORDS;
    endfunction

    function automatic int unsigned bank_first(int unsigned bank);
      return bank * BANK_WORDS;
    endfunction

    function automatic int unsigned bank_last(int unsigned bank);
      int unsigned last = (bank + 1) * BANK_WORDS - 1;
      return last < WORDS ? last : WORDS - 1;
    endfunction

    function automatic bit at_bank_edge(int unsigned address);
      return address == bank_first(bank_of(address)) || address == bank_last(bank_of(address));
    endfunction

    function automatic int unsigned edge_address();
      int unsigned bank = $urandom_range(BANKS - 1);
      return $urandom_range(1) != 0 ? bank_first(bank) : bank_last(bank);
    endfunction

    function automatic int unsigned pick_address();
      return $urandom_range(99) < 30 ? edge_address() : $urandom_range(WORDS - 1);
    endfunction

    function automatic int unsigned same_bank_other(int unsigned address);
      int unsigned first = bank_first(bank_of(address));
      int unsigned span = bank_last(bank_of(address)) - first + 1;
      return first + (address - first + $urandom_range(span - 1, 1)) % span;
    endfunction

    function automatic int unsigned other_bank(int unsigned address);
      int unsigned bank;
      if (BANKS == 1) begin
        return pick_address();
      end
      bank = (bank_of(address) + $urandom_range(BANKS - 1, 1)) % BANKS;
      if ($urandom_range(1) != 0) begin
        return $urandom_range(1) != 0 ? bank_first(bank) : bank_last(bank);
      end
      return $urandom_range(bank_last(bank), bank_first(bank));
    endfunction

    // ========================================================================
    // Stimulus
    // ========================================================================
    // An idle port is given random addresses and data, so that an enable
    // that leaks shows as a wrong word
    task automatic step(input bit read_enable, input int unsigned read_address,
                        input bit write_enable, input int unsigned write_address,
                        input logic [BITS-1:0] data);
      read  <= read_enable;
      raddr <= read_enable ? ADDR_W'(read_address) : ADDR_W'($urandom());
      write <= write_enable;
      waddr <= write_enable ? ADDR_W'(write_address) : ADDR_W'($urandom());
      wdata <= write_enable ? data : random_word();
      @(posedge clk);
    endtask

    initial begin
      int unsigned burst;
      int unsigned burst_address;
      int unsigned write_lead;
      int unsigned kind;
      int unsigned address;

      read  <= 1'b0;
      write <= 1'b0;
      raddr <= '0;
      waddr <= '0;
      wdata <= '0;
      done  = 1'b0;
      @(posedge clk);
      void'($urandom(seed * SHAPES + index));

      // Pattern, read-back, inverse under same-address reads, read-back
      for (int unsigned word = 0; word < WORDS; word++) begin
        step(1'b0, 0, 1'b1, word, pattern(word));
      end
      for (int unsigned word = 0; word < WORDS; word++) begin
        step(1'b1, word, 1'b0, 0, '0);
      end
      for (int unsigned word = 0; word < WORDS; word++) begin
        step(1'b1, word, 1'b1, word, ~pattern(word));
      end
      for (int unsigned word = WORDS; word > 0; word--) begin
        step(1'b1, word - 1, 1'b0, 0, '0);
      end

      // Random traffic on both ports
      burst = 0;
      burst_address = 0;
      write_lead = 0;
      for (int unsigned cycle = 0; cycle < TRAFFIC; cycle++) begin
        if (burst == 0 && $urandom_range(99) < 3) begin
          // Consecutive reads across a bank boundary, or across the wrap
          // from the last word to word 0, with writes one word behind, at
          // or one word ahead of the read
          burst = $urandom_range(16, 6);
          address = BANKS > 1 ? bank_first($urandom_range(BANKS - 1, 1)) : 0;
          burst_address = (address + WORDS - burst / 2) % WORDS;
          write_lead = $urandom_range(2);
        end
        if (burst > 0) begin
          step(1'b1, burst_address, 1'b1, (burst_address + write_lead + WORDS - 1) % WORDS,
               data_word());
          burst_address = (burst_address + 1) % WORDS;
          burst--;
        end else begin
          kind = $urandom_range(99);
          address = pick_address();
          if (kind < 8) begin
            step(1'b0, 0, 1'b0, 0, '0);
          end else if (kind < 18) begin
            step(1'b1, address, 1'b0, 0, '0);
          end else if (kind < 28) begin
            step(1'b0, 0, 1'b1, address, data_word());
          end else if (kind < 43) begin
            step(1'b1, address, 1'b1, address, data_word());
          end else if (kind < 58) begin
            step(1'b1, address, 1'b1, same_bank_other(address), data_word());
          end else if (kind < 73) begin
            step(1'b1, address, 1'b1, other_bank(address), data_word());
          end else begin
            step(1'b1, address, 1'b1, pick_address(), data_word());
          end
        end
      end

      step(1'b0, 0, 1'b0, 0, '0);
      step(1'b0, 0, 1'b0, 0, '0);
      done = 1'b1;
    end

    // ========================================================================
    // Reference and scoreboard
    // ========================================================================
    logic [BITS-1:0] reference     [WORDS];
    logic [BITS-1:0] expected;
    bit              expect_valid  = 1'b0;
    bit              expect_same   = 1'b0;
    int unsigned     expect_address;
    bit              last_read     = 1'b0;
    int unsigned     last_address  = 0;
    bit              reported      = 1'b0;
    int unsigned     errors        = 0;
    int unsigned     writes        = 0;
    int unsigned     reads         = 0;
    int unsigned     same_reads    = 0;
    int unsigned     zero_reads    = 0;
    int unsigned     one_reads     = 0;
    int unsigned     edge_reads    = 0;
    int unsigned     crossings     = 0;
    int unsigned     bank_pairs    = 0;
    int unsigned     cross_pairs   = 0;
    int unsigned     idle_cycles   = 0;

    task automatic check(input bit condition, input string message);
      if (!condition) begin
        errors++;
        if (errors <= 10) begin
          $display("TEST FAILED at %0t: %0dx%0d %s", $time, WORDS, BITS, message);
        end
      end
    endtask

    always @(posedge clk) begin
      // Word read at the edge before
      if (expect_valid) begin
        check(rdata === expected, $sformatf("read of word %0d gave %h, expected %h%s",
                                            expect_address, rdata, expected,
                                            expect_same ? " (old word of a same-edge write)" : ""));
        reads++;
        same_reads += expect_same;
        zero_reads += expected == '0;
        one_reads  += expected == '1;
        edge_reads += at_bank_edge(expect_address);
      end

      // Requests of this edge, the read taking the word before the write
      expect_valid = read;
      expect_same  = 1'b0;
      if (read) begin
        expected       = reference[raddr];
        expect_address = int'(raddr);
        expect_same    = write && waddr == raddr;
        if (write && waddr != raddr) begin
          if (bank_of(int'(waddr)) == bank_of(int'(raddr))) begin
            bank_pairs++;
          end else begin
            cross_pairs++;
          end
        end
        crossings += last_read && int'(raddr) == last_address + 1 &&
            bank_of(int'(raddr)) != bank_of(last_address);
      end
      last_read    = read;
      last_address = int'(raddr);
      if (write) begin
        reference[waddr] = wdata;
        writes++;
      end
      idle_cycles += !read && !write;

      // Floors and summary once the stimulus has ended
      if (done && !reported) begin
        check(reads >= READ_FLOOR, $sformatf("%0d compared reads, floor %0d", reads, READ_FLOOR));
        check(same_reads >= COLLISION_FLOOR, $sformatf(
              "%0d reads of a word written at the same edge, floor %0d", same_reads, COLLISION_FLOOR));
        check(bank_pairs >= PAIR_FLOOR, $sformatf(
              "%0d same-bank reads and writes at two addresses, floor %0d", bank_pairs,
              PAIR_FLOOR));
        check(BANKS == 1 || cross_pairs >= PAIR_FLOOR, $sformatf(
              "%0d reads and writes in two banks, floor %0d", cross_pairs, PAIR_FLOOR));
        check(BANKS == 1 || crossings >= CROSSING_FLOOR, $sformatf(
              "%0d back-to-back reads across banks, floor %0d", crossings, CROSSING_FLOOR));
        check(edge_reads >= EDGE_FLOOR, $sformatf(
              "%0d reads of a first or last bank word, floor %0d", edge_reads, EDGE_FLOOR));
        check(zero_reads >= CONSTANT_FLOOR && one_reads >= CONSTANT_FLOOR, $sformatf(
              "%0d all-zero and %0d all-one reads, floor %0d", zero_reads, one_reads,
              CONSTANT_FLOOR));
        check(idle_cycles >= IDLE_FLOOR, $sformatf("%0d idle cycles, floor %0d", idle_cycles,
                                                   IDLE_FLOOR));
        $display("%s writes %6d  reads %6d  same-edge %5d  crossings %4d  errors %0d",
                 padded($sformatf("%0d x %0d %s %s", WORDS, BITS, chosen_macro(index),
                                  usage(index)), 54), writes, reads, same_reads, crossings, errors);
        reported = 1'b1;
      end
    end

    // ========================================================================
    // Macro choice
    // ========================================================================
    // The wrapper's own localparams, compared before the first edge
    initial begin
      check(u_ram.MACRO_D == CHOSEN_DEPTH[index], $sformatf(
            "macro depth %0d, expected %0d", u_ram.MACRO_D, CHOSEN_DEPTH[index]));
      check(u_ram.MACRO_W == CHOSEN_WIDTH[index], $sformatf(
            "macro width %0d, expected %0d", u_ram.MACRO_W, CHOSEN_WIDTH[index]));
      check(u_ram.BANKS == CHOSEN_BANKS[index], $sformatf(
            "%0d banks, expected %0d", u_ram.BANKS, CHOSEN_BANKS[index]));
      check(u_ram.COLUMNS == CHOSEN_COLUMNS[index], $sformatf(
            "%0d columns, expected %0d", u_ram.COLUMNS, CHOSEN_COLUMNS[index]));
      check(u_ram.USE_FLOPS == CHOSEN_FLOPS[index], $sformatf(
            "flop build %0d, expected %0d", u_ram.USE_FLOPS, CHOSEN_FLOPS[index]));
    end

    assign shape_reported[index] = reported;
    assign shape_errors[index]   = errors;
    assign shape_writes[index]   = writes;
    assign shape_reads[index]    = reads;

  end

  // ==========================================================================
  // Totals
  // ==========================================================================
  initial begin
    int unsigned errors;
    int unsigned writes;
    int unsigned reads;
    int unsigned edges;
    bit          all_reported;

    errors = 0;
    writes = 0;
    reads  = 0;
    edges  = 0;
    all_reported = 1'b0;
    while (!all_reported && edges < WATCHDOG_EDGES) begin
      @(posedge clk);
      edges++;
      all_reported = 1'b1;
      for (int unsigned index = 0; index < SHAPES; index++) begin
        all_reported &= shape_reported[index];
      end
    end
    if (!all_reported) begin
      errors++;
      $display("TEST FAILED: shapes still running after %0d edges", WATCHDOG_EDGES);
    end

    for (int unsigned index = 0; index < SHAPES; index++) begin
      errors += shape_errors[index];
      writes += shape_writes[index];
      reads  += shape_reads[index];
    end
    $display("total: %0d shapes, %0d writes, %0d compared reads, %0d errors", SHAPES, writes,
             reads, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
