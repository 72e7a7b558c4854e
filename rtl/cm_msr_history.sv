// ============================================================================
// cm_msr_history.sv : analyzer event history and its four gate taps
// ============================================================================

module cm_msr_history
  import cm_pkg::*;
#(
    parameter int unsigned HISTORY_WORDS = MSR_HISTORY_WORDS,
    parameter int unsigned DELTA         = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input logic                      run_i,
    input logic [   MSR_EVENT_W-1:0] events_i,
    input logic [MSR_PREDELAY_W-1:0] predelay_i,
    input logic [    MSR_GATE_W-1:0] gate_i,
    input logic [   MSR_DELAY_W-1:0] delay_i,

    output logic [MSR_EVENT_W-1:0] tap_ra_enter_o,
    output logic [MSR_EVENT_W-1:0] tap_ra_leave_o,
    output logic [MSR_EVENT_W-1:0] tap_a_enter_o,
    output logic [MSR_EVENT_W-1:0] tap_a_leave_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned WORD_EDGES = MSR_EDGES_PER_WORD;
  localparam int unsigned ADDR_W = $clog2(HISTORY_WORDS);
  localparam int unsigned SLOT_W = $clog2(WORD_EDGES);
  localparam int unsigned TAPS = 4;
  localparam int unsigned READ_LATENCY = 1;

  // A tap starts reading one frame plus the read latency before its lag
  // has elapsed, so its first word is in its buffer when its first count
  // is due
  localparam int unsigned FETCH_LEAD = WORD_EDGES + READ_LATENCY;
  localparam int unsigned TAP_LAG_MAX = DELTA + (1 << MSR_DELAY_W) + (1 << MSR_GATE_W) - 2;
  localparam int unsigned LAG_W = $clog2(TAP_LAG_MAX + 1);

  localparam logic [SLOT_W-1:0] WRITE_SLOT = SLOT_W'(WORD_EDGES - 1);
  localparam logic [ADDR_W-1:0] ADDR_LAST = ADDR_W'(HISTORY_WORDS - 1);
  localparam bit DEPTH_POW2 = (HISTORY_WORDS & (HISTORY_WORDS - 1)) == 0;

  typedef logic [ADDR_W-1:0] address_t;
  typedef logic [LAG_W-1:0] lag_t;
  typedef logic [MSR_EVENT_W-1:0] count_t;
  typedef count_t [WORD_EDGES-1:0] word_t;

  // The first read of a tap at the shortest lag must find word 0 written
  if (DELTA < 2 * WORD_EDGES + READ_LATENCY) begin : gen_delta_error
    $error("cm_msr_history: DELTA %0d is below two words plus the read latency", DELTA);
  end

  if (HISTORY_WORDS < 2) begin : gen_depth_error
    $error("cm_msr_history: HISTORY_WORDS %0d is not supported", HISTORY_WORDS);
  end

  function automatic address_t next_address(input address_t address);
    return (!DEPTH_POW2 && (address == ADDR_LAST)) ? '0 : address + 1'b1;
  endfunction

  // ==========================================================================
  // Frame
  // ==========================================================================
  // Slot s of the frame presents edge 7 w + s of the run. The word is
  // written in slot 6 with that edge's count taken straight from the input,
  // tap t reads in slot t, and slots 4 and 5 are spare.
  logic [SLOT_W-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (start_i || (slot_q == WRITE_SLOT)) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // ==========================================================================
  // Word assembly and write
  // ==========================================================================
  count_t   [WORD_EDGES-2:0] assembly_q;
  logic                      write;
  address_t                  write_addr_q;
  word_t                     write_word;

  // The last six counts, oldest at index 0 in slot 6
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assembly_q <= '0;
    end else begin
      assembly_q <= {events_i, assembly_q[WORD_EDGES-2:1]};
    end
  end

  assign write      = run_i && (slot_q == WRITE_SLOT);
  assign write_word = {events_i, assembly_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
    end else if (start_i) begin
      write_addr_q <= '0;
    end else if (write) begin
      write_addr_q <= next_address(write_addr_q);
    end
  end

  // ==========================================================================
  // Lags
  // ==========================================================================
  // Tap order: R+A gate entry and exit, then A gate entry and exit
  lag_t [TAPS-1:0] lag;

  assign lag[0] = lag_t'(DELTA) + lag_t'(predelay_i);
  assign lag[1] = lag_t'(DELTA) + lag_t'(predelay_i) + lag_t'(gate_i);
  assign lag[2] = lag_t'(DELTA) + lag_t'(delay_i);
  assign lag[3] = lag_t'(DELTA) + lag_t'(delay_i) + lag_t'(gate_i);

  // ==========================================================================
  // Taps
  // ==========================================================================
  word_t               ram_rdata;
  logic     [TAPS-1:0] tap_read;
  address_t [TAPS-1:0] tap_addr;
  count_t   [TAPS-1:0] tap_events;

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    lag_t                  lag_left_q;
    logic                  fetch_q;
    logic                  live_q;
    logic                  word_load;
    address_t              read_addr_q;
    logic                  return_q;
    logic     [SLOT_W-1:0] position_q;
    word_t                 next_q;
    word_t                 word_q;

    // Lag countdown, then fetch and output flags. The countdown runs on past
    // zero, because the flags it sets stay set until the next start.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lag_left_q <= '0;
      end else if (start_i) begin
        lag_left_q <= lag[tap];
      end else begin
        lag_left_q <= lag_left_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_q <= 1'b0;
        live_q  <= 1'b0;
      end else if (start_i || !run_i) begin
        fetch_q <= 1'b0;
        live_q  <= 1'b0;
      end else begin
        if (lag_left_q == lag_t'(FETCH_LEAD + 1)) begin
          fetch_q <= 1'b1;
        end
        if (lag_left_q == lag_t'(1)) begin
          live_q <= 1'b1;
        end
      end
    end

    // Reads, one word a frame in the tap's own slot
    assign tap_read[tap] = run_i && fetch_q && (slot_q == SLOT_W'(tap));
    assign tap_addr[tap] = read_addr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_addr_q <= '0;
      end else if (start_i) begin
        read_addr_q <= '0;
      end else if (tap_read[tap]) begin
        read_addr_q <= next_address(read_addr_q);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        return_q <= 1'b0;
      end else begin
        return_q <= tap_read[tap];
      end
    end

    // Output position, one count a cycle from the lag on
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        position_q <= '0;
      end else if (start_i) begin
        position_q <= '0;
      end else if (live_q) begin
        position_q <= (position_q == SLOT_W'(WORD_EDGES - 1)) ? '0 : position_q + 1'b1;
      end
    end

    // Two-word buffer. A returning word waits in next_q, and word_q takes it
    // at the word boundary and shifts one count out per cycle. A word that
    // returns in the boundary cycle itself goes straight to word_q.
    assign word_load = live_q ? (position_q == SLOT_W'(WORD_EDGES - 1)) : (lag_left_q == lag_t'(1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_q <= '0;
      end else if (return_q) begin
        next_q <= ram_rdata;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_q <= '0;
      end else if (word_load) begin
        word_q <= return_q ? ram_rdata : next_q;
      end else begin
        word_q <= {count_t'(0), word_q[WORD_EDGES-1:1]};
      end
    end

    assign tap_events[tap] = live_q ? word_q[0] : '0;
  end

  assign tap_ra_enter_o = tap_events[0];
  assign tap_ra_leave_o = tap_events[1];
  assign tap_a_enter_o  = tap_events[2];
  assign tap_a_leave_o  = tap_events[3];

  // ==========================================================================
  // History memory
  // ==========================================================================
  logic     ram_enable;
  address_t ram_addr;

  assign ram_enable = write || (|tap_read);

  always_comb begin
    ram_addr = write_addr_q;
    for (int tap = 0; tap < TAPS; tap++) begin
      if (slot_q == SLOT_W'(tap)) begin
        ram_addr = tap_addr[tap];
      end
    end
  end

  cm_ram_1rw #(
      .DEPTH(HISTORY_WORDS),
      .WIDTH($bits(word_t))
  ) u_ram (
      .clk_i   (clk_i),
      .enable_i(ram_enable),
      .write_i (write),
      .addr_i  (ram_addr),
      .wdata_i (write_word),
      .rdata_o (ram_rdata)
  );

endmodule
