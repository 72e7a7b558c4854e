// ============================================================================
// tb_cm_ram_1rw.sv : ASAP7 single-port RAM wrapper at every shape
// ============================================================================

module tb_cm_ram_1rw;

  // ==========================================================================
  // Shapes
  // ==========================================================================
  // Depth and width of each wrapper instance, and the choice that the macro
  // rule is expected to make for it: the macro's depth and width, the banks
  // and columns of its tiling and the flop build. A flop build is listed with
  // the macro whose fill decides it.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned macro_depth;
    int unsigned macro_width;
    int unsigned banks;
    int unsigned columns;
    bit          flops;
  } shape_t;

  localparam int unsigned COUNT = 36;
  // verilog_format: off
  localparam shape_t SHAPES[COUNT] = '{
      '{ 256,  64,  256,  64,  1, 1, 1'b0},  // cm_wbuf
      '{  64,  25,   64,  25,  1, 1, 1'b0},  // cm_tree node levels 0 to 5
      '{ 128,  25,   64,  25,  2, 1, 1'b0},
      '{ 256,  25,  256,  32,  1, 1, 1'b0},
      '{ 512,  25,  256,  32,  2, 1, 1'b0},
      '{1024,  25,  256,  32,  4, 1, 1'b0},
      '{2048,  25, 2048,  39,  1, 1, 1'b0},
      '{2048,  32, 2048,  39,  1, 1, 1'b0},  // cm_tree leaves
      '{4096,  24, 2048,  39,  2, 1, 1'b0},  // cm_hist bins
      '{2048,  35, 2048,  39,  1, 1, 1'b0},  // cm_msr_history
      '{ 192,  25,   64,  25,  3, 1, 1'b0},  // three banks, one bank slot unused
      '{ 320,  30,  256,  32,  2, 1, 1'b0},  // last bank partly used
      '{  64,  50,   64,  25,  1, 2, 1'b0},  // two columns
      '{  64,  75,   64,  25,  1, 3, 1'b0},  // three columns
      '{ 256,  90,  256,  32,  1, 3, 1'b0},  // three columns with padding
      '{ 512,  64,  256,  64,  2, 1, 1'b0},  // two banks
      '{1024,  50,  256,  64,  4, 1, 1'b0},  // four banks
      '{2048,  60,  256,  64,  8, 1, 1'b0},  // eight banks
      '{2048,  78, 2048,  39,  1, 2, 1'b0},  // two columns
      '{4096,  30, 2048,  39,  2, 1, 1'b0},  // two banks
      '{  64,   8,   64,  20,  1, 1, 1'b1},  // flops
      '{  16,   8,   64,  20,  1, 1, 1'b1},  // flops
      // The rest of the macros. 32 x 20, 32 x 21, 32 x 22, 16 x 46 and 256 x 8
      // fill exactly half of their macro, which is still built in the macro.
      '{  32,  20,   64,  20,  1, 1, 1'b0},
      '{  32,  21,   64,  21,  1, 1, 1'b0},
      '{  32,  22,   64,  22,  1, 1, 1'b0},
      '{  64,  26,   64,  28,  1, 1, 1'b0},
      '{  16,  46,   32,  46,  1, 1, 1'b0},  // 4-bit port on a 5-bit macro address
      '{ 256,   8,  512,   8,  1, 1, 1'b0},
      '{ 512,   8,  512,   8,  1, 1, 1'b0},
      '{ 128,  32,  128,  64,  1, 1, 1'b0},
      '{ 256,  33,  256,  34,  1, 1, 1'b0},
      '{ 256, 103,  256, 128,  1, 1, 1'b0},
      '{ 256, 193,  256, 256,  1, 1, 1'b0},
      '{ 256, 161,  256,  64,  1, 3, 1'b0},  // three columns
      '{4096,  16,  512,   8,  8, 2, 1'b0},  // 16 macros, the most allowed
      '{4096,  64,  256,  64, 16, 1, 1'b0}   // 16 banks
  };
  // verilog_format: on

  // Random cycles per instance, failures printed and the watchdog
  localparam int unsigned RANDOM_CYCLES = 32000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned CYCLE_LIMIT = 5 * 4096 + 2 * RANDOM_CYCLES;

  // Macro names by depth and width, in the two series of the PDK
  function automatic string macro_name(int unsigned depth, int unsigned width);
    string prefix;
    case (width)
      21, 25, 28, 32, 34, 39, 256: prefix = "fakeram7_";
      64:                          prefix = depth == 128 ? "fakeram7_" : "fakeram_";
      default:                     prefix = "fakeram_";
    endcase
    return $sformatf("%s%0dx%0d", prefix, depth, width);
  endfunction

  function automatic string padded(input string text, input int unsigned length);
    string result;
    result = text;
    while (result.len() < length) begin
      result = {result, " "};
    end
    return result;
  endfunction

  // ==========================================================================
  // Clock and scoreboard
  // ==========================================================================
  logic        clk;
  int unsigned errors = 0;
  int unsigned finished = 0;
  int unsigned cycles;

  int unsigned writes        [COUNT] = '{default: 0};
  int unsigned compares      [COUNT] = '{default: 0};
  int unsigned write_reads   [COUNT] = '{default: 0};
  int unsigned crossings     [COUNT] = '{default: 0};
  int unsigned constant_words[COUNT] = '{default: 0};
  int unsigned mismatches    [COUNT] = '{default: 0};
  bit          wrong_choices [COUNT] = '{default: 1'b0};

  initial begin
    clk    = 1'b0;
    cycles = 0;
    forever begin
      #1 clk = ~clk;
      cycles += 32'(clk);
    end
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("TEST FAILED at %0t: %s", $time, message);
    end
  endtask

  // ==========================================================================
  // One wrapper and its reference memory per shape
  // ==========================================================================
  for (genvar index = 0; index < COUNT; index++) begin : g_ram
    localparam int unsigned DEPTH = SHAPES[index].depth;
    localparam int unsigned WIDTH = SHAPES[index].width;
    localparam int unsigned MACRO_DEPTH = SHAPES[index].macro_depth;
    localparam int unsigned MACRO_WIDTH = SHAPES[index].macro_width;
    localparam int unsigned BANKS = SHAPES[index].banks;
    localparam int unsigned COLUMNS = SHAPES[index].columns;
    localparam bit FLOPS = SHAPES[index].flops;
    localparam int unsigned TILE_DEPTH = FLOPS ? DEPTH : MACRO_DEPTH;
    localparam int unsigned TILE_WIDTH = FLOPS ? WIDTH : MACRO_WIDTH;
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned KEY_W = ADDR_W + 9;

    logic              enable;
    logic              write;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;

    cm_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i   (clk),
        .enable_i(enable),
        .write_i (write),
        .addr_i  (addr),
        .wdata_i (wdata),
        .rdata_o (rdata)
    );

    // ------------------------------------------------------------------------
    // Reference memory
    // ------------------------------------------------------------------------
    logic        [WIDTH-1:0] model_q       [  DEPTH];
    bit                      defined_q     [  DEPTH];
    logic        [WIDTH-1:0] expected;
    bit                      check_pending;
    bit                      check_write;
    bit                      last_enable;
    int unsigned             last_addr;
    bit                      random_phase;
    int unsigned             edge_hits     [2*BANKS];
    logic        [     63:0] random_q;

    function automatic logic [63:0] draw();
      random_q ^= random_q << 13;
      random_q ^= random_q >> 7;
      random_q ^= random_q << 17;
      return random_q;
    endfunction

    function automatic int unsigned pick(int unsigned range);
      return int'(draw() % 64'(range));
    endfunction

    // Draws are made one a statement, so both simulators see one stream
    function automatic logic [WIDTH-1:0] random_word();
      logic [63:0] high;
      logic [63:0] low;
      high = draw();
      low  = draw();
      return WIDTH'({high, low});
    endfunction

    // Column, instance and address folded into every column's slice. The
    // instance is taken plus one, so no word of the first pass is all zeros
    // where the key fits in a slice. A narrower slice takes the XOR of the key
    // bits that fall on each of its bits, so every address bit and the column
    // still change it.
    function automatic logic [WIDTH-1:0] pattern(logic [ADDR_W-1:0] address);
      logic        [WIDTH-1:0] word;
      logic        [KEY_W-1:0] key;
      int unsigned             slice_bit;
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        key       = {3'(bit_index / TILE_WIDTH), 6'(index + 1), address};
        slice_bit = bit_index % TILE_WIDTH;
        if (TILE_WIDTH >= KEY_W) begin
          word[bit_index] = key[slice_bit%KEY_W];
        end else begin
          word[bit_index] = 1'b0;
          for (int unsigned key_bit = slice_bit; key_bit < KEY_W; key_bit += TILE_WIDTH) begin
            word[bit_index] ^= key[key_bit];
          end
        end
      end
      return word;
    endfunction

    // ------------------------------------------------------------------------
    // One cycle
    // ------------------------------------------------------------------------
    // Inputs change on the falling edge, away from the rising edge that both
    // the wrapper and the reference act on. rdata_o is sampled half a phase
    // later, once the next access is on the ports, so that read data steered
    // by the port address rather than by the registered bank fails.
    task automatic step(input bit enable_next, input bit write_next, input int unsigned addr_next,
                        input logic [WIDTH-1:0] data_next);
      bit                      adjacent;
      bit                      read_pending;
      bit                      read_write;
      int unsigned             read_addr;
      logic        [WIDTH-1:0] read_expected;
      @(negedge clk);
      read_pending  = check_pending;
      read_write    = check_write;
      read_addr     = last_addr;
      read_expected = expected;

      // Counts of the random traffic
      if (random_phase && enable_next) begin
        adjacent = addr_next + 1 == last_addr || last_addr + 1 == addr_next;
        if (last_enable && adjacent && addr_next / TILE_DEPTH != last_addr / TILE_DEPTH) begin
          crossings[index]++;
        end
        if (addr_next % TILE_DEPTH == 0) begin
          edge_hits[2*(addr_next/TILE_DEPTH)]++;
        end
        if (addr_next % TILE_DEPTH == TILE_DEPTH - 1 || addr_next == DEPTH - 1) begin
          edge_hits[2*(addr_next/TILE_DEPTH)+1]++;
        end
      end

      // Next access
      enable <= enable_next;
      write  <= write_next;
      addr   <= ADDR_W'(addr_next);
      wdata  <= data_next;
      check_pending = enable_next && defined_q[addr_next];
      check_write   = write_next;
      expected      = model_q[addr_next];
      if (enable_next && write_next) begin
        model_q[addr_next]   = data_next;
        defined_q[addr_next] = 1'b1;
        writes[index]++;
        constant_words[index] += (data_next == '0 || data_next == '1);
      end
      last_enable = enable_next;
      if (enable_next) begin
        last_addr = addr_next;
      end

      // Read of the cycle before
      #0.5;
      if (read_pending) begin
        compares[index]++;
        write_reads[index] += read_write;
        if (rdata !== read_expected) begin
          mismatches[index]++;
          fail($sformatf(
               "%0dx%0d at %0d: read %h, expected %h, write cycle %0d",
               DEPTH,
               WIDTH,
               read_addr,
               rdata,
               read_expected,
               read_write
               ));
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // Random traffic
    // ------------------------------------------------------------------------
    task automatic random_traffic();
      int unsigned             address;
      int unsigned             boundary;
      int unsigned             choice;
      int unsigned             pair_next;
      bit                      pair_pending;
      bit                      idle_write;
      logic        [WIDTH-1:0] data;
      pair_pending = 1'b0;
      pair_next    = 0;
      random_phase = 1'b1;

      for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
        // Address: a bank edge, near the last one, across a boundary or any
        choice = pick(20);
        if (pair_pending) begin
          address      = pair_next;
          pair_pending = 1'b0;
        end else if (choice < 5) begin
          boundary = pick(BANKS) * TILE_DEPTH;
          address  = pick(2) == 0 ? boundary : boundary + TILE_DEPTH - 1;
          address  = address < DEPTH ? address : DEPTH - 1;
        end else if (choice < 8) begin
          address = (last_addr + DEPTH + pick(3) - 1) % DEPTH;
        end else if (choice < 10 && BANKS > 1) begin
          boundary     = (1 + pick(BANKS - 1)) * TILE_DEPTH;
          address      = pick(2) == 0 ? boundary : boundary - 1;
          pair_next    = address == boundary ? boundary - 1 : boundary;
          pair_pending = 1'b1;
        end else begin
          address = pick(DEPTH);
        end

        // Data: all zeros, all ones or random
        choice = pick(12);
        case (choice)
          0:       data = '0;
          1:       data = '1;
          default: data = random_word();
        endcase

        // Operation: idle, read or write. An idle cycle drives write_i and the
        // data at random, and the reference writes nothing, because only
        // enable_i with write_i writes.
        choice = pick(20);
        if (choice < 3) begin
          idle_write = pick(2) == 1;
          step(1'b0, idle_write, pick(DEPTH), data);
        end else if (choice < 13) begin
          step(1'b1, 1'b0, address, random_word());
        end else begin
          step(1'b1, 1'b1, address, data);
        end
        if (pick(50) == 0) begin
          choice = 1 + pick(4);
          repeat (choice) begin
            data = random_word();
            step(1'b0, 1'b0, pick(DEPTH), data);
          end
        end
      end
      random_phase = 1'b0;
    endtask

    // ------------------------------------------------------------------------
    // Stimulus and floors
    // ------------------------------------------------------------------------
    initial begin
      int unsigned seed;
      string       expected_macro;
      string       chosen_macro;
      if (!$value$plusargs("seed=%d", seed)) begin
        seed = 1;
      end
      random_q      = {32'(seed) ^ 32'h9E37_79B9, 32'(index + 1) * 32'h85EB_CA6B} | 64'd1;
      enable        = 1'b0;
      write         = 1'b0;
      addr          = '0;
      wdata         = '0;
      check_pending = 1'b0;
      check_write   = 1'b0;
      last_enable   = 1'b0;
      last_addr     = 0;
      random_phase  = 1'b0;
      foreach (defined_q[address]) defined_q[address] = 1'b0;
      foreach (edge_hits[corner]) edge_hits[corner] = 0;

      // Macro choice against the table
      expected_macro = macro_name(MACRO_DEPTH, MACRO_WIDTH);
      chosen_macro   = macro_name(u_ram.MACRO_D, u_ram.MACRO_W);
      if (u_ram.MACRO_D != MACRO_DEPTH || u_ram.MACRO_W != MACRO_WIDTH || u_ram.BANKS != BANKS ||
          u_ram.COLUMNS != COLUMNS || u_ram.USE_FLOPS != FLOPS) begin
        wrong_choices[index] = 1'b1;
        fail($sformatf(
             "%0dx%0d: chose %s in %0d banks x %0d columns, flops %0d, expected %s in %0d x %0d, flops %0d",
             DEPTH,
             WIDTH,
             chosen_macro,
             u_ram.BANKS,
             u_ram.COLUMNS,
             u_ram.USE_FLOPS,
             expected_macro,
             BANKS,
             COLUMNS,
             FLOPS
             ));
      end
      repeat (2) @(negedge clk);

      // Pattern up, read back, inverse down, read back
      for (int unsigned address = 0; address < DEPTH; address++) begin
        step(1'b1, 1'b1, address, pattern(ADDR_W'(address)));
      end
      for (int unsigned address = 0; address < DEPTH; address++) begin
        step(1'b1, 1'b0, address, random_word());
      end
      for (int address = DEPTH - 1; address >= 0; address--) begin
        step(1'b1, 1'b1, address, ~pattern(ADDR_W'(address)));
      end
      for (int address = DEPTH - 1; address >= 0; address--) begin
        step(1'b1, 1'b0, address, random_word());
      end

      // Random traffic, then every word once more
      random_traffic();
      for (int unsigned address = 0; address < DEPTH; address++) begin
        step(1'b1, 1'b0, address, random_word());
      end
      step(1'b0, 1'b0, 0, '0);

      // Floors, set from the stimulus above
      if (compares[index] < 4 * DEPTH + RANDOM_CYCLES / 2) begin
        fail($sformatf(
             "%0dx%0d: %0d compared reads, floor %0d",
             DEPTH,
             WIDTH,
             compares[index],
             4 * DEPTH + RANDOM_CYCLES / 2
             ));
      end
      if (write_reads[index] < DEPTH + RANDOM_CYCLES / 5) begin
        fail($sformatf(
             "%0dx%0d: %0d compared reads on write cycles, floor %0d",
             DEPTH,
             WIDTH,
             write_reads[index],
             DEPTH + RANDOM_CYCLES / 5
             ));
      end
      if (BANKS > 1 && crossings[index] < RANDOM_CYCLES / 50) begin
        fail($sformatf(
             "%0dx%0d: %0d back-to-back bank crossings, floor %0d",
             DEPTH,
             WIDTH,
             crossings[index],
             RANDOM_CYCLES / 50
             ));
      end
      if (constant_words[index] < RANDOM_CYCLES / 50) begin
        fail($sformatf(
             "%0dx%0d: %0d all-zero or all-one writes, floor %0d",
             DEPTH,
             WIDTH,
             constant_words[index],
             RANDOM_CYCLES / 50
             ));
      end
      foreach (edge_hits[corner]) begin
        if (edge_hits[corner] < 4) begin
          fail($sformatf(
               "%0dx%0d: bank %0d edge %0d (0 first, 1 last) accessed %0d times, floor 4",
               DEPTH,
               WIDTH,
               corner / 2,
               corner % 2,
               edge_hits[corner]
               ));
        end
      end

      finished++;
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  initial begin
    int unsigned total_writes;
    int unsigned total_compares;
    shape_t      shape;
    wait (finished == COUNT || cycles >= CYCLE_LIMIT);
    if (finished != COUNT) begin
      fail($sformatf("%0d of %0d instances finished in %0d cycles", finished, COUNT, cycles));
    end

    total_writes   = 0;
    total_compares = 0;
    foreach (writes[index]) begin
      shape = SHAPES[index];
      $write("ram %2d  %4d x %3d  %s  banks %2d  columns %0d  %s  %s", index, shape.depth,
             shape.width, padded(macro_name(shape.macro_depth, shape.macro_width), 16),
             shape.banks, shape.columns, shape.flops ? "flops " : "macros",
             wrong_choices[index] ? "wrong" : "ok   ");
      $display("  writes %6d  compared reads %6d  write reads %6d  crossings %5d  mismatches %0d",
               writes[index], compares[index], write_reads[index], crossings[index],
               mismatches[index]);
      total_writes += writes[index];
      total_compares += compares[index];
    end
    $display("total: %0d instances, %0d writes, %0d compared reads, %0d cycles", COUNT,
             total_writes, total_compares, cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
