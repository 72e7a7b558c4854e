// ============================================================================
// cm_ram_1rw.sv : single-port RAM on ASAP7 fakeram macros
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

  // ==========================================================================
  // Macro table
  // ==========================================================================
  // Outlines are in units of 10 nm. The cost of a choice counts each macro
  // with its placement halo, so fewer macros win when the areas are close.
  localparam int unsigned MACRO_COUNT = 15;
  localparam int unsigned MAX_TILES = 16;
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned HALO = 400;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_t;

  function automatic macro_t macro_shape(int unsigned index);
    macro_t shape;
    case (index)
      0: shape = '{64, 20, 532, 1120};  // fakeram_64x20
      1: shape = '{64, 21, 551, 1120};  // fakeram7_64x21
      2: shape = '{64, 22, 589, 1120};  // fakeram_64x22
      3: shape = '{64, 25, 1311, 600};  // fakeram7_64x25
      4: shape = '{64, 28, 1463, 600};  // fakeram7_64x28
      5: shape = '{32, 46, 608, 1120};  // fakeram_32x46
      6: shape = '{512, 8, 418, 4200};  // fakeram_512x8
      7: shape = '{128, 64, 1672, 2160};  // fakeram7_128x64
      8: shape = '{256, 32, 836, 4200};  // fakeram7_256x32
      9: shape = '{256, 34, 893, 4200};  // fakeram7_256x34
      10: shape = '{256, 64, 1672, 4200};  // fakeram_256x64
      11: shape = '{256, 128, 1672, 8400};  // fakeram_256x128
      12: shape = '{64, 256, 3325, 4680};  // fakeram7_64x256
      13: shape = '{256, 256, 3325, 8400};  // fakeram7_256x256
      14: shape = '{2048, 39, 2033, 16660};  // fakeram7_2048x39
      default: shape = '{1, 1, 0, 0};
    endcase
    return shape;
  endfunction

  function automatic int unsigned tile_count(int unsigned index);
    int unsigned banks = (DEPTH + macro_shape(index).depth - 1) / macro_shape(index).depth;
    int unsigned columns = (WIDTH + macro_shape(index).width - 1) / macro_shape(index).width;
    return banks * columns;
  endfunction

  function automatic longint unsigned tile_cost(int unsigned index);
    int unsigned outline_x = macro_shape(index).size_x + HALO;
    int unsigned outline_y = macro_shape(index).size_y + HALO;
    return longint'(tile_count(index)) * longint'(outline_x) * longint'(outline_y);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned     best = 0;
    longint unsigned cost;
    longint unsigned best_cost;
    for (int unsigned index = 1; index < MACRO_COUNT; index++) begin
      cost      = tile_cost(index);
      best_cost = tile_cost(best);
      if (cost < best_cost || (cost == best_cost && tile_count(index) < tile_count(best))) begin
        best = index;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = best_macro();
  localparam int unsigned MACRO_D = macro_shape(MACRO).depth;
  localparam int unsigned MACRO_W = macro_shape(MACRO).width;
  localparam int unsigned MACRO_AW = $clog2(MACRO_D);
  localparam int unsigned BANKS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned WIDE_W = COLUMNS * MACRO_W;
  localparam int unsigned MACRO_BITS = BANKS * COLUMNS * MACRO_D * MACRO_W;
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS && 2 * DEPTH * WIDTH < MACRO_BITS;

  // ==========================================================================
  // Shape checks
  // ==========================================================================
  if (DEPTH < 2 || ADDR_W != $clog2(DEPTH) || WIDTH < 1) begin : gen_shape_error
    $error("cm_ram_1rw: DEPTH %0d WIDTH %0d ADDR_W %0d is not supported", DEPTH, WIDTH, ADDR_W);
  end

  if (!USE_FLOPS && BANKS * COLUMNS > MAX_TILES) begin : gen_tile_error
    $error("cm_ram_1rw: %0dx%0d needs %0d macros", DEPTH, WIDTH, BANKS * COLUMNS);
  end

  if (USE_FLOPS) begin : gen_flops

    // ========================================================================
    // Small array in flops
    // ========================================================================
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (enable_i && write_i) begin
        memory_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    // ========================================================================
    // Bank select
    // ========================================================================
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [ MACRO_AW-1:0]             macro_addr;
    logic [   BANK_W-1:0]             bank;
    logic [   BANK_W-1:0]             bank_q;
    logic [   WIDE_W-1:0]             wdata_wide;
    logic [2**BANK_W-1:0][WIDE_W-1:0] bank_rdata;
    logic [   WIDE_W-1:0]             rdata_wide;

    if (BANKS > 1) begin : gen_banked
      assign macro_addr = addr_i[MACRO_AW-1:0];
      assign bank       = addr_i[ADDR_W-1:MACRO_AW];
    end else begin : gen_single
      assign macro_addr = MACRO_AW'(addr_i);
      assign bank       = '0;
    end

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        bank_q <= bank;
      end
    end

    assign wdata_wide = WIDE_W'(wdata_i);
    assign rdata_wide = bank_rdata[bank_q];
    assign rdata_o    = rdata_wide[WIDTH-1:0];

    // Padding columns are written with zeros and never read
    if (WIDE_W > WIDTH) begin : gen_padding
      logic unused_rdata;
      assign unused_rdata = ^rdata_wide[WIDE_W-1:WIDTH];
    end

    for (genvar unused_bank = BANKS; unused_bank < 2 ** BANK_W; unused_bank++) begin : gen_empty
      assign bank_rdata[unused_bank] = '0;
    end

    // ========================================================================
    // Macro tiles
    // ========================================================================
    for (genvar bank_index = 0; bank_index < BANKS; bank_index++) begin : gen_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic               tile_enable;
        logic [MACRO_W-1:0] tile_rdata;

        assign tile_enable = enable_i && bank == BANK_W'(bank_index);
        assign bank_rdata[bank_index][column*MACRO_W+:MACRO_W] = tile_rdata;

        case (MACRO)
          0: begin : gen_fakeram_64x20
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          1: begin : gen_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          2: begin : gen_fakeram_64x22
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          3: begin : gen_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          4: begin : gen_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          5: begin : gen_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          6: begin : gen_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          7: begin : gen_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          8: begin : gen_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          9: begin : gen_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          10: begin : gen_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          11: begin : gen_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          12: begin : gen_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          13: begin : gen_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          14: begin : gen_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (write_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[column*MACRO_W+:MACRO_W]),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : gen_unknown
            $error("cm_ram_1rw: macro index %0d has no instance", MACRO);
          end
        endcase
      end
    end

  end

endmodule
