// ============================================================================
// cm_dma_ring_checker.sv : ring writer queue and accounting assertions
// ============================================================================

// Checkers look at a few fields of the structs they are given
/* verilator lint_off UNUSEDSIGNAL */
module cm_dma_ring_checker
  import cm_pkg::*;
#(
    parameter int unsigned OWED_W     = 8,
    parameter int unsigned INFLIGHT_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input wave_word_t                    src_ring_word_i,
    input logic                          ring_src_ready_o,
    input logic                          ring_axi_aw_valid_o,
    input logic                          axi_ring_aw_take_i,
    input logic                          ring_axi_w_valid_o,
    input logic                          axi_ring_w_take_i,
    input logic                          axi_ring_b_valid_i,
    input logic                          pending_out_valid,
    input logic                          stopped_q,
    input logic                          entry_accept,
    input logic                          fits,
    input logic                          pending_in_ready,
    input logic                          word_write,
    input logic                          data_in_ready,
    input logic                          burst_in_valid,
    input logic                          burst_in_ready,
    input logic       [      OWED_W-1:0] owed_q,
    input logic       [  INFLIGHT_W-1:0] inflight_q,
    input logic       [WAVE_WORDS_W-1:0] split_words_q,
    input logic                          restart,
    input logic       [             1:0] restart_load_q,
    input logic                          draining,
    input logic                          enable,
    input logic                          entry_open,
    input logic                          entry_dropping,
    input logic                          ring_axi_deliver_o
);

  // ==========================================================================
  // Source stream
  // ==========================================================================
  assert_src_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    src_ring_word_i.valid && !ring_src_ready_o |=> src_ring_word_i.valid
      && $stable(
      src_ring_word_i
  ));

  // Entry length on the first word matches the words that follow
  int unsigned word_count_q;
  int unsigned entry_words_q;
  logic        src_take;

  assign src_take = src_ring_word_i.valid && ring_src_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_count_q  <= 0;
      entry_words_q <= 0;
    end else if (src_take) begin
      word_count_q <= src_ring_word_i.last ? 0 : word_count_q + 1;
      if (src_ring_word_i.first) begin
        entry_words_q <= int'(src_ring_word_i.words);
      end
    end
  end

  assert_first_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    src_ring_word_i.valid |-> src_ring_word_i.first == (word_count_q == 0));

  assert_entry_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    src_ring_word_i.valid && src_ring_word_i.last
      |-> word_count_q + 1 == (src_ring_word_i.first ? int'(src_ring_word_i.words) : entry_words_q));

  // ==========================================================================
  // Queues
  // ==========================================================================
  assert_write_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_write |-> data_in_ready);

  assert_burst_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_in_valid |-> burst_in_ready);

  assert_take_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_ring_aw_take_i |-> ring_axi_aw_valid_o);

  assert_w_data_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_ring_w_take_i |-> ring_axi_w_valid_o);

  assert_w_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_ring_w_take_i |-> owed_q != '0);

  assert_pending_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_ring_aw_take_i |-> pending_in_ready);

  assert_b_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_ring_b_valid_i |-> pending_out_valid);

  // ==========================================================================
  // Stop and accounting
  // ==========================================================================
  assert_no_request_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_q |-> !ring_axi_aw_valid_o);

  assert_no_accept_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_q |-> !entry_accept);

  // The fit is decided a cycle early, and the space can only have grown
  // since, so it still holds at the accept.
  assert_accept_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_accept |-> fits);

  // A restart is refused while the ring drains, so it never finds a burst
  // of the ring in the AXI port or a response still to come
  assert_restart_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restart |-> !pending_out_valid && owed_q == '0 && !ring_axi_aw_valid_o && !draining);

  // The split pointer takes the restart address a cycle late, before any word
  assert_restart_load_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (restart || restart_load_q != '0) |-> !word_write);

  // ==========================================================================
  // Restart and an entry in delivery
  // ==========================================================================
  // A disabled ring finishes the entry it has accepted, so DRAINING covers
  // the entry's last words as well as its bursts
  assert_disable_holds_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enable && !stopped_q && entry_open |-> draining);

  assert_restart_no_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restart |-> !(entry_open && !stopped_q));

  // The tail of an entry cut by a stop is discarded up to its last word,
  // also after a restart, and never taken as a header
  logic tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
    end else if (src_take && src_ring_word_i.last) begin
      tail_q <= 1'b0;
    end else if (restart && entry_open) begin
      tail_q <= 1'b1;
    end
  end

  assert_restart_discards_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restart && entry_open && !(src_take && src_ring_word_i.last) |=> entry_dropping);

  assert_tail_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q |-> !word_write);

  assert_no_delivery_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(stopped_q) |-> !ring_axi_deliver_o);

  assert_inflight_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inflight_q[INFLIGHT_W-1]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cm_dma_ring cm_dma_ring_checker #(
    .OWED_W    (OWED_W),
    .INFLIGHT_W(INFLIGHT_W)
) u_cm_dma_ring_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .src_ring_word_i    (src_ring_word_i),
    .ring_src_ready_o   (ring_src_ready_o),
    .ring_axi_aw_valid_o(ring_axi_aw_valid_o),
    .axi_ring_aw_take_i (axi_ring_aw_take_i),
    .ring_axi_w_valid_o (ring_axi_w_valid_o),
    .axi_ring_w_take_i  (axi_ring_w_take_i),
    .axi_ring_b_valid_i (axi_ring_b_valid_i),
    .pending_out_valid  (pending_out_valid),
    .stopped_q          (stopped_q),
    .entry_accept       (entry_accept),
    .fits               (fits),
    .pending_in_ready   (pending_in_ready),
    .word_write         (word_write),
    .data_in_ready      (data_in_ready),
    .burst_in_valid     (burst_in_valid),
    .burst_in_ready     (burst_in_ready),
    .owed_q             (owed_q),
    .inflight_q         (inflight_q),
    .split_words_q      (split_words_q),
    .restart            (restart),
    .restart_load_q     (restart_load_q),
    .draining           (ring_regs_status_o.draining),
    .enable             (enable),
    .entry_open         (split_state_q == SPLIT_WRITE),
    .entry_dropping     (split_state_q == SPLIT_DROP),
    .ring_axi_deliver_o (ring_axi_deliver_o)
);
