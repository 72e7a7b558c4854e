// ============================================================================
// cm_arb.sv : feature holding slots and round-robin tree issue
// ============================================================================

module cm_arb
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS
) (
    input logic clk_i,
    input logic rst_ni,

    input feature_record_t [NUM_CHAN/2-1:0] feat_arb_record_i,
    input global_cfg_t                      regs_arb_global_i,
    input bank_state_t                      regs_arb_bank_i,

    output tree_issue_t  arb_tree_issue_o,
    output engine_stat_t arb_regs_stat_o,
    output logic         arb_regs_busy_o
);

  localparam int unsigned CHAN_W = $clog2(NUM_CHAN);
  localparam int unsigned WAIT_W = $bits(arb_regs_stat_o.wait_cycles);

  // ==========================================================================
  // Engine occupancy
  // ==========================================================================
  logic                issue_valid_q;
  logic                issue_first_q;
  logic                issue_last_q;
  logic   [TREE_W-1:0] issue_tree_q;
  logic                issue_bank_q;
  logic   [TREE_W-1:0] issue_last_tree_q;
  pulse_t              issue_pulse_q;
  logic                engine_free;
  logic                decision_valid_q;
  logic   [CHAN_W-1:0] decision_channel_q;
  logic                grant;

  assign engine_free = !issue_valid_q || issue_last_q;
  assign grant       = engine_free && decision_valid_q;

  // ==========================================================================
  // Bank of a held pulse
  // ==========================================================================
  // While the old bank drains, every held pulse was triggered less than L
  // cycles from the swap edge, so the sign of its stamp's distance from
  // swap_stamp tells old from new within the 13-bit wrap.
  logic [NUM_CHAN/2-1:0] hold_bank;

  for (genvar pair = 0; pair < NUM_CHAN / 2; pair++) begin : g_hold_bank
    logic [STAMP_W-1:0] since_swap;
    logic               before_swap;

    assign since_swap      = feat_arb_record_i[pair].pulse.stamp - regs_arb_bank_i.swap_stamp;
    assign before_swap     = regs_arb_bank_i.draining && since_swap[STAMP_W-1];
    assign hold_bank[pair] = regs_arb_bank_i.active ^ before_swap;
  end

  // ==========================================================================
  // Holding slots
  // ==========================================================================
  logic   [NUM_CHAN-1:0]             slot_load;
  logic   [NUM_CHAN-1:0]             slot_grant;
  logic   [NUM_CHAN-1:0]             slot_valid_q;
  pulse_t [NUM_CHAN-1:0]             slot_pulse_q;
  logic   [NUM_CHAN-1:0]             slot_bank_q;
  logic   [NUM_CHAN-1:0][WAIT_W-1:0] slot_held_q;
  logic   [  WAIT_W-1:0]             cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + WAIT_W'(1);
    end
  end

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_slot
    feature_record_t record;

    assign record         = feat_arb_record_i[ch/2];
    assign slot_load[ch]  = record.valid && record.pulse.channel[0] == 1'(ch % 2);
    assign slot_grant[ch] = grant && decision_channel_q == CHAN_W'(ch);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[ch] <= 1'b0;
      end else if (slot_load[ch] || slot_grant[ch]) begin
        slot_valid_q[ch] <= slot_load[ch];
      end
    end

    always_ff @(posedge clk_i) begin
      if (slot_load[ch]) begin
        slot_pulse_q[ch] <= record.pulse;
        slot_bank_q[ch]  <= hold_bank[ch/2];
        slot_held_q[ch]  <= cycle_q;
      end
    end
  end

  // ==========================================================================
  // Round robin
  // ==========================================================================
  // The choice for edge t+1 is made in the cycle before it, from the slots as
  // they will stand after edge t: the slot granted at t is removed, a slot
  // loaded at t is added and the pointer moves to the granted channel. A pulse
  // held at t can therefore issue at t+1, which keeps the wait within 16 T
  // even at T = 1.
  logic [  CHAN_W-1:0] last_channel_q;
  logic [  CHAN_W-1:0] pointer;
  logic [NUM_CHAN-1:0] request;
  logic [NUM_CHAN-1:0] after_pointer;
  logic [NUM_CHAN-1:0] request_after;
  logic                found_after;
  logic [  CHAN_W-1:0] pick_after;
  logic                found_any;
  logic [  CHAN_W-1:0] pick_any;

  assign pointer = grant ? decision_channel_q : last_channel_q;
  assign request = (slot_valid_q & ~slot_grant) | slot_load;

  assign after_pointer = {NUM_CHAN{1'b1}} << pointer << 1;

  assign request_after = request & after_pointer;

  // Lowest set bit, written as a chain from the top
  always_comb begin
    found_after = 1'b0;
    pick_after  = '0;
    found_any   = 1'b0;
    pick_any    = '0;
    for (int ch = NUM_CHAN - 1; ch >= 0; ch--) begin
      if (request_after[ch]) begin
        found_after = 1'b1;
        pick_after  = CHAN_W'(ch);
      end
      if (request[ch]) begin
        found_any = 1'b1;
        pick_any  = CHAN_W'(ch);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_valid_q   <= 1'b0;
      decision_channel_q <= '0;
    end else begin
      decision_valid_q   <= found_any;
      decision_channel_q <= found_after ? pick_after : pick_any;
    end
  end

  // Channel 0 comes first after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_channel_q <= CHAN_W'(NUM_CHAN - 1);
    end else if (grant) begin
      last_channel_q <= decision_channel_q;
    end
  end

  // ==========================================================================
  // Issue register
  // ==========================================================================
  // The granted pulse's own tree count ends its turn. It is read through the
  // registered channel, so the round robin above keeps its timing.
  logic                    grant_bank;
  logic [TREE_COUNT_W-1:0] grant_trees;
  logic [      TREE_W-1:0] next_tree;
  logic                    next_last;

  assign grant_bank = slot_bank_q[decision_channel_q];
  assign grant_trees = regs_arb_global_i.tree_count[grant_bank];
  assign next_tree = engine_free ? '0 : issue_tree_q + TREE_W'(1);

  assign next_last = grant ? grant_trees == TREE_COUNT_W'(1) :
      !engine_free && next_tree == issue_last_tree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_first_q <= 1'b0;
      issue_last_q  <= 1'b0;
      issue_tree_q  <= '0;
    end else begin
      issue_valid_q <= !engine_free || grant;
      issue_first_q <= grant;
      issue_last_q  <= next_last;
      issue_tree_q  <= next_tree;
    end
  end

  // A slot only ever holds its own channel's records, so the channel comes
  // from the grant and the slots' channel bits are never read
  always_ff @(posedge clk_i) begin
    if (grant) begin
      issue_pulse_q         <= slot_pulse_q[decision_channel_q];
      issue_pulse_q.channel <= CHANNEL_W'(decision_channel_q);
      issue_bank_q          <= grant_bank;
      issue_last_tree_q     <= TREE_W'(grant_trees - TREE_COUNT_W'(1));
    end
  end

  assign arb_tree_issue_o = '{
          valid: issue_valid_q,
          first: issue_first_q,
          last: issue_last_q,
          bank: issue_bank_q,
          tree: issue_tree_q,
          pulse: issue_pulse_q
      };

  // ==========================================================================
  // Statistics
  // ==========================================================================
  logic              stat_grant_q;
  logic [WAIT_W-1:0] stat_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_grant_q <= 1'b0;
    end else begin
      stat_grant_q <= grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      stat_wait_q <= cycle_q - slot_held_q[decision_channel_q];
    end
  end

  assign arb_regs_stat_o = '{issue: issue_valid_q, grant: stat_grant_q, wait_cycles: stat_wait_q};
  assign arb_regs_busy_o = |slot_valid_q || issue_valid_q;

  // ==========================================================================
  // Fields not used here
  // ==========================================================================
  logic unused_global;
  assign unused_global = ^{
    regs_arb_global_i.run,
    regs_arb_global_i.tree_max,
    regs_arb_global_i.base_score,
    regs_arb_global_i.class_last,
    regs_arb_global_i.class_map,
    regs_arb_global_i.latency,
    regs_arb_global_i.sync_value
  };

endmodule
