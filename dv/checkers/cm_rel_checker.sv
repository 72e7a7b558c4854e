// ============================================================================
// cm_rel_checker.sv : release queue and strobe assertions for cm_rel
// ============================================================================

module cm_rel_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN     = NUM_CHANNELS,
    parameter int unsigned STORE_DEPTH  = NUM_CHAN * REL_QUEUE_DEPTH,
    parameter int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH),
    parameter int unsigned REFILL_BOUND = NUM_CHAN,
    parameter bit          ALLOW_LATE   = 1'b0
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [     STAMP_W-1:0]              time_rel_cycle_i,
    input logic [    NUM_CHAN-1:0]              queue_push,
    input logic [    NUM_CHAN-1:0]              queue_ready,
    input logic [    NUM_CHAN-1:0]              queue_pop,
    input logic [    NUM_CHAN-1:0]              queue_head_valid,
    input logic [    NUM_CHAN-1:0][STAMP_W+1:0] queue_head,
    input logic [     STAMP_W-1:0]              release_time,
    input logic [    NUM_CHAN-1:0]              rel_out_neutron_o,
    input logic [    NUM_CHAN-1:0]              rel_out_gamma_o,
    input logic [    NUM_CHAN-1:0]              rel_out_pileup_o,
    input logic [    NUM_CHAN-1:0]              rel_out_saturated_o,
    input logic                                 rel_regs_late_o,
    input logic [    NUM_CHAN-1:0]              push_second,
    input logic [    NUM_CHAN-1:0]              refill_request,
    input logic [    NUM_CHAN-1:0]              refill_wait_q,
    input logic [    NUM_CHAN-1:0]              refill_write,
    input logic                                 ram_read,
    input logic [STORE_ADDR_W-1:0]              ram_raddr,
    input logic                                 ram_write,
    input logic [STORE_ADDR_W-1:0]              ram_waddr
);

  localparam logic [STAMP_W-1:0] HALF = STAMP_W'(1 << (STAMP_W - 1));
  localparam int unsigned AGE_W = $clog2(REFILL_BOUND + 2);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(REFILL_BOUND + 1);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The reset is sampled on the clock here to see that no strobe is driven
  // while it is asserted. The first edge of a reset is skipped, since flops
  // reset by a low level at power-up settle only there.
  /* verilator lint_off SYNCASYNCNET */
  assert_no_strobe_in_reset :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni ##1 !rst_ni |->
    !(|{rel_out_neutron_o, rel_out_gamma_o, rel_out_pileup_o, rel_out_saturated_o}));
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Never late
  // ==========================================================================
  if (!ALLOW_LATE) begin : g_never_late
    assert_never_late :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rel_regs_late_o);
  end

  // ==========================================================================
  // Per-channel queues and strobes
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_channel
    logic [STAMP_W-1:0] head_time;
    logic [STAMP_W-1:0] tail_time_q;
    logic [STAMP_W-1:0] head_lead;
    logic [STAMP_W-1:0] push_step;
    logic [        3:0] strobes;

    assign head_time = queue_head[ch][STAMP_W+1:2];
    assign head_lead = head_time - time_rel_cycle_i - STAMP_W'(1);
    assign push_step = release_time - tail_time_q;
    assign strobes = {
      rel_out_saturated_o[ch], rel_out_pileup_o[ch], rel_out_neutron_o[ch], rel_out_gamma_o[ch]
    };

    logic [STAMP_W-1:0] pop_time_q;
    logic               pop_q;

    always_ff @(posedge clk_i) begin
      if (queue_push[ch]) begin
        tail_time_q <= release_time;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pop_q <= 1'b0;
      end else begin
        pop_q <= queue_pop[ch];
      end
    end

    always_ff @(posedge clk_i) begin
      if (queue_pop[ch]) begin
        pop_time_q <= head_time;
      end
    end

    assert_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push[ch] |-> queue_ready[ch]);

    assert_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_push[ch] && queue_head_valid[ch] |-> push_step != '0 && push_step < HALF);

    assert_head_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_head_valid[ch] |-> head_lead < HALF);

    assert_strobe_one_hot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(strobes));

    assert_strobe_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_q |-> |strobes && time_rel_cycle_i == pop_time_q);

    assert_strobe_from_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) |strobes |-> pop_q);
  end

  // ==========================================================================
  // Fine field store
  // ==========================================================================
  // A refill is outstanding from its pop until the edge that writes the
  // second field, and its age counts the edges since the pop
  logic [NUM_CHAN-1:0] refill_outstanding;

  assign refill_outstanding = refill_wait_q | refill_write;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_refill
    logic [AGE_W-1:0] age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q <= '0;
      end else if (refill_request[ch]) begin
        age_q <= AGE_W'(1);
      end else if (refill_outstanding[ch] && age_q != AGE_LIMIT) begin
        age_q <= age_q + AGE_W'(1);
      end
    end

    assert_pop_has_field :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_pop[ch] |-> !refill_outstanding[ch]);

    assert_refill_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_outstanding[ch] |-> age_q != '0 && age_q <= AGE_W'(REFILL_BOUND));

    assert_second_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(refill_write[ch] && push_second[ch]));
  end

  // The two ports never meet on one address, so the read-during-write
  // behaviour of the macro is never relied on
  assert_ram_ports_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_read && ram_write |-> ram_raddr != ram_waddr);

  // Every word is written once before its one refill read
  logic [STORE_DEPTH-1:0] word_unread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_unread_q <= '0;
    end else begin
      if (ram_read) word_unread_q[ram_raddr] <= 1'b0;
      if (ram_write) word_unread_q[ram_waddr] <= 1'b1;
    end
  end

  assert_refill_reads_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read |-> word_unread_q[ram_raddr]);

  assert_push_keeps_unread :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_write |-> !word_unread_q[ram_waddr]);

endmodule

bind cm_rel cm_rel_checker #(
    .NUM_CHAN    (NUM_CHAN),
    .STORE_DEPTH (STORE_DEPTH),
    .STORE_ADDR_W(STORE_ADDR_W),
    .REFILL_BOUND(REFILL_BOUND)
) u_cm_rel_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .time_rel_cycle_i   (time_rel_cycle_i),
    .queue_push         (queue_push),
    .queue_ready        (queue_ready),
    .queue_pop          (queue_pop),
    .queue_head_valid   (queue_head_valid),
    .queue_head         (queue_head),
    .release_time       (release_time),
    .rel_out_neutron_o  (rel_out_neutron_o),
    .rel_out_gamma_o    (rel_out_gamma_o),
    .rel_out_pileup_o   (rel_out_pileup_o),
    .rel_out_saturated_o(rel_out_saturated_o),
    .rel_regs_late_o    (rel_regs_late_o),
    .push_second        (push_second),
    .refill_request     (refill_request),
    .refill_wait_q      (refill_wait_q),
    .refill_write       (refill_write),
    .ram_read           (found_any),
    .ram_raddr          (refill_raddr),
    .ram_write          (ram_write),
    .ram_waddr          (ram_waddr)
);
