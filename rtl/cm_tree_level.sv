// ============================================================================
// cm_tree_level.sv : one tree level, node memory and four stages
// ============================================================================

module cm_tree_level
  import cm_pkg::*;
#(
    parameter int unsigned LEVEL  = 0,
    parameter int unsigned ADDR_W = TREE_W + LEVEL
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage a in, stage d out
    input  logic                          stage_a_valid_i,
    input  logic                          stage_a_first_i,
    input  logic                          stage_a_last_i,
    input  logic                          stage_a_bank_i,
    input  logic         [    TREE_W-1:0] stage_a_tree_i,
    input  logic         [TREE_DEPTH-1:0] stage_a_path_i,
    input  feature_vec_t                  stage_a_features_i,
    output logic                          stage_d_valid_o,
    output logic                          stage_d_first_o,
    output logic                          stage_d_last_o,
    output logic                          stage_d_bank_o,
    output logic         [    TREE_W-1:0] stage_d_tree_o,
    output logic         [TREE_DEPTH-1:0] stage_d_path_o,
    output feature_vec_t                  stage_d_features_o,
    output logic                          level_busy_o,

    // Model window, one enable and one read word per bank
    input  logic [NUM_BANKS-1:0]             model_enable_i,
    input  logic                             model_write_i,
    input  logic [   ADDR_W-1:0]             model_addr_i,
    input  logic [   NODE_W-1:0]             model_wdata_i,
    output logic [NUM_BANKS-1:0][NODE_W-1:0] model_rdata_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned DEPTH = MAX_TREES << LEVEL;
  localparam int unsigned MAX_SHIFT = (1 << RATIO_K_W) - 1;
  localparam int unsigned MINUEND_W = FEATURE_W + MAX_SHIFT;
  localparam int unsigned DIFF_W = MINUEND_W + 1;
  localparam int unsigned BOOTH_DIGITS = RATIO_C_W / 2 + 1;
  localparam int unsigned BOOTH_BITS = 2 * BOOTH_DIGITS + 1;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic                  bank;
    logic [TREE_W-1:0]     tree;
    logic [TREE_DEPTH-1:0] path;
    feature_vec_t          features;
  } context_t;

  typedef logic [DIFF_W-1:0] vector_t;

  // ==========================================================================
  // Stage a: node memories, one per bank
  // ==========================================================================
  logic [   ADDR_W-1:0]             engine_addr;
  logic [NUM_BANKS-1:0][NODE_W-1:0] bank_word;

  if (LEVEL == 0) begin : g_root_addr
    assign engine_addr = stage_a_tree_i;
  end else begin : g_path_addr
    assign engine_addr = {stage_a_tree_i, stage_a_path_i[LEVEL-1:0]};
  end

  // A bank memory is read by the engine only for trees of its own bank. The
  // window reaches a bank the engine does not read, so the window address is
  // muxed in after the register without stalling the engine.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic engine_read;

    assign engine_read = stage_a_valid_i && stage_a_bank_i == 1'(bank);

    cm_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(NODE_W)
    ) u_nodes (
        .clk_i   (clk_i),
        .enable_i(model_enable_i[bank] || engine_read),
        .write_i (model_enable_i[bank] && model_write_i),
        .addr_i  (model_enable_i[bank] ? model_addr_i : engine_addr),
        .wdata_i (model_wdata_i),
        .rdata_o (bank_word[bank])
    );
  end

  assign model_rdata_o = bank_word;

  logic     read_valid_q;
  context_t read_context_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= stage_a_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_context_q <= '{
        first: stage_a_first_i,
        last: stage_a_last_i,
        bank: stage_a_bank_i,
        tree: stage_a_tree_i,
        path: stage_a_path_i,
        features: stage_a_features_i
    };
  end

  // ==========================================================================
  // Stage b: bank select, decode, operand select, shift
  // ==========================================================================
  // A threshold node runs through the multiplier with a constant of one, so
  // both node types share stages c and d.
  logic        [   NODE_W-1:0] node_word;
  node_t                       node;
  logic                        node_ratio;
  feature_t                    feature_i;
  feature_t                    feature_j;
  logic signed [MINUEND_W-1:0] minuend;
  feature_t                    multiplicand;
  logic        [RATIO_C_W-1:0] multiplier;

  assign node_word = bank_word[read_context_q.bank];
  assign node = node_t'(node_word);
  assign node_ratio = node.ratio.ratio;
  assign feature_i = read_context_q.features[node.ratio.feature_i];
  assign feature_j = read_context_q.features[node.ratio.feature_j];
  assign minuend = node_ratio ? MINUEND_W'(feature_i) <<< node.ratio.shift : MINUEND_W'(feature_i);
  assign multiplicand = node_ratio ? feature_j : node.threshold.threshold;
  assign multiplier = node_ratio ? node.ratio.constant : RATIO_C_W'(1);

  logic                        b_valid_q;
  context_t                    b_context_q;
  logic signed [MINUEND_W-1:0] b_minuend_q;
  feature_t                    b_multiplicand_q;
  logic        [RATIO_C_W-1:0] b_multiplier_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_context_q      <= read_context_q;
    b_minuend_q      <= minuend;
    b_multiplicand_q <= multiplicand;
    b_multiplier_q   <= multiplier;
  end

  // ==========================================================================
  // Stage c: Booth partial products and minuend to carry-save
  // ==========================================================================
  // Radix-4 digits of the unsigned constant. The top digit can never be
  // negative, so the +1 of every negated digit fits in its empty low bits.
  logic    [  BOOTH_BITS-1:0] booth_bits;
  vector_t                    multiplicand_x1;
  vector_t                    multiplicand_x2;
  vector_t [BOOTH_DIGITS-1:0] partial;
  vector_t                    correction;

  assign booth_bits      = {{(BOOTH_BITS - RATIO_C_W - 1) {1'b0}}, b_multiplier_q, 1'b0};
  assign multiplicand_x1 = DIFF_W'(b_multiplicand_q);
  assign multiplicand_x2 = multiplicand_x1 << 1;

  always_comb begin
    logic    [2:0] digit;
    vector_t       magnitude;
    correction = '0;
    for (int index = 0; index < BOOTH_DIGITS; index++) begin
      digit = booth_bits[2*index+:3];
      unique case (digit)
        3'b001, 3'b010, 3'b101, 3'b110: magnitude = multiplicand_x1;
        3'b011, 3'b100:                 magnitude = multiplicand_x2;
        default:                        magnitude = '0;
      endcase
      partial[index] = (digit[2] ? ~magnitude : magnitude) << (2 * index);
      if (index < BOOTH_DIGITS - 1) begin
        correction[2*index] = digit[2];
      end
    end
    partial[BOOTH_DIGITS-1] = partial[BOOTH_DIGITS-1] | correction;
  end

  // With ~m = -m - 1, the sum ~m + product is negative exactly when
  // m - product >= 0, so the inverted minuend joins the partial products and
  // stage d only resolves the sign. Every vector is taken to 37 bits, where
  // the extreme differences still fit.
  vector_t minuend_inverted;

  assign minuend_inverted = ~DIFF_W'(b_minuend_q);

  // 3:2 compressor rows, eight vectors to two
  function automatic vector_t csa_sum(vector_t a, vector_t b, vector_t c);
    return a ^ b ^ c;
  endfunction

  function automatic vector_t csa_carry(vector_t a, vector_t b, vector_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  vector_t row1_sum_lo;
  vector_t row1_carry_lo;
  vector_t row1_sum_hi;
  vector_t row1_carry_hi;
  vector_t row2_sum_lo;
  vector_t row2_carry_lo;
  vector_t row2_sum_hi;
  vector_t row2_carry_hi;
  vector_t row3_sum;
  vector_t row3_carry;
  vector_t total_sum;
  vector_t total_carry;

  assign row1_sum_lo   = csa_sum(partial[0], partial[1], partial[2]);
  assign row1_carry_lo = csa_carry(partial[0], partial[1], partial[2]);
  assign row1_sum_hi   = csa_sum(partial[3], partial[4], partial[5]);
  assign row1_carry_hi = csa_carry(partial[3], partial[4], partial[5]);
  assign row2_sum_lo   = csa_sum(row1_sum_lo, row1_carry_lo, row1_sum_hi);
  assign row2_carry_lo = csa_carry(row1_sum_lo, row1_carry_lo, row1_sum_hi);
  assign row2_sum_hi   = csa_sum(row1_carry_hi, partial[6], minuend_inverted);
  assign row2_carry_hi = csa_carry(row1_carry_hi, partial[6], minuend_inverted);
  assign row3_sum      = csa_sum(row2_sum_lo, row2_carry_lo, row2_sum_hi);
  assign row3_carry    = csa_carry(row2_sum_lo, row2_carry_lo, row2_sum_hi);
  assign total_sum     = csa_sum(row3_sum, row3_carry, row2_carry_hi);
  assign total_carry   = csa_carry(row3_sum, row3_carry, row2_carry_hi);

  logic     c_valid_q;
  context_t c_context_q;
  vector_t  c_sum_q;
  vector_t  c_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_context_q <= b_context_q;
    c_sum_q     <= total_sum;
    c_carry_q   <= total_carry;
  end

  // ==========================================================================
  // Stage d: sign of the difference, branch
  // ==========================================================================
  vector_t compare_total;
  logic    branch;

  assign compare_total = c_sum_q + c_carry_q;
  assign branch        = compare_total[DIFF_W-1];

  context_t d_context;
  logic     d_valid_q;
  context_t d_context_q;

  always_comb begin
    d_context      = c_context_q;
    d_context.path = {c_context_q.path[TREE_DEPTH-2:0], branch};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    d_context_q <= d_context;
  end

  assign stage_d_valid_o    = d_valid_q;
  assign stage_d_first_o    = d_context_q.first;
  assign stage_d_last_o     = d_context_q.last;
  assign stage_d_bank_o     = d_context_q.bank;
  assign stage_d_tree_o     = d_context_q.tree;
  assign stage_d_path_o     = d_context_q.path;
  assign stage_d_features_o = d_context_q.features;

  assign level_busy_o       = read_valid_q || b_valid_q || c_valid_q || d_valid_q;

  // ==========================================================================
  // Bits not used here
  // ==========================================================================
  logic unused_bits;
  assign unused_bits = ^{node.ratio.reserved, c_context_q.path[TREE_DEPTH-1]};

endmodule
