// ============================================================================
// cm_formal_checker.sv : engine wait, ownership and release properties
// ============================================================================

module cm_formal_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN   = 4,
    parameter int unsigned CHAN_W     = $clog2(NUM_CHAN),
    parameter int unsigned TREE_LIMIT = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [     STAMP_W-1:0]                cycle_i,
    input logic [TREE_COUNT_W-1:0]                tree_max_i,
    input logic [   NUM_BANKS-1:0][TREE_COUNT_W-1:0] tree_count_i,
    input logic [   LATENCY_W-1:0]                latency_i,
    input logic [    NUM_CHAN-1:0][LATENCY_W-1:0] feature_delay_i,
    input logic [     STAMP_W-1:0]                cycle_start_i,
    input logic [      CHAN_W-1:0]                watch_channel_i,

    input logic                  swap_edge_i,
    input logic                  drain_end_i,
    input logic [ LATENCY_W-1:0] drain_count_i,
    input logic [SWAP_DELAY-2:0] swap_stage_i,
    input bank_state_t           bank_state_i,

    input feature_record_t [NUM_CHAN/2-1:0] feat_arb_record_i,
    input logic            [  NUM_CHAN-1:0] slot_load_i,
    input logic            [  NUM_CHAN-1:0] slot_grant_i,
    input logic            [  NUM_CHAN-1:0] slot_valid_i,
    input logic            [  NUM_CHAN-1:0] slot_tag_i,
    input logic                             engine_free_i,
    input logic                             decision_valid_i,
    input logic            [    CHAN_W-1:0] decision_channel_i,
    input logic            [    CHAN_W-1:0] last_channel_i,
    input tree_issue_t                      arb_tree_issue_i,
    input decision_t                        tree_rel_decision_i,
    input logic            [ENGINE_DEPTH-1:0] engine_valid_i,
    input logic            [ENGINE_DEPTH-1:0] engine_tag_i,
    input logic            [ENGINE_DEPTH-1:0] engine_bank_i,
    input logic [ENGINE_DEPTH-1:0][CHANNEL_W-1:0] engine_channel_i,
    input logic [ENGINE_DEPTH-1:0][  STAMP_W-1:0] engine_stamp_i,

    input logic [NUM_CHAN-1:0]              queue_push_i,
    input logic [NUM_CHAN-1:0]              queue_ready_i,
    input logic [NUM_CHAN-1:0]              queue_head_valid_i,
    input logic [NUM_CHAN-1:0][STAMP_W-1:0] queue_head_time_i,
    input logic [ STAMP_W-1:0]              release_time_i,
    input logic                             late_i,
    input logic                             rel_regs_late_i,
    input logic [NUM_CHAN-1:0]              rel_out_neutron_i,
    input logic [NUM_CHAN-1:0]              rel_out_gamma_i,
    input logic [NUM_CHAN-1:0]              rel_out_pileup_i,
    input logic [NUM_CHAN-1:0]              rel_out_saturated_i,

    output logic watch_idle_o
);

  localparam int unsigned BOUND_W = 16;
  localparam int unsigned AGE_W   = 11;
  localparam int unsigned GAP_W   = 10;
  localparam int unsigned AHEAD_W = 5;

  localparam logic [STAMP_W-1:0] HALF = STAMP_W'(1 << (STAMP_W - 1));

  localparam int unsigned DELAY_MIN = SWAP_DELAY - 1;

  // ==========================================================================
  // Bounds of the specification
  // ==========================================================================
  // The wait bound is taken for NUM_CHAN channels, (NUM_CHAN - 1) T in place
  // of 15 T, so that it is exact at the size of the proof. T is T_max.
  logic [BOUND_W-1:0]                trees;
  logic [NUM_BANKS-1:0][BOUND_W-1:0] bank_trees;
  logic [BOUND_W-1:0]                delay_max;
  logic [BOUND_W-1:0]                latency;
  logic [BOUND_W-1:0]                wait_bound;
  logic [BOUND_W-1:0]                engine_time;
  logic [BOUND_W-1:0]                dead_wait;
  logic [BOUND_W-1:0]                dead_queue;
  logic [BOUND_W-1:0]                spacing;
  logic [NUM_CHAN-1:0][BOUND_W-1:0]  latency_min;

  assign trees       = BOUND_W'(tree_max_i);
  assign latency     = BOUND_W'(latency_i);
  assign wait_bound  = BOUND_W'(NUM_CHAN - 1) * trees + ((trees > 2) ? trees - 1 : BOUND_W'(1));
  assign engine_time = trees - 1 + BOUND_W'(ENGINE_DEPTH);
  assign dead_wait   = (wait_bound + 2) >> 1;
  assign dead_queue  = (latency + 15) >> 4;
  assign spacing     = 2 * ((dead_wait > dead_queue) ? dead_wait : dead_queue);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_trees
    assign bank_trees[bank] = BOUND_W'(tree_count_i[bank]);
  end

  always_comb begin
    delay_max = '0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (BOUND_W'(feature_delay_i[ch]) > delay_max) delay_max = BOUND_W'(feature_delay_i[ch]);
    end
  end

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_latency
    assign latency_min[ch] = BOUND_W'(feature_delay_i[ch]) + BOUND_W'(AGE_MAX) + wait_bound +
                             engine_time + BOUND_W'(RELEASE_SETUP);
  end

  // The reachable wait is (NUM_CHAN - 1) T + 1 on odd channels and one edge
  // less on even ones. A pulse held while the engine is free waits past every
  // other channel only when its successor is loaded on the same edge, and the
  // successor of an even channel shares its record bus. For T >= 3 both values
  // are below the specification's W.
  logic [NUM_CHAN-1:0][BOUND_W-1:0]  wait_tight;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_tight
    assign wait_tight[ch] = BOUND_W'(NUM_CHAN - 1) * trees + BOUND_W'(ch % 2);
  end

  // ==========================================================================
  // Strobes
  // ==========================================================================
  logic   [NUM_CHAN-1:0]      strobe;
  class_e [NUM_CHAN-1:0]      strobe_class;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_strobe
    assign strobe[ch] = rel_out_neutron_i[ch] || rel_out_gamma_i[ch] ||
                        rel_out_pileup_i[ch] || rel_out_saturated_i[ch];
    always_comb begin
      strobe_class[ch] = CLASS_GAMMA;
      if (rel_out_neutron_i[ch]) strobe_class[ch] = CLASS_NEUTRON;
      if (rel_out_pileup_i[ch]) strobe_class[ch] = CLASS_PILEUP;
      if (rel_out_saturated_i[ch]) strobe_class[ch] = CLASS_SATURATED;
    end
  end

  // ==========================================================================
  // Record spacing and slot ages
  // ==========================================================================
  logic [NUM_CHAN-1:0][GAP_W-1:0] gap_q;
  logic [NUM_CHAN-1:0][AGE_W-1:0] age_q;
  logic [NUM_CHAN-1:0]            eligible;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '1;
      age_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        if (slot_load_i[ch]) begin
          gap_q[ch] <= GAP_W'(1);
        end else if (gap_q[ch] != '1) begin
          gap_q[ch] <= gap_q[ch] + GAP_W'(1);
        end

        if (slot_load_i[ch]) begin
          age_q[ch] <= '0;
        end else if (slot_valid_i[ch] && age_q[ch] != '1) begin
          age_q[ch] <= age_q[ch] + AGE_W'(1);
        end
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_eligible
    assign eligible[ch] = slot_valid_i[ch];
  end

  // ==========================================================================
  // Previous issue
  // ==========================================================================
  logic                 prev_grant_q;
  logic                 prev_grant_tag_q;
  logic                 prev_valid_q;
  logic                 prev_last_q;
  logic [ TREE_W-1:0]   prev_tree_q;
  logic [CHANNEL_W-1:0] prev_channel_q;
  logic [STAMP_W-1:0]   prev_stamp_q;
  logic                 prev_tag_q;
  logic                 prev_bank_q;
  logic                 grant_tag;
  logic [BOUND_W-1:0]   issue_trees;
  logic [BOUND_W-1:0]   prev_trees;

  always_comb begin
    grant_tag = 1'b0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (slot_grant_i[ch]) grant_tag = slot_tag_i[ch];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_grant_q <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_last_q  <= 1'b0;
    end else begin
      prev_grant_q <= |slot_grant_i;
      prev_valid_q <= arb_tree_issue_i.valid;
      prev_last_q  <= arb_tree_issue_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_grant_tag_q <= grant_tag;
    prev_tree_q      <= arb_tree_issue_i.tree;
    prev_channel_q   <= arb_tree_issue_i.pulse.channel;
    prev_stamp_q     <= arb_tree_issue_i.pulse.stamp;
    prev_tag_q       <= arb_tree_issue_i.pulse.seq[0];
    prev_bank_q      <= arb_tree_issue_i.bank;
  end

  assign issue_trees = bank_trees[arb_tree_issue_i.bank];
  assign prev_trees  = bank_trees[prev_bank_q];

  // ==========================================================================
  // Bank reference
  // ==========================================================================
  // The bank of a pulse follows from its trigger edge n_t and the last swap
  // edge e_s alone. since_swap counts the edges from e_s and saturates, and a
  // record held now with the stamp s has n_t >= e_s when cycle - s is at most
  // since_swap. stamp_bank applies the rule of bank_state_t to the same
  // record, and ap_stamp_rule proves the two equal.
  logic                 bank_new_q;
  logic [  STAMP_W-1:0] since_swap_q;
  logic                 bank_new;
  logic [  STAMP_W-1:0] since_swap;
  logic [NUM_CHAN/2-1:0] record_bank;
  logic [NUM_CHAN/2-1:0] stamp_bank;

  assign bank_new   = swap_edge_i ? !bank_new_q : bank_new_q;
  assign since_swap = swap_edge_i ? '0 : since_swap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_new_q   <= 1'b0;
      since_swap_q <= '1;
    end else begin
      bank_new_q   <= bank_new;
      since_swap_q <= since_swap + STAMP_W'(since_swap != '1);
    end
  end

  for (genvar pair = 0; pair < NUM_CHAN / 2; pair++) begin : g_record_bank
    logic [STAMP_W-1:0] distance;
    logic [STAMP_W-1:0] lead;

    assign distance          = cycle_i - feat_arb_record_i[pair].pulse.stamp;
    assign lead              = feat_arb_record_i[pair].pulse.stamp - bank_state_i.swap_stamp;
    assign record_bank[pair] = distance <= since_swap ? bank_new : !bank_new;
    assign stamp_bank[pair]  = bank_state_i.draining && lead >= HALF ? !bank_state_i.active :
                                                                       bank_state_i.active;
  end

  // ==========================================================================
  // Release order
  // ==========================================================================
  logic [NUM_CHAN-1:0][STAMP_W-1:0] tail_time_q;
  logic [NUM_CHAN-1:0][STAMP_W-1:0] push_step;
  logic [NUM_CHAN-1:0][STAMP_W-1:0] head_lead;

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (queue_push_i[ch]) tail_time_q[ch] <= release_time_i;
    end
  end

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_order
    assign push_step[ch] = release_time_i - tail_time_q[ch];
    assign head_lead[ch] = queue_head_time_i[ch] - cycle_i - STAMP_W'(1);
  end

  // ==========================================================================
  // Watched pulse
  // ==========================================================================
  // One pulse, picked by its tag, is followed from its slot to its strobe.
  // flight counts the pulses of the watched channel that are held and not yet
  // released. ahead counts those held before the watched pulse, so the next
  // strobe with ahead at zero is its own. The watch is armed again after it.
  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_HELD,
    WATCH_ENGINE,
    WATCH_QUEUED
  } watch_e;

  watch_e               watch_q;
  logic [  STAMP_W-1:0] watch_stamp_q;
  logic [  STAMP_W-1:0] watch_hold_q;
  logic [  STAMP_W-1:0] watch_issue_q;
  class_e               watch_class_q;
  logic                 watch_bank_q;
  logic [  BOUND_W-1:0] watch_trees;
  logic [  BOUND_W-1:0] watch_engine_time;
  logic [  AHEAD_W-1:0] ahead_q;
  logic [  AHEAD_W-1:0] flight_q;
  logic                 watch_pending;
  logic                 watch_load;
  logic                 watch_pick;
  logic                 watch_issue;
  logic                 watch_decision;
  logic                 watch_strobe;
  logic                 watch_release_edge;
  logic [  STAMP_W-1:0] watch_release_time;
  logic [  STAMP_W-1:0] watch_lead;
  logic [  STAMP_W-1:0] watch_held_for;
  logic [  STAMP_W-1:0] watch_issued_for;
  logic                 tag_load;

  assign watch_pending      = watch_q inside {WATCH_HELD, WATCH_ENGINE, WATCH_QUEUED};
  assign watch_load         = slot_load_i[watch_channel_i];
  assign watch_issue        = arb_tree_issue_i.valid && arb_tree_issue_i.first &&
                              arb_tree_issue_i.pulse.seq[0];
  assign watch_decision     = tree_rel_decision_i.valid && tree_rel_decision_i.pulse.seq[0];
  assign watch_strobe       = strobe[watch_channel_i];
  assign watch_release_time = watch_stamp_q + STAMP_W'(latency_i);
  assign watch_release_edge = cycle_i == watch_release_time;
  assign watch_lead         = watch_release_time - cycle_i;
  assign watch_held_for     = cycle_i - watch_hold_q;
  assign watch_issued_for   = cycle_i - watch_issue_q;
  assign watch_trees        = bank_trees[watch_bank_q];
  assign watch_engine_time  = watch_trees - 1 + BOUND_W'(ENGINE_DEPTH);

  always_comb begin
    tag_load = 1'b0;
    for (int pair = 0; pair < NUM_CHAN / 2; pair++) begin
      if (feat_arb_record_i[pair].valid && feat_arb_record_i[pair].pulse.seq[0]) tag_load = 1'b1;
    end
  end

  assign watch_pick   = watch_q == WATCH_IDLE && tag_load;
  assign watch_idle_o = watch_q == WATCH_IDLE;

  logic [STAMP_W-1:0] watch_record_stamp;
  logic               watch_record_bank;

  always_comb begin
    watch_record_stamp = '0;
    watch_record_bank  = 1'b0;
    for (int pair = 0; pair < NUM_CHAN / 2; pair++) begin
      if (feat_arb_record_i[pair].valid && feat_arb_record_i[pair].pulse.seq[0]) begin
        watch_record_stamp = feat_arb_record_i[pair].pulse.stamp;
        watch_record_bank  = stamp_bank[pair];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q  <= WATCH_IDLE;
      ahead_q  <= '0;
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + AHEAD_W'(watch_load) - AHEAD_W'(watch_strobe);
      unique case (watch_q)
        WATCH_IDLE: begin
          if (watch_pick) watch_q <= WATCH_HELD;
          ahead_q <= flight_q - AHEAD_W'(watch_strobe);
        end
        WATCH_HELD: begin
          if (watch_issue) watch_q <= WATCH_ENGINE;
          ahead_q <= ahead_q - AHEAD_W'(watch_strobe && ahead_q != '0);
        end
        WATCH_ENGINE: begin
          if (watch_decision) watch_q <= WATCH_QUEUED;
          ahead_q <= ahead_q - AHEAD_W'(watch_strobe && ahead_q != '0);
        end
        default: begin
          if (watch_strobe && ahead_q == '0) watch_q <= WATCH_IDLE;
          ahead_q <= ahead_q - AHEAD_W'(watch_strobe && ahead_q != '0);
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_pick) begin
      watch_stamp_q <= watch_record_stamp;
      watch_bank_q  <= watch_record_bank;
      watch_hold_q  <= cycle_i;
    end
    if (watch_q == WATCH_HELD && watch_issue) begin
      watch_issue_q <= cycle_i;
    end
    if (watch_q == WATCH_ENGINE && watch_decision) begin
      watch_class_q <= tree_rel_decision_i.class_id;
    end
  end

  // ==========================================================================
  // Round-robin choice and tagged slots
  // ==========================================================================
  logic [CHAN_W-1:0] rr_pick;
  logic              rr_found;

  always_comb begin
    rr_pick  = '0;
    rr_found = 1'b0;
    for (int step = NUM_CHAN; step >= 1; step--) begin
      if (slot_valid_i[CHAN_W'(last_channel_i + CHAN_W'(step))]) begin
        rr_pick  = CHAN_W'(last_channel_i + CHAN_W'(step));
        rr_found = 1'b1;
      end
    end
  end

  logic [NUM_CHAN-1:0] tagged_slot;

  assign tagged_slot = slot_valid_i & slot_tag_i;

  // ==========================================================================
  // Cover conditions
  // ==========================================================================
  logic [NUM_CHAN-1:0] grant_at_bound;
  logic [NUM_CHAN-1:0] grant_at_tight;
  logic                back_to_back;
  logic                watch_done;
  logic                watch_behind;
  logic                queue_two;
  logic                watch_wrap;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_at_bound
    assign grant_at_bound[ch] = slot_grant_i[ch] && BOUND_W'(age_q[ch]) + 1 == wait_bound;
    assign grant_at_tight[ch] = slot_grant_i[ch] && BOUND_W'(age_q[ch]) + 1 == wait_tight[ch];
  end

  assign back_to_back = |slot_grant_i && arb_tree_issue_i.valid && arb_tree_issue_i.last;
  assign watch_done   = watch_q == WATCH_QUEUED && watch_strobe && ahead_q == '0;
  assign watch_behind = watch_q == WATCH_QUEUED && watch_strobe && ahead_q != '0;
  assign queue_two    = queue_push_i[watch_channel_i] && queue_head_valid_i[watch_channel_i];
  assign watch_wrap   = watch_q == WATCH_QUEUED && cycle_i == '0;

  logic bank_mixed;
  logic bank_back_to_back;
  logic bank_hold_old;
  logic bank_hold_new;
  logic bank_swap_back;
  logic bank_unused;

  always_comb begin
    bank_hold_old = 1'b0;
    bank_hold_new = 1'b0;
    for (int pair = 0; pair < NUM_CHAN / 2; pair++) begin
      if (feat_arb_record_i[pair].valid && bank_state_i.draining) begin
        if (record_bank[pair] == bank_state_i.active) bank_hold_new = 1'b1;
        else bank_hold_old = 1'b1;
      end
    end
  end

  assign bank_mixed        = arb_tree_issue_i.valid &&
                             (engine_valid_i & (engine_bank_i ^ {ENGINE_DEPTH{arb_tree_issue_i.bank}})) != '0;
  assign bank_back_to_back = arb_tree_issue_i.valid && arb_tree_issue_i.first && prev_valid_q &&
                             prev_last_q && issue_trees != prev_trees;
  assign bank_swap_back    = swap_edge_i && bank_new_q;
  assign bank_unused       = !arb_tree_issue_i.valid || arb_tree_issue_i.bank == bank_state_i.active ||
                             bank_state_i.draining;

`ifdef FORMAL
  // ==========================================================================
  // Proof environment
  // ==========================================================================
  // Reset is asserted in the first cycle only. Configuration is stable.
  logic first_q = 1'b1;

  logic [TREE_COUNT_W-1:0]                tree_max_q;
  logic [   NUM_BANKS-1:0][TREE_COUNT_W-1:0] tree_count_q;
  logic [   LATENCY_W-1:0]                latency_q;
  logic [    NUM_CHAN-1:0][LATENCY_W-1:0] feature_delay_q;
  logic [     STAMP_W-1:0]                cycle_start_q;
  logic [      CHAN_W-1:0]                watch_channel_q;

  always_ff @(posedge clk_i) begin
    first_q         <= 1'b0;
    tree_max_q      <= tree_max_i;
    tree_count_q    <= tree_count_i;
    latency_q       <= latency_i;
    feature_delay_q <= feature_delay_i;
    cycle_start_q   <= cycle_start_i;
    watch_channel_q <= watch_channel_i;
  end

  always_comb begin
    assume (rst_ni == !first_q);
    if (!first_q) begin
      assume (tree_max_i == tree_max_q);
      assume (tree_count_i == tree_count_q);
      assume (latency_i == latency_q);
      assume (feature_delay_i == feature_delay_q);
      assume (cycle_start_i == cycle_start_q);
      assume (watch_channel_i == watch_channel_q);
    end
`ifndef FIXED_LATENCY
    assume (trees >= 1 && trees <= BOUND_W'(TREE_LIMIT));
`endif
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      assume (bank_trees[bank] >= 1 && bank_trees[bank] <= trees);
    end
`ifdef LATENCY_SLACK
    // Bounded runs fix F(ch) and L, so that a release falls inside the depth
    // and the solver is not left to bound free sums
    assume (latency == latency_min[0] + BOUND_W'(`LATENCY_SLACK));
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      assume (feature_delay_i[ch] == LATENCY_W'(DELAY_MIN));
    end
`endif
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
`ifndef FIXED_LATENCY
      assume (latency >= latency_min[ch]);
      assume (feature_delay_i[ch] >= LATENCY_W'(DELAY_MIN));
`endif
      if (slot_load_i[ch]) assume (BOUND_W'(gap_q[ch]) >= spacing);
    end
    for (int pair = 0; pair < NUM_CHAN / 2; pair++) begin
`ifdef COVER_FOCUS
      // A cover of two pulses on one channel needs no other records, and a
      // state reached with fewer records is reached in the full environment
      if (feat_arb_record_i[pair].valid) begin
        assume (feat_arb_record_i[pair].pulse.channel == CHANNEL_W'(watch_channel_i));
      end
`endif
      if (!rst_ni) assume (!feat_arb_record_i[pair].valid);
      if (feat_arb_record_i[pair].pulse.seq[0]) begin
        assume (feat_arb_record_i[pair].valid);
        assume (watch_q == WATCH_IDLE);
        assume (feat_arb_record_i[pair].pulse.channel == CHANNEL_W'(watch_channel_i));
      end
    end
  end

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  // Each is one boolean, sampled at every clock edge out of reset

`ifdef FIXED_LATENCY
  // Fixed settings are asserted rather than assumed, so that a wrong constant
  // fails the run instead of leaving it vacuous
  ap_fixed_setting :
  assert property (@(posedge clk_i) !rst_ni ||
                   (trees >= 1 && trees <= BOUND_W'(TREE_LIMIT) && latency == latency_min[0] &&
                    bank_trees[0] >= 1 && bank_trees[0] <= trees &&
                    bank_trees[1] >= 1 && bank_trees[1] <= trees));
`endif

`ifndef SKIP_ARB
  // Wait bound and work conservation
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_wait_proof
    ap_wait_bound :
    assert property (@(posedge clk_i) !rst_ni || !slot_valid_i[ch] ||
                     BOUND_W'(age_q[ch]) + (slot_grant_i[ch] ? 1 : 2) <= wait_bound);
    ap_grant_eligible :
    assert property (@(posedge clk_i) !rst_ni || !slot_grant_i[ch] || eligible[ch]);
    ap_slot_free :
    assert property (@(posedge clk_i) !rst_ni || !slot_load_i[ch] || !slot_valid_i[ch]);
    ap_wait_tight :
    assert property (@(posedge clk_i) !rst_ni || !slot_valid_i[ch] ||
                     BOUND_W'(age_q[ch]) + (slot_grant_i[ch] ? 1 : 2) <= wait_tight[ch]);
  end

  ap_no_bubble :
  assert property (@(posedge clk_i) !rst_ni || !(engine_free_i && |eligible) || |slot_grant_i);

  // Grants and turns
  ap_one_grant :
  assert property (@(posedge clk_i) !rst_ni || (slot_grant_i & (slot_grant_i - 1)) == '0);
  ap_grant_issues :
  assert property (@(posedge clk_i) !rst_ni || !prev_grant_q ||
                   (arb_tree_issue_i.valid && arb_tree_issue_i.first &&
                    arb_tree_issue_i.tree == '0 && arb_tree_issue_i.pulse.seq[0] == prev_grant_tag_q));
  ap_first_from_grant :
  assert property (@(posedge clk_i) !rst_ni ||
                   !(arb_tree_issue_i.valid && arb_tree_issue_i.first) || prev_grant_q);
  ap_last_at_count :
  assert property (@(posedge clk_i) !rst_ni || !arb_tree_issue_i.valid ||
                   arb_tree_issue_i.last == (BOUND_W'(arb_tree_issue_i.tree) == issue_trees - 1));
  ap_turn_continues :
  assert property (@(posedge clk_i) !rst_ni || !prev_valid_q || prev_last_q ||
                   (arb_tree_issue_i.valid && !arb_tree_issue_i.first &&
                    arb_tree_issue_i.tree == prev_tree_q + TREE_W'(1) &&
                    arb_tree_issue_i.pulse.channel == prev_channel_q &&
                    arb_tree_issue_i.pulse.stamp == prev_stamp_q &&
                    arb_tree_issue_i.pulse.seq[0] == prev_tag_q &&
                    arb_tree_issue_i.bank == prev_bank_q));
  ap_turn_starts :
  assert property (@(posedge clk_i) !rst_ni || !arb_tree_issue_i.valid ||
                   arb_tree_issue_i.first || (prev_valid_q && !prev_last_q));

  // Watched pulse from slot to strobe
  ap_watch_held :
  assert property (@(posedge clk_i) !rst_ni || watch_q != WATCH_HELD ||
                   (slot_valid_i[watch_channel_i] && slot_tag_i[watch_channel_i]) || watch_issue);
  ap_watch_issue :
  assert property (@(posedge clk_i) !rst_ni || !watch_issue ||
                   (watch_q == WATCH_HELD &&
                    arb_tree_issue_i.pulse.channel == CHANNEL_W'(watch_channel_i) &&
                    arb_tree_issue_i.pulse.stamp == watch_stamp_q));
  ap_watch_bank :
  assert property (@(posedge clk_i) !rst_ni || !watch_issue || arb_tree_issue_i.bank == watch_bank_q);
  ap_watch_wait :
  assert property (@(posedge clk_i) !rst_ni || watch_q != WATCH_HELD ||
                   BOUND_W'(watch_held_for) <= wait_bound + 1);
  ap_watch_engine :
  assert property (@(posedge clk_i) !rst_ni || watch_q != WATCH_ENGINE ||
                   BOUND_W'(watch_issued_for) <= watch_engine_time);
  ap_watch_decision :
  assert property (@(posedge clk_i) !rst_ni || !watch_decision ||
                   (watch_q == WATCH_ENGINE &&
                    tree_rel_decision_i.pulse.channel == CHANNEL_W'(watch_channel_i) &&
                    tree_rel_decision_i.pulse.stamp == watch_stamp_q &&
                    tree_rel_decision_i.bank == watch_bank_q &&
                    BOUND_W'(watch_issued_for) == watch_engine_time));
`endif

`ifndef SKIP_RELEASE
  ap_no_phantom :
  assert property (@(posedge clk_i) !rst_ni || !watch_strobe || flight_q != '0);
  ap_watch_strobe :
  assert property (@(posedge clk_i) !rst_ni || !(watch_pending && watch_strobe && ahead_q == '0) ||
                   (watch_q == WATCH_QUEUED && watch_release_edge &&
                    strobe_class[watch_channel_i] == watch_class_q));
  ap_watch_release :
  assert property (@(posedge clk_i) !rst_ni || !watch_pending || !watch_release_edge ||
                   (watch_q == WATCH_QUEUED && watch_strobe && ahead_q == '0 &&
                    strobe_class[watch_channel_i] == watch_class_q));

  // Release queues
  ap_never_late :
  assert property (@(posedge clk_i) !rst_ni || !(tree_rel_decision_i.valid && late_i));
  ap_late_flag :
  assert property (@(posedge clk_i) !rst_ni || !rel_regs_late_i);

  // A bank is reloaded only while standby, so no tree may read one
  ap_standby_unused :
  assert property (@(posedge clk_i) !rst_ni || bank_unused);
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_queue_proof
    ap_no_overflow :
    assert property (@(posedge clk_i) !rst_ni || !queue_push_i[ch] || queue_ready_i[ch]);
    ap_in_order :
    assert property (@(posedge clk_i) !rst_ni || !(queue_push_i[ch] && queue_head_valid_i[ch]) ||
                     (push_step[ch] != '0 && push_step[ch] < HALF));
    ap_head_ahead :
    assert property (@(posedge clk_i) !rst_ni || !queue_head_valid_i[ch] || head_lead[ch] < HALF);
  end

`endif

`ifndef SKIP_ARB
  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  // These hold in every reachable state and keep k-induction from starting
  // in states that reset cannot reach
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_gap_age
    ah_gap_age :
    assert property (@(posedge clk_i) !rst_ni || !slot_valid_i[ch] ||
                     BOUND_W'(gap_q[ch]) == BOUND_W'(age_q[ch]) + 1);
  end

  ah_issue_tree :
  assert property (@(posedge clk_i) !rst_ni || !arb_tree_issue_i.valid ||
                   BOUND_W'(arb_tree_issue_i.tree) < issue_trees);
  ah_issue_idle :
  assert property (@(posedge clk_i) !rst_ni || arb_tree_issue_i.valid ||
                   (!arb_tree_issue_i.first && !arb_tree_issue_i.last));
  ah_decision_valid :
  assert property (@(posedge clk_i) !rst_ni || decision_valid_i == rr_found);
  ah_decision_channel :
  assert property (@(posedge clk_i) !rst_ni || !decision_valid_i || decision_channel_i == rr_pick);
  ah_watch_age :
  assert property (@(posedge clk_i) !rst_ni || watch_q != WATCH_HELD || watch_issue ||
                   BOUND_W'(watch_held_for) == BOUND_W'(age_q[watch_channel_i]) + 1);
  ah_tag_idle :
  assert property (@(posedge clk_i) !rst_ni || watch_q != WATCH_IDLE ||
                   (tagged_slot == '0 && !(arb_tree_issue_i.valid && arb_tree_issue_i.pulse.seq[0])));
  ah_tag_slot :
  assert property (@(posedge clk_i) !rst_ni || watch_q == WATCH_HELD || tagged_slot == '0);
  ah_tag_held :
  assert property (@(posedge clk_i) !rst_ni || watch_q != WATCH_HELD ||
                   (tagged_slot & ~(NUM_CHAN'(1) << watch_channel_i)) == '0);
  ah_tag_issue :
  assert property (@(posedge clk_i) !rst_ni || !(arb_tree_issue_i.valid && arb_tree_issue_i.pulse.seq[0]) ||
                   watch_q == WATCH_ENGINE || watch_issue);
  for (genvar stage = 0; stage < ENGINE_DEPTH; stage++) begin : g_line
    ah_watch_token :
    assert property (@(posedge clk_i) !rst_ni || !(engine_valid_i[stage] && engine_tag_i[stage]) ||
                     (engine_channel_i[stage] == CHANNEL_W'(watch_channel_i) &&
                      engine_stamp_i[stage] == watch_stamp_q &&
                      engine_bank_i[stage] == watch_bank_q));
    ah_watch_line :
    assert property (@(posedge clk_i) !rst_ni ||
                     (engine_valid_i[stage] && engine_tag_i[stage]) ==
                     (watch_q == WATCH_ENGINE &&
                      BOUND_W'(watch_issued_for) == watch_trees + BOUND_W'(stage)));
  end

  ah_watch_turn :
  assert property (@(posedge clk_i) !rst_ni || watch_q != WATCH_ENGINE ||
                   BOUND_W'(watch_issued_for) >= watch_trees ||
                   (arb_tree_issue_i.valid && arb_tree_issue_i.pulse.seq[0] &&
                    arb_tree_issue_i.bank == watch_bank_q &&
                    BOUND_W'(arb_tree_issue_i.tree) == BOUND_W'(watch_issued_for)));


`endif

`ifndef SKIP_SWAP
  // ==========================================================================
  // Bank choice
  // ==========================================================================
  // The stamp rule gives every record the bank of its trigger edge. The
  // assertions below it tie the reference to the swap pipeline.
  for (genvar pair = 0; pair < NUM_CHAN / 2; pair++) begin : g_stamp_rule
    ap_stamp_rule :
    assert property (@(posedge clk_i) !rst_ni || !feat_arb_record_i[pair].valid ||
                     stamp_bank[pair] == record_bank[pair]);
  end

  ah_swap_bank :
  assert property (@(posedge clk_i) !rst_ni ||
                   bank_new_q == (bank_state_i.active ^ (swap_stage_i != '0)));
  ah_swap_stage :
  assert property (@(posedge clk_i) !rst_ni || swap_stage_i == '0 ||
                   ((swap_stage_i & (swap_stage_i - 1'b1)) == '0 && !bank_state_i.draining &&
                    BOUND_W'(since_swap_q) == BOUND_W'(swap_stage_i[1]) + 1));
  ah_swap_drain :
  assert property (@(posedge clk_i) !rst_ni || !bank_state_i.draining ||
                   (BOUND_W'(since_swap_q) + BOUND_W'(drain_count_i) == latency + BOUND_W'(SWAP_DELAY) &&
                    drain_count_i != '0 && bank_state_i.swap_stamp == cycle_i - since_swap_q));
  ah_swap_settled :
  assert property (@(posedge clk_i) !rst_ni || bank_state_i.draining || swap_stage_i != '0 ||
                   BOUND_W'(since_swap_q) >= delay_max + BOUND_W'(AGE_MAX));
`endif

  // ==========================================================================
  // Reachability
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_cover
    cp_grant_at_bound :
    cover property (@(posedge clk_i) rst_ni && grant_at_bound[ch]);
    cp_release :
    cover property (@(posedge clk_i) rst_ni && strobe[ch]);
    cp_grant_at_tight :
    cover property (@(posedge clk_i) rst_ni && trees == 3 && grant_at_tight[ch]);
  end

  cp_grant_at_bound_three :
  cover property (@(posedge clk_i) rst_ni && trees == 3 && |grant_at_bound);
  cp_back_to_back :
  cover property (@(posedge clk_i) rst_ni && back_to_back);
  cp_same_edge :
  cover property (@(posedge clk_i) rst_ni && strobe[0] && strobe[3]);
  cp_watch_done :
  cover property (@(posedge clk_i) rst_ni && watch_done);
  cp_watch_behind :
  cover property (@(posedge clk_i) rst_ni && watch_behind);
  cp_queue_two :
  cover property (@(posedge clk_i) rst_ni && queue_two);
  cp_wrap :
  cover property (@(posedge clk_i) rst_ni && watch_wrap);
  cp_bank_mixed :
  cover property (@(posedge clk_i) rst_ni && bank_mixed);
  cp_bank_back_to_back :
  cover property (@(posedge clk_i) rst_ni && bank_back_to_back);
  cp_bank_hold_old :
  cover property (@(posedge clk_i) rst_ni && bank_hold_old);
  cp_bank_hold_new :
  cover property (@(posedge clk_i) rst_ni && bank_hold_new);
  cp_bank_drain_end :
  cover property (@(posedge clk_i) rst_ni && drain_end_i);
  cp_bank_swap_back :
  cover property (@(posedge clk_i) rst_ni && bank_swap_back);

`else
  // ==========================================================================
  // Simulation environment
  // ==========================================================================
  // The testbench must keep to the proof environment, so it is checked here
  am_config_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    $stable({tree_max_i, tree_count_i, latency_i, feature_delay_i, cycle_start_i, watch_channel_i}));

  am_tree_max :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    trees >= 1 && trees <= BOUND_W'(MAX_TREES));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_environment
    am_tree_count :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
      bank_trees[bank] >= 1 && bank_trees[bank] <= trees);
  end

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_environment
    am_latency :
    assume property (@(posedge clk_i) disable iff (!rst_ni) latency >= latency_min[ch]);

    am_feature_delay :
    assume property (@(posedge clk_i) disable iff (!rst_ni) feature_delay_i[ch] >= LATENCY_W'(DELAY_MIN));

    am_spacing :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
      slot_load_i[ch] |-> BOUND_W'(gap_q[ch]) >= spacing);
  end

  for (genvar pair = 0; pair < NUM_CHAN / 2; pair++) begin : g_tag
    am_tag :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
      feat_arb_record_i[pair].pulse.seq[0] |->
        feat_arb_record_i[pair].valid && watch_q == WATCH_IDLE &&
        feat_arb_record_i[pair].pulse.channel == CHANNEL_W'(watch_channel_i));
  end

  // ==========================================================================
  // Simulation properties
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_wait_sim
    as_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_i[ch] |-> BOUND_W'(age_q[ch]) + (slot_grant_i[ch] ? 1 : 2) <= wait_bound);

    as_grant_eligible :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_grant_i[ch] |-> eligible[ch]);

    as_slot_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_load_i[ch] |-> !slot_valid_i[ch]);

    as_wait_tight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_i[ch] |-> BOUND_W'(age_q[ch]) + (slot_grant_i[ch] ? 1 : 2) <= wait_tight[ch]);
  end

  as_no_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_free_i && |eligible |-> |slot_grant_i);

  as_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot_grant_i));

  as_grant_issues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |slot_grant_i |=> arb_tree_issue_i.valid && arb_tree_issue_i.first &&
      arb_tree_issue_i.tree == '0 && arb_tree_issue_i.pulse.seq[0] == $past(grant_tag));

  as_first_from_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_i.valid && arb_tree_issue_i.first |-> $past(|slot_grant_i));

  as_last_at_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_i.valid |-> arb_tree_issue_i.last == (BOUND_W'(arb_tree_issue_i.tree) == issue_trees - 1));

  as_turn_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_i.valid && !arb_tree_issue_i.last |=>
      arb_tree_issue_i.valid && !arb_tree_issue_i.first &&
      arb_tree_issue_i.tree == $past(arb_tree_issue_i.tree) + TREE_W'(1) &&
      $stable(arb_tree_issue_i.pulse.channel) && $stable(arb_tree_issue_i.pulse.stamp) &&
      $stable(arb_tree_issue_i.pulse.seq[0]) && $stable(arb_tree_issue_i.bank));

  as_turn_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_i.valid && !arb_tree_issue_i.first |->
      $past(arb_tree_issue_i.valid && !arb_tree_issue_i.last));

  as_watch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_q == WATCH_HELD |->
      (slot_valid_i[watch_channel_i] && slot_tag_i[watch_channel_i]) || watch_issue);

  as_watch_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_issue |-> watch_q == WATCH_HELD &&
      arb_tree_issue_i.pulse.channel == CHANNEL_W'(watch_channel_i) &&
      arb_tree_issue_i.pulse.stamp == watch_stamp_q);

  as_watch_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_issue |-> arb_tree_issue_i.bank == watch_bank_q);

  as_watch_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_q == WATCH_HELD |-> BOUND_W'(watch_held_for) <= wait_bound + 1);

  as_watch_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_q == WATCH_ENGINE |-> BOUND_W'(watch_issued_for) <= watch_engine_time);

  as_watch_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_decision |-> watch_q == WATCH_ENGINE &&
      tree_rel_decision_i.pulse.channel == CHANNEL_W'(watch_channel_i) &&
      tree_rel_decision_i.pulse.stamp == watch_stamp_q &&
      tree_rel_decision_i.bank == watch_bank_q &&
      BOUND_W'(watch_issued_for) == watch_engine_time);

  as_no_phantom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_strobe |-> flight_q != '0);

  as_watch_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_pending && watch_strobe && ahead_q == '0 |->
      watch_q == WATCH_QUEUED && watch_release_edge &&
      strobe_class[watch_channel_i] == watch_class_q);

  as_watch_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_pending && watch_release_edge |->
      watch_q == WATCH_QUEUED && watch_strobe && ahead_q == '0 &&
      strobe_class[watch_channel_i] == watch_class_q);

  as_never_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tree_rel_decision_i.valid |-> !late_i);

  as_late_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rel_regs_late_i);

  as_standby_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_unused);

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_queue_sim
    as_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push_i[ch] |-> queue_ready_i[ch]);

    as_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_push_i[ch] && queue_head_valid_i[ch] |-> push_step[ch] != '0 && push_step[ch] < HALF);

    as_head_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_head_valid_i[ch] |-> head_lead[ch] < HALF);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_gap_age_sim
    as_gap_age :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_i[ch] |-> BOUND_W'(gap_q[ch]) == BOUND_W'(age_q[ch]) + 1);
  end

  as_issue_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_i.valid |-> BOUND_W'(arb_tree_issue_i.tree) < issue_trees);

  as_issue_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !arb_tree_issue_i.valid |-> !arb_tree_issue_i.first && !arb_tree_issue_i.last);

  as_decision_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision_valid_i == rr_found);

  as_decision_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid_i |-> decision_channel_i == rr_pick);

  as_watch_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_q == WATCH_HELD && !watch_issue |->
      BOUND_W'(watch_held_for) == BOUND_W'(age_q[watch_channel_i]) + 1);

  as_tag_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_q == WATCH_IDLE |->
      tagged_slot == '0 && !(arb_tree_issue_i.valid && arb_tree_issue_i.pulse.seq[0]));

  as_tag_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_q != WATCH_HELD |-> tagged_slot == '0);

  as_tag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_q == WATCH_HELD |-> (tagged_slot & ~(NUM_CHAN'(1) << watch_channel_i)) == '0);

  as_tag_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_i.valid && arb_tree_issue_i.pulse.seq[0] |->
      watch_q == WATCH_ENGINE || watch_issue);

  for (genvar stage = 0; stage < ENGINE_DEPTH; stage++) begin : g_line_sim
    as_watch_token :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      engine_valid_i[stage] && engine_tag_i[stage] |->
        engine_channel_i[stage] == CHANNEL_W'(watch_channel_i) &&
        engine_stamp_i[stage] == watch_stamp_q && engine_bank_i[stage] == watch_bank_q);

    as_watch_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (engine_valid_i[stage] && engine_tag_i[stage]) ==
        (watch_q == WATCH_ENGINE && BOUND_W'(watch_issued_for) == watch_trees + BOUND_W'(stage)));
  end

  as_watch_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_q == WATCH_ENGINE && BOUND_W'(watch_issued_for) < watch_trees |->
      arb_tree_issue_i.valid && arb_tree_issue_i.pulse.seq[0] &&
      arb_tree_issue_i.bank == watch_bank_q &&
      BOUND_W'(arb_tree_issue_i.tree) == BOUND_W'(watch_issued_for));

  for (genvar pair = 0; pair < NUM_CHAN / 2; pair++) begin : g_stamp_rule_sim
    as_stamp_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      feat_arb_record_i[pair].valid |-> stamp_bank[pair] == record_bank[pair]);
  end

  as_swap_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_new_q == (bank_state_i.active ^ (swap_stage_i != '0)));

  as_swap_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    swap_stage_i != '0 |-> $onehot(swap_stage_i) && !bank_state_i.draining &&
      BOUND_W'(since_swap_q) == BOUND_W'(swap_stage_i[1]) + 1);

  as_swap_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_state_i.draining |->
      BOUND_W'(since_swap_q) + BOUND_W'(drain_count_i) == latency + BOUND_W'(SWAP_DELAY) &&
      drain_count_i != '0 && bank_state_i.swap_stamp == cycle_i - since_swap_q);

  as_swap_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !bank_state_i.draining && swap_stage_i == '0 |->
      BOUND_W'(since_swap_q) >= delay_max + BOUND_W'(AGE_MAX));

  // ==========================================================================
  // Reachability
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_cover_sim
    cs_grant_at_bound :
    cover property (@(posedge clk_i) disable iff (!rst_ni) grant_at_bound[ch]);

    cs_grant_at_tight :
    cover property (@(posedge clk_i) disable iff (!rst_ni) grant_at_tight[ch]);

    cs_release :
    cover property (@(posedge clk_i) disable iff (!rst_ni) strobe[ch]);
  end

  cs_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back);

  cs_same_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) strobe[0] && strobe[3]);

  cs_watch_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_done);

  cs_watch_behind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_behind);

  cs_queue_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queue_two);

  cs_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_wrap);

  cs_bank_mixed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_mixed);

  cs_bank_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_back_to_back);

  cs_bank_hold_old :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_hold_old);

  cs_bank_hold_new :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_hold_new);

  cs_bank_drain_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_end_i);

  cs_bank_swap_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_swap_back);

  // ==========================================================================
  // Cover hit counts
  // ==========================================================================
  // The testbench reads these counts, since neither simulator reports cover
  // hits in the log
  int unsigned hits_at_bound[NUM_CHAN];
  int unsigned hits_at_bound_three;
  int unsigned hits_at_tight[NUM_CHAN];
  int unsigned hits_at_tight_three[NUM_CHAN];
  int unsigned hits_release[NUM_CHAN];
  int unsigned hits_back_to_back;
  int unsigned hits_same_edge;
  int unsigned hits_watch_done;
  int unsigned hits_watch_behind;
  int unsigned hits_queue_two;
  int unsigned hits_wrap;
  int unsigned hits_bank_mixed;
  int unsigned hits_bank_back_to_back;
  int unsigned hits_bank_hold_old;
  int unsigned hits_bank_hold_new;
  int unsigned hits_bank_drain_end;
  int unsigned hits_bank_swap_back;

  initial begin
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      hits_at_bound[ch]       = 0;
      hits_at_tight[ch]       = 0;
      hits_at_tight_three[ch] = 0;
      hits_release[ch]        = 0;
    end
    hits_at_bound_three = 0;
    hits_back_to_back   = 0;
    hits_same_edge      = 0;
    hits_watch_done     = 0;
    hits_watch_behind   = 0;
    hits_queue_two      = 0;
    hits_wrap           = 0;
    hits_bank_mixed        = 0;
    hits_bank_back_to_back = 0;
    hits_bank_hold_old     = 0;
    hits_bank_hold_new     = 0;
    hits_bank_drain_end    = 0;
    hits_bank_swap_back    = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        if (grant_at_bound[ch]) hits_at_bound[ch]++;
        if (grant_at_tight[ch]) hits_at_tight[ch]++;
        if (grant_at_tight[ch] && trees == 3) hits_at_tight_three[ch]++;
        if (strobe[ch]) hits_release[ch]++;
      end
      if (trees == 3 && |grant_at_bound) hits_at_bound_three++;
      if (back_to_back) hits_back_to_back++;
      if (strobe[0] && strobe[3]) hits_same_edge++;
      if (watch_done) hits_watch_done++;
      if (watch_behind) hits_watch_behind++;
      if (queue_two) hits_queue_two++;
      if (watch_wrap) hits_wrap++;
      if (bank_mixed) hits_bank_mixed++;
      if (bank_back_to_back) hits_bank_back_to_back++;
      if (bank_hold_old) hits_bank_hold_old++;
      if (bank_hold_new) hits_bank_hold_new++;
      if (drain_end_i) hits_bank_drain_end++;
      if (bank_swap_back) hits_bank_swap_back++;
    end
  end

`endif

endmodule
