// ============================================================================
// cm_bin_array.sv : histogram of saturating bins in one RAM
// ============================================================================

module cm_bin_array #(
    parameter int unsigned BINS     = 64,
    parameter int unsigned VALUE_W  = 48,
    parameter int unsigned ADDEND_W = 5,
    parameter int unsigned BIN_W    = $clog2(BINS)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    output logic                clearing_o,
    input  logic                update_i,
    input  logic [   BIN_W-1:0] bin_i,
    input  logic [ADDEND_W-1:0] addend_i,
    input  logic                read_i,
    input  logic [   BIN_W-1:0] read_bin_i,
    output logic                read_taken_o,
    output logic                rdata_valid_o,
    output logic [ VALUE_W-1:0] rdata_o,
    output logic                saturate_o,
    output logic                busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // A merged addend holds an update and the three ahead of it
  localparam int unsigned MERGED_W = ADDEND_W + 2;
  localparam int unsigned BIN_SUM_W = VALUE_W + 1;

  localparam logic [BIN_W-1:0] SWEEP_LAST = BIN_W'(BINS - 1);

  typedef logic [BIN_W-1:0] bin_index_t;
  typedef logic [ADDEND_W-1:0] amount_t;
  typedef logic [MERGED_W-1:0] merged_t;
  typedef logic [VALUE_W-1:0] bin_value_t;

  if (BINS < 2 || BIN_W != $clog2(BINS)) begin : gen_shape_error
    $error("cm_bin_array: BINS %0d with BIN_W %0d is not supported", BINS, BIN_W);
  end

  typedef struct packed {
    bin_index_t bin;
    amount_t    amount;
    amount_t    third;
  } read_stage_t;

  typedef struct packed {
    bin_index_t bin;
    amount_t    amount;
    merged_t    addend;
  } add_stage_t;

  typedef struct packed {
    bin_index_t bin;
    amount_t    amount;
    bin_value_t value;
  } write_stage_t;

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  logic         read_valid_q;
  logic         add_valid_q;
  logic         write_valid_q;
  read_stage_t  read_q;
  add_stage_t   add_q;
  write_stage_t write_q;
  bin_value_t   word_q;
  logic         pipe_empty;

  assign pipe_empty = !(read_valid_q || add_valid_q || write_valid_q);

  // ==========================================================================
  // Update entry
  // ==========================================================================
  // An update that adds nothing is dropped here. Its merged add could carry
  // out after an earlier update of the same bin, and it would then flag a
  // saturation that it did not cause.
  logic update_take;

  assign update_take = update_i && (addend_i != '0);

  // ==========================================================================
  // Forwarding
  // ==========================================================================
  // The word read for an update lacks the three updates ahead of it. The
  // first is in the add stage, the second waits to write, and the third is
  // written at the edge of the read, where the RAM returns the old word. The
  // amounts of those on the same bin are added to the update's own, and the
  // clamp of the merged sum equals that of the separate adds. The third has
  // left the pipeline by the add stage, so it is matched as the update enters.
  logic    match_first;
  logic    match_second;
  logic    match_third;
  merged_t first_amount;
  merged_t second_amount;
  amount_t third_amount;
  merged_t carried_amount;
  merged_t addend;

  assign match_first    = add_valid_q && (add_q.bin == read_q.bin);
  assign match_second   = write_valid_q && (write_q.bin == read_q.bin);
  assign match_third    = write_valid_q && (write_q.bin == bin_i);
  assign first_amount   = match_first ? MERGED_W'(add_q.amount) : '0;
  assign second_amount  = match_second ? MERGED_W'(write_q.amount) : '0;
  assign third_amount   = match_third ? write_q.amount : '0;
  assign carried_amount = MERGED_W'(read_q.amount) + MERGED_W'(read_q.third);
  assign addend         = carried_amount + first_amount + second_amount;

  // ==========================================================================
  // Read stage
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= update_take;
    end
  end

  // The stage registers load in every cycle and are only read with their
  // valid bits, so they need no enable
  always_ff @(posedge clk_i) begin
    read_q.bin    <= bin_i;
    read_q.amount <= addend_i;
    read_q.third  <= third_amount;
  end

  // ==========================================================================
  // Add stage
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    add_q.bin    <= read_q.bin;
    add_q.amount <= read_q.amount;
    add_q.addend <= addend;
  end

  // The word register also holds a host read, which only runs in a cycle
  // that leaves the read stage empty
  bin_value_t ram_rdata;

  always_ff @(posedge clk_i) begin
    word_q <= ram_rdata;
  end

  // ==========================================================================
  // Saturating add
  // ==========================================================================
  logic       [BIN_SUM_W-1:0] sum;
  logic                       sum_carry;
  bin_value_t                 value_next;

  assign sum        = BIN_SUM_W'(word_q) + BIN_SUM_W'(add_q.addend);
  assign sum_carry  = sum[VALUE_W];
  assign value_next = sum_carry ? '1 : sum[VALUE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      saturate_o    <= 1'b0;
    end else begin
      write_valid_q <= add_valid_q;
      saturate_o    <= add_valid_q && sum_carry;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q.bin    <= add_q.bin;
    write_q.amount <= add_q.amount;
    write_q.value  <= value_next;
  end

  // ==========================================================================
  // Clear sweep
  // ==========================================================================
  // A sweep waits for the updates in flight, so it never meets one, and a
  // clear during a sweep starts it again from bin 0
  logic       clearing_q;
  bin_index_t sweep_bin_q;
  logic       sweep_write;

  assign sweep_write = clearing_q && pipe_empty && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q <= 1'b1;
    end else if (clear_i) begin
      clearing_q <= 1'b1;
    end else if (sweep_write && (sweep_bin_q == SWEEP_LAST)) begin
      clearing_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_bin_q <= '0;
    end else if (clear_i) begin
      sweep_bin_q <= '0;
    end else if (sweep_write) begin
      sweep_bin_q <= sweep_bin_q + 1'b1;
    end
  end

  assign clearing_o = clearing_q;
  assign busy_o     = clearing_q || !pipe_empty;

  // ==========================================================================
  // Host reads
  // ==========================================================================
  // The owner holds a waiting read and its bin until it is taken
  logic host_read;
  logic host_look_q;
  logic rdata_valid_q;

  assign host_read = read_i && !update_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_look_q   <= 1'b0;
      rdata_valid_q <= 1'b0;
    end else begin
      host_look_q   <= host_read;
      rdata_valid_q <= host_look_q;
    end
  end

  assign read_taken_o  = host_read;
  assign rdata_valid_o = rdata_valid_q;
  assign rdata_o       = word_q;

  // ==========================================================================
  // Bin memory
  // ==========================================================================
  logic       ram_read;
  bin_index_t ram_raddr;
  logic       ram_write;
  bin_index_t ram_waddr;
  bin_value_t ram_wdata;

  assign ram_read  = update_take || host_read;
  assign ram_raddr = update_take ? bin_i : read_bin_i;
  assign ram_write = write_valid_q || sweep_write;
  assign ram_waddr = sweep_write ? sweep_bin_q : write_q.bin;
  assign ram_wdata = sweep_write ? '0 : write_q.value;

  cm_ram_1r1w #(
      .DEPTH(BINS),
      .WIDTH(VALUE_W)
  ) u_ram (
      .clk_i  (clk_i),
      .read_i (ram_read),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .write_i(ram_write),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

endmodule
