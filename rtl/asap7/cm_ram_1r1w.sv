// ============================================================================
// cm_ram_1r1w.sv : one-read one-write RAM on ASAP7 fakeregfile macros
// ============================================================================

module cm_ram_1r1w #(
    parameter int unsigned DEPTH       = 64,
    parameter int unsigned WIDTH       = 64,
    parameter int unsigned ADDR_W      = $clog2(DEPTH),
    parameter bit          FORCE_MACRO = 1'b0
) (
    input  logic              clk_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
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
      0: shape = '{32, 46, 608, 1680};  // fakeregfile_32x46
      1: shape = '{64, 64, 836, 2800};  // fakeregfile_64x64
      2: shape = '{128, 64, 836, 3360};  // fakeregfile_128x64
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

  // An array of up to FLOP_MAX_BITS that would fill under half of its macros
  // is built in flops, unless the instance forces the macros
  localparam bit USE_FLOPS = !FORCE_MACRO && DEPTH * WIDTH <= FLOP_MAX_BITS &&
      2 * DEPTH * WIDTH < MACRO_BITS;

  // ==========================================================================
  // Shape checks
  // ==========================================================================
  if (DEPTH < 2 || ADDR_W != $clog2(DEPTH) || WIDTH < 1) begin : gen_shape_error
    $error("cm_ram_1r1w: DEPTH %0d WIDTH %0d ADDR_W %0d is not supported", DEPTH, WIDTH, ADDR_W);
  end

  if (!USE_FLOPS && BANKS * COLUMNS > MAX_TILES) begin : gen_tile_error
    $error("cm_ram_1r1w: %0dx%0d needs %0d macros", DEPTH, WIDTH, BANKS * COLUMNS);
  end

  if (USE_FLOPS) begin : gen_flops

    // ========================================================================
    // Small array in flops
    // ========================================================================
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_q <= memory_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    // ========================================================================
    // Bank select
    // ========================================================================
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [ MACRO_AW-1:0]             macro_raddr;
    logic [ MACRO_AW-1:0]             macro_waddr;
    logic [   BANK_W-1:0]             read_bank;
    logic [   BANK_W-1:0]             write_bank;
    logic [   BANK_W-1:0]             read_bank_q;
    logic [   WIDE_W-1:0]             wdata_wide;
    logic [2**BANK_W-1:0][WIDE_W-1:0] bank_rdata;
    logic [   WIDE_W-1:0]             rdata_wide;

    if (BANKS > 1) begin : gen_banked
      assign macro_raddr = raddr_i[MACRO_AW-1:0];
      assign macro_waddr = waddr_i[MACRO_AW-1:0];
      assign read_bank   = raddr_i[ADDR_W-1:MACRO_AW];
      assign write_bank  = waddr_i[ADDR_W-1:MACRO_AW];
    end else begin : gen_single
      assign macro_raddr = MACRO_AW'(raddr_i);
      assign macro_waddr = MACRO_AW'(waddr_i);
      assign read_bank   = '0;
      assign write_bank  = '0;
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign wdata_wide = WIDE_W'(wdata_i);
    assign rdata_wide = bank_rdata[read_bank_q];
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
        logic               tile_read;
        logic               tile_write;
        logic [MACRO_W-1:0] tile_rdata;

        assign tile_read = read_i && read_bank == BANK_W'(bank_index);
        assign tile_write = write_i && write_bank == BANK_W'(bank_index);
        assign bank_rdata[bank_index][column*MACRO_W+:MACRO_W] = tile_rdata;

        case (MACRO)
          0: begin : gen_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (tile_read),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (tile_write),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_wide[column*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end
          1: begin : gen_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (tile_read),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (tile_write),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_wide[column*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end
          2: begin : gen_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (tile_read),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (tile_write),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_wide[column*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end
          default:
          begin : gen_unknown
            $error("cm_ram_1r1w: macro index %0d has no instance", MACRO);
          end
        endcase
      end
    end

  end

endmodule
