// ============================================================================
// cm_tb_test_header_ports.svh : register header reset values, fields and controls
// ============================================================================

  // ==========================================================================
  // Port access
  // ==========================================================================
  // A read compared with the model by the driver where the model knows the
  // value; first and last are the setup and completion edges of the transfer
  task automatic header_read(input int address, output int unsigned value, input string what);
    bit error;
    cm_tb.u_apb.read(address, value, error);
    header_port_checks++;
    if (error) tb_error($sformatf("%s: read 0x%04h returned PSLVERR", what, address));
  endtask

  task automatic header_timed_read(input int address, output int unsigned value,
                                   output longint first, output longint last, input string what);
    first = tb_edge + 2;
    header_read(address, value, what);
    last = tb_edge;
  endtask

  task automatic header_write(input int address, input int unsigned data, input bit refused,
                              input bit idle, input string what);
    bit error;
    cm_tb.u_apb.write_known(address, data, 'hF, idle, error);
    header_port_checks++;
    if (error != refused) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h %s, the specification %s it", what, address,
                         data, error ? "refused" : "accepted", refused ? "refuses" : "accepts"));
    end
  endtask

  task automatic header_wait_edge(input longint target);
    while (tb_edge < target) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
  endtask

  // Field of a word read through the header's mask and shift
  function automatic int unsigned header_field_of(string stem, int unsigned value);
    return (value & hdr32({stem, "_MASK"})) >> hdr32({stem, "_SHIFT"});
  endfunction

  function automatic int unsigned header_field_word(string stem, int unsigned field);
    return (field << hdr32({stem, "_SHIFT"})) & hdr32({stem, "_MASK"});
  endfunction

  // Field of a read word against the value the specification gives
  function automatic void header_field_expect(string stem, int unsigned value, int unsigned expected,
                                              string what);
    int unsigned seen;
    seen = header_field_of(stem, value);
    header_port_checks++;
    if (seen != expected) header_fault({stem, "_MASK"}, what, expected, seen);
  endfunction

  // ==========================================================================
  // Reset values
  // ==========================================================================
  // Read while the reset sweeps run, before the block is idle
  task automatic header_during_sweeps();
    int unsigned value;
    longint      first;
    longint      last;
    header_timed_read(hdr32("CM_MSR_STATUS"), value, first, last, "MSR_STATUS in the reset sweep");
    if (last < 80) begin
      header_port_checks++;
      if (value != hdr32("CM_MSR_STATUS_RESET")) header_fault("CM_MSR_STATUS_RESET", "MSR_STATUS in the reset sweep", hdr32("CM_MSR_STATUS_RESET"), value);
      header_field_expect("CM_MSR_STATUS_BUSY", value, 1, "MSR_STATUS in the reset sweep");
      header_field_expect("CM_MSR_STATUS_CLEARING", value, 1, "MSR_STATUS in the reset sweep");
    end else begin
      tb_error($sformatf("register_header: MSR_STATUS read at edge %0d, after the reset sweep", last));
    end
    header_timed_read(hdr32("CM_TOF_STATUS"), value, first, last, "TOF_STATUS in the reset sweep");
    if (last < 136) begin
      header_port_checks++;
      if (value != hdr32("CM_TOF_STATUS_RESET")) header_fault("CM_TOF_STATUS_RESET", "TOF_STATUS in the reset sweep", hdr32("CM_TOF_STATUS_RESET"), value);
      header_field_expect("CM_TOF_STATUS_BUSY", value, 1, "TOF_STATUS in the reset sweep");
      header_field_expect("CM_TOF_STATUS_CLEARING", value, 1, "TOF_STATUS in the reset sweep");
    end else begin
      tb_error($sformatf("register_header: TOF_STATUS read at edge %0d, after the reset sweep", last));
    end
    header_read(hdr32("CM_STATUS"), value, "STATUS in the reset sweep");
    header_field_expect("CM_STATUS_HIST_CLEARING", value, 1, "STATUS in the reset sweep");
    header_field_expect("CM_STATUS_IDLE", value, 0, "STATUS in the reset sweep");
    header_read(hdr32("CM_HIST_CTRL"), value, "HIST_CTRL in the reset sweep");
    header_field_expect("CM_HIST_CTRL_CLEAR", value, 1, "HIST_CTRL in the reset sweep");
  endtask

  task automatic header_reset_register(input header_register_t entry, input int number);
    int unsigned value;
    int unsigned expected;
    longint      first;
    longint      last;
    int          address;
    string       what;
    what     = spec_instances(entry) > 1 ? $sformatf("%s of copy %0d", entry.name, number) : entry.name;
    address  = header_address(entry, number);
    expected = entry.reset + entry.step * number;
    header_port_checks++;
    if (address != spec_address(entry, number)) begin
      header_fault(entry.group == HEADER_GLOBAL ? entry.name : $sformatf("%s address", what),
                   "address against the specification", spec_address(entry, number), address);
    end
    header_timed_read(address, value, first, last, what);
    case (entry.check)
      HEADER_TIMESTAMP: begin
        if (longint'(value) < first || longint'(value) > last) begin
          tb_error($sformatf("%s: reads 0x%08h, the timestamp of an edge from %0d to %0d expected",
                             what, value, first, last));
        end
      end
      HEADER_EDGES: begin
        if (value == 0 || longint'(value) > last + 1) begin
          tb_error($sformatf("%s: reads %0d, every edge since reset counted (at most %0d)", what,
                             value, last + 1));
        end
      end
      default: begin
        if (value != expected) header_fault(what, "reset value against the specification", expected, value);
      end
    endcase

    // Reset macros of the header against the block
    if (entry.reset_macro == "CM_TOF_SLOT_RESET") begin
      if (value != hdr_apply32(entry.reset_macro, number)) begin
        header_fault($sformatf("CM_TOF_SLOT_RESET(%0d)", number), "header reset value against the block",
                     value, hdr_apply32(entry.reset_macro, number));
      end
    end else if (entry.reset_macro != "") begin
      if (value != hdr32(entry.reset_macro)) begin
        header_fault(entry.reset_macro, "header reset value against the block", value, hdr32(entry.reset_macro));
      end
    end

    // Every field through the header's mask and shift
    foreach (header_fields[index]) begin
      header_field_t field;
      int unsigned   seen;
      field = header_fields[index];
      if (field.register_name != entry.name || entry.check != HEADER_EXACT) continue;
      seen = (value & header_field_mask(field)) >> header_field_shift(field);
      header_port_checks++;
      if (seen != field.reset + field.step * number) begin
        header_fault(field_label(field), $sformatf("reset field of %s", what), field.reset + field.step * number, seen);
      end
      if (field.index >= 0 && hdr_apply32("CM_CLASSES_MAP", value, field.index) != field.reset) begin
        header_fault($sformatf("CM_CLASSES_MAP(value, %0d)", field.index), "reset map entry", field.reset,
                     hdr_apply32("CM_CLASSES_MAP", value, field.index));
      end
    end
  endtask

  task automatic header_reset_values();
    int unsigned value;
    foreach (header_registers[index]) begin
      for (int number = 0; number < spec_instances(header_registers[index]); number++) begin
        header_reset_register(header_registers[index], number);
      end
    end

    // Both model pages at their reset values, reached through BANK_SEL
    for (int bank = 0; bank < int'(hdr32("CM_BANK_COUNT")); bank++) begin
      header_write(hdr32("CM_BANK_SEL"), header_field_word("CM_BANK_SEL_SEL", bank), 1'b0, 1'b1, "BANK_SEL");
      header_read(hdr32("CM_MODEL"), value, "MODEL");
      header_field_expect("CM_MODEL_T", value, 1, $sformatf("MODEL of bank %0d", bank));
      header_read(hdr32("CM_CLASSES"), value, "CLASSES");
      if (value != hdr32("CM_CLASSES_RESET")) header_fault("CM_CLASSES_RESET", $sformatf("CLASSES of bank %0d", bank), hdr32("CM_CLASSES_RESET"), value);
      for (int k = 0; k < 4; k++) begin
        header_read(hdr_apply32("CM_BASE_SCORE_REG", k), value, "base score");
        header_field_expect("CM_BASE_SCORE", value, 0, $sformatf("base score %0d of bank %0d", k, bank));
      end
      header_read(hdr32("CM_BANK_STATUS"), value, "BANK_STATUS");
      if (hdr_apply32("CM_BANK_STATUS_STATE", value, bank) != (bank == 0 ? hdr32("CM_BANK_ACTIVE") : hdr32("CM_BANK_STANDBY"))) begin
        header_fault($sformatf("CM_BANK_STATUS_STATE(value, %0d)", bank), "state after reset", bank == 0 ? 1 : 0,
                     hdr_apply32("CM_BANK_STATUS_STATE", value, bank));
      end
      if (((value >> hdr_apply32("CM_BANK_STATUS_STATE_SHIFT", bank)) & 3) != (bank == 0 ? 1 : 0)) begin
        header_fault($sformatf("CM_BANK_STATUS_STATE_SHIFT(%0d)", bank), "state after reset", bank == 0 ? 1 : 0,
                     (value >> hdr_apply32("CM_BANK_STATUS_STATE_SHIFT", bank)) & 3);
      end
    end
    header_write(hdr32("CM_BANK_SEL"), 0, 1'b0, 1'b1, "BANK_SEL");

    // ID and VERSION against the header's values
    header_read(hdr32("CM_ID"), value, "ID");
    if (value != hdr32("CM_ID_VALUE")) header_fault("CM_ID_VALUE", "ID read at CM_ID", hdr32("CM_ID_VALUE"), value);
    header_read(hdr32("CM_VERSION"), value, "VERSION");
    if (value != hdr32("CM_VERSION_VALUE")) header_fault("CM_VERSION_VALUE", "VERSION read at CM_VERSION", hdr32("CM_VERSION_VALUE"), value);
  endtask

  // ==========================================================================
  // Writable fields
  // ==========================================================================
  // Limits that depend on other registers, read before each field
  int unsigned header_latency_min;
  int unsigned header_tree_max;
  int unsigned header_msr_delay;
  int unsigned header_msr_gate;

  // Field rules of sections 14, 17, 18 and 19 on a whole word, with the
  // specification's bit positions
  function automatic bit spec_legal(string name, int unsigned word);
    int unsigned gate;
    int          start;
    case (name)
      "CM_LATENCY":  return word[11:0] >= header_latency_min;
      "CM_MODEL":    return word[6:0] >= 1 && word[6:0] <= header_tree_max;
      "CM_TREE_MAX": return word[6:0] >= 1 && word[6:0] <= 64;
      "CM_CLASSES": begin
        return word[2:0] >= 1 && word[2:0] <= 4 && word[9:8] != 3 && word[11:10] != 3
               && word[13:12] != 3 && word[15:14] != 3;
      end
      "CM_CH_CTRL":    return word[11:8] >= 1 && word[11:8] <= 8;
      "CM_CH_TRIGGER": return word[29:16] >= 1 && word[29:16] <= word[13:0];
      "CM_CH_GATE0": begin
        return word[4:0] <= 16 && word[15:8] >= 1 && word[23:16] >= 1 && word[28:24] >= 1
               && word[28:24] <= 16;
      end
      "CM_CH_GATE1":  return word[31:24] >= 1;
      "CM_MSR_GATE":  return word[27:16] >= 1 && 32'(word[9:0]) + 32'(word[27:16]) <= header_msr_delay;
      "CM_MSR_DELAY": begin
        gate = header_msr_gate;
        return 32'(word[12:0]) >= 32'(gate[9:0]) + 32'(gate[27:16]);
      end
      "CM_TOF_SLOT": return word[3:0] != word[7:4];
      "CM_TOF_WINDOW": begin
        start = int'($signed(word[15:0]));
        return start >= -16384 && start + (128 << word[18:16]) <= 16384;
      end
      default: return 1'b1;
    endcase
  endfunction

  // Word the candidates of a field are merged into
  function automatic int unsigned header_field_base(header_field_t field, int unsigned original);
    if (field.stem == "CM_CH_TRIGGER_REARM") return original | 'h3FFF;
    if (field.stem == "CM_TOF_WINDOW_W") return original & 'hFFFF_0000;
    return original;
  endfunction

  // Registers that other fields' limits need, set before the field
  task automatic header_field_prepare(input header_field_t field);
    if (field.stem == "CM_LATENCY_L") begin
      wait_calc();
      header_read(hdr32("CM_LATENCY_MIN"), header_latency_min, "LATENCY_MIN");
    end
    if (field.stem == "CM_MODEL_T") begin
      header_write(hdr32("CM_TREE_MAX"), header_field_word("CM_TREE_MAX", hdr32("CM_MODEL_T_MAX")), 1'b0,
                   1'b1, "TREE_MAX at CM_MODEL_T_MAX");
      header_tree_max = hdr32("CM_MODEL_T_MAX");
    end
    if (field.stem == "CM_MSR_GATE_G") begin
      header_write(hdr32("CM_MSR_DELAY"), header_field_word("CM_MSR_DELAY_D", hdr32("CM_MSR_DELAY_D_MAX")),
                   1'b0, 1'b1, "MSR_DELAY at CM_MSR_DELAY_D_MAX");
    end
    header_read(hdr32("CM_MSR_DELAY"), header_msr_delay, "MSR_DELAY");
    header_read(hdr32("CM_MSR_GATE"), header_msr_gate, "MSR_GATE");
  endtask

  task automatic header_field_finish(input header_field_t field);
    if (field.stem == "CM_MODEL_T") begin
      header_write(hdr32("CM_TREE_MAX"), header_field_word("CM_TREE_MAX", hdr32("CM_TREE_MAX_RESET")), 1'b0,
                   1'b1, "TREE_MAX back to its reset value");
      header_tree_max = hdr32("CM_TREE_MAX_RESET");
    end
    if (field.stem == "CM_MSR_GATE_G") begin
      header_write(hdr32("CM_MSR_DELAY"), hdr32("CM_MSR_DELAY_RESET"), 1'b0, 1'b1, "MSR_DELAY back to its reset value");
    end
  endtask

  // Candidates written through the header's mask: all ones, both
  // alternating patterns, the top bit alone, all bits below it and 1. Those
  // the specification refuses must be refused and change nothing, and those
  // it accepts must together set every bit of the field.
  task automatic header_field_test(input header_field_t field, input header_register_t entry,
                                   input int number);
    int unsigned ones;
    int unsigned candidates[6];
    int unsigned tried[$];
    int unsigned original;
    int unsigned restored;
    int unsigned current;
    int unsigned base;
    int unsigned header_mask;
    int unsigned mask;
    int unsigned covered;
    int          shift;
    int          address;
    string       what;
    ones         = field.width >= 32 ? 32'hFFFF_FFFF : (32'h1 << field.width) - 1;
    candidates   = '{ones, 32'hAAAA_AAAA & ones, 32'h5555_5555 & ones, 32'h1 << (field.width - 1),
                     (32'h1 << (field.width - 1)) - 1, 1};
    header_mask  = header_field_mask(field);
    shift        = header_field_shift(field);
    mask         = spec_mask(field);
    address      = header_address(entry, number);
    what         = spec_instances(entry) > 1 ? $sformatf("%s of copy %0d", field_label(field), number) : field_label(field);
    covered      = 0;

    header_field_prepare(field);
    header_read(address, original, what);
    base = header_field_base(field, original);
    if (base != original) header_write(address, base, 1'b0, 1'b1, {what, " base word"});
    current = base;
    foreach (candidates[index]) begin
      int unsigned data;
      int unsigned expected;
      int unsigned seen;
      bit          legal;
      bit          repeated;
      repeated = 1'b0;
      foreach (tried[earlier]) repeated |= tried[earlier] == candidates[index];
      if (repeated) continue;
      tried.push_back(candidates[index]);
      data     = (base & ~header_mask) | ((candidates[index] << shift) & header_mask);
      expected = (base & ~mask) | ((candidates[index] << field.lsb) & mask);
      legal    = spec_legal(entry.name, expected);
      header_write(address, data, !legal, 1'b1, $sformatf("%s = 0x%0h", what, candidates[index]));
      header_read(address, seen, what);
      if (legal) current = expected;
      if (seen != current) begin
        header_fault(what, $sformatf("read back after writing 0x%0h through the header%s",
                                     candidates[index], legal ? "" : ", refused"), current, seen);
      end
      if (legal) covered |= candidates[index];
    end
    if (covered != ones) begin
      tb_error($sformatf("%s: accepted candidates set only bits 0x%0h of the field", what, covered));
    end
    header_write(address, original, 1'b0, 1'b1, {what, " restored"});
    header_read(address, restored, what);
    if (restored != original) header_fault(what, "register restored", original, restored);
    header_field_finish(field);
  endtask

  task automatic header_field_writes();
    int fields;
    fields             = 0;
    header_tree_max    = 1;
    header_latency_min = 49;
    foreach (header_registers[index]) begin
      header_register_t entry;
      entry = header_registers[index];
      // The gain registers are written with values in range only, by header_gain_writes
      if (entry.group == HEADER_GAIN || entry.group == HEADER_LIVE) continue;
      for (int number = 0; number < spec_instances(entry); number++) begin
        foreach (header_fields[field]) begin
          if (header_fields[field].register_name != entry.name || !header_fields[field].writable) continue;
          header_field_test(header_fields[field], entry, number);
          fields++;
        end
      end
    end
    tb_note($sformatf("register_header: %0d writable fields written and restored", fields));
  endtask

  // ==========================================================================
  // Counters, run bit, interrupts and the timestamp
  // ==========================================================================
  task automatic header_counter_clear(input int address, input bit counts_edges, input string what);
    int unsigned value;
    longint      write_edge;
    longint      first;
    longint      last;
    header_write(address, 32'hFFFF_FFFF, 1'b0, 1'b1, {what, " cleared"});
    write_edge = tb_edge;
    header_timed_read(address, value, first, last, what);
    header_port_checks++;
    if (counts_edges ? longint'(value) > last - write_edge + 1 : value != 0) begin
      tb_error($sformatf("%s: reads %0d after a clearing write at edge %0d", what, value, write_edge));
    end
  endtask

  task automatic header_counters();
    int unsigned value;
    int          channels;
    foreach (header_registers[index]) begin
      header_register_t entry;
      entry = header_registers[index];
      if (!entry.counter || entry.group == HEADER_CHANNEL) continue;
      for (int number = 0; number < spec_instances(entry); number++) begin
        header_counter_clear(header_address(entry, number), entry.name == "CM_ENGINE_CYCLES", entry.name);
      end
    end

    // Channel counters at base + stride x channel, up to the header's count
    channels = int'(hdr32("CM_CHANNEL_COUNT"));
    for (int ch = 0; ch < channels; ch++) begin
      string counters[4] = '{"CM_CH_TRIGGERS", "CM_CH_LOSSES", "CM_CH_OVERRUNS", "CM_CH_UNDERRUNS"};
      foreach (counters[index]) begin
        header_counter_clear(int'(hdr32("CM_CHANNEL_BASE") + hdr32("CM_CHANNEL_STRIDE") * ch + hdr32(counters[index])),
                             1'b0, $sformatf("%s of channel %0d", counters[index], ch));
      end
    end
    header_read(hdr32("CM_WAIT_MAX"), value, "WAIT_MAX");
    if ((value & ~hdr32("CM_WAIT_MAX_MASK")) != 0) header_fault("CM_WAIT_MAX_MASK", "WAIT_MAX bits outside the mask", 0, value);
  endtask

  task automatic header_wait_idle(input longint limit, input string what);
    int unsigned status;
    longint      start;
    start = tb_edge;
    forever begin
      header_read(hdr32("CM_STATUS"), status, "STATUS");
      if (header_field_of("CM_STATUS_IDLE", status) == 1) begin
        cm_model_idle(tb_edge);
        break;
      end
      if (tb_edge - start > limit) begin
        tb_error($sformatf("%s: STATUS.IDLE through CM_STATUS_IDLE_MASK not set within %0d edges (0x%08h)",
                           what, limit, status));
        break;
      end
      cycles(4);
    end
  endtask

  task automatic header_run_bit();
    int unsigned value;
    header_write(hdr32("CM_CTRL"), header_field_word("CM_CTRL_RUN", 1), 1'b0, 1'b1, "CTRL.RUN = 1");
    header_read(hdr32("CM_CTRL"), value, "CTRL");
    header_field_expect("CM_CTRL_RUN", value, 1, "CTRL after RUN = 1");
    header_read(hdr32("CM_STATUS"), value, "STATUS");
    header_field_expect("CM_STATUS_RUN", value, 1, "STATUS while running");
    header_field_expect("CM_STATUS_IDLE", value, 0, "STATUS while running");
    header_write(hdr32("CM_CTRL"), 0, 1'b0, 1'b0, "CTRL.RUN = 0");
    header_wait_idle(2000, "RUN cleared");
    header_read(hdr32("CM_STATUS"), value, "STATUS");
    header_field_expect("CM_STATUS_RUN", value, 0, "STATUS after RUN = 0");
    header_read(hdr32("CM_CTRL"), value, "CTRL");
    header_field_expect("CM_CTRL_RUN", value, 0, "CTRL after RUN = 0");
  endtask

  // The L_min computation after a TREE_MAX write ends within 40 cycles
  task automatic header_calc_busy();
    int unsigned value;
    int          seen;
    seen = 0;
    for (int step = 0; step < 2; step++) begin
      longint write_edge;
      longint first;
      longint last;
      header_write(hdr32("CM_TREE_MAX"), header_field_word("CM_TREE_MAX", step == 0 ? 2 : 1), 1'b0, 1'b1,
                   "TREE_MAX");
      write_edge = tb_edge;
      do begin
        header_timed_read(hdr32("CM_STATUS"), value, first, last, "STATUS");
        if (header_field_of("CM_STATUS_CALC_BUSY", value) == 1) seen++;
      end while (header_field_of("CM_STATUS_CALC_BUSY", value) == 1 && last <= write_edge + 48);
      if (header_field_of("CM_STATUS_CALC_BUSY", value) == 1) begin
        tb_error($sformatf("STATUS.CALC_BUSY through CM_STATUS_CALC_BUSY_MASK still set %0d edges after a TREE_MAX write",
                           last - write_edge));
      end
    end
    tb_note($sformatf("register_header: CALC_BUSY seen set in %0d reads after TREE_MAX writes", seen));
  endtask

  task automatic header_interrupts();
    string       causes[16] = '{"CM_IRQ_CFG_ERROR", "CM_IRQ_OVERRUN", "CM_IRQ_UNDERRUN", "CM_IRQ_LATE",
                                "CM_IRQ_EVENT_WATERMARK", "CM_IRQ_EVENT_ERROR", "CM_IRQ_EVENT_DROP",
                                "CM_IRQ_WAVE_WATERMARK", "CM_IRQ_WAVE_ERROR", "CM_IRQ_WAVE_DROP",
                                "CM_IRQ_FAB_DROP", "CM_IRQ_HIST_DROP", "CM_IRQ_LOSS", "CM_IRQ_BANK_DRAINED",
                                "CM_IRQ_MSR_DONE", "CM_IRQ_GAIN_LIMIT"};
    int unsigned value;
    int unsigned every;
    int unsigned cfg_error;

    // Each cause's enable at the bit of section 14.6
    foreach (causes[index]) begin
      header_write(hdr32("CM_IRQ_ENABLE"), hdr_apply32("CM_IRQ_BIT", hdr32(causes[index])), 1'b0, 1'b1, causes[index]);
      header_read(hdr32("CM_IRQ_ENABLE"), value, "IRQ_ENABLE");
      header_port_checks++;
      if (value != 32'h1 << index) header_fault(causes[index], "IRQ_ENABLE after writing CM_IRQ_BIT of the cause", 32'h1 << index, value);
    end
    every = 0;
    for (int cause = 0; cause < int'(hdr32("CM_IRQ_COUNT")); cause++) every |= hdr_apply32("CM_IRQ_BIT", cause);
    header_write(hdr32("CM_IRQ_ENABLE"), every, 1'b0, 1'b1, "IRQ_ENABLE, every cause");
    header_read(hdr32("CM_IRQ_ENABLE"), value, "IRQ_ENABLE");
    if (value != 'hFFFF) header_fault("CM_IRQ_COUNT", "IRQ_ENABLE with every cause below the count", 'hFFFF, value);
    header_write(hdr32("CM_IRQ_ENABLE"), 0, 1'b0, 1'b1, "IRQ_ENABLE 0");

    // CFG_ERROR from a refused slot write, on irq_o and cleared by a one
    cfg_error = hdr_apply32("CM_IRQ_BIT", hdr32("CM_IRQ_CFG_ERROR"));
    header_write(hdr32("CM_IRQ_STATUS"), hdr32("CM_IRQ_ALL_MASK"), 1'b0, 1'b1, "IRQ_STATUS cleared");
    header_read(hdr32("CM_IRQ_STATUS"), value, "IRQ_STATUS");
    if (value != 0) header_fault("CM_IRQ_ALL_MASK", "IRQ_STATUS after writing the mask", 0, value);
    header_write(hdr_apply32("CM_TOF_SLOT", 0), header_field_word("CM_TOF_SLOT_START", 3) | header_field_word("CM_TOF_SLOT_STOP", 3),
                 1'b1, 1'b1, "TOF_SLOT with START equal to STOP");
    header_read(hdr32("CM_IRQ_STATUS"), value, "IRQ_STATUS");
    if ((value & cfg_error) == 0) header_fault("CM_IRQ_CFG_ERROR", "IRQ_STATUS after a refused slot write", 1, value);
    header_write(hdr32("CM_IRQ_ENABLE"), cfg_error, 1'b0, 1'b1, "IRQ_ENABLE CFG_ERROR");
    cycles(3);
    if (cm_tb.irq !== 1'b1) tb_error("irq_o low with CFG_ERROR set and enabled through the header");
    header_write(hdr32("CM_IRQ_STATUS"), cfg_error, 1'b0, 1'b1, "IRQ_STATUS CFG_ERROR cleared");
    header_read(hdr32("CM_IRQ_STATUS"), value, "IRQ_STATUS");
    if ((value & cfg_error) != 0) header_fault("CM_IRQ_CFG_ERROR", "IRQ_STATUS after writing its bit", 0, value);
    cycles(3);
    if (cm_tb.irq !== 1'b0) tb_error("irq_o high after CFG_ERROR was cleared through the header");
    header_write(hdr32("CM_IRQ_ENABLE"), 0, 1'b0, 1'b1, "IRQ_ENABLE 0");
  endtask

  task automatic header_timestamp();
    int unsigned value;
    longint      first;
    longint      last;
    header_timed_read(hdr32("CM_TS_LO"), value, first, last, "TS_LO");
    if (longint'(value) < first || longint'(value) > last) begin
      tb_error($sformatf("TS_LO: reads %0d, the timestamp of an edge from %0d to %0d expected", value, first, last));
    end
    header_read(hdr32("CM_TS_HI"), value, "TS_HI");
    header_field_expect("CM_TS_HI", value, 0, "TS_HI captured by the TS_LO read");
    if ((value & ~hdr32("CM_TS_HI_MASK")) != 0) header_fault("CM_TS_HI_MASK", "TS_HI bits outside the mask", 0, value);
  endtask

  // Swap armed 2^46 cycles ahead, so that it never happens, then disarmed
  task automatic header_swap_arm();
    int unsigned value;
    header_write(hdr32("CM_SWAP_LO"), 0, 1'b0, 1'b1, "SWAP_LO");
    header_write(hdr32("CM_SWAP_HI"), header_field_word("CM_SWAP_HI", 'h4000), 1'b0, 1'b1, "SWAP_HI");
    header_write(hdr32("CM_SWAP_CTRL"), header_field_word("CM_SWAP_CTRL_ARM", 1), 1'b0, 1'b1, "SWAP_CTRL.ARM = 1");
    header_read(hdr32("CM_SWAP_CTRL"), value, "SWAP_CTRL");
    header_field_expect("CM_SWAP_CTRL_ARM", value, 1, "SWAP_CTRL while armed");
    header_write(hdr32("CM_SWAP_LO"), 5, 1'b1, 1'b1, "SWAP_LO while armed");
    header_write(hdr32("CM_SWAP_HI"), 5, 1'b1, 1'b1, "SWAP_HI while armed");
    header_read(hdr32("CM_BANK_STATUS"), value, "BANK_STATUS");
    if (value != hdr32("CM_BANK_STATUS_RESET")) header_fault("CM_BANK_STATUS_RESET", "BANK_STATUS while armed", hdr32("CM_BANK_STATUS_RESET"), value);
    header_write(hdr32("CM_SWAP_CTRL"), 0, 1'b0, 1'b1, "SWAP_CTRL.ARM = 0");
    header_read(hdr32("CM_SWAP_CTRL"), value, "SWAP_CTRL");
    header_field_expect("CM_SWAP_CTRL_ARM", value, 0, "SWAP_CTRL after a disarm");
    header_write(hdr32("CM_SWAP_HI"), 0, 1'b0, 1'b1, "SWAP_HI");
    header_read(hdr32("CM_BANK_STATUS"), value, "BANK_STATUS");
    header_field_expect("CM_BANK_STATUS_ACTIVE", value, 0, "BANK_STATUS after a disarm");
  endtask

  // Field limits given as header constants, at the limit and one beyond
  task automatic header_limits();
    int unsigned t0;
    int          reach;
    int          window;
    header_write(hdr32("CM_TREE_MAX"), header_field_word("CM_TREE_MAX", hdr32("CM_MODEL_T_MAX") + 1), 1'b1, 1'b1,
                 "TREE_MAX above CM_MODEL_T_MAX");
    header_write(hdr32("CM_CLASSES"), (hdr32("CM_CLASSES_RESET") & ~hdr32("CM_CLASSES_N_MASK"))
                 | header_field_word("CM_CLASSES_N", hdr32("CM_CLASSES_N_MAX")), 1'b0, 1'b1, "CLASSES.N at CM_CLASSES_N_MAX");
    header_write(hdr32("CM_CLASSES"), (hdr32("CM_CLASSES_RESET") & ~hdr32("CM_CLASSES_N_MASK"))
                 | header_field_word("CM_CLASSES_N", hdr32("CM_CLASSES_N_MAX") + 1), 1'b1, 1'b1, "CLASSES.N above CM_CLASSES_N_MAX");
    header_write(hdr32("CM_CLASSES"), hdr32("CM_CLASSES_RESET"), 1'b0, 1'b1, "CLASSES restored");

    // Analyzer gates: P at its top with the reset D, G from its least to its
    // top once D is at its top
    header_write(hdr32("CM_MSR_GATE"), header_field_word("CM_MSR_GATE_P", hdr32("CM_MSR_GATE_P_MAX"))
                 | header_field_word("CM_MSR_GATE_G", 64), 1'b0, 1'b1, "MSR_GATE.P at CM_MSR_GATE_P_MAX");
    header_write(hdr32("CM_MSR_GATE"), header_field_word("CM_MSR_GATE_G", hdr32("CM_MSR_GATE_G_MIN") - 1), 1'b1, 1'b1,
                 "MSR_GATE.G below CM_MSR_GATE_G_MIN");
    header_write(hdr32("CM_MSR_GATE"), header_field_word("CM_MSR_GATE_G", hdr32("CM_MSR_GATE_G_MIN")), 1'b0, 1'b1,
                 "MSR_GATE.G at CM_MSR_GATE_G_MIN");
    header_write(hdr32("CM_MSR_GATE"), header_field_word("CM_MSR_GATE_G", hdr32("CM_MSR_GATE_G_MAX")), 1'b1, 1'b1,
                 "MSR_GATE.G at CM_MSR_GATE_G_MAX above the reset D");
    header_write(hdr32("CM_MSR_DELAY"), header_field_word("CM_MSR_DELAY_D", hdr32("CM_MSR_DELAY_D_MAX")), 1'b0, 1'b1,
                 "MSR_DELAY.D at CM_MSR_DELAY_D_MAX");
    header_write(hdr32("CM_MSR_GATE"), header_field_word("CM_MSR_GATE_G", hdr32("CM_MSR_GATE_G_MAX")), 1'b0, 1'b1,
                 "MSR_GATE.G at CM_MSR_GATE_G_MAX");
    header_write(hdr32("CM_MSR_GATE"), hdr32("CM_MSR_GATE_RESET"), 1'b0, 1'b1, "MSR_GATE restored");
    header_write(hdr32("CM_MSR_DELAY"), hdr32("CM_MSR_DELAY_RESET"), 1'b0, 1'b1, "MSR_DELAY restored");

    // Window ends at the reach, on the last slot
    reach  = int'(hdr32("CM_TOF_REACH"));
    window = int'(hdr32("CM_TOF_WINDOW_BASE") + hdr32("CM_TOF_SLOT_STRIDE") * (hdr32("CM_TOF_SLOTS") - 1));
    t0 = 32'(-reach);
    header_write(window, header_field_word("CM_TOF_WINDOW_T0", t0 & 'hFFFF), 1'b0, 1'b1, "TOF_WINDOW.T0 at -CM_TOF_REACH");
    t0 = 32'(-reach - 1);
    header_write(window, header_field_word("CM_TOF_WINDOW_T0", t0 & 'hFFFF), 1'b1, 1'b1, "TOF_WINDOW.T0 below -CM_TOF_REACH");
    t0 = 32'(reach - (128 << hdr32("CM_TOF_WINDOW_W_MAX")));
    header_write(window, header_field_word("CM_TOF_WINDOW_T0", t0 & 'hFFFF) | header_field_word("CM_TOF_WINDOW_W", hdr32("CM_TOF_WINDOW_W_MAX")),
                 1'b0, 1'b1, "TOF_WINDOW at W_MAX ending at CM_TOF_REACH");
    header_write(window, header_field_word("CM_TOF_WINDOW_T0", (t0 + 1) & 'hFFFF) | header_field_word("CM_TOF_WINDOW_W", hdr32("CM_TOF_WINDOW_W_MAX")),
                 1'b1, 1'b1, "TOF_WINDOW at W_MAX ending past CM_TOF_REACH");
    header_write(window, hdr32("CM_TOF_WINDOW_RESET"), 1'b0, 1'b1, "TOF_WINDOW restored");
    if (hdr32("CM_TOF_SLOT_BASE") + hdr32("CM_TOF_SLOT_STRIDE") != hdr_apply32("CM_TOF_SLOT", 1)) begin
      header_fault("CM_TOF_SLOT_BASE", "slot 1 from the base and stride", hdr_apply32("CM_TOF_SLOT", 1),
                   hdr32("CM_TOF_SLOT_BASE") + hdr32("CM_TOF_SLOT_STRIDE"));
    end
  endtask
