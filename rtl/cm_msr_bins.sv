// ============================================================================
// cm_msr_bins.sv : multiplicity histogram of 48-bit saturating bins
// ============================================================================

module cm_msr_bins
  import cm_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    output logic                   clearing_o,
    input  logic                   update_i,
    input  logic [  MSR_BIN_W-1:0] bin_i,
    input  logic [MSR_EVENT_W-1:0] events_i,
    input  logic                   read_i,
    input  logic [  MSR_BIN_W-1:0] read_bin_i,
    output logic                   rdata_valid_o,
    output logic [MSR_VALUE_W-1:0] rdata_o,
    output logic                   saturate_o,
    output logic                   busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // An addend holds the events of an update and of the three ahead of it
  localparam int unsigned ADDEND_W = MSR_EVENT_W + 2;
  localparam int unsigned BIN_SUM_W = MSR_VALUE_W + 1;

  localparam logic [MSR_BIN_W-1:0] SWEEP_LAST = MSR_BIN_W'(MSR_BINS - 1);

  typedef logic [MSR_BIN_W-1:0] bin_index_t;
  typedef logic [MSR_EVENT_W-1:0] event_count_t;
  typedef logic [ADDEND_W-1:0] addend_t;
  typedef logic [MSR_VALUE_W-1:0] bin_value_t;

  typedef struct packed {
    bin_index_t   bin;
    event_count_t events;
    event_count_t third;
  } read_stage_t;

  typedef struct packed {
    bin_index_t   bin;
    event_count_t events;
    addend_t      addend;
  } add_stage_t;

  typedef struct packed {
    bin_index_t   bin;
    event_count_t events;
    bin_value_t   value;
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
  // An update of no events is dropped here. Its merged add could carry out
  // after an earlier update of the same bin, and it would then flag a
  // saturation that it did not cause.
  logic update_take;

  assign update_take = update_i && (events_i != '0);

  // ==========================================================================
  // Forwarding
  // ==========================================================================
  // The word read for an update lacks the three updates ahead of it. The
  // first is in the add stage, the second waits to write, and the third is
  // written at the edge of the read, where the RAM returns the old word. The
  // events of those on the same bin are added to the update's own, and the
  // clamp of the merged sum equals that of the separate adds. The third has
  // left the pipeline by the add stage, so it is matched as the update enters.
  logic         match_first;
  logic         match_second;
  logic         match_third;
  addend_t      first_events;
  addend_t      second_events;
  event_count_t third_events;
  addend_t      carried_events;
  addend_t      addend;

  assign match_first    = add_valid_q && (add_q.bin == read_q.bin);
  assign match_second   = write_valid_q && (write_q.bin == read_q.bin);
  assign match_third    = write_valid_q && (write_q.bin == bin_i);
  assign first_events   = match_first ? ADDEND_W'(add_q.events) : '0;
  assign second_events  = match_second ? ADDEND_W'(write_q.events) : '0;
  assign third_events   = match_third ? write_q.events : '0;
  assign carried_events = ADDEND_W'(read_q.events) + ADDEND_W'(read_q.third);
  assign addend         = carried_events + first_events + second_events;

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

  always_ff @(posedge clk_i) begin
    if (update_take) begin
      read_q.bin    <= bin_i;
      read_q.events <= events_i;
      read_q.third  <= third_events;
    end
  end

  // ==========================================================================
  // Add stage
  // ==========================================================================
  logic host_look_q;
  logic word_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      add_q.bin    <= read_q.bin;
      add_q.events <= read_q.events;
      add_q.addend <= addend;
    end
  end

  // The word register also holds a host read, which only runs in a cycle
  // that leaves the read stage empty
  bin_value_t ram_rdata;

  assign word_load = read_valid_q || host_look_q;

  always_ff @(posedge clk_i) begin
    if (word_load) begin
      word_q <= ram_rdata;
    end
  end

  // ==========================================================================
  // Saturating add
  // ==========================================================================
  logic       [BIN_SUM_W-1:0] sum;
  logic                       sum_carry;
  bin_value_t                 value_next;

  assign sum        = BIN_SUM_W'(word_q) + BIN_SUM_W'(add_q.addend);
  assign sum_carry  = sum[MSR_VALUE_W];
  assign value_next = sum_carry ? '1 : sum[MSR_VALUE_W-1:0];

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
    if (add_valid_q) begin
      write_q.bin    <= add_q.bin;
      write_q.events <= add_q.events;
      write_q.value  <= value_next;
    end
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
  logic       read_pending_q;
  bin_index_t read_bin_q;
  logic       host_read;
  logic       rdata_valid_q;

  assign host_read = read_pending_q && !update_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else if (read_i) begin
      read_pending_q <= 1'b1;
    end else if (host_read) begin
      read_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_bin_q <= read_bin_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_look_q   <= 1'b0;
      rdata_valid_q <= 1'b0;
    end else begin
      host_look_q   <= host_read;
      rdata_valid_q <= host_look_q;
    end
  end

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
  assign ram_raddr = update_take ? bin_i : read_bin_q;
  assign ram_write = write_valid_q || sweep_write;
  assign ram_waddr = sweep_write ? sweep_bin_q : write_q.bin;
  assign ram_wdata = sweep_write ? '0 : write_q.value;

  cm_ram_1r1w #(
      .DEPTH(MSR_BINS),
      .WIDTH(MSR_VALUE_W)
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
