// ============================================================================
// cm_tb_strobes.sv : decision strobe monitor against the model
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_strobes
  import cm_pkg::*;
  import cm_tb_pkg::*;
(
    input logic                    clk,
    input logic [NUM_CHANNELS-1:0] neutron,
    input logic [NUM_CHANNELS-1:0] gamma,
    input logic [NUM_CHANNELS-1:0] pileup,
    input logic [NUM_CHANNELS-1:0] saturated
);

  typedef struct {
    int     ch;
    int     class_id;
    longint edge_k;
  } strobe_t;

  strobe_t                        expected    [          $];
  logic        [NUM_CHANNELS-1:0] seen        [NUM_CLASSES];
  int unsigned                    per_class   [NUM_CLASSES];
  int unsigned                    seen_total;
  int unsigned                    multi_edges;

  // Strobes as sampled at each edge
  always @(posedge clk) begin
    seen[CLASS_GAMMA]     <= gamma;
    seen[CLASS_NEUTRON]   <= neutron;
    seen[CLASS_PILEUP]    <= pileup;
    seen[CLASS_SATURATED] <= saturated;
  end

  // Forget expectations, for a reset of block and model together
  function automatic void clear();
    expected.delete();
  endfunction

  function automatic void pull();
    strobe_t strobe;
    while (cm_model_next_strobe(
        strobe.ch, strobe.class_id, strobe.edge_k
    ) != 0) begin
      if (expected.size() > 0 && strobe.edge_k < expected[$].edge_k) begin
        tb_error($sformatf(
                 "model strobes out of edge order: %0d after %0d", strobe.edge_k, expected[$].edge_k
                 ));
      end
      expected.push_back(strobe);
    end
  endfunction

  function automatic int pending();
    pull();
    return expected.size();
  endfunction

  function automatic void check_edge(longint k);
    logic [NUM_CHANNELS-1:0] want[NUM_CLASSES];
    foreach (want[c]) want[c] = '0;

    pull();
    while (expected.size() > 0 && expected[0].edge_k <= k) begin
      strobe_t strobe = expected.pop_front();
      if (strobe.edge_k < k) begin
        tb_error($sformatf(
                 "strobe class %0d on channel %0d expected at edge %0d was never checked",
                 strobe.class_id,
                 strobe.ch,
                 strobe.edge_k
                 ));
      end else if (strobe.ch < 0 || strobe.ch >= NUM_CHANNELS || strobe.class_id < 0
                   || strobe.class_id >= NUM_CLASSES) begin
        tb_error($sformatf("model strobe with channel %0d class %0d", strobe.ch, strobe.class_id));
      end else if (want[strobe.class_id][strobe.ch]) begin
        tb_error($sformatf(
                 "model gives two class %0d strobes on channel %0d at edge %0d",
                 strobe.class_id,
                 strobe.ch,
                 k
                 ));
      end else begin
        want[strobe.class_id][strobe.ch] = 1'b1;
      end
    end

    begin
      int count;
      count = 0;
      for (int c = 0; c < NUM_CLASSES; c++) count += $countones(seen[c]);
      if (count >= 2) multi_edges++;
    end

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (seen[c][ch] !== want[c][ch]) begin
          tb_error($sformatf(
                   "channel %0d class %0d strobe at edge %0d: expected %0b, seen %b",
                   ch,
                   c,
                   k,
                   want[c][ch],
                   seen[c][ch]
                   ));
        end else if (want[c][ch]) begin
          tb_strobes_checked++;
          per_class[c]++;
        end
        if (seen[c][ch] === 1'b1) seen_total++;
      end
    end
  endfunction

  int reset_edges = 0;

  initial begin
    forever begin
      @(posedge clk);
      #(AT_CHECK);
      reset_edges = tb_in_reset ? reset_edges + 1 : 0;
      if (tb_in_reset || tb_edge < 0) begin
        // From a random start state the reset takes hold at the first edge
        for (int c = 0; c < NUM_CLASSES && reset_edges > 1; c++) begin
          if (seen[c] !== '0)
            tb_error($sformatf("class %0d strobe 0x%04h driven during reset", c, seen[c]));
        end
      end else begin
        check_edge(tb_edge);
      end
    end
  end

endmodule
