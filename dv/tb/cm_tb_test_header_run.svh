// ============================================================================
// cm_tb_test_header_run.svh : register header pulse run, completeness and steps
// ============================================================================

  // ==========================================================================
  // Run through the header
  // ==========================================================================
  // One tree of section 8 written through the node and leaf fields, and
  // evaluated here from the specification
  bit          header_ratio    [63];
  int          header_feature_i[63];
  int          header_feature_j[63];
  int          header_shift_k  [63];
  int          header_constant [63];
  int          header_node_th  [63];
  int          header_leaves   [64];
  int          header_base_score;
  int          header_score_threshold[2];

  function automatic int unsigned header_node_word(int node);
    int unsigned word;
    int unsigned threshold;
    word = header_field_word("CM_NODE_RATIO", 32'(header_ratio[node]))
           | header_field_word("CM_NODE_FEATURE_I", header_feature_i[node]);
    if (header_ratio[node]) begin
      word |= header_field_word("CM_NODE_FEATURE_J", header_feature_j[node])
              | header_field_word("CM_NODE_K", header_shift_k[node])
              | header_field_word("CM_NODE_C", header_constant[node]);
    end else begin
      threshold = header_node_th[node];
      word |= header_field_word("CM_NODE_THRESHOLD", threshold & 32'h1F_FFFF);
    end
    return word;
  endfunction

  task automatic header_load_tree();
    // Levels 0 to 2 split the pulse heights into eight bands of the peak,
    // and levels 3 to 5 compare tail to long near the ratios that part
    // neutrons from gammas (about 0.17 for tail1 and 0.11 for tail2), so
    // that the pulses spread over many paths and a field at the wrong bits
    // changes their scores
    for (int node = 0; node < 63; node++) begin
      int peaks[7] = '{2500, 1200, 3800, 800, 1800, 3200, 4600};
      header_ratio[node]     = node >= 7;
      header_feature_i[node] = node >= 7 ? prng_range(prng, 2, 3) : 4;
      header_feature_j[node] = prng_range(prng, 0, 1) == 0 ? 1 : 6;
      header_shift_k[node]   = prng_range(prng, 10, 12);
      header_constant[node]  = header_feature_i[node] == 2 ? prng_range(prng, 12, 22) : prng_range(prng, 8, 14);
      header_constant[node]  = header_constant[node] * (1 << header_shift_k[node]) / 100;
      header_node_th[node]   = node < 7 ? peaks[node] + prng_range(prng, -100, 100) : 0;
      cm_tb.u_apb.write(hdr_apply32("CM_MODEL_NODE", 0, node), header_node_word(node));
    end
    for (int pair = 0; pair < 32; pair++) begin
      int unsigned leaf0;
      int unsigned leaf1;
      header_leaves[2*pair]   = prng_range(prng, -1000, 1000);
      header_leaves[2*pair+1] = prng_range(prng, -1000, 1000);
      leaf0 = header_leaves[2*pair];
      leaf1 = header_leaves[2*pair+1];
      cm_tb.u_apb.write(hdr_apply32("CM_MODEL_LEAF", 0, pair),
                        header_field_word("CM_LEAF0", leaf0 & 'hFFFF) | header_field_word("CM_LEAF1", leaf1 & 'hFFFF));
    end
    header_base_score = prng_range(prng, -200, 200);
    cm_tb.u_apb.write(hdr_apply32("CM_BASE_SCORE_REG", 0), 32'(header_base_score) & hdr32("CM_BASE_SCORE_MASK"));
    for (int ch = 0; ch < 2; ch++) begin
      header_score_threshold[ch] = prng_range(prng, -300, 300);
      cm_tb.u_apb.write(hdr_apply32("CM_CH_REG", ch, hdr32("CM_CH_SCORE_THRESHOLD")),
                        32'(header_score_threshold[ch]) & hdr32("CM_CH_SCORE_THRESHOLD_MASK"));
    end
    tb_note($sformatf("register_header: one tree written through the node and leaf fields, base score %0d, thresholds %0d and %0d",
                      header_base_score, header_score_threshold[0], header_score_threshold[1]));

    // Channel 0 to both rings with 40-sample captures, channel 1 to the event
    // ring and the histogram, every class alike
    cm_tb.u_apb.write(hdr_apply32("CM_CH_REG", 0, hdr32("CM_CH_SINKS")), header_sinks(hdr32("CM_SINK_WAVEFORM"))
                      | header_field_word("CM_CH_CAPTURE_LEN", 39));
    cm_tb.u_apb.write(hdr_apply32("CM_CH_REG", 1, hdr32("CM_CH_SINKS")), header_sinks(hdr32("CM_SINK_HISTOGRAM"))
                      | header_field_word("CM_CH_CAPTURE_LEN", 63));
  endtask

  // Every decision class to the event ring and to one other sink
  function automatic int unsigned header_sinks(int unsigned other);
    string       classes[4] = '{"CM_CLASS_GAMMA", "CM_CLASS_NEUTRON", "CM_CLASS_PILEUP", "CM_CLASS_SATURATED"};
    int unsigned table_bits;
    table_bits = 0;
    foreach (classes[index]) begin
      table_bits |= hdr_apply32("CM_CH_SINKS_BIT", hdr32(classes[index]), hdr32("CM_SINK_EVENT"))
                    | hdr_apply32("CM_CH_SINKS_BIT", hdr32(classes[index]), other);
    end
    return table_bits & hdr32("CM_CH_SINKS_MASK");
  endfunction

  function automatic longint header_feature(logic [EVENT_WORDS-1:0][AXI_DATA_W-1:0] entry, int index);
    logic [20:0] value;
    case (index)
      0:       value = entry[2][20:0];
      1:       value = entry[2][41:21];
      2:       value = entry[2][62:42];
      3:       value = entry[3][20:0];
      4:       value = entry[3][41:21];
      5:       value = entry[3][62:42];
      6:       value = entry[4][20:0];
      default: value = entry[4][41:21];
    endcase
    return longint'($signed(value));
  endfunction

  // Margin of the tree by sections 8.1 and 8.2
  function automatic int header_score(logic [EVENT_WORDS-1:0][AXI_DATA_W-1:0] entry);
    int path;
    int branch;
    path = 0;
    for (int level = 0; level < 6; level++) begin
      int     node;
      longint left;
      longint right;
      node = (1 << level) - 1 + path;
      left = header_feature(entry, header_feature_i[node]);
      if (header_ratio[node]) begin
        left  = left * (longint'(1) << header_shift_k[node]);
        right = header_feature(entry, header_feature_j[node]) * longint'(header_constant[node]);
      end else begin
        right = longint'(header_node_th[node]);
      end
      branch = left >= right;
      if (level < 5) path = 2 * path + branch;
    end
    return header_base_score + header_leaves[2 * path + branch];
  endfunction

  // Word 0 fields through the header and at the bits of the specification
  function automatic void header_word0_field(string stem, logic [63:0] word, int lsb, int width, string what);
    longint unsigned seen;
    longint unsigned expected;
    seen     = (word & hdr({stem, "_MASK"})) >> hdr({stem, "_SHIFT"});
    expected = (word >> lsb) & ((longint'(1) << width) - 1);
    header_port_checks++;
    if (seen != expected) header_fault({stem, "_MASK"}, what, expected, seen);
  endfunction

  task automatic header_records();
    int unsigned next_seq[2];
    int          paths[int];
    int          captured;
    int          expected_bins[int];
    int unsigned score_reg;
    int unsigned energy_reg;
    next_seq = '{0, 0};
    captured = 0;
    cm_tb.u_apb.read_ok(hdr32("CM_HIST_SCORE"), score_reg);
    cm_tb.u_apb.read_ok(hdr32("CM_HIST_ENERGY"), energy_reg);
    if (cm_tb.u_ring.kept.size() < 20) begin
      tb_error($sformatf("register_header: %0d event records for 24 pulses", cm_tb.u_ring.kept.size()));
    end
    foreach (cm_tb.u_ring.kept[index]) begin
      logic [EVENT_WORDS-1:0][AXI_DATA_W-1:0] entry;
      int          channel;
      int          margin;
      int          class_code;
      int          model_class;
      string       what;
      entry = cm_tb.u_ring.kept[index];
      what  = $sformatf("event record %0d", index);
      header_word0_field("CM_W0_CHANNEL", entry[0], 0, 4, what);
      header_word0_field("CM_W0_CLASS", entry[0], 4, 2, what);
      header_word0_field("CM_W0_BANK", entry[0], 6, 1, what);
      header_word0_field("CM_W0_SEQ", entry[0], 8, 16, what);
      header_word0_field("CM_W0_SCORE", entry[0], 24, 24, what);
      header_word0_field("CM_EVENT_W0_STAMP", entry[0], 48, 13, what);
      header_word0_field("CM_W0_MODEL_CLASS", entry[0], 61, 2, what);

      // Meaning of the fields, from what was fired and the tree
      channel     = int'((entry[0] & hdr("CM_W0_CHANNEL_MASK")) >> hdr("CM_W0_CHANNEL_SHIFT"));
      margin      = header_score(entry);
      model_class = margin >= header_score_threshold[channel % 2] ? 0 : 1;
      if (entry[4][21]) class_code = int'(hdr32("CM_CLASS_SATURATED"));
      else if (entry[4][22]) class_code = int'(hdr32("CM_CLASS_PILEUP"));
      else class_code = model_class == 0 ? int'(hdr32("CM_CLASS_NEUTRON")) : int'(hdr32("CM_CLASS_GAMMA"));
      if (channel > 1) begin
        tb_error($sformatf("%s: channel %0d, only 0 and 1 fired", what, channel));
        continue;
      end
      if ((entry[0] & hdr("CM_W0_BANK_MASK")) != 0) tb_error($sformatf("%s: bank 1 without a swap", what));
      if (32'((entry[0] & hdr("CM_W0_SEQ_MASK")) >> hdr("CM_W0_SEQ_SHIFT")) != next_seq[channel]) begin
        tb_error($sformatf("%s: next_seq number %0d, %0d expected", what,
                           (entry[0] & hdr("CM_W0_SEQ_MASK")) >> hdr("CM_W0_SEQ_SHIFT"), next_seq[channel]));
      end
      next_seq[channel]++;
      if (int'($signed(entry[0][47:24])) != margin) begin
        tb_error($sformatf("%s: score %0d, the tree written through the header gives %0d", what,
                           $signed(entry[0][47:24]), margin));
      end
      if (int'((entry[0] & hdr("CM_W0_CLASS_MASK")) >> hdr("CM_W0_CLASS_SHIFT")) != class_code) begin
        tb_error($sformatf("%s: class %0d, %0d expected from the score and flags", what,
                           (entry[0] & hdr("CM_W0_CLASS_MASK")) >> hdr("CM_W0_CLASS_SHIFT"), class_code));
      end
      if (int'((entry[0] & hdr("CM_W0_MODEL_CLASS_MASK")) >> hdr("CM_W0_MODEL_CLASS_SHIFT")) != model_class) begin
        tb_error($sformatf("%s: model class %0d, %0d expected", what,
                           (entry[0] & hdr("CM_W0_MODEL_CLASS_MASK")) >> hdr("CM_W0_MODEL_CLASS_SHIFT"), model_class));
      end
      paths[margin] = 1;

      // Histogram bins of channel 1 by section 13
      if (channel == 1) begin
        longint score_bin;
        longint energy_bin;
        score_bin  = (longint'(margin) - longint'($signed(score_reg[23:0]))) >>> score_reg[28:24];
        energy_bin = (header_feature(entry, 6) - longint'($signed(energy_reg[20:0]))) >>> energy_reg[28:24];
        score_bin  = score_bin < 0 ? 0 : (score_bin > 63 ? 63 : score_bin);
        energy_bin = energy_bin < 0 ? 0 : (energy_bin > 63 ? 63 : energy_bin);
        if (expected_bins.exists(int'(64 * score_bin + energy_bin))) expected_bins[int'(64 * score_bin + energy_bin)]++;
        else expected_bins[int'(64 * score_bin + energy_bin)] = 1;
      end else begin
        captured++;
      end
    end
    tb_note($sformatf("register_header: %0d event records, %0d distinct scores from the tree", cm_tb.u_ring.kept.size(),
                      paths.size()));
    if (paths.size() < 8) tb_error($sformatf("register_header: the pulses took only %0d paths of the tree", paths.size()));

    // Waveform entries of channel 0
    if (cm_tb.u_wave.kept.size() != captured) begin
      tb_error($sformatf("register_header: %0d waveform entries for %0d records of channel 0", cm_tb.u_wave.kept.size(),
                         captured));
    end
    foreach (cm_tb.u_wave.kept[index]) begin
      logic [63:0] word;
      string       what;
      word = cm_tb.u_wave.kept[index].word[0];
      what = $sformatf("waveform entry %0d", index);
      header_word0_field("CM_W0_CHANNEL", word, 0, 4, what);
      header_word0_field("CM_W0_CLASS", word, 4, 2, what);
      header_word0_field("CM_W0_SEQ", word, 8, 16, what);
      header_word0_field("CM_W0_SCORE", word, 24, 24, what);
      header_word0_field("CM_WAVE_W0_SAMPLES", word, 48, 9, what);
      header_word0_field("CM_W0_MODEL_CLASS", word, 61, 2, what);
      if ((word & hdr("CM_W0_CHANNEL_MASK")) != 0) tb_error($sformatf("%s: channel %0d captured", what, word[3:0]));
      if ((word & hdr("CM_WAVE_W0_SAMPLES_MASK")) >> hdr("CM_WAVE_W0_SAMPLES_SHIFT") != 40) begin
        tb_error($sformatf("%s: N = %0d, CAPTURE_LEN 39 written through the header", what,
                           (word & hdr("CM_WAVE_W0_SAMPLES_MASK")) >> hdr("CM_WAVE_W0_SAMPLES_SHIFT")));
      end
    end

    // Every bin that channel 1 hit, read through the header
    foreach (expected_bins[bin]) begin
      int unsigned value;
      header_read(hdr_apply32("CM_HIST_BIN", bin / 64, bin % 64), value, "histogram bin");
      if (value != 32'(expected_bins[bin])) begin
        header_fault($sformatf("CM_HIST_BIN(%0d, %0d)", bin / 64, bin % 64), "hits of channel 1 by section 13",
                     expected_bins[bin], value);
      end
    end
    tb_note($sformatf("register_header: %0d histogram bins hit by channel 1", expected_bins.size()));
    if (expected_bins.size() == 0) tb_error("register_header: no histogram hit");
  endtask

  task automatic header_pulse_run();
    int unsigned ctrl;
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    ctrl = hdr32("CM_CH_CTRL_RESET") | header_field_word("CM_CH_CTRL_ENABLE", 1);
    for (int ch = 0; ch < 2; ch++) cm_tb.u_apb.write(hdr_apply32("CM_CH_REG", ch, hdr32("CM_CH_CTRL")), ctrl);
    header_load_tree();
    cm_tb.u_apb.write(hdr32("CM_HIST_SCORE"), header_field_word("CM_HIST_SCORE_OFFSET", 32'(-1024) & 'hFF_FFFF)
                      | header_field_word("CM_HIST_SCORE_SHIFT", 5));
    cm_tb.u_apb.write(hdr32("CM_HIST_ENERGY"), header_field_word("CM_HIST_ENERGY_OFFSET", 0)
                      | header_field_word("CM_HIST_ENERGY_SHIFT", 11));
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_wave.configure(WAVE_ADDR, 'h8000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 60, 60, 6);
    cm_tb.u_ring.keep = 1'b1;
    cm_tb.u_wave.keep = 1'b1;
    capture_begin();
    host_start(6000);
    wave_host_start(6000);
    samples(80);
    for (int index = 0; index < 24; index++) begin
      fire(index % 2, 1.0, amplitude(300, 6000), coin());
      samples(prng_range(prng, 150, 260));
    end
    capture_stop("register_header", 1'b0, 1'b0);
    header_records();
  endtask

  // ==========================================================================
  // Every macro of the header
  // ==========================================================================
  task automatic header_completeness();
    string       line;
    int          file;
    int          defined;
    int          at_ports;
    bit          parsed[string];
    file = $fopen(HEADER_PATH, "r");
    if (file == 0) begin
      tb_error($sformatf("register_header: %s cannot be opened", HEADER_PATH));
      return;
    end
    defined = 0;
    while ($fgets(line, file) != 0) begin
      string name;
      if (line.len() < 9 || line.substr(0, 7) != "#define ") continue;
      name = "";
      for (int index = 8; index < line.len(); index++) begin
        byte character;
        character = line[index];
        if (!((character >= "A" && character <= "Z") || (character >= "0" && character <= "9") || character == "_")) break;
        name = $sformatf("%s%c", name, character);
      end
      // Include guard
      if (name == "CM_REGS_H") continue;
      parsed[name] = 1'b1;
      defined++;
      if (!header_values.exists(name)) tb_error($sformatf("%s: defined in %s but missing from the test's table", name, HEADER_PATH));
    end
    $fclose(file);

    at_ports = 0;
    foreach (header_values[name]) begin
      if (!parsed.exists(name)) tb_error($sformatf("%s: in the test's table but not defined in %s", name, HEADER_PATH));
      if (!header_compared.exists(name)) tb_error($sformatf("%s: not compared with the specification", name));
      if (header_used.exists(name)) begin
        at_ports++;
        if (header_static.exists(name)) tb_error($sformatf("%s: used at the ports but listed as compared only", name));
      end else if (!header_static.exists(name)) begin
        tb_error($sformatf("%s: neither used at the ports nor listed with a reason", name));
      end
    end
    foreach (header_static[name]) begin
      tb_note($sformatf("register_header: %s compared with the specification only, because %s", name, header_static[name]));
    end
    tb_note($sformatf("register_header: %0d macros defined, %0d used at the ports, %0d compared only; %0d comparisons with the specification, %0d port checks, %0d header faults",
                      defined, at_ports, header_static.size(), header_compares, header_port_checks, header_faults));
  endtask

  // ==========================================================================
  // Steps
  // ==========================================================================
  // Each step runs in a process of its own, so that no process holds the
  // whole test (see the selection in the test module)
  localparam int HEADER_STEP_NONE     = 0;
  localparam int HEADER_STEP_RESET    = 1;
  localparam int HEADER_STEP_FIELDS   = 2;
  localparam int HEADER_STEP_CONTROLS = 3;
  localparam int HEADER_STEP_UNITS    = 4;
  localparam int HEADER_STEP_WINDOWS  = 5;
  localparam int HEADER_STEP_RUN      = 6;

  int header_step = HEADER_STEP_NONE;

  task automatic header_run_step(input int step);
    header_step = step;
    wait (header_step == HEADER_STEP_NONE);
  endtask

  initial begin : p_header_reset
    forever begin
      wait (header_step == HEADER_STEP_RESET);
      header_reset_values();
      header_step = HEADER_STEP_NONE;
    end
  end

  initial begin : p_header_fields
    forever begin
      wait (header_step == HEADER_STEP_FIELDS);
      header_field_writes();
      header_write(hdr32("CM_IRQ_STATUS"), hdr32("CM_IRQ_ALL_MASK"), 1'b0, 1'b1, "IRQ_STATUS cleared");
      header_step = HEADER_STEP_NONE;
    end
  end

  initial begin : p_header_controls
    forever begin
      wait (header_step == HEADER_STEP_CONTROLS);
      header_counters();
      header_run_bit();
      header_calc_busy();
      header_interrupts();
      header_timestamp();
      header_swap_arm();
      header_limits();
      header_rings();
      header_write(hdr32("CM_IRQ_STATUS"), hdr32("CM_IRQ_ALL_MASK"), 1'b0, 1'b1, "IRQ_STATUS cleared");
      header_step = HEADER_STEP_NONE;
    end
  end

  initial begin : p_header_units
    forever begin
      wait (header_step == HEADER_STEP_UNITS);
      header_analyzer();
      header_time_of_flight();
      header_step = HEADER_STEP_NONE;
    end
  end

  initial begin : p_header_windows
    forever begin
      wait (header_step == HEADER_STEP_WINDOWS);
      header_model_window();
      header_histogram_window();
      header_step = HEADER_STEP_NONE;
    end
  end

  initial begin : p_header_run
    forever begin
      wait (header_step == HEADER_STEP_RUN);
      header_gain_track();
      header_pulse_run();
      header_gain_limits();
      header_step = HEADER_STEP_NONE;
    end
  end

  `include "cm_tb_test_header_gain.svh"

  task automatic register_header();
    header_faults      = 0;
    header_compares    = 0;
    header_port_checks = 0;
    header_load();
    spec_map();
    header_static_list();
    header_during_sweeps();
    boot();

    // Header against the specification
    header_static_map();
    header_static_constants();
    header_static_windows();
    header_gain_static();

    // Header against the block
    header_run_step(HEADER_STEP_RESET);
    header_run_step(HEADER_STEP_FIELDS);
    header_run_step(HEADER_STEP_GAIN);
    header_run_step(HEADER_STEP_CONTROLS);
    header_run_step(HEADER_STEP_UNITS);
    header_run_step(HEADER_STEP_WINDOWS);
    header_run_step(HEADER_STEP_RUN);
    header_completeness();
  endtask

  /* verilator lint_on WIDTHEXPAND */
