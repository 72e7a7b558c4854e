// ============================================================================
// cm_hist_checker.sv : RAM schedule and bin count assertions for cm_hist
// ============================================================================

module cm_hist_checker
  import cm_pkg::*;
#(
    parameter int unsigned BIN_INDEX_W = 2 * HIST_BINS_W
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   hist_fab_ready_o,
    input logic                   hit_take,
    input logic                   hit_keep,
    input logic                   hit_read,
    input logic                   hit_write,
    input logic                   sweep_write,
    input logic                   host_read,
    input logic                   write_slot_q,
    input logic                   clearing_q,
    input logic [BIN_INDEX_W-1:0] sweep_bin_q,
    input logic                   regs_hist_clear_i,
    input logic                   read_request,
    input logic                   read_answer,
    input logic                   hist_regs_drop_o,
    input logic                   ram_write,
    input logic [BIN_INDEX_W-1:0] ram_addr,
    input logic [ HIST_BIN_W-1:0] ram_wdata,
    input logic [ HIST_BIN_W-1:0] ram_rdata
);

  localparam int unsigned BIN_COUNT = 1 << BIN_INDEX_W;
  localparam logic [HIST_BIN_W-1:0] COUNT_FULL = '1;
  localparam int unsigned READ_BOUND = 16;
  localparam int unsigned FLIGHT_DEPTH = 8;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_DEPTH);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is sampled on the clock to see the outputs quiet in reset. The first edge of a reset is
  // skipped, since flops reset by a low level at power-up settle only there.
  /* verilator lint_off SYNCASYNCNET */
  assert_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_ni ##1 !rst_ni |-> !hist_fab_ready_o);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // RAM schedule
  // ==========================================================================
  assert_one_access :
  assert property ($onehot0({sweep_write, hit_read, hit_write, host_read}));

  assert_read_in_read_slot :
  assert property (hit_read |-> !write_slot_q);

  assert_write_in_write_slot :
  assert property (hit_write |-> write_slot_q);

  assert_take_rate :
  assert property (hit_take |=> !hit_take);

  assert_no_host_read_while_clearing :
  assert property (host_read |-> !clearing_q);

  // ==========================================================================
  // Bin counts
  // ==========================================================================
  // Every update written must be the last value written to its bin plus one,
  // which is what forwarding has to provide for back-to-back hits
  logic [ HIST_BIN_W-1:0] shadow_count [BIN_COUNT];
  logic [  BIN_COUNT-1:0] shadow_known;
  logic                   look_host_q;
  logic [BIN_INDEX_W-1:0] look_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_known <= '0;
    end else if (ram_write) begin
      shadow_known[ram_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_write) begin
      shadow_count[ram_addr] <= ram_wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_host_q <= 1'b0;
      look_bin_q  <= '0;
    end else begin
      look_host_q <= host_read;
      look_bin_q  <= ram_addr;
    end
  end

  assert_sweep_zero :
  assert property (sweep_write |-> ram_wdata == '0);

  assert_update_counts_one :
  assert property (hit_write && shadow_known[ram_addr] |->
      ram_wdata == ((shadow_count[ram_addr] == COUNT_FULL) ? COUNT_FULL :
                    shadow_count[ram_addr] + 1'b1));

  assert_host_read_value :
  assert property (look_host_q && shadow_known[look_bin_q] |->
      ram_rdata == shadow_count[look_bin_q]);

  // ==========================================================================
  // Clear sweep
  // ==========================================================================
  int unsigned sweep_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_length <= 0;
    end else if (regs_hist_clear_i) begin
      sweep_length <= 0;
    end else if (sweep_write) begin
      sweep_length <= sweep_length + 1;
    end
  end

  assert_sweep_unbroken :
  assert property (sweep_write && sweep_bin_q != BIN_INDEX_W'(BIN_COUNT - 1) |=>
      sweep_write || regs_hist_clear_i);

  assert_sweep_length :
  assert property (clearing_q && !$past(
      regs_hist_clear_i
  ) ##1 !clearing_q |-> sweep_length == BIN_COUNT);

  assert_drop_only_while_clearing :
  assert property (hist_regs_drop_o |-> $past(clearing_q || regs_hist_clear_i));

  // ==========================================================================
  // Hits in flight against the sweep
  // ==========================================================================
  // Each clear request opens a new epoch. A kept hit carries the epoch it
  // was taken in until its update is written, and each bin remembers the
  // epoch of the last sweep write to it. An update from an earlier epoch
  // landing on a bin that a later sweep has already cleared would keep a hit
  // from before the clear.
  int unsigned                 epoch;
  int unsigned                 swept_epoch  [   BIN_COUNT];
  logic        [BIN_COUNT-1:0] swept_known;
  int unsigned                 flight_epoch [FLIGHT_DEPTH];
  logic        [   FLIGHT_W:0] flight_count;
  logic        [ FLIGHT_W-1:0] flight_tail;
  logic                        flight_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch <= 0;
    end else if (regs_hist_clear_i) begin
      epoch <= epoch + 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_known <= '0;
    end else if (sweep_write) begin
      swept_known[ram_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_write) begin
      swept_epoch[ram_addr] <= epoch;
    end
  end

  assign flight_tail = FLIGHT_W'(hit_write ? flight_count - 1'b1 : flight_count);

  // Updates are written in the order their hits were taken, so the oldest
  // hit in flight is the one being written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_count <= '0;
    end else begin
      if (hit_write) begin
        for (int entry = 0; entry < FLIGHT_DEPTH - 1; entry++) begin
          flight_epoch[entry] <= flight_epoch[entry+1];
        end
      end
      if (hit_keep) begin
        flight_epoch[flight_tail] <= epoch;
      end
      flight_count <= flight_count + (FLIGHT_W + 1)'(hit_keep) - (FLIGHT_W + 1)'(hit_write);
    end
  end

  assign flight_stale = swept_known[ram_addr] && swept_epoch[ram_addr] > flight_epoch[0];

  assert_flight_bounded :
  assert property (flight_count < (FLIGHT_W + 1)'(FLIGHT_DEPTH));

  assert_write_has_hit :
  assert property (hit_write |-> flight_count != '0);

  assert_no_update_after_sweep :
  assert property (hit_write |-> !flight_stale);

  cover_clear_with_hit_in_flight :
  cover property (regs_hist_clear_i && flight_count != '0);

  // ==========================================================================
  // Host read bound
  // ==========================================================================
  int unsigned read_wait;
  logic        read_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open <= 1'b0;
      read_wait <= 0;
    end else if (read_request) begin
      read_open <= 1'b1;
      read_wait <= 0;
    end else if (read_answer) begin
      read_open <= 1'b0;
    end else if (read_open) begin
      read_wait <= read_wait + 1;
    end
  end

  assert_read_in_bound :
  assert property (read_open |-> read_wait < READ_BOUND);

  assert_answer_only_when_asked :
  assert property (read_answer |-> read_open);

  assert_one_request_at_a_time :
  assert property (read_request |-> !read_open);

endmodule

bind cm_hist cm_hist_checker u_cm_hist_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .hist_fab_ready_o (hist_fab_ready_o),
    .hit_take         (hit_take),
    .hit_keep         (hit_keep),
    .hit_read         (hit_read),
    .hit_write        (hit_write),
    .sweep_write      (sweep_write),
    .host_read        (host_read),
    .write_slot_q     (write_slot_q),
    .clearing_q       (clearing_q),
    .sweep_bin_q      (sweep_bin_q),
    .regs_hist_clear_i(regs_hist_clear_i),
    .read_request     (regs_hist_read_i.valid),
    .read_answer      (hist_regs_rdata_o.valid),
    .hist_regs_drop_o (hist_regs_drop_o),
    .ram_write        (ram_write),
    .ram_addr         (ram_addr),
    .ram_wdata        (ram_wdata),
    .ram_rdata        (ram_rdata)
);
