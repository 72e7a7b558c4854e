// ============================================================================
// cm_formal_tree.sv : fixed-delay model of the tree engine
// ============================================================================

module cm_formal_tree
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input tree_issue_t arb_tree_issue_i,
    input class_e      env_tree_class_i,

    output decision_t tree_rel_decision_o
);

  // Only the fields that the release path reads are carried, so that the
  // delay line stays small
  typedef struct packed {
    class_e                class_id;
    logic [CHANNEL_W-1:0]  channel;
    logic [STAMP_W-1:0]    stamp;
    logic                  bank;
    logic                  tag;
  } token_t;

  // ==========================================================================
  // Delay line
  // ==========================================================================
  logic   [ENGINE_DEPTH-1:0] valid_q;
  token_t [ENGINE_DEPTH-1:0] token_q;
  token_t                    token_in;

  assign token_in = '{
          class_id: env_tree_class_i,
          channel: arb_tree_issue_i.pulse.channel,
          stamp: arb_tree_issue_i.pulse.stamp,
          bank: arb_tree_issue_i.bank,
          tag: arb_tree_issue_i.pulse.seq[0]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ENGINE_DEPTH-2:0], arb_tree_issue_i.valid && arb_tree_issue_i.last};
    end
  end

  always_ff @(posedge clk_i) begin
    token_q <= {token_q[ENGINE_DEPTH-2:0], token_in};
  end

  // ==========================================================================
  // Decision
  // ==========================================================================
  always_comb begin
    tree_rel_decision_o               = '0;
    tree_rel_decision_o.valid         = valid_q[ENGINE_DEPTH-1];
    tree_rel_decision_o.class_id      = token_q[ENGINE_DEPTH-1].class_id;
    tree_rel_decision_o.bank          = token_q[ENGINE_DEPTH-1].bank;
    tree_rel_decision_o.pulse.channel = token_q[ENGINE_DEPTH-1].channel;
    tree_rel_decision_o.pulse.stamp   = token_q[ENGINE_DEPTH-1].stamp;
    tree_rel_decision_o.pulse.seq     = SEQ_W'(token_q[ENGINE_DEPTH-1].tag);
  end

endmodule
