// ============================================================================
// cm_tb_test_header_gain.svh : gain tracking macros against the block
// ============================================================================

  // ==========================================================================
  // Specification of the gain registers
  // ==========================================================================
  localparam int GAIN_ENERGY_LOW  = -(1 << 20);
  localparam int GAIN_ENERGY_HIGH = (1 << 20) - 1;

  function automatic void spec_map_gain();
    spec_register("CM_GAIN_CTRL", HEADER_GAIN, 'h180, 0, "CM_GAIN_CTRL_RESET");
    spec_register("CM_GAIN_EDGE", HEADER_GAIN, 'h184, 'h0000_1000, "CM_GAIN_EDGE_RESET");
    spec_register("CM_GAIN_HALF", HEADER_GAIN, 'h188, 'h0000_0400, "CM_GAIN_HALF_RESET");
    spec_register("CM_GAIN_WEIGHT", HEADER_GAIN, 'h18C, 'h0000_0101, "CM_GAIN_WEIGHT_RESET");
    spec_register("CM_GAIN_THRESHOLD", HEADER_GAIN, 'h190, 'h0000_0040, "CM_GAIN_THRESHOLD_RESET");
    spec_register("CM_GAIN_STEP", HEADER_GAIN, 'h194, 'h0040_0001, "CM_GAIN_STEP_RESET");
    spec_register("CM_GAIN_LIMIT", HEADER_GAIN, 'h198, 0, "CM_GAIN_LIMIT_RESET");
    spec_register("CM_GAIN_LIVE", HEADER_LIVE, 'h1C0, 'h0000_0100, "CM_GAIN_LIVE_RESET");

    spec_field("CM_GAIN_CTRL_ENABLE", "CM_GAIN_CTRL", 0, 16, 0, 1'b1);
    spec_field("CM_GAIN_EDGE", "CM_GAIN_EDGE", 0, 21, 'h1000, 1'b1);
    spec_field("CM_GAIN_HALF", "CM_GAIN_HALF", 0, 21, 'h400, 1'b1);
    spec_field("CM_GAIN_WEIGHT_LOW", "CM_GAIN_WEIGHT", 0, 8, 1, 1'b1);
    spec_field("CM_GAIN_WEIGHT_HIGH", "CM_GAIN_WEIGHT", 8, 8, 1, 1'b1);
    spec_field("CM_GAIN_THRESHOLD", "CM_GAIN_THRESHOLD", 0, 16, 'h40, 1'b1);
    spec_field("CM_GAIN_STEP_STEP", "CM_GAIN_STEP", 0, 16, 1, 1'b1);
    spec_field("CM_GAIN_STEP_LIMIT", "CM_GAIN_STEP", 16, 16, 'h40, 1'b1);
    spec_field("CM_GAIN_LIMIT_FLAGS", "CM_GAIN_LIMIT", 0, 16, 0, 1'b0);
    spec_field("CM_GAIN_LIVE_GAIN", "CM_GAIN_LIVE", 0, 16, 'h100, 1'b0);
    spec_field("CM_GAIN_LIVE_ACCUM", "CM_GAIN_LIVE", 16, 16, 0, 1'b0);
  endfunction

  // Limits of section 20.5 and the GAIN_LIVE formula
  function automatic void header_gain_static();
    int channels[3] = '{0, 7, 15};
    header_expect("CM_GAIN_LIVE_BASE", 'h1C0);
    header_expect("CM_GAIN_LIVE_STRIDE", 4);
    header_expect("CM_GAIN_ENERGY_MIN", longint'(GAIN_ENERGY_LOW));
    header_expect("CM_GAIN_ENERGY_MAX", longint'(GAIN_ENERGY_HIGH));
    header_expect("CM_GAIN_THRESHOLD_MAX", 32767);
    foreach (channels[index]) begin
      header_expect_apply("CM_GAIN_LIVE", channels[index], 0, 'h1C0 + 4 * channels[index]);
    end
  endfunction

  // ==========================================================================
  // Range rules
  // ==========================================================================
  // Words the specification gives each loop setting after the writes so far
  int unsigned header_gain_words[string];

  function automatic int gain_signed21(int unsigned word);
    return int'({{11{word[20]}}, word[20:0]});
  endfunction

  // Range rules of section 20.5 on a whole word, against the current values
  // of the other settings
  function automatic bit spec_gain_legal(string name, int unsigned word);
    int edge_energy;
    int half_width;
    int low_weight;
    int high_weight;
    int threshold;
    edge_energy = gain_signed21(header_gain_words["CM_GAIN_EDGE"]);
    half_width  = int'(header_gain_words["CM_GAIN_HALF"] & 'h1F_FFFF);
    low_weight  = int'(header_gain_words["CM_GAIN_WEIGHT"] & 'hFF);
    high_weight = int'((header_gain_words["CM_GAIN_WEIGHT"] >> 8) & 'hFF);
    threshold   = int'(header_gain_words["CM_GAIN_THRESHOLD"] & 'hFFFF);
    case (name)
      "CM_GAIN_EDGE": begin
        edge_energy = gain_signed21(word);
        return edge_energy - half_width >= GAIN_ENERGY_LOW && edge_energy + half_width <= GAIN_ENERGY_HIGH;
      end
      "CM_GAIN_HALF": begin
        half_width = int'(word & 'h1F_FFFF);
        return half_width >= 1 && edge_energy - half_width >= GAIN_ENERGY_LOW
               && edge_energy + half_width <= GAIN_ENERGY_HIGH;
      end
      "CM_GAIN_WEIGHT": begin
        low_weight  = int'(word & 'hFF);
        high_weight = int'((word >> 8) & 'hFF);
        return low_weight >= 1 && high_weight >= 1 && low_weight <= threshold && high_weight <= threshold;
      end
      "CM_GAIN_THRESHOLD": begin
        threshold = int'(word & 'hFFFF);
        return threshold >= low_weight && threshold >= high_weight && threshold <= 32767;
      end
      "CM_GAIN_STEP": return (word & 'hFFFF) >= 1;
      default:        return 1'b1;
    endcase
  endfunction

  // ==========================================================================
  // Writes in range
  // ==========================================================================
  // A whole word that the specification accepts, read back
  task automatic header_gain_set(input string name, input int unsigned word, input string what);
    int unsigned seen;
    if (!spec_gain_legal(name, word)) tb_error($sformatf("%s: 0x%08h is out of range, the test's own sequence is wrong", what, word));
    header_write(hdr32(name), word, 1'b0, 1'b1, what);
    header_read(hdr32(name), seen, what);
    if (seen != word) header_fault(name, {what, " read back"}, word, seen);
    header_gain_words[name] = word;
  endtask

  // Candidates written through the header's mask as in header_field_test,
  // with those out of range left unwritten. The written ones must together
  // set every bit of reach, the bits that some value in range can set.
  task automatic header_gain_field(input string stem, input string name, input int lsb, input int width,
                                   input int unsigned reach, input int unsigned extras[$],
                                   inout int fields, inout int skipped);
    int unsigned ones;
    int unsigned candidates[$];
    int unsigned tried[$];
    int unsigned header_mask;
    int unsigned mask;
    int unsigned covered;
    int          shift;
    int          address;
    ones        = width >= 32 ? 32'hFFFF_FFFF : (32'h1 << width) - 1;
    candidates  = '{ones, 32'hAAAA_AAAA & ones, 32'h5555_5555 & ones, 32'h1 << (width - 1),
                    (32'h1 << (width - 1)) - 1, 1};
    foreach (extras[index]) candidates.push_back(extras[index] & ones);
    header_mask = hdr32({stem, "_MASK"});
    shift       = int'(hdr32({stem, "_SHIFT"}));
    mask        = ones << lsb;
    address     = int'(hdr32(name));
    covered     = 0;

    foreach (candidates[index]) begin
      int unsigned current;
      int unsigned data;
      int unsigned expected;
      int unsigned seen;
      bit          repeated;
      repeated = 1'b0;
      foreach (tried[earlier]) repeated |= tried[earlier] == candidates[index];
      if (repeated) continue;
      tried.push_back(candidates[index]);
      current  = header_gain_words[name];
      data     = (current & ~header_mask) | ((candidates[index] << shift) & header_mask);
      expected = (current & ~mask) | ((candidates[index] << lsb) & mask);
      if (!spec_gain_legal(name, expected)) begin
        skipped++;
        continue;
      end
      header_write(address, data, 1'b0, 1'b1, $sformatf("%s = 0x%0h", stem, candidates[index]));
      header_read(address, seen, stem);
      if (seen != expected) begin
        header_fault({stem, "_MASK"}, $sformatf("read back after writing 0x%0h through the header", candidates[index]),
                     expected, seen);
      end
      header_gain_words[name] = expected;
      covered |= candidates[index];
    end
    if (covered != reach) begin
      tb_error($sformatf("%s: values in range set bits 0x%0h of the field, 0x%0h expected", stem, covered, reach));
    end
    fields++;
  endtask

  // K is raised before the weights and lowered after them, and E_c and H
  // are moved so that each stays in range with the other
  task automatic header_gain_writes();
    int unsigned energy_min;
    int unsigned energy_max;
    int unsigned threshold_max;
    int unsigned seen;
    int          fields;
    int          skipped;
    fields  = 0;
    skipped = 0;
    foreach (header_registers[index]) begin
      if (header_registers[index].group == HEADER_GAIN) begin
        header_gain_words[header_registers[index].name] = header_registers[index].reset;
      end
    end
    energy_min    = hdr32("CM_GAIN_ENERGY_MIN");
    energy_max    = hdr32("CM_GAIN_ENERGY_MAX");
    threshold_max = hdr32("CM_GAIN_THRESHOLD_MAX");

    // Enable mask
    header_gain_field("CM_GAIN_CTRL_ENABLE", "CM_GAIN_CTRL", 0, 16, 'hFFFF, {}, fields, skipped);
    header_gain_set("CM_GAIN_CTRL", hdr32("CM_GAIN_CTRL_RESET"), "GAIN_CTRL restored");

    // E_c with H = 1, up to both ends of the energy range
    header_gain_set("CM_GAIN_HALF", header_field_word("CM_GAIN_HALF", 1), "GAIN_HALF = 1");
    header_gain_field("CM_GAIN_EDGE", "CM_GAIN_EDGE", 0, 21, 'h1F_FFFF, '{energy_min + 1, energy_max - 1}, fields,
                      skipped);

    // H with E_c = 0, up to E_c + H at the top of the range
    header_gain_set("CM_GAIN_EDGE", header_field_word("CM_GAIN_EDGE", 0), "GAIN_EDGE = 0");
    header_gain_field("CM_GAIN_HALF", "CM_GAIN_HALF", 0, 21, 'h0F_FFFF, '{energy_max}, fields, skipped);
    header_gain_set("CM_GAIN_HALF", hdr32("CM_GAIN_HALF_RESET"), "GAIN_HALF restored");
    header_gain_set("CM_GAIN_EDGE", hdr32("CM_GAIN_EDGE_RESET"), "GAIN_EDGE restored");

    // K up to its limit, which leaves every weight in range
    header_gain_field("CM_GAIN_THRESHOLD", "CM_GAIN_THRESHOLD", 0, 16, 'h7FFF, '{threshold_max}, fields, skipped);
    header_gain_set("CM_GAIN_THRESHOLD", header_field_word("CM_GAIN_THRESHOLD", threshold_max),
                    "GAIN_THRESHOLD at CM_GAIN_THRESHOLD_MAX");
    header_gain_field("CM_GAIN_WEIGHT_LOW", "CM_GAIN_WEIGHT", 0, 8, 'hFF, {}, fields, skipped);
    header_gain_field("CM_GAIN_WEIGHT_HIGH", "CM_GAIN_WEIGHT", 8, 8, 'hFF, {}, fields, skipped);

    // K down to the larger weight, then the weights and K restored
    header_gain_set("CM_GAIN_WEIGHT", header_field_word("CM_GAIN_WEIGHT_LOW", 'h80)
                    | header_field_word("CM_GAIN_WEIGHT_HIGH", 'hFF), "GAIN_WEIGHT a = 128, b = 255");
    header_gain_set("CM_GAIN_THRESHOLD", header_field_word("CM_GAIN_THRESHOLD", 'hFF), "GAIN_THRESHOLD = max(a, b)");
    header_gain_set("CM_GAIN_WEIGHT", hdr32("CM_GAIN_WEIGHT_RESET"), "GAIN_WEIGHT restored");
    header_gain_set("CM_GAIN_THRESHOLD", hdr32("CM_GAIN_THRESHOLD_RESET"), "GAIN_THRESHOLD restored");

    // Step size and limit
    header_gain_field("CM_GAIN_STEP_STEP", "CM_GAIN_STEP", 0, 16, 'hFFFF, {}, fields, skipped);
    header_gain_field("CM_GAIN_STEP_LIMIT", "CM_GAIN_STEP", 16, 16, 'hFFFF, '{0}, fields, skipped);
    header_gain_set("CM_GAIN_STEP", hdr32("CM_GAIN_STEP_RESET"), "GAIN_STEP restored");

    // Limit flags, none set, so a write of ones leaves 0
    header_write(hdr32("CM_GAIN_LIMIT"), hdr32("CM_GAIN_LIMIT_FLAGS_MASK"), 1'b0, 1'b1, "GAIN_LIMIT all flags");
    header_read(hdr32("CM_GAIN_LIMIT"), seen, "GAIN_LIMIT");
    header_field_expect("CM_GAIN_LIMIT_FLAGS", seen, 0, "GAIN_LIMIT after writing ones with no flag set");
    header_port_checks++;
    if (seen != 0) header_fault("CM_GAIN_LIMIT", "GAIN_LIMIT after writing ones with no flag set", 0, seen);

    tb_note($sformatf("register_header: %0d gain fields written in range and restored, %0d candidates out of range not written",
                      fields, skipped));
  endtask

  // ==========================================================================
  // Live gains
  // ==========================================================================
  // A CH_ENERGY write loads the channel's G and clears its A, which GAIN_LIVE
  // shows at CM_GAIN_LIVE_BASE + CM_GAIN_LIVE_STRIDE x channel
  task automatic header_gain_live();
    int unsigned gains[4] = '{'hFFFF, 0, 'hAAAA, 'h5555};
    int unsigned energy_reset;
    int          channels;
    energy_reset = hdr32("CM_CH_ENERGY_RESET");
    channels     = int'(hdr32("CM_CHANNEL_COUNT"));
    for (int ch = 0; ch < channels; ch++) begin
      int unsigned gain;
      int unsigned value;
      int          address;
      string       what;
      gain    = ch < 4 ? gains[ch] : 'h100 + 'h123 * ch;
      address = int'(hdr32("CM_GAIN_LIVE_BASE") + hdr32("CM_GAIN_LIVE_STRIDE") * ch);
      what    = $sformatf("GAIN_LIVE of channel %0d", ch);
      header_port_checks++;
      if (address != int'(hdr_apply32("CM_GAIN_LIVE", ch))) begin
        header_fault($sformatf("CM_GAIN_LIVE(%0d)", ch), "address against base and stride", address,
                     hdr_apply32("CM_GAIN_LIVE", ch));
      end

      header_write(hdr_apply32("CM_CH_REG", ch, hdr32("CM_CH_ENERGY")),
                   (energy_reset & ~hdr32("CM_CH_ENERGY_GAIN_MASK")) | header_field_word("CM_CH_ENERGY_GAIN", gain),
                   1'b0, 1'b1, $sformatf("CH_ENERGY.GAIN = 0x%04h of channel %0d", gain, ch));
      header_read(address, value, what);
      header_field_expect("CM_GAIN_LIVE_GAIN", value, gain, {what, " after a CH_ENERGY write"});
      header_field_expect("CM_GAIN_LIVE_ACCUM", value, 0, {what, " after a CH_ENERGY write"});

      header_write(hdr_apply32("CM_CH_REG", ch, hdr32("CM_CH_ENERGY")), energy_reset, 1'b0, 1'b1,
                   $sformatf("CH_ENERGY of channel %0d restored", ch));
      header_read(address, value, what);
      header_port_checks++;
      if (value != hdr32("CM_GAIN_LIVE_RESET")) begin
        header_fault("CM_GAIN_LIVE_RESET", {what, " after CH_ENERGY is restored"}, hdr32("CM_GAIN_LIVE_RESET"), value);
      end
    end
  endtask

  // ==========================================================================
  // Limit flags in a run
  // ==========================================================================
  // Channels 0 and 1 tracked with M = 0 and K = a = b = 1, so that every
  // gamma in the windows steps and is stopped by a bound while G stays at
  // G_0 and the run's energies do not change
  task automatic header_gain_track();
    header_write(hdr32("CM_GAIN_LIMIT"), hdr32("CM_GAIN_LIMIT_FLAGS_MASK"), 1'b0, 1'b1, "GAIN_LIMIT cleared");
    header_write(hdr32("CM_IRQ_STATUS"), hdr_apply32("CM_IRQ_BIT", hdr32("CM_IRQ_GAIN_LIMIT")), 1'b0, 1'b1,
                 "IRQ_STATUS GAIN_LIMIT cleared");
    header_gain_set("CM_GAIN_EDGE", header_field_word("CM_GAIN_EDGE", 0), "GAIN_EDGE = 0");
    header_gain_set("CM_GAIN_HALF", header_field_word("CM_GAIN_HALF", hdr32("CM_GAIN_ENERGY_MAX")),
                    "GAIN_HALF at CM_GAIN_ENERGY_MAX");
    header_gain_set("CM_GAIN_THRESHOLD", header_field_word("CM_GAIN_THRESHOLD", 1), "GAIN_THRESHOLD = 1");
    header_gain_set("CM_GAIN_STEP", header_field_word("CM_GAIN_STEP_STEP", 1) | header_field_word("CM_GAIN_STEP_LIMIT", 0),
                    "GAIN_STEP with M = 0");
    header_gain_set("CM_GAIN_CTRL", header_field_word("CM_GAIN_CTRL_ENABLE", 'h3), "GAIN_CTRL channels 0 and 1");
  endtask

  // Flags expected from the gamma records of the run, then cleared by a one
  task automatic header_gain_limits();
    int unsigned expected;
    int unsigned seen;
    int unsigned cause;
    int          edge_energy;
    int          half_width;
    int          gammas;
    header_wait_idle(4000, "gain limit flags");
    edge_energy = gain_signed21(header_gain_words["CM_GAIN_EDGE"]);
    half_width  = int'(header_gain_words["CM_GAIN_HALF"] & 'h1F_FFFF);
    expected    = 0;
    gammas      = 0;
    foreach (cm_tb.u_ring.kept[index]) begin
      logic [EVENT_WORDS-1:0][AXI_DATA_W-1:0] entry;
      longint energy;
      int     channel;
      entry   = cm_tb.u_ring.kept[index];
      energy  = header_feature(entry, 6);
      channel = int'(entry[0][3:0]);
      if (entry[0][5:4] != 2'(hdr32("CM_CLASS_GAMMA"))) continue;
      if (energy < edge_energy - half_width || energy >= edge_energy + half_width) continue;
      gammas++;
      expected |= 32'h1 << channel;
    end
    if (gammas == 0) tb_error("register_header: no gamma in the gain windows, so no limit flag can be checked");

    header_read(hdr32("CM_GAIN_LIMIT"), seen, "GAIN_LIMIT after the run");
    header_field_expect("CM_GAIN_LIMIT_FLAGS", seen, expected, "GAIN_LIMIT after gammas stopped by M = 0");
    cause = hdr_apply32("CM_IRQ_BIT", hdr32("CM_IRQ_GAIN_LIMIT"));
    header_read(hdr32("CM_IRQ_STATUS"), seen, "IRQ_STATUS after the run");
    header_port_checks++;
    if ((seen & cause) != (expected != 0 ? 32'h1 << 15 : 0)) begin
      header_fault("CM_IRQ_GAIN_LIMIT", "IRQ_STATUS after gammas stopped by M = 0", expected != 0 ? 32'h1 << 15 : 0,
                   seen & cause);
    end
    for (int ch = 0; ch < 2; ch++) begin
      header_read(hdr_apply32("CM_GAIN_LIVE", ch), seen, "GAIN_LIVE after the run");
      header_field_expect("CM_GAIN_LIVE_GAIN", seen, header_field_of("CM_CH_ENERGY_GAIN", hdr32("CM_CH_ENERGY_RESET")),
                          $sformatf("GAIN_LIVE of channel %0d held at G_0 by M = 0", ch));
      header_field_expect("CM_GAIN_LIVE_ACCUM", seen, 0, $sformatf("GAIN_LIVE of channel %0d with K = 1", ch));
    end

    // Write-one clears
    header_write(hdr32("CM_GAIN_LIMIT"), header_field_word("CM_GAIN_LIMIT_FLAGS", expected), 1'b0, 1'b1,
                 "GAIN_LIMIT flags cleared");
    header_read(hdr32("CM_GAIN_LIMIT"), seen, "GAIN_LIMIT after its clear");
    header_field_expect("CM_GAIN_LIMIT_FLAGS", seen, 0, "GAIN_LIMIT after writing its set flags");
    header_write(hdr32("CM_IRQ_STATUS"), cause, 1'b0, 1'b1, "IRQ_STATUS GAIN_LIMIT cleared");
    header_read(hdr32("CM_IRQ_STATUS"), seen, "IRQ_STATUS after its clear");
    header_port_checks++;
    if ((seen & cause) != 0) header_fault("CM_IRQ_GAIN_LIMIT", "IRQ_STATUS after writing its bit", 0, seen & cause);
    tb_note($sformatf("register_header: %0d gammas in the gain windows, GAIN_LIMIT flags 0x%04h", gammas, expected));

    // Settings back to their reset values, K after the weights' rule allows it
    header_gain_set("CM_GAIN_CTRL", hdr32("CM_GAIN_CTRL_RESET"), "GAIN_CTRL restored");
    header_gain_set("CM_GAIN_STEP", hdr32("CM_GAIN_STEP_RESET"), "GAIN_STEP restored");
    header_gain_set("CM_GAIN_THRESHOLD", hdr32("CM_GAIN_THRESHOLD_RESET"), "GAIN_THRESHOLD restored");
    header_gain_set("CM_GAIN_HALF", hdr32("CM_GAIN_HALF_RESET"), "GAIN_HALF restored");
    header_gain_set("CM_GAIN_EDGE", hdr32("CM_GAIN_EDGE_RESET"), "GAIN_EDGE restored");
  endtask

  // ==========================================================================
  // Step
  // ==========================================================================
  localparam int HEADER_STEP_GAIN = 7;

  initial begin : p_header_gain
    forever begin
      wait (header_step == HEADER_STEP_GAIN);
      header_gain_writes();
      header_gain_live();
      header_step = HEADER_STEP_NONE;
    end
  end
