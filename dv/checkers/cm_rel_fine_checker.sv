// ============================================================================
// cm_rel_fine_checker.sv : fine field and release assertions for cm_rel
// ============================================================================

// The checker reads only the channel, stamp, class and fine fields of a
// decision and the latency of the configuration
/* verilator lint_off UNUSEDSIGNAL */
module cm_rel_fine_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN    = NUM_CHANNELS,
    parameter int unsigned QUEUE_DEPTH = REL_QUEUE_DEPTH,
    parameter int unsigned CHAN_W      = $clog2(NUM_CHAN),
    parameter int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input decision_t                             tree_rel_decision_i,
    input global_cfg_t                           regs_rel_global_i,
    input logic        [       STAMP_W-1:0]      time_rel_cycle_i,
    input logic        [      NUM_CHAN-1:0]      rel_out_neutron_o,
    input logic        [      NUM_CHAN-1:0]      rel_out_gamma_o,
    input logic        [      NUM_CHAN-1:0]      rel_out_pileup_o,
    input logic        [      NUM_CHAN-1:0]      rel_out_saturated_o,
    input logic        [      NUM_CHAN-1:0][FINE_W-1:0] rel_tof_fine_o
);

  // Two releases of a channel are at least 2 DT - 1 edges apart, with DT at
  // least ceil((W + 1) / 2) and W at least NUM_CHAN at T_max = 1, so 17
  // edges at sixteen channels
  localparam int unsigned SPACING = 2 * ((NUM_CHAN + 2) / 2) - 1;
  localparam logic [STAMP_W-1:0] HALF = STAMP_W'(1 << (STAMP_W - 1));

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Offered decision
  // ==========================================================================
  // A decision whose release lies R to 4,095 edges after the edge that loaded
  // it is queued. Any other is late and dropped. The decision was loaded one
  // edge before the counter value seen with it.
  logic [  CHAN_W-1:0] offer_channel;
  logic [ STAMP_W-1:0] offer_time;
  logic [ STAMP_W-1:0] offer_lead;
  logic [  FINE_W-1:0] offer_fine;
  logic                offer_queued;

  assign offer_channel = CHAN_W'(tree_rel_decision_i.pulse.channel);
  assign offer_time    = tree_rel_decision_i.pulse.stamp + STAMP_W'(regs_rel_global_i.latency);
  assign offer_lead    = offer_time - time_rel_cycle_i + STAMP_W'(1);
  assign offer_fine    = {tree_rel_decision_i.pulse.cfd_offset,
                          tree_rel_decision_i.pulse.time_stamp[FRAC_W-1:0]};
  assign offer_queued  = tree_rel_decision_i.valid && offer_lead >= STAMP_W'(RELEASE_SETUP) &&
                         offer_lead < HALF;

  // ==========================================================================
  // Shadow queues
  // ==========================================================================
  // Every queued decision is kept with its release time, class and fine
  // field, oldest first. It leaves the shadow at the edge of its release.
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_channel
    logic [QUEUE_DEPTH-1:0][STAMP_W-1:0] time_q;
    logic [QUEUE_DEPTH-1:0][ FINE_W-1:0] fine_q;
    class_e [QUEUE_DEPTH-1:0]             class_q;
    logic [COUNT_W-1:0]                  count_q;
    logic [STAMP_W-1:0]                  last_time_q;
    logic                                last_live_q;
    logic [NUM_CLASSES-1:0]              lines;
    class_e                              strobe_class;
    logic                                strobe;
    logic                                push;
    logic                                due;
    logic                                room;
    logic [COUNT_W-1:0]                  remaining;
    logic [STAMP_W-1:0]                  step;

    assign lines     = {rel_out_saturated_o[ch], rel_out_pileup_o[ch], rel_out_neutron_o[ch],
                        rel_out_gamma_o[ch]};
    assign strobe    = lines != '0;
    assign push      = offer_queued && offer_channel == CHAN_W'(ch);
    assign due       = count_q != '0 && time_q[0] == time_rel_cycle_i;
    assign remaining = count_q - COUNT_W'(due);
    assign room      = 32'(count_q) < QUEUE_DEPTH;
    assign step      = offer_time - last_time_q;

    always_comb begin
      strobe_class = CLASS_GAMMA;
      if (rel_out_neutron_o[ch]) strobe_class = CLASS_NEUTRON;
      if (rel_out_pileup_o[ch]) strobe_class = CLASS_PILEUP;
      if (rel_out_saturated_o[ch]) strobe_class = CLASS_SATURATED;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q     <= '0;
        last_live_q <= 1'b0;
      end else begin
        count_q <= remaining + COUNT_W'(push && room);
        if (push) begin
          last_live_q <= 1'b1;
        end else if (time_rel_cycle_i == last_time_q + STAMP_W'(SPACING - RELEASE_SETUP + 1)) begin
          last_live_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) last_time_q <= offer_time;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (due && entry + 1 < QUEUE_DEPTH) begin
          time_q[entry]  <= time_q[entry+1];
          fine_q[entry]  <= fine_q[entry+1];
          class_q[entry] <= class_q[entry+1];
        end
        if (push && room && 32'(remaining) == entry) begin
          time_q[entry]  <= offer_time;
          fine_q[entry]  <= offer_fine;
          class_q[entry] <= tree_rel_decision_i.class_id;
        end
      end
    end

    // The dead time keeps the queue within its depth and spaces the releases
    // of one channel, which the refills of the fine store rely on
    assert_queue_room :
    assert property (push |-> room);

    assert_release_spacing :
    assert property (push && last_live_q |-> step >= STAMP_W'(SPACING) && step < HALF);

    // Exactly one strobe, on one class line, at the release edge of each
    // queued decision, and none otherwise
    assert_release_due :
    assert property (strobe == due);

    assert_strobe_one_line :
    assert property ((lines & (lines - 1'b1)) == '0);

    // The class and fine field beside a strobe are those of its own decision
    assert_class_with_strobe :
    assert property (strobe |-> strobe_class == class_q[0]);

    assert_fine_with_strobe :
    assert property (strobe |-> rel_tof_fine_o[ch] == fine_q[0]);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cm_rel cm_rel_fine_checker #(
    .NUM_CHAN   (NUM_CHAN),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_cm_rel_fine_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .tree_rel_decision_i(tree_rel_decision_i),
    .regs_rel_global_i  (regs_rel_global_i),
    .time_rel_cycle_i   (time_rel_cycle_i),
    .rel_out_neutron_o  (rel_out_neutron_o),
    .rel_out_gamma_o    (rel_out_gamma_o),
    .rel_out_pileup_o   (rel_out_pileup_o),
    .rel_out_saturated_o(rel_out_saturated_o),
    .rel_tof_fine_o     (rel_tof_fine_o)
);
