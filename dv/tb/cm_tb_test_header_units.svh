// ============================================================================
// cm_tb_test_header_units.svh : register header rings, analyzer, time of flight and windows
// ============================================================================

  // ==========================================================================
  // Rings
  // ==========================================================================
  task automatic header_rings();
    for (int ring = 0; ring < 2; ring++) begin
      int unsigned base;
      int unsigned value;
      int          waited;
      string       label;
      base  = ring == 0 ? hdr32("CM_EVENT_RING") : hdr32("CM_WAVE_RING");
      label = ring == 0 ? "event ring" : "waveform ring";

      // Read pointer below the size, refused at it
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_SIZE")), header_field_word("CM_RING_ADDR", 'h1000 >> 3),
                   1'b0, 1'b1, {label, " RING_SIZE"});
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_RPTR")), 'hFF8, 1'b0, 1'b1, {label, " RING_RPTR"});
      header_read(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_RPTR")), value, {label, " RING_RPTR"});
      if (value != 'hFF8) header_fault("CM_RING_RPTR", {label, " read pointer"}, 'hFF8, value);
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_RPTR")), 'h1000, 1'b1, 1'b1, {label, " RING_RPTR at the size"});
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_RPTR")), 0, 1'b0, 1'b1, {label, " RING_RPTR 0"});

      // Enable refused below the least size, accepted at it
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_BASE")), header_field_word("CM_RING_ADDR", 'h0020_0000 >> 3),
                   1'b0, 1'b1, {label, " RING_BASE"});
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_SIZE")), header_field_word("CM_RING_ADDR", (hdr32("CM_RING_SIZE_MIN") - 8) >> 3),
                   1'b0, 1'b1, {label, " RING_SIZE below CM_RING_SIZE_MIN"});
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_CTRL")), header_field_word("CM_RING_CTRL_ENABLE", 1),
                   1'b1, 1'b1, {label, " enabled below CM_RING_SIZE_MIN"});
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_SIZE")), header_field_word("CM_RING_ADDR", hdr32("CM_RING_SIZE_MIN") >> 3),
                   1'b0, 1'b1, {label, " RING_SIZE at CM_RING_SIZE_MIN"});
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_CTRL")), header_field_word("CM_RING_CTRL_ENABLE", 1),
                   1'b0, 1'b1, {label, " enabled at CM_RING_SIZE_MIN"});
      header_read(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_CTRL")), value, {label, " RING_CTRL"});
      header_field_expect("CM_RING_CTRL_ENABLE", value, 1, {label, " RING_CTRL after an enable"});
      header_read(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_STATUS")), value, {label, " RING_STATUS"});
      header_field_expect("CM_RING_STATUS_ENABLED", value, 1, {label, " RING_STATUS after an enable"});
      header_field_expect("CM_RING_STATUS_STOPPED", value, 0, {label, " RING_STATUS after an enable"});
      header_read(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_WPTR")), value, {label, " RING_WPTR"});
      if (value != 0) header_fault("CM_RING_WPTR", {label, " write pointer after a restart at read pointer 0"}, 0, value);
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_BASE")), 0, 1'b1, 1'b1, {label, " RING_BASE while enabled"});

      // Disabled again, and back to the reset values
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_CTRL")), 0, 1'b0, 1'b1, {label, " disabled"});
      waited = 0;
      do begin
        header_read(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_STATUS")), value, {label, " RING_STATUS"});
        waited++;
      end while ((header_field_of("CM_RING_STATUS_ENABLED", value) | header_field_of("CM_RING_STATUS_DRAINING", value)) != 0
                 && waited < 20);
      if (value != 0) header_fault("CM_RING_STATUS", {label, " status after a disable"}, 0, value);
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_BASE")), 0, 1'b0, 1'b1, {label, " RING_BASE 0"});
      header_write(hdr_apply32("CM_RING_REG", base, hdr32("CM_RING_SIZE")), 0, 1'b0, 1'b1, {label, " RING_SIZE 0"});
    end
  endtask

  // ==========================================================================
  // State edges of the analyzer and the time-of-flight unit
  // ==========================================================================
  // The state field and BUSY read 1 through edge write_edge + edges, and
  // BUSY reads 0 from the edge after
  task automatic header_state_edges(input int address, input string busy_stem, input string state_stem,
                                    input longint write_edge, input longint edges, input string what);
    int unsigned value;
    longint      first;
    longint      last;
    header_timed_read(address, value, first, last, what);
    if (last <= write_edge + edges) begin
      header_field_expect(state_stem, value, 1, $sformatf("%s at edge %0d", what, last));
      header_field_expect(busy_stem, value, 1, $sformatf("%s at edge %0d", what, last));
    end else begin
      tb_error($sformatf("%s: first status read ended at edge %0d, after the state", what, last));
    end
    header_wait_edge(write_edge + edges - 6);
    header_timed_read(address, value, first, last, what);
    if (last <= write_edge + edges) begin
      header_field_expect(state_stem, value, 1, $sformatf("%s read from edge %0d to %0d", what, first, last));
    end
    header_wait_edge(write_edge + edges - 1);
    header_timed_read(address, value, first, last, what);
    header_field_expect(busy_stem, value, 0, $sformatf("%s read from edge %0d to %0d", what, first, last));
  endtask

  // ==========================================================================
  // Multiplicity analyzer
  // ==========================================================================
  task automatic header_analyzer_read(input int r, output longint unsigned value, input string what);
    int unsigned low;
    int unsigned high;
    header_read(hdr_apply32("CM_MSR_RESULT_LO", r), low, what);
    header_read(hdr_apply32("CM_MSR_RESULT_HI", r), high, what);
    if ((high & ~hdr32("CM_MSR_RESULT_HI_MASK")) != 0) header_fault("CM_MSR_RESULT_HI_MASK", {what, " high word"}, high & hdr32("CM_MSR_RESULT_HI_MASK"), high);
    value = {high, low};
  endtask

  task automatic header_analyzer();
    int              probes[6] = '{0, 63, 64, 66, 127, 128};
    int unsigned     value;
    longint unsigned result;
    longint          write_edge;
    longint          first_counted;
    longint          first;
    longint          last;
    bit              error;
    string           label;
    label = "analyzer";

    // Clear sweep
    header_write(hdr32("CM_MSR_CTRL"), header_field_word("CM_MSR_CTRL_CLEAR", 1), 1'b0, 1'b1, "MSR_CTRL.CLEAR");
    write_edge = tb_edge;
    header_state_edges(hdr32("CM_MSR_STATUS"), "CM_MSR_STATUS_BUSY", "CM_MSR_STATUS_CLEARING", write_edge,
                       longint'(hdr32("CM_MSR_CLEAR_EDGES")), "MSR_STATUS after a clear");
    header_read(hdr32("CM_MSR_CTRL"), value, "MSR_CTRL");
    if (value != 0) header_fault("CM_MSR_CTRL", "MSR_CTRL reads 0", 0, value);

    // Start, then a stop while filling, and the drain that follows
    header_write(hdr32("CM_MSR_CTRL"), header_field_word("CM_MSR_CTRL_START", 1), 1'b0, 1'b1, "MSR_CTRL.START");
    header_read(hdr32("CM_MSR_STATUS"), value, "MSR_STATUS");
    header_field_expect("CM_MSR_STATUS_FILLING", value, 1, "MSR_STATUS after a start");
    header_field_expect("CM_MSR_STATUS_BUSY", value, 1, "MSR_STATUS after a start");
    header_write(hdr32("CM_MSR_CTRL"), header_field_word("CM_MSR_CTRL_STOP", 1), 1'b0, 1'b1, "MSR_CTRL.STOP");
    write_edge = tb_edge;
    header_state_edges(hdr32("CM_MSR_STATUS"), "CM_MSR_STATUS_BUSY", "CM_MSR_STATUS_DRAINING", write_edge,
                       longint'(hdr32("CM_MSR_DRAIN_EDGES")), "MSR_STATUS after a stop");
    header_read(hdr32("CM_MSR_STATUS"), value, "MSR_STATUS");
    header_field_expect("CM_MSR_STATUS_DONE", value, 1, "MSR_STATUS after the drain");
    header_field_expect("CM_MSR_STATUS_SATURATED", value, 0, "MSR_STATUS after the drain");
    cycles(2);
    header_read(hdr32("CM_IRQ_STATUS"), value, "IRQ_STATUS");
    if ((value & hdr_apply32("CM_IRQ_BIT", hdr32("CM_IRQ_MSR_DONE"))) == 0) begin
      header_fault("CM_IRQ_MSR_DONE", "IRQ_STATUS after an analyzer run", hdr_apply32("CM_IRQ_BIT", hdr32("CM_IRQ_MSR_DONE")), value);
    end

    // A run of 100 counted edges, and its results through the window
    header_write(hdr32("CM_MSR_COUNT_LO"), 100, 1'b0, 1'b1, "MSR_COUNT_LO");
    header_write(hdr32("CM_MSR_COUNT_HI"), header_field_word("CM_MSR_COUNT_HI", 0), 1'b0, 1'b1, "MSR_COUNT_HI");
    header_write(hdr32("CM_MSR_CTRL"), header_field_word("CM_MSR_CTRL_START", 1), 1'b0, 1'b1, "MSR_CTRL.START");
    write_edge    = tb_edge;
    first_counted = write_edge + 1 + 'h800 + 64;
    header_wait_edge(first_counted + 20);
    header_read(hdr32("CM_MSR_STATUS"), value, "MSR_STATUS");
    header_field_expect("CM_MSR_STATUS_COUNTING", value, 1, "MSR_STATUS while counting");
    header_wait_edge(first_counted + 100 + longint'(hdr32("CM_MSR_DRAIN_EDGES")));
    header_read(hdr32("CM_MSR_STATUS"), value, "MSR_STATUS");
    header_field_expect("CM_MSR_STATUS_BUSY", value, 0, "MSR_STATUS after a run of 100 edges");
    header_field_expect("CM_MSR_STATUS_DONE", value, 1, "MSR_STATUS after a run of 100 edges");
    header_analyzer_read(int'(hdr32("CM_MSR_RESULT_EDGES")), result, "EDGES");
    if (result != 100) header_fault("CM_MSR_RESULT_EDGES", "edges of a run of 100", 100, result);
    header_analyzer_read(int'(hdr32("CM_MSR_RESULT_START_TS")), result, "START_TS");
    if (result != longint'(first_counted)) header_fault("CM_MSR_RESULT_START_TS", "timestamp of the first counted edge", first_counted, result);
    header_analyzer_read(int'(hdr32("CM_MSR_RESULT_TRIGGERS")), result, "TRIGGERS");
    if (result != 0) header_fault("CM_MSR_RESULT_TRIGGERS", "triggers of a run without strobes", 0, result);
    header_analyzer_read(int'(hdr32("CM_MSR_RESULT_RA_SUM")), result, "RA_SUM");
    if (result != 0) header_fault("CM_MSR_RESULT_RA_SUM", "sum of a run without strobes", 0, result);
    header_analyzer_read(int'(hdr32("CM_MSR_RESULT_A_SUM")), result, "A_SUM");
    if (result != 0) header_fault("CM_MSR_RESULT_A_SUM", "sum of a run without strobes", 0, result);
    header_write(hdr32("CM_MSR_COUNT_LO"), 0, 1'b0, 1'b1, "MSR_COUNT_LO");

    // Distinct values in the first, a middle and the last bins and a total
    foreach (probes[index]) msr_preset(probes[index], (longint'(index + 1) << 40) | longint'(probes[index] * 'h101 + 1));
    header_analyzer_read(int'(hdr_apply32("CM_MSR_RESULT_RA", 0)), result, "R+A bin 0");
    if (result != ((longint'(1) << 40) | 1)) header_fault("CM_MSR_RESULT_RA(0)", "preset R+A bin 0", (longint'(1) << 40) | 1, result);
    header_analyzer_read(int'(hdr_apply32("CM_MSR_RESULT_RA", hdr32("CM_MSR_BINS") - 1)), result, "R+A bin 63");
    if (result != ((longint'(2) << 40) | (63 * 'h101 + 1))) header_fault("CM_MSR_RESULT_RA(63)", "preset R+A bin 63", (longint'(2) << 40) | (63 * 'h101 + 1), result);
    header_analyzer_read(int'(hdr_apply32("CM_MSR_RESULT_A", 0)), result, "A bin 0");
    if (result != ((longint'(3) << 40) | (64 * 'h101 + 1))) header_fault("CM_MSR_RESULT_A(0)", "preset A bin 0", (longint'(3) << 40) | (64 * 'h101 + 1), result);
    header_analyzer_read(66, result, "A bin 2");
    if (result != ((longint'(4) << 40) | (66 * 'h101 + 1))) header_fault("CM_MSR_RESULT_LO(66)", "preset A bin 2", (longint'(4) << 40) | (66 * 'h101 + 1), result);
    header_analyzer_read(int'(hdr_apply32("CM_MSR_RESULT_A", hdr32("CM_MSR_BINS") - 1)), result, "A bin 63");
    if (result != ((longint'(5) << 40) | (127 * 'h101 + 1))) header_fault("CM_MSR_RESULT_A(63)", "preset A bin 63", (longint'(5) << 40) | (127 * 'h101 + 1), result);
    header_analyzer_read(int'(hdr32("CM_MSR_RESULT_TRIGGERS")), result, "TRIGGERS");
    if (result != ((longint'(6) << 40) | (128 * 'h101 + 1))) header_fault("CM_MSR_RESULT_TRIGGERS", "preset TRIGGERS", (longint'(6) << 40) | (128 * 'h101 + 1), result);

    // Past the last result
    cm_tb.u_apb.read(int'(hdr32("CM_MSR_WINDOW") + hdr32("CM_MSR_RESULT_STRIDE") * hdr32("CM_MSR_RESULTS")), value, error);
    if (!error) header_fault("CM_MSR_RESULTS", "read past the last result without PSLVERR", 1, 0);

    // Clear: every bin and total back to 0, START_TS kept
    header_write(hdr32("CM_MSR_CTRL"), header_field_word("CM_MSR_CTRL_CLEAR", 1), 1'b0, 1'b1, "MSR_CTRL.CLEAR");
    write_edge = tb_edge;
    header_wait_edge(write_edge + longint'(hdr32("CM_MSR_CLEAR_EDGES")) + 2);
    header_read(hdr32("CM_MSR_STATUS"), value, "MSR_STATUS");
    if (value != 0) header_fault("CM_MSR_STATUS", "MSR_STATUS after a clear", 0, value);
    foreach (probes[index]) begin
      header_analyzer_read(probes[index], result, "result after a clear");
      if (result != 0) header_fault($sformatf("CM_MSR_RESULT_LO(%0d)", probes[index]), "result after a clear", 0, result);
    end
    header_analyzer_read(int'(hdr32("CM_MSR_RESULT_START_TS")), result, "START_TS");
    if (result != longint'(first_counted)) header_fault("CM_MSR_RESULT_START_TS", "START_TS kept by a clear", first_counted, result);
    header_write(hdr32("CM_IRQ_STATUS"), hdr32("CM_IRQ_ALL_MASK"), 1'b0, 1'b1, "IRQ_STATUS cleared");
  endtask

  // ==========================================================================
  // Time of flight
  // ==========================================================================
  task automatic header_time_of_flight();
    int          slots[3];
    int          probe_bins[3];
    int unsigned value;
    longint      write_edge;
    bit          error;
    slots = '{0, int'(hdr32("CM_TOF_SLOTS")) / 2, int'(hdr32("CM_TOF_SLOTS")) - 1};
    probe_bins  = '{0, int'(hdr32("CM_TOF_BINS")) / 2, int'(hdr32("CM_TOF_BINS")) - 1};

    // Pairing on, then off and the drain
    header_write(hdr32("CM_TOF_CTRL"), header_field_word("CM_TOF_CTRL_ENABLE", 1), 1'b0, 1'b1, "TOF_CTRL.ENABLE = 1");
    header_read(hdr32("CM_TOF_STATUS"), value, "TOF_STATUS");
    header_field_expect("CM_TOF_STATUS_PAIRING", value, 1, "TOF_STATUS after an enable");
    header_field_expect("CM_TOF_STATUS_BUSY", value, 1, "TOF_STATUS after an enable");
    header_read(hdr32("CM_TOF_CTRL"), value, "TOF_CTRL");
    header_field_expect("CM_TOF_CTRL_ENABLE", value, 1, "TOF_CTRL while pairing");
    header_write(hdr32("CM_TOF_CTRL"), 0, 1'b0, 1'b1, "TOF_CTRL.ENABLE = 0");
    write_edge = tb_edge;
    header_state_edges(hdr32("CM_TOF_STATUS"), "CM_TOF_STATUS_BUSY", "CM_TOF_STATUS_DRAINING", write_edge,
                       longint'(hdr32("CM_TOF_DRAIN_EDGES")), "TOF_STATUS after pairing is turned off");
    header_read(hdr32("CM_TOF_CTRL"), value, "TOF_CTRL");
    header_field_expect("CM_TOF_CTRL_ENABLE", value, 0, "TOF_CTRL after the drain");

    // Distinct values in the first, a middle and the last bin of three slots
    foreach (slots[a]) begin
      foreach (probe_bins[b]) tof_preset(slots[a], probe_bins[b], 32'h0100_0000 * (a + 1) + 32'h1000 * (b + 1) + 32'(probe_bins[b]));
    end
    foreach (slots[a]) begin
      foreach (probe_bins[b]) begin
        int neighbour;
        header_read(hdr_apply32("CM_TOF_BIN", slots[a], probe_bins[b]), value, "time-of-flight bin");
        if (value != 32'h0100_0000 * (a + 1) + 32'h1000 * (b + 1) + 32'(probe_bins[b])) begin
          header_fault($sformatf("CM_TOF_BIN(%0d, %0d)", slots[a], probe_bins[b]), "preset bin",
                       32'h0100_0000 * (a + 1) + 32'h1000 * (b + 1) + 32'(probe_bins[b]), value);
        end
        neighbour = b == 2 ? probe_bins[b] - 1 : probe_bins[b] + 1;
        header_read(int'(hdr32("CM_TOF_BIN_WINDOW") + hdr32("CM_TOF_BIN_SLOT_STRIDE") * slots[a] + 4 * neighbour), value,
                    "time-of-flight bin");
        if (value != 0) header_fault("CM_TOF_BIN_SLOT_STRIDE", $sformatf("bin %0d of slot %0d beside a preset bin", neighbour, slots[a]), 0, value);
      end
    end
    cm_tb.u_apb.read(int'(hdr_apply32("CM_TOF_BIN", hdr32("CM_TOF_SLOTS"), 0)), value, error);
    if (!error) header_fault("CM_TOF_SLOTS", "read past the last slot's bins without PSLVERR", 1, 0);

    // Clear sweep, bins read 0 during and after it
    header_write(hdr32("CM_TOF_CTRL"), header_field_word("CM_TOF_CTRL_CLEAR", 1), 1'b0, 1'b1, "TOF_CTRL.CLEAR");
    write_edge = tb_edge;
    header_read(hdr_apply32("CM_TOF_BIN", slots[1], probe_bins[1]), value, "time-of-flight bin in a sweep");
    if (value != 0) header_fault($sformatf("CM_TOF_BIN(%0d, %0d)", slots[1], probe_bins[1]), "bin during a clear sweep", 0, value);
    header_state_edges(hdr32("CM_TOF_STATUS"), "CM_TOF_STATUS_BUSY", "CM_TOF_STATUS_CLEARING", write_edge,
                       longint'(hdr32("CM_TOF_CLEAR_EDGES")), "TOF_STATUS after a clear");
    header_read(hdr32("CM_TOF_CTRL"), value, "TOF_CTRL");
    header_field_expect("CM_TOF_CTRL_CLEAR", value, 0, "TOF_CTRL after a clear");
    foreach (slots[a]) begin
      foreach (probe_bins[b]) begin
        header_read(hdr_apply32("CM_TOF_BIN", slots[a], probe_bins[b]), value, "time-of-flight bin");
        if (value != 0) header_fault($sformatf("CM_TOF_BIN(%0d, %0d)", slots[a], probe_bins[b]), "bin after a clear", 0, value);
      end
    end
  endtask

  // ==========================================================================
  // Model and histogram windows
  // ==========================================================================
  task automatic header_model_window();
    int          trees[3];
    int          nodes[3];
    int          pairs[3];
    int unsigned value;
    int unsigned node_mask;
    trees     = '{0, 31, int'(hdr32("CM_MODEL_T_MAX")) - 1};
    nodes     = '{0, 31, int'(hdr32("CM_MODEL_NODES")) - 1};
    pairs     = '{0, 15, int'(hdr32("CM_MODEL_LEAF_PAIRS")) - 1};
    node_mask = hdr32("CM_NODE_RATIO_MASK") | hdr32("CM_NODE_FEATURE_I_MASK") | hdr32("CM_NODE_FEATURE_J_MASK")
                | hdr32("CM_NODE_K_MASK") | hdr32("CM_NODE_C_MASK") | hdr32("CM_NODE_THRESHOLD_MASK") | 3;

    // Node words keep 25 bits and leaf pairs 32, each at its own address
    foreach (trees[a]) begin
      foreach (nodes[b]) header_write(hdr_apply32("CM_MODEL_NODE", trees[a], nodes[b]), 32'hFFFF_FFFF, 1'b0, 1'b1, "node word");
      foreach (pairs[b]) header_write(hdr_apply32("CM_MODEL_LEAF", trees[a], pairs[b]), 32'hA5A5_0000 | 32'(16 * a + b), 1'b0, 1'b1, "leaf pair");
    end
    foreach (trees[a]) begin
      foreach (nodes[b]) begin
        header_read(hdr_apply32("CM_MODEL_NODE", trees[a], nodes[b]), value, "node word");
        if (value != 32'h01FF_FFFF) header_fault($sformatf("CM_MODEL_NODE(%0d, %0d)", trees[a], nodes[b]), "node word of all ones", 32'h01FF_FFFF, value);
        if (value != node_mask) header_fault("CM_NODE_C_MASK", "node word against the node fields of the header", value, node_mask);
      end
      foreach (pairs[b]) begin
        header_read(hdr_apply32("CM_MODEL_LEAF", trees[a], pairs[b]), value, "leaf pair");
        if (value != (32'hA5A5_0000 | 32'(16 * a + b))) begin
          header_fault($sformatf("CM_MODEL_LEAF(%0d, %0d)", trees[a], pairs[b]), "leaf pair", 32'hA5A5_0000 | 32'(16 * a + b), value);
        end
      end

      // The words past the nodes and the leaf pairs of a tree are unmapped
      cm_tb.u_apb.read_error_expect(int'(hdr32("CM_MODEL_WINDOW") + hdr32("CM_MODEL_TREE_STRIDE") * trees[a] + 4 * hdr32("CM_MODEL_NODES")), 1'b1);
      cm_tb.u_apb.read_error_expect(int'(hdr32("CM_MODEL_WINDOW") + hdr32("CM_MODEL_TREE_STRIDE") * trees[a] + hdr32("CM_MODEL_LEAF_OFFSET")
                                         + 4 * hdr32("CM_MODEL_LEAF_PAIRS")), 1'b1);
    end
  endtask

  task automatic header_histogram_window();
    int          probe_bins[3];
    int unsigned value;
    longint      write_edge;
    bit          seen_clearing;
    probe_bins = '{0, int'(hdr32("CM_HIST_BINS")) / 2, int'(hdr32("CM_HIST_BINS")) - 1};
    foreach (probe_bins[a]) begin
      foreach (probe_bins[b]) hist_preset(64 * probe_bins[a] + probe_bins[b], 32'h10_0000 * (a + 1) + 32'h100 * (b + 1) + 32'(probe_bins[a]));
    end
    foreach (probe_bins[a]) begin
      foreach (probe_bins[b]) begin
        header_read(hdr_apply32("CM_HIST_BIN", probe_bins[a], probe_bins[b]), value, "histogram bin");
        if (value != 32'h10_0000 * (a + 1) + 32'h100 * (b + 1) + 32'(probe_bins[a])) begin
          header_fault($sformatf("CM_HIST_BIN(%0d, %0d)", probe_bins[a], probe_bins[b]), "preset bin",
                       32'h10_0000 * (a + 1) + 32'h100 * (b + 1) + 32'(probe_bins[a]), value);
        end
        if ((value & ~hdr32("CM_HIST_BIN_MASK")) != 0) header_fault("CM_HIST_BIN_MASK", "bin bits outside the mask", 0, value);
      end
      header_read(int'(hdr32("CM_HIST_WINDOW") + 4 * (hdr32("CM_HIST_BINS") * probe_bins[a] + 1)), value, "histogram bin");
      if (value != 0) header_fault("CM_HIST_WINDOW", $sformatf("bin beside a preset bin in score row %0d", probe_bins[a]), 0, value);
    end

    // Clear sweep from HIST_CTRL.CLEAR
    header_write(hdr32("CM_HIST_CTRL"), header_field_word("CM_HIST_CTRL_CLEAR", 1), 1'b0, 1'b1, "HIST_CTRL.CLEAR");
    write_edge = tb_edge;
    header_read(hdr32("CM_HIST_CTRL"), value, "HIST_CTRL");
    header_field_expect("CM_HIST_CTRL_CLEAR", value, 1, "HIST_CTRL in a sweep");
    header_read(hdr_apply32("CM_HIST_BIN", probe_bins[2], probe_bins[2]), value, "histogram bin in a sweep");
    if (value != 0) header_fault($sformatf("CM_HIST_BIN(%0d, %0d)", probe_bins[2], probe_bins[2]), "bin during a clear sweep", 0, value);
    seen_clearing = 1'b0;
    do begin
      header_read(hdr32("CM_STATUS"), value, "STATUS");
      if (header_field_of("CM_STATUS_HIST_CLEARING", value) == 1) seen_clearing = 1'b1;
      if (tb_edge > write_edge + 4200) begin
        tb_error($sformatf("STATUS.HIST_CLEARING through its mask still set at edge %0d, sweep written at %0d",
                           tb_edge, write_edge));
        break;
      end
      cycles(16);
    end while (header_field_of("CM_STATUS_HIST_CLEARING", value) == 1);
    if (!seen_clearing) header_fault("CM_STATUS_HIST_CLEARING_MASK", "STATUS during a clear sweep", 1, 0);
    header_read(hdr32("CM_HIST_CTRL"), value, "HIST_CTRL");
    header_field_expect("CM_HIST_CTRL_CLEAR", value, 0, "HIST_CTRL after a sweep");
    foreach (probe_bins[a]) begin
      foreach (probe_bins[b]) begin
        header_read(hdr_apply32("CM_HIST_BIN", probe_bins[a], probe_bins[b]), value, "histogram bin");
        if (value != 0) header_fault($sformatf("CM_HIST_BIN(%0d, %0d)", probe_bins[a], probe_bins[b]), "bin after a sweep", 0, value);
      end
    end
    header_wait_idle(200, "histogram sweep");
  endtask
