// ============================================================================
// cm_formal_rel.sv : fine field environment and properties of cm_rel
// ============================================================================

// The checker reads only the channel, stamp, class and fine fields of a
// decision
/* verilator lint_off UNUSEDSIGNAL */
module cm_formal_rel
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN      = 4,
    parameter int unsigned QUEUE_DEPTH   = 4,
    parameter int unsigned LIFE_MAX      = 4094,
    parameter int unsigned SPACING       = 17,
    parameter int unsigned CHAN_W        = $clog2(NUM_CHAN),
    parameter int unsigned COUNT_W       = $clog2(QUEUE_DEPTH + 1) + 1,
    parameter int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    parameter int unsigned SLOT_W        = $clog2(QUEUE_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [  STAMP_W-1:0] cycle_i,
    input logic      [LATENCY_W-1:0] latency_i,
    input logic      [   CHAN_W-1:0] watch_channel_i,
    input logic                      watch_pick_i,
    input decision_t                 tree_rel_decision_i,

    input logic [NUM_CHAN-1:0]             rel_out_neutron_i,
    input logic [NUM_CHAN-1:0]             rel_out_gamma_i,
    input logic [NUM_CHAN-1:0]             rel_out_pileup_i,
    input logic [NUM_CHAN-1:0]             rel_out_saturated_i,
    input logic [NUM_CHAN-1:0][FINE_W-1:0] rel_tof_fine_i,

    // State of the release stage, read by the state invariants
    input logic   [NUM_CHAN-1:0][QUEUE_COUNT_W-1:0]                queue_count_i,
    input logic   [NUM_CHAN-1:0]                                   queue_ready_i,
    input logic   [NUM_CHAN-1:0]                                   queue_head_valid_i,
    input logic   [NUM_CHAN-1:0][       SLOT_W-1:0]                queue_read_ptr_i,
    input logic   [NUM_CHAN-1:0][       SLOT_W-1:0]                queue_write_ptr_i,
    input logic   [NUM_CHAN-1:0][  QUEUE_DEPTH-1:0][STAMP_W-1:0]   queue_time_i,
    input class_e [NUM_CHAN-1:0][  QUEUE_DEPTH-1:0]                queue_class_i,
    input logic   [NUM_CHAN-1:0][       FINE_W-1:0]                head_fine_i,
    input logic   [NUM_CHAN-1:0][       FINE_W-1:0]                second_fine_i,
    input logic   [NUM_CHAN-1:0][       SLOT_W-1:0]                ram_read_slot_i,
    input logic   [NUM_CHAN-1:0][       SLOT_W-1:0]                ram_write_slot_i,
    input logic   [NUM_CHAN-1:0]                                   refill_wait_i,
    input logic                                                    refill_valid_i,
    input logic   [       CHAN_W-1:0]                              refill_channel_i,
    input logic   [NUM_CHAN*QUEUE_DEPTH-1:0][FINE_W-1:0]           ram_word_i,
    input logic   [       FINE_W-1:0]                              ram_rdata_i
);

  localparam logic [STAMP_W-1:0] HALF = STAMP_W'(1 << (STAMP_W - 1));

  // ==========================================================================
  // Offered decision
  // ==========================================================================
  // The lead of a decision is the distance of its release from the counter
  // seen with it. cm_rel takes the decision as presented one edge before
  // that value, so it is on time when its release lies R to 4,095 edges after
  // that edge, a lead of R - 1 to 4,094. Any other is late. The block makes
  // none, because of L_min, and the environment offers none.
  logic [  CHAN_W-1:0] offer_channel;
  logic [ STAMP_W-1:0] offer_time;
  logic [ STAMP_W-1:0] offer_lead;
  logic [ STAMP_W-1:0] offer_distance;
  logic [  FINE_W-1:0] offer_fine;
  logic                offer_late;
  logic [NUM_CHAN-1:0] offer_push;

  assign offer_channel  = CHAN_W'(tree_rel_decision_i.pulse.channel);
  assign offer_time     = tree_rel_decision_i.pulse.stamp + STAMP_W'(latency_i);
  assign offer_lead     = offer_time - cycle_i;
  assign offer_distance = offer_lead + STAMP_W'(1);
  assign offer_fine     = {tree_rel_decision_i.pulse.cfd_offset,
                           tree_rel_decision_i.pulse.time_stamp[FRAC_W-1:0]};
  assign offer_late     = offer_distance < STAMP_W'(RELEASE_SETUP) || offer_distance >= HALF;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_offer
    assign offer_push[ch] = tree_rel_decision_i.valid && !offer_late &&
                            offer_channel == CHAN_W'(ch);
  end

  // ==========================================================================
  // Strobes
  // ==========================================================================
  logic   [NUM_CHAN-1:0] strobe;
  logic   [NUM_CHAN-1:0] strobe_single;
  class_e [NUM_CHAN-1:0] strobe_class;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_strobe
    logic [NUM_CLASSES-1:0] lines;

    assign lines = {rel_out_saturated_i[ch], rel_out_pileup_i[ch], rel_out_neutron_i[ch],
                    rel_out_gamma_i[ch]};
    assign strobe[ch]        = lines != '0;
    assign strobe_single[ch] = (lines & (lines - 1'b1)) == '0;

    always_comb begin
      strobe_class[ch] = CLASS_GAMMA;
      if (rel_out_neutron_i[ch]) strobe_class[ch] = CLASS_NEUTRON;
      if (rel_out_pileup_i[ch]) strobe_class[ch] = CLASS_PILEUP;
      if (rel_out_saturated_i[ch]) strobe_class[ch] = CLASS_SATURATED;
    end
  end

  // ==========================================================================
  // Release spacing
  // ==========================================================================
  // A queued decision follows the last queued decision of its channel by
  // SPACING or more. The tail is dropped from the rule once the counter has
  // passed it by SPACING - R, after which every on-time release is far enough.
  logic [NUM_CHAN-1:0][STAMP_W-1:0] tail_time_q;
  logic [NUM_CHAN-1:0]              tail_live_q;
  logic [NUM_CHAN-1:0]              spaced;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_spacing
    logic [STAMP_W-1:0] step;

    assign step       = offer_time - tail_time_q[ch];
    assign spaced[ch] = !tail_live_q[ch] || (step >= STAMP_W'(SPACING) && step < HALF);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_live_q[ch] <= 1'b0;
      end else if (offer_push[ch]) begin
        tail_live_q[ch] <= 1'b1;
      end else if (cycle_i == tail_time_q[ch] + STAMP_W'(SPACING - RELEASE_SETUP)) begin
        tail_live_q[ch] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (offer_push[ch]) tail_time_q[ch] <= offer_time;
    end
  end

  // ==========================================================================
  // Queued decisions per channel
  // ==========================================================================
  // flight counts the queued decisions of a channel that have not strobed,
  // so a strobe with none in flight is one that no decision asked for. The
  // watched channel has a count of its own, which keeps the other counts,
  // read only by covers, out of the proof.
  logic [NUM_CHAN-1:0][COUNT_W-1:0] flight_q;
  logic [ COUNT_W-1:0]              watch_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q       <= '0;
      watch_flight_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        flight_q[ch] <= flight_q[ch] + COUNT_W'(offer_push[ch]) - COUNT_W'(strobe[ch]);
      end
      watch_flight_q <= watch_flight_q + COUNT_W'(offer_push[watch_channel_i]) -
                        COUNT_W'(strobe[watch_channel_i]);
    end
  end

  // ==========================================================================
  // Watched decision
  // ==========================================================================
  // One queued decision of the watched channel is picked freely and kept
  // with its release time, class and fine field. ahead counts the decisions
  // queued before it, so the next strobe with ahead at zero is its own. The
  // watch is armed again at that strobe.
  logic                 watch_q;
  logic [ STAMP_W-1:0]  watch_time_q;
  logic [  FINE_W-1:0]  watch_fine_q;
  class_e               watch_class_q;
  logic [ COUNT_W-1:0]  ahead_q;
  logic                 watch_strobe;
  logic                 watch_load;
  logic                 watch_done;
  logic                 watch_behind;
  logic                 watch_due;

  assign watch_strobe = strobe[watch_channel_i];
  assign watch_load   = !watch_q && watch_pick_i && offer_push[watch_channel_i];
  assign watch_done   = watch_q && watch_strobe && ahead_q == '0;
  assign watch_behind = watch_q && watch_strobe && ahead_q != '0;
  assign watch_due    = watch_q && cycle_i == watch_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
      ahead_q <= '0;
    end else if (watch_load) begin
      watch_q <= 1'b1;
      ahead_q <= watch_flight_q - COUNT_W'(watch_strobe);
    end else if (watch_q) begin
      if (watch_done) watch_q <= 1'b0;
      ahead_q <= ahead_q - COUNT_W'(watch_behind);
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_load) begin
      watch_time_q  <= offer_time;
      watch_fine_q  <= offer_fine;
      watch_class_q <= tree_rel_decision_i.class_id;
    end
  end

  // The place of the watched decision in its queue is taken in the cycle
  // after it is pushed, when a pop at the push edge has been counted. Places
  // 2 and up are those whose field is pushed into the RAM.
  logic                watch_new_q;
  logic [COUNT_W-1:0]  watch_place_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_new_q <= 1'b0;
    end else begin
      watch_new_q <= watch_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_new_q) watch_place_q <= ahead_q - COUNT_W'(watch_strobe);
  end

  // ==========================================================================
  // Checked conditions
  // ==========================================================================
  // asked: no strobe on the watched channel without a queued decision.
  // watch_own: the strobe with none ahead is the watched decision's, at its
  // release edge, on one class line, with its class and fine field.
  // watch_kept: at that edge the watched decision strobes with none ahead.
  logic asked;
  logic watch_own;
  logic watch_kept;

  assign asked = !watch_strobe || (watch_flight_q != '0 && strobe_single[watch_channel_i]);

  assign watch_own  = !watch_done ||
                      (cycle_i == watch_time_q && strobe_single[watch_channel_i] &&
                       strobe_class[watch_channel_i] == watch_class_q &&
                       rel_tof_fine_i[watch_channel_i] == watch_fine_q);
  assign watch_kept = !watch_due || watch_done;

  // ==========================================================================
  // Cover conditions
  // ==========================================================================
  logic [NUM_CHAN-1:0] deep_release;
  logic                queue_full;
  logic                all_refill;
  logic                push_at_release;
  logic                wrap_release;
  logic                watch_third;
  logic                watch_fourth;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_deep
    assign deep_release[ch] = strobe[ch] && 32'(flight_q[ch]) >= 3;
  end

  // A full queue holds QUEUE_DEPTH decisions that have not strobed
  always_comb begin
    queue_full      = 1'b0;
    push_at_release = 1'b0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (32'(flight_q[ch]) - 32'(strobe[ch]) == QUEUE_DEPTH) queue_full = 1'b1;
      if (offer_push[ch] && strobe[ch]) push_at_release = 1'b1;
    end
  end

  assign all_refill   = &deep_release;
  assign wrap_release = watch_done && cycle_i < STAMP_W'(32);

  // The watched decision released after it was pushed to the third or
  // fourth place, whose field goes through the RAM
  assign watch_third  = watch_done && watch_place_q == COUNT_W'(2);
  assign watch_fourth = watch_done && watch_place_q == COUNT_W'(3);

  // ==========================================================================
  // First edge after reset
  // ==========================================================================
  // The queues take no decision in the first cycle after reset, and the
  // environment offers none there
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // ==========================================================================
  // State of the watched queue
  // ==========================================================================
  // The entries of the watched channel's queue by place, oldest first, with
  // the distance of each release from the counter, and where the field of
  // each place is kept. Places 0 and 1 are in the head and second flops.
  // While a refill of the channel waits for its read, place 1 and every
  // later place are still in the RAM from the read slot on. In the cycle
  // after its read, place 1 is in the RAM output.
  logic   [QUEUE_COUNT_W-1:0]                held;
  logic   [  QUEUE_DEPTH-1:0][STAMP_W-1:0]   held_time;
  logic   [  QUEUE_DEPTH-1:0][STAMP_W-1:0]   held_lead;
  class_e [  QUEUE_DEPTH-1:0]                held_class;
  logic   [  QUEUE_DEPTH-1:0][ FINE_W-1:0]   held_fine;
  logic                                      refill_waiting;
  logic                                      refill_reading;
  logic   [       SLOT_W-1:0]                store_fill;
  logic   [       CHAN_W-1:0]                refill_turns;

  assign held           = queue_count_i[watch_channel_i];
  assign refill_waiting = refill_wait_i[watch_channel_i];
  assign refill_reading = refill_valid_i && refill_channel_i == watch_channel_i;
  assign refill_turns   = watch_channel_i - refill_channel_i - CHAN_W'(1);

  for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_place
    logic [SLOT_W-1:0] entry_slot;
    logic [SLOT_W-1:0] ram_slot;

    assign entry_slot        = queue_read_ptr_i[watch_channel_i] + SLOT_W'(place);
    assign held_time[place]  = queue_time_i[watch_channel_i][entry_slot];
    assign held_class[place] = queue_class_i[watch_channel_i][entry_slot];
    assign held_lead[place]  = held_time[place] - cycle_i;
    assign ram_slot          = ram_read_slot_i[watch_channel_i] + SLOT_W'(place) -
                               SLOT_W'(refill_waiting ? 1 : 2);

    if (place == 0) begin : g_head
      assign held_fine[place] = head_fine_i[watch_channel_i];
    end else if (place == 1) begin : g_second
      assign held_fine[place] = refill_waiting ? ram_word_i[{watch_channel_i, ram_slot}] :
                                refill_reading ? ram_rdata_i : second_fine_i[watch_channel_i];
    end else begin : g_ram
      assign held_fine[place] = ram_word_i[{watch_channel_i, ram_slot}];
    end
  end

  // The RAM holds the fields of places 2 and up, and also place 1 while a
  // refill waits
  always_comb begin
    store_fill = '0;
    if (refill_waiting) store_fill = SLOT_W'(held - 1'b1);
    else if (refill_reading || 32'(held) > 2) store_fill = SLOT_W'(held - 2'd2);
  end

  // ==========================================================================
  // State invariants
  // ==========================================================================
  // The invariants hold in every state that reset reaches and make the
  // induction of the proof close. A refill waits at most refill_turns more
  // edges for its read, because every edge grants one request in round-robin
  // order. The head is therefore at least that far from its release.
  logic [QUEUE_DEPTH-1:0] held_ahead;
  logic [QUEUE_DEPTH-1:0] held_spaced;
  logic                   state_shape;
  logic                   state_flight;
  logic                   state_tail;
  logic                   state_store;
  logic                   state_refill;
  logic                   state_watch;
  logic [COUNT_W-1:0]     watch_at;

  for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_held
    assign held_ahead[place] = place >= 32'(held) ||
                               (held_lead[place] != '0 && 32'(held_lead[place]) < LIFE_MAX);
    if (place + 1 < QUEUE_DEPTH) begin : g_next
      assign held_spaced[place] = place + 1 >= 32'(held) ||
                                  32'(held_lead[place+1]) >= 32'(held_lead[place]) + SPACING;
    end else begin : g_last
      assign held_spaced[place] = 1'b1;
    end
  end

  assign state_shape  = 32'(held) <= QUEUE_DEPTH &&
                        (queue_ready_i[watch_channel_i] == (32'(held) != QUEUE_DEPTH) || !settled_q) &&
                        queue_head_valid_i[watch_channel_i] == (held != '0) &&
                        SLOT_W'(queue_write_ptr_i[watch_channel_i] - queue_read_ptr_i[watch_channel_i]) ==
                        SLOT_W'(held) && strobe_single[watch_channel_i] &&
                        (settled_q || (held == '0 && !watch_strobe && !watch_q &&
                                       !refill_waiting && !refill_reading));
  assign state_flight = watch_flight_q == COUNT_W'(held) + COUNT_W'(watch_strobe);
  assign state_tail   = held == '0 ||
                        (tail_live_q[watch_channel_i] &&
                         tail_time_q[watch_channel_i] == held_time[SLOT_W'(held-1'b1)]);
  assign state_store  = SLOT_W'(ram_write_slot_i[watch_channel_i] - ram_read_slot_i[watch_channel_i]) ==
                        store_fill;
  assign state_refill = !(refill_waiting && refill_reading) &&
                        (!(refill_waiting || refill_reading) || 32'(held) >= 2) &&
                        (!refill_waiting || 32'(held_lead[0]) >= 32'(refill_turns) + 3) &&
                        (!refill_reading || 32'(held_lead[0]) >= 2);

  // A watched decision not yet strobing is in its queue, at the place given
  // by the decisions ahead of it that have not strobed
  assign watch_at    = ahead_q - COUNT_W'(watch_strobe);
  assign state_watch = !watch_q || watch_done ||
                       (ahead_q >= COUNT_W'(watch_strobe) && watch_at < COUNT_W'(held) &&
                        held_time[SLOT_W'(watch_at)] == watch_time_q &&
                        held_class[SLOT_W'(watch_at)] == watch_class_q &&
                        held_fine[SLOT_W'(watch_at)] == watch_fine_q);

`ifdef FORMAL
  // ==========================================================================
  // Proof environment
  // ==========================================================================
  // Reset is asserted in the first cycle only, and the counter steps by one
  // from its start value. L and the watched channel are stable. The first
  // decision comes at the second edge after reset, because the release stage
  // takes none at the first edge and the engine of the block presents none
  // for many edges after reset. A decision is on time, its lead is at most
  // LIFE_MAX and L, and its release follows the last of its channel by
  // SPACING or more. That spacing keeps a queue within QUEUE_DEPTH entries,
  // since a push into a full queue would need a lead of at least
  // SPACING * QUEUE_DEPTH + 1, so no overflow is assumed separately.
  if (LIFE_MAX > SPACING * QUEUE_DEPTH) begin : g_life_check
    $error("LIFE_MAX %0d lets a queue hold more than %0d entries", LIFE_MAX, QUEUE_DEPTH);
  end

  logic                 first_q = 1'b1;
  logic                 stepping_q = 1'b0;
  logic [LATENCY_W-1:0] latency_q;
  logic [   CHAN_W-1:0] watch_channel_q;
  logic [  STAMP_W-1:0] cycle_q;

  always_ff @(posedge clk_i) begin
    first_q         <= 1'b0;
    stepping_q      <= !first_q;
    latency_q       <= latency_i;
    watch_channel_q <= watch_channel_i;
    cycle_q         <= cycle_i;
  end

  always_comb begin
    assume (rst_ni == !first_q);
    if (!first_q) begin
      assume (latency_i == latency_q);
      assume (watch_channel_i == watch_channel_q);
    end
    if (stepping_q) assume (cycle_i == cycle_q + 1'b1);
    assume (32'(latency_i) >= LIFE_MAX);
    assume (32'(watch_channel_i) < NUM_CHAN);
    if (!settled_q) assume (!tree_rel_decision_i.valid);
    if (tree_rel_decision_i.valid) begin
      assume (32'(tree_rel_decision_i.pulse.channel) < NUM_CHAN);
`ifdef COVER_FOCUS
      // A cover of one queue needs no other decisions, and a state reached
      // with fewer decisions is reached in the full environment
      assume (offer_channel == watch_channel_i);
`endif
      assume (!offer_late);
      assume (32'(offer_lead) <= LIFE_MAX && offer_lead <= STAMP_W'(latency_i));
      assume (spaced[offer_channel]);
    end
  end

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  ap_asked :
  assert property (@(posedge clk_i) !rst_ni || asked);
  ap_watch_own :
  assert property (@(posedge clk_i) !rst_ni || watch_own);
  ap_watch_kept :
  assert property (@(posedge clk_i) !rst_ni || watch_kept);

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_ah_place
    ah_held_ahead :
    assert property (@(posedge clk_i) !rst_ni || held_ahead[place]);
    ah_held_spaced :
    assert property (@(posedge clk_i) !rst_ni || held_spaced[place]);
  end

  ah_shape :
  assert property (@(posedge clk_i) !rst_ni || state_shape);
  ah_flight :
  assert property (@(posedge clk_i) !rst_ni || state_flight);
  ah_tail :
  assert property (@(posedge clk_i) !rst_ni || state_tail);
  ah_store :
  assert property (@(posedge clk_i) !rst_ni || state_store);
  ah_refill :
  assert property (@(posedge clk_i) !rst_ni || state_refill);
  ah_watch :
  assert property (@(posedge clk_i) !rst_ni || state_watch);

  // ==========================================================================
  // Reachability
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_cover
    cp_release :
    cover property (@(posedge clk_i) rst_ni && strobe[ch]);
    cp_deep_release :
    cover property (@(posedge clk_i) rst_ni && deep_release[ch]);
  end

  cp_watch_done :
  cover property (@(posedge clk_i) rst_ni && watch_done);
  cp_watch_behind :
  cover property (@(posedge clk_i) rst_ni && watch_behind);
  cp_queue_full :
  cover property (@(posedge clk_i) rst_ni && queue_full);
  cp_all_refill :
  cover property (@(posedge clk_i) rst_ni && all_refill);
  cp_push_at_release :
  cover property (@(posedge clk_i) rst_ni && push_at_release);
  cp_wrap_release :
  cover property (@(posedge clk_i) rst_ni && wrap_release);
  cp_watch_third :
  cover property (@(posedge clk_i) rst_ni && watch_third);
  cp_watch_fourth :
  cover property (@(posedge clk_i) rst_ni && watch_fourth);

`else
  // ==========================================================================
  // Shadow queues
  // ==========================================================================
  // Simulation also keeps every queued decision of every channel, oldest
  // first, and checks each strobe against the head. An entry counts as
  // queued up to and including the edge of its release.
  logic [NUM_CHAN-1:0][QUEUE_DEPTH-1:0][STAMP_W-1:0] shadow_time_q;
  logic [NUM_CHAN-1:0][QUEUE_DEPTH-1:0][ FINE_W-1:0] shadow_fine_q;
  class_e [NUM_CHAN-1:0][QUEUE_DEPTH-1:0]             shadow_class_q;
  logic [NUM_CHAN-1:0][COUNT_W-1:0]                  shadow_count_q;
  logic [NUM_CHAN-1:0]                               due;
  logic [NUM_CHAN-1:0]                               room;
  logic [NUM_CHAN-1:0][COUNT_W-1:0]                  remaining;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_shadow
    assign due[ch]       = shadow_count_q[ch] != '0 && shadow_time_q[ch][0] == cycle_i;
    assign remaining[ch] = shadow_count_q[ch] - COUNT_W'(due[ch]);
    assign room[ch]      = 32'(shadow_count_q[ch]) < QUEUE_DEPTH;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_count_q[ch] <= '0;
      end else begin
        shadow_count_q[ch] <= remaining[ch] + COUNT_W'(offer_push[ch] && room[ch]);
      end
    end

    always_ff @(posedge clk_i) begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (due[ch] && entry + 1 < QUEUE_DEPTH) begin
          shadow_time_q[ch][entry]  <= shadow_time_q[ch][entry+1];
          shadow_fine_q[ch][entry]  <= shadow_fine_q[ch][entry+1];
          shadow_class_q[ch][entry] <= shadow_class_q[ch][entry+1];
        end
        if (offer_push[ch] && room[ch] && 32'(remaining[ch]) == entry) begin
          shadow_time_q[ch][entry]  <= offer_time;
          shadow_fine_q[ch][entry]  <= offer_fine;
          shadow_class_q[ch][entry] <= tree_rel_decision_i.class_id;
        end
      end
    end
  end

  // ==========================================================================
  // Simulation environment
  // ==========================================================================
  // The testbench must keep to the proof environment, so it is checked here.
  // Runs with a long life also need the queue bound, which the proof gets
  // from LIFE_MAX and the spacing.
  logic [STAMP_W-1:0] cycle_q;

  always_ff @(posedge clk_i) begin
    cycle_q <= cycle_i;
  end

  am_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    $stable(latency_i) && $stable(watch_channel_i));

  am_counter :
  assume property (@(posedge clk_i) disable iff (!rst_ni) settled_q |-> cycle_i == cycle_q + 1'b1);

  am_settled :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !settled_q |-> !tree_rel_decision_i.valid);

  am_channel :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    tree_rel_decision_i.valid |-> 32'(tree_rel_decision_i.pulse.channel) < NUM_CHAN);

  am_life :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    tree_rel_decision_i.valid |->
      !offer_late && 32'(offer_lead) <= LIFE_MAX && offer_lead <= STAMP_W'(latency_i));

  am_spacing :
  assume property (@(posedge clk_i) disable iff (!rst_ni) tree_rel_decision_i.valid |-> spaced[offer_channel]);

  am_room :
  assume property (@(posedge clk_i) disable iff (!rst_ni) tree_rel_decision_i.valid |-> room[offer_channel]);

  // ==========================================================================
  // Simulation properties
  // ==========================================================================
  as_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) asked);

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_sim
    as_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni) due[ch] == strobe[ch] && strobe_single[ch]);

    as_fine :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      strobe[ch] |-> strobe_class[ch] == shadow_class_q[ch][0] &&
                     rel_tof_fine_i[ch] == shadow_fine_q[ch][0]);
  end

  as_watch_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_done |-> cycle_i == watch_time_q && strobe_single[watch_channel_i] &&
                   strobe_class[watch_channel_i] == watch_class_q &&
                   rel_tof_fine_i[watch_channel_i] == watch_fine_q);

  as_watch_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_due |-> watch_done);

  // The invariants of the proof, checked here at both sizes
  for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_as_place
    as_held_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_ahead[place]);

    as_held_spaced :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_spaced[place]);
  end

  as_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_shape);

  as_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_flight);

  as_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_tail);

  as_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_store);

  as_refill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_refill);

  as_watch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_watch);

  // ==========================================================================
  // Reachability
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_cover_sim
    cs_release :
    cover property (@(posedge clk_i) disable iff (!rst_ni) strobe[ch]);

    cs_deep_release :
    cover property (@(posedge clk_i) disable iff (!rst_ni) deep_release[ch]);
  end

  cs_watch_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_done);

  cs_watch_behind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_behind);

  cs_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queue_full);

  cs_all_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) all_refill);

  cs_push_at_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_at_release);

  cs_wrap_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wrap_release);

  cs_watch_third :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_third);

  cs_watch_fourth :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_fourth);

  // ==========================================================================
  // Cover hit counts
  // ==========================================================================
  // The testbench reads these counts, since neither simulator reports cover
  // hits in the log
  int unsigned hits_release[NUM_CHAN];
  int unsigned hits_deep_release[NUM_CHAN];
  int unsigned hits_watch_done;
  int unsigned hits_watch_behind;
  int unsigned hits_queue_full;
  int unsigned hits_all_refill;
  int unsigned hits_push_at_release;
  int unsigned hits_wrap_release;
  int unsigned hits_watch_third;
  int unsigned hits_watch_fourth;

  initial begin
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      hits_release[ch]      = 0;
      hits_deep_release[ch] = 0;
    end
    hits_watch_done      = 0;
    hits_watch_behind    = 0;
    hits_queue_full      = 0;
    hits_all_refill      = 0;
    hits_push_at_release = 0;
    hits_wrap_release    = 0;
    hits_watch_third     = 0;
    hits_watch_fourth    = 0;
  end

  // The counts add up over every run of the testbench, so the reset is read
  // here as a plain input rather than clearing them
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        if (strobe[ch]) hits_release[ch] <= hits_release[ch] + 1;
        if (deep_release[ch]) hits_deep_release[ch] <= hits_deep_release[ch] + 1;
      end
      if (watch_done) hits_watch_done <= hits_watch_done + 1;
      if (watch_behind) hits_watch_behind <= hits_watch_behind + 1;
      if (queue_full) hits_queue_full <= hits_queue_full + 1;
      if (all_refill) hits_all_refill <= hits_all_refill + 1;
      if (push_at_release) hits_push_at_release <= hits_push_at_release + 1;
      if (wrap_release) hits_wrap_release <= hits_wrap_release + 1;
      if (watch_third) hits_watch_third <= hits_watch_third + 1;
      if (watch_fourth) hits_watch_fourth <= hits_watch_fourth + 1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
