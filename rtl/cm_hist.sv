// ============================================================================
// cm_hist.sv : score-versus-energy histogram of saturating bins
// ============================================================================

module cm_hist
  import cm_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  hist_hit_t   fab_hist_hit_i,
    output logic        hist_fab_ready_o,
    input  hist_cfg_t   regs_hist_cfg_i,
    input  logic        regs_hist_clear_i,
    input  hist_read_t  regs_hist_read_i,
    output hist_rdata_t hist_regs_rdata_o,
    output logic        hist_regs_clearing_o,
    output logic        hist_regs_drop_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned BIN_INDEX_W = 2 * HIST_BINS_W;
  localparam int unsigned BIN_COUNT = 1 << BIN_INDEX_W;
  localparam int unsigned SCORE_DIFF_W = SCORE_W + 1;
  localparam int unsigned ENERGY_DIFF_W = FEATURE_W + 1;

  localparam int unsigned BIN_LAST_VALUE = (1 << HIST_BINS_W) - 1;

  localparam logic [HIST_BIN_W-1:0] COUNT_FULL = '1;
  localparam logic [BIN_INDEX_W-1:0] SWEEP_LAST = BIN_INDEX_W'(BIN_COUNT - 1);

  typedef logic [BIN_INDEX_W-1:0] bin_index_t;
  typedef logic [HIST_BIN_W-1:0] bin_count_t;

  typedef struct packed {
    logic                            valid;
    logic signed [SCORE_DIFF_W-1:0]  score;
    logic signed [ENERGY_DIFF_W-1:0] energy;
  } diff_stage_t;

  typedef struct packed {
    logic       valid;
    bin_index_t bin;
  } bin_stage_t;

  typedef struct packed {
    logic       valid;
    bin_index_t bin;
    bin_count_t count;
  } update_stage_t;

  // ==========================================================================
  // Binning
  // ==========================================================================
  function automatic logic [HIST_BINS_W-1:0] clamp_score(
      input logic signed [SCORE_DIFF_W-1:0] value, input logic [4:0] shift);
    logic signed [SCORE_DIFF_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted < 0) begin
      return '0;
    end else if (shifted > SCORE_DIFF_W'(BIN_LAST_VALUE)) begin
      return '1;
    end
    return shifted[HIST_BINS_W-1:0];
  endfunction

  function automatic logic [HIST_BINS_W-1:0] clamp_energy(
      input logic signed [ENERGY_DIFF_W-1:0] value, input logic [4:0] shift);
    logic signed [ENERGY_DIFF_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted < 0) begin
      return '0;
    end else if (shifted > ENERGY_DIFF_W'(BIN_LAST_VALUE)) begin
      return '1;
    end
    return shifted[HIST_BINS_W-1:0];
  endfunction

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  // Hits are taken only in write-slot cycles. The three-stage binning pipeline
  // then lands every RAM read in a read-slot cycle, and the update of a hit
  // is written in the write slot three cycles after its read.
  logic write_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= 1'b0;
    end else begin
      write_slot_q <= !write_slot_q;
    end
  end

  // ==========================================================================
  // Sweep state
  // ==========================================================================
  logic          clearing_q;
  bin_index_t    sweep_bin_q;
  logic          sweep_write;
  logic          pipe_empty;

  // ==========================================================================
  // Hit acceptance
  // ==========================================================================
  logic          read_pending_q;
  logic          hit_take;
  logic          hit_keep;
  logic          hit_drop;
  hist_hit_t     hit_q;
  diff_stage_t   diff_q;
  bin_stage_t    bin_q;
  bin_stage_t    look_q;
  update_stage_t update_q;

  assign hist_fab_ready_o = write_slot_q && !read_pending_q;
  assign hit_take         = fab_hist_hit_i.valid && hist_fab_ready_o;
  assign hit_drop         = hit_take && (clearing_q || regs_hist_clear_i);
  assign hit_keep         = hit_take && !hit_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q.valid <= 1'b0;
    end else begin
      hit_q.valid <= hit_keep;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q.score  <= '0;
      hit_q.energy <= '0;
    end else if (hit_keep) begin
      hit_q.score  <= fab_hist_hit_i.score;
      hit_q.energy <= fab_hist_hit_i.energy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_regs_drop_o <= 1'b0;
    end else begin
      hist_regs_drop_o <= hit_drop;
    end
  end

  // ==========================================================================
  // Offset subtraction
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q.valid <= 1'b0;
    end else begin
      diff_q.valid <= hit_q.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q.score  <= '0;
      diff_q.energy <= '0;
    end else if (hit_q.valid) begin
      diff_q.score <= SCORE_DIFF_W'(hit_q.score) - SCORE_DIFF_W'(regs_hist_cfg_i.score_offset);
      diff_q.energy <= ENERGY_DIFF_W'(hit_q.energy) - ENERGY_DIFF_W'(regs_hist_cfg_i.energy_offset);
    end
  end

  // ==========================================================================
  // Shift and clamp
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_q.valid <= 1'b0;
    end else begin
      bin_q.valid <= diff_q.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_q.bin <= '0;
    end else if (diff_q.valid) begin
      bin_q.bin <= {
        clamp_score(diff_q.score, regs_hist_cfg_i.score_shift),
        clamp_energy(diff_q.energy, regs_hist_cfg_i.energy_shift)
      };
    end
  end

  // ==========================================================================
  // Read-modify-write
  // ==========================================================================
  logic       hit_read;
  logic       hit_write;
  logic       forward;
  bin_count_t ram_rdata;
  bin_count_t count_source;
  bin_count_t count_next;

  assign hit_read     = bin_q.valid;
  assign hit_write    = update_q.valid && write_slot_q;

  // The RAM still holds the old count of a bin whose update is pending or
  // being written in this cycle, so that update is used instead
  assign forward      = update_q.valid && (update_q.bin == look_q.bin);
  assign count_source = forward ? update_q.count : ram_rdata;
  assign count_next   = (count_source == COUNT_FULL) ? COUNT_FULL : count_source + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q.valid <= 1'b0;
    end else begin
      look_q.valid <= hit_read;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q.bin <= '0;
    end else if (hit_read) begin
      look_q.bin <= bin_q.bin;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q.valid <= 1'b0;
    end else if (look_q.valid) begin
      update_q.valid <= 1'b1;
    end else if (hit_write) begin
      update_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q.bin   <= '0;
      update_q.count <= '0;
    end else if (look_q.valid) begin
      update_q.bin   <= look_q.bin;
      update_q.count <= count_next;
    end
  end

  assign pipe_empty = !(hit_q.valid || diff_q.valid || bin_q.valid || look_q.valid ||
                        update_q.valid);

  // ==========================================================================
  // Clear sweep
  // ==========================================================================
  // A clear request arriving during a sweep restarts it from bin 0. Hits
  // already taken finish their update first, so the sweep never meets one.
  assign sweep_write = clearing_q && pipe_empty && !regs_hist_clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q <= 1'b1;
    end else if (regs_hist_clear_i) begin
      clearing_q <= 1'b1;
    end else if (sweep_write && (sweep_bin_q == SWEEP_LAST)) begin
      clearing_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_bin_q <= '0;
    end else if (regs_hist_clear_i) begin
      sweep_bin_q <= '0;
    end else if (sweep_write) begin
      sweep_bin_q <= sweep_bin_q + 1'b1;
    end
  end

  assign hist_regs_clearing_o = clearing_q;

  // ==========================================================================
  // Host reads
  // ==========================================================================
  bin_index_t  read_bin_q;
  logic        host_read;
  logic        host_look_q;
  hist_rdata_t rdata_q;

  // A read is served in the first cycle that no hit or sweep uses the RAM.
  // Taking no hit while it waits keeps that cycle within a few slots.
  assign host_read = read_pending_q && !clearing_q && !hit_read && !hit_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else if (regs_hist_read_i.valid) begin
      read_pending_q <= 1'b1;
    end else if (host_read || clearing_q) begin
      read_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bin_q <= '0;
    end else if (regs_hist_read_i.valid) begin
      read_bin_q <= regs_hist_read_i.bin;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_look_q <= 1'b0;
    end else begin
      host_look_q <= host_read;
    end
  end

  // Every bin reads 0 while a sweep runs, because the sweep owns the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (host_look_q) begin
      rdata_q <= '{valid: 1'b1, data: ram_rdata};
    end else if (read_pending_q && clearing_q && !regs_hist_read_i.valid) begin
      rdata_q <= '{valid: 1'b1, data: '0};
    end else begin
      rdata_q.valid <= 1'b0;
    end
  end

  assign hist_regs_rdata_o = rdata_q;

  // ==========================================================================
  // Bin memory
  // ==========================================================================
  logic       ram_enable;
  logic       ram_write;
  bin_index_t ram_addr;
  bin_count_t ram_wdata;

  assign ram_enable = sweep_write || hit_read || hit_write || host_read;
  assign ram_write  = sweep_write || hit_write;

  always_comb begin
    ram_addr = read_bin_q;
    if (sweep_write) begin
      ram_addr = sweep_bin_q;
    end else if (hit_write) begin
      ram_addr = update_q.bin;
    end else if (hit_read) begin
      ram_addr = bin_q.bin;
    end
  end

  assign ram_wdata = sweep_write ? '0 : update_q.count;

  cm_ram_1rw #(
      .DEPTH(BIN_COUNT),
      .WIDTH(HIST_BIN_W)
  ) u_bins (
      .clk_i   (clk_i),
      .enable_i(ram_enable),
      .write_i (ram_write),
      .addr_i  (ram_addr),
      .wdata_i (ram_wdata),
      .rdata_o (ram_rdata)
  );

endmodule
