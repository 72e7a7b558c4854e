// ============================================================================
// cm_tb_test_header.svh : software register header against the block
// ============================================================================

  // Header values are 64 bits wide and register words 32, and the checks
  // widen the words to compare them, so width expansion goes unreported here
  /* verilator lint_off WIDTHEXPAND */

  // ==========================================================================
  // Header table
  // ==========================================================================
  import "DPI-C" function int cm_header_count();
  import "DPI-C" function string cm_header_name(input int index);
  import "DPI-C" function longint unsigned cm_header_value(input int index);
  import "DPI-C" function int cm_header_arguments(input int index);
  import "DPI-C" function longint unsigned cm_header_apply(
    input string name, input int unsigned first, input int unsigned second);

  localparam string HEADER_PATH = "sw/cm_regs.h";

  longint unsigned header_values   [string];
  int              header_arguments[string];
  bit              header_used     [string];
  bit              header_compared [string];
  string           header_static   [string];
  int unsigned     header_faults;
  int unsigned     header_compares;
  int unsigned     header_port_checks;

  function automatic void header_load();
    header_values.delete();
    header_arguments.delete();
    header_used.delete();
    header_compared.delete();
    for (int index = 0; index < cm_header_count(); index++) begin
      string name;
      name = cm_header_name(index);
      if (header_values.exists(name)) tb_error($sformatf("%s: twice in the header's table", name));
      header_values[name]    = cm_header_value(index);
      header_arguments[name] = cm_header_arguments(index);
    end
    tb_note($sformatf("register_header: %0d macros compiled from %s", header_values.size(),
                      HEADER_PATH));
  endfunction

  function automatic bit header_known(string name, int arguments);
    if (!header_values.exists(name)) begin
      tb_error($sformatf("%s: not defined in %s", name, HEADER_PATH));
      return 1'b0;
    end
    if (header_arguments[name] != arguments) begin
      tb_error($sformatf("%s: takes %0d arguments in the header, %0d expected", name,
                         header_arguments[name], arguments));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Value of a macro as the test uses it on the ports
  function automatic longint unsigned hdr(string name);
    if (!header_known(name, 0)) return 0;
    header_used[name] = 1'b1;
    return header_values[name];
  endfunction

  function automatic int unsigned hdr32(string name);
    return 32'(hdr(name));
  endfunction

  function automatic longint unsigned hdr_apply(string name, int unsigned first,
                                                int unsigned second = 0);
    longint unsigned value;
    int              arguments;
    arguments = header_arguments.exists(name) ? header_arguments[name] : 1;
    if (!header_known(name, arguments < 1 ? 1 : arguments)) return 0;
    header_used[name] = 1'b1;
    value = cm_header_apply(name, first, second);
    if (value == 64'hFFFF_FFFF_FFFF_FFFF) tb_error($sformatf("%s: not applied by the header's C file", name));
    return value;
  endfunction

  function automatic int unsigned hdr_apply32(string name, int unsigned first,
                                              int unsigned second = 0);
    return 32'(hdr_apply(name, first, second));
  endfunction

  // ==========================================================================
  // Faults
  // ==========================================================================
  function automatic void header_fault(string macro, string what, longint unsigned expected,
                                       longint unsigned seen);
    header_faults++;
    tb_error($sformatf("%s: %s, expected 0x%0h, seen 0x%0h", macro, what, expected, seen));
  endfunction

  // Header value against the specification, without use on the ports
  function automatic void header_expect(string name, longint unsigned expected);
    header_compares++;
    if (!header_known(name, 0)) return;
    header_compared[name] = 1'b1;
    if (header_values[name] != expected) begin
      header_fault(name, "header value against the specification", expected, header_values[name]);
    end
  endfunction

  function automatic void header_expect_apply(string name, int unsigned first, int unsigned second,
                                              longint unsigned expected);
    longint unsigned value;
    header_compares++;
    if (!header_known(name, header_arguments.exists(name) ? header_arguments[name] : 1)) return;
    header_compared[name] = 1'b1;
    value = cm_header_apply(name, first, second);
    if (value != expected) begin
      header_fault($sformatf("%s(%0d, %0d)", name, first, second), "formula against the specification",
                   expected, value);
    end
  endfunction

  // A field's SHIFT and MASK against its bits in the specification
  function automatic void header_expect_field(string stem, int lsb, int width, bit mask_only);
    longint unsigned mask;
    mask = ((longint'(1) << width) - 1) << lsb;
    if (!mask_only) header_expect({stem, "_SHIFT"}, longint'(lsb));
    header_expect({stem, "_MASK"}, mask);
  endfunction

  // ==========================================================================
  // Specification of the register map
  // ==========================================================================
  // Register groups and the checks of their reset value
  localparam int HEADER_GLOBAL  = 0;
  localparam int HEADER_RING    = 1;
  localparam int HEADER_CHANNEL = 2;
  localparam int HEADER_TOF     = 3;
  localparam int HEADER_GAIN    = 4;
  localparam int HEADER_LIVE    = 5;

  localparam int HEADER_EXACT     = 0;
  localparam int HEADER_TIMESTAMP = 1;
  localparam int HEADER_EDGES     = 2;

  typedef struct {
    string       name;
    int          group;
    int          offset;
    int unsigned reset;
    int unsigned step;
    string       reset_macro;
    int          check;
    bit          counter;
  } header_register_t;

  typedef struct {
    string       stem;
    string       register_name;
    int          lsb;
    int          width;
    int unsigned reset;
    int unsigned step;
    int          index;
    bit          mask_only;
    bit          writable;
  } header_field_t;

  header_register_t header_registers[$];
  header_field_t    header_fields[$];

  // Reset values are those read once the reset sweeps have ended, so IDLE
  // reads 1 and the sweep flags 0
  function automatic void spec_register(string name, int group, int offset, int unsigned reset,
                                        string reset_macro = "", int check = HEADER_EXACT,
                                        bit counter = 1'b0, int unsigned step = 0);
    header_register_t entry;
    entry.name        = name;
    entry.group       = group;
    entry.offset      = offset;
    entry.reset       = reset;
    entry.step        = step;
    entry.reset_macro = reset_macro;
    entry.check       = check;
    entry.counter     = counter;
    header_registers.push_back(entry);
  endfunction

  function automatic void spec_field(string stem, string register_name, int lsb, int width,
                                     int unsigned reset, bit writable, bit mask_only = 1'b0,
                                     int index = -1, int unsigned step = 0);
    header_field_t entry;
    entry.stem          = stem;
    entry.register_name = register_name;
    entry.lsb           = lsb;
    entry.width         = width;
    entry.reset         = reset;
    entry.step          = step;
    entry.index         = index;
    entry.mask_only     = mask_only;
    entry.writable      = writable;
    header_fields.push_back(entry);
  endfunction

  function automatic void spec_map();
    header_registers.delete();
    header_fields.delete();

    // Global registers
    spec_register("CM_ID", HEADER_GLOBAL, 'h000, 'h4350_5344, "CM_ID_VALUE");
    spec_register("CM_VERSION", HEADER_GLOBAL, 'h004, 'h0006_0000, "CM_VERSION_VALUE");
    spec_register("CM_CTRL", HEADER_GLOBAL, 'h008, 0);
    spec_register("CM_STATUS", HEADER_GLOBAL, 'h00C, 'h1);
    spec_register("CM_LATENCY", HEADER_GLOBAL, 'h010, 1024, "CM_LATENCY_RESET");
    spec_register("CM_LATENCY_MIN", HEADER_GLOBAL, 'h014, 49);
    spec_register("CM_MODEL", HEADER_GLOBAL, 'h018, 1);
    spec_register("CM_BASE_SCORE", HEADER_GLOBAL, 'h01C, 0);
    spec_register("CM_SYNC_LO", HEADER_GLOBAL, 'h020, 0);
    spec_register("CM_SYNC_HI", HEADER_GLOBAL, 'h024, 0);
    spec_register("CM_TS_LO", HEADER_GLOBAL, 'h028, 0, "", HEADER_TIMESTAMP);
    spec_register("CM_TS_HI", HEADER_GLOBAL, 'h02C, 0);
    spec_register("CM_IRQ_STATUS", HEADER_GLOBAL, 'h030, 0);
    spec_register("CM_IRQ_ENABLE", HEADER_GLOBAL, 'h034, 0);
    spec_register("CM_ENGINE_BUSY", HEADER_GLOBAL, 'h038, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_ENGINE_CYCLES", HEADER_GLOBAL, 'h03C, 0, "", HEADER_EDGES, 1'b1);
    spec_register("CM_WAIT_MAX", HEADER_GLOBAL, 'h040, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_LATE_COUNT", HEADER_GLOBAL, 'h044, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_FAB_DROP_EVENT", HEADER_GLOBAL, 'h048, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_FAB_DROP_WAVE", HEADER_GLOBAL, 'h04C, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_FAB_DROP_HIST", HEADER_GLOBAL, 'h050, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_HIST_CTRL", HEADER_GLOBAL, 'h054, 0);
    spec_register("CM_HIST_SCORE", HEADER_GLOBAL, 'h058, 0);
    spec_register("CM_HIST_ENERGY", HEADER_GLOBAL, 'h05C, 0);
    spec_register("CM_HIST_DROPS", HEADER_GLOBAL, 'h060, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_TREE_MAX", HEADER_GLOBAL, 'h064, 1, "CM_TREE_MAX_RESET");
    spec_register("CM_BANK_SEL", HEADER_GLOBAL, 'h068, 0);
    spec_register("CM_SWAP_CTRL", HEADER_GLOBAL, 'h06C, 0);
    spec_register("CM_SWAP_LO", HEADER_GLOBAL, 'h070, 0);
    spec_register("CM_SWAP_HI", HEADER_GLOBAL, 'h074, 0);
    spec_register("CM_BANK_STATUS", HEADER_GLOBAL, 'h078, 'h10, "CM_BANK_STATUS_RESET");
    spec_register("CM_CLASSES", HEADER_GLOBAL, 'h07C, 'h2101, "CM_CLASSES_RESET");
    spec_register("CM_BASE_SCORE_1", HEADER_GLOBAL, 'h080, 0);
    spec_register("CM_BASE_SCORE_2", HEADER_GLOBAL, 'h084, 0);
    spec_register("CM_BASE_SCORE_3", HEADER_GLOBAL, 'h088, 0);

    spec_field("CM_CTRL_RUN", "CM_CTRL", 0, 1, 0, 1'b0);
    spec_field("CM_STATUS_IDLE", "CM_STATUS", 0, 1, 1, 1'b0);
    spec_field("CM_STATUS_RUN", "CM_STATUS", 1, 1, 0, 1'b0);
    spec_field("CM_STATUS_CALC_BUSY", "CM_STATUS", 2, 1, 0, 1'b0);
    spec_field("CM_STATUS_EVENT_STOPPED", "CM_STATUS", 4, 1, 0, 1'b0);
    spec_field("CM_STATUS_WAVE_STOPPED", "CM_STATUS", 5, 1, 0, 1'b0);
    spec_field("CM_STATUS_HIST_CLEARING", "CM_STATUS", 6, 1, 0, 1'b0);
    spec_field("CM_LATENCY_L", "CM_LATENCY", 0, 12, 1024, 1'b1);
    spec_field("CM_LATENCY_MIN", "CM_LATENCY_MIN", 0, 13, 49, 1'b0);
    spec_field("CM_MODEL_T", "CM_MODEL", 0, 7, 1, 1'b1);
    spec_field("CM_BASE_SCORE", "CM_BASE_SCORE", 0, 16, 0, 1'b1);
    spec_field("", "CM_SYNC_LO", 0, 32, 0, 1'b1);
    spec_field("CM_SYNC_HI", "CM_SYNC_HI", 0, 16, 0, 1'b1);
    spec_field("CM_TS_HI", "CM_TS_HI", 0, 16, 0, 1'b0);
    spec_field("CM_IRQ_ALL", "CM_IRQ_STATUS", 0, 16, 0, 1'b0, 1'b1);
    spec_field("CM_IRQ_ALL", "CM_IRQ_ENABLE", 0, 16, 0, 1'b1, 1'b1);
    spec_field("CM_WAIT_MAX", "CM_WAIT_MAX", 0, 16, 0, 1'b0);
    spec_field("CM_HIST_CTRL_CLEAR", "CM_HIST_CTRL", 0, 1, 0, 1'b0);
    spec_field("CM_HIST_CTRL_BANK", "CM_HIST_CTRL", 4, 1, 0, 1'b1);
    spec_field("CM_HIST_SCORE_OFFSET", "CM_HIST_SCORE", 0, 24, 0, 1'b1);
    spec_field("CM_HIST_SCORE_SHIFT", "CM_HIST_SCORE", 24, 5, 0, 1'b1);
    spec_field("CM_HIST_ENERGY_OFFSET", "CM_HIST_ENERGY", 0, 21, 0, 1'b1);
    spec_field("CM_HIST_ENERGY_SHIFT", "CM_HIST_ENERGY", 24, 5, 0, 1'b1);
    spec_field("CM_TREE_MAX", "CM_TREE_MAX", 0, 7, 1, 1'b1);
    spec_field("CM_BANK_SEL_SEL", "CM_BANK_SEL", 0, 1, 0, 1'b1);
    spec_field("CM_SWAP_CTRL_ARM", "CM_SWAP_CTRL", 0, 1, 0, 1'b0);
    spec_field("", "CM_SWAP_LO", 0, 32, 0, 1'b1);
    spec_field("CM_SWAP_HI", "CM_SWAP_HI", 0, 16, 0, 1'b1);
    spec_field("CM_BANK_STATUS_ACTIVE", "CM_BANK_STATUS", 0, 1, 0, 1'b0);
    spec_field("CM_BANK_STATUS_STATE0", "CM_BANK_STATUS", 4, 2, 1, 1'b0);
    spec_field("CM_BANK_STATUS_STATE1", "CM_BANK_STATUS", 6, 2, 0, 1'b0);
    spec_field("CM_CLASSES_N", "CM_CLASSES", 0, 3, 1, 1'b1);
    spec_field("CM_CLASSES_MAP", "CM_CLASSES", 8, 2, 1, 1'b1, 1'b0, 0);
    spec_field("CM_CLASSES_MAP", "CM_CLASSES", 10, 2, 0, 1'b1, 1'b0, 1);
    spec_field("CM_CLASSES_MAP", "CM_CLASSES", 12, 2, 2, 1'b1, 1'b0, 2);
    spec_field("CM_CLASSES_MAP", "CM_CLASSES", 14, 2, 0, 1'b1, 1'b0, 3);
    spec_field("CM_BASE_SCORE", "CM_BASE_SCORE_1", 0, 16, 0, 1'b1);
    spec_field("CM_BASE_SCORE", "CM_BASE_SCORE_2", 0, 16, 0, 1'b1);
    spec_field("CM_BASE_SCORE", "CM_BASE_SCORE_3", 0, 16, 0, 1'b1);

    // Ring registers, relative to the ring
    spec_register("CM_RING_CTRL", HEADER_RING, 'h00, 0);
    spec_register("CM_RING_STATUS", HEADER_RING, 'h04, 0);
    spec_register("CM_RING_BASE", HEADER_RING, 'h08, 0);
    spec_register("CM_RING_SIZE", HEADER_RING, 'h0C, 0);
    spec_register("CM_RING_WPTR", HEADER_RING, 'h10, 0);
    spec_register("CM_RING_RPTR", HEADER_RING, 'h14, 0);
    spec_register("CM_RING_WMARK", HEADER_RING, 'h18, 0);
    spec_register("CM_RING_DROPS", HEADER_RING, 'h1C, 0, "", HEADER_EXACT, 1'b1);

    spec_field("CM_RING_CTRL_ENABLE", "CM_RING_CTRL", 0, 1, 0, 1'b0);
    spec_field("CM_RING_STATUS_ENABLED", "CM_RING_STATUS", 0, 1, 0, 1'b0);
    spec_field("CM_RING_STATUS_STOPPED", "CM_RING_STATUS", 1, 1, 0, 1'b0);
    spec_field("CM_RING_STATUS_DRAINING", "CM_RING_STATUS", 2, 1, 0, 1'b0);
    spec_field("CM_RING_STATUS_ERROR", "CM_RING_STATUS", 4, 2, 0, 1'b0);
    spec_field("CM_RING_ADDR", "CM_RING_BASE", 3, 29, 0, 1'b1);
    spec_field("CM_RING_ADDR", "CM_RING_SIZE", 3, 29, 0, 1'b1);
    spec_field("", "CM_RING_WMARK", 0, 32, 0, 1'b1);

    // Multiplicity analyzer
    spec_register("CM_MSR_CTRL", HEADER_GLOBAL, 'h200, 0);
    spec_register("CM_MSR_STATUS", HEADER_GLOBAL, 'h204, 0);
    spec_register("CM_MSR_SELECT", HEADER_GLOBAL, 'h208, 'h0002_FFFF, "CM_MSR_SELECT_RESET");
    spec_register("CM_MSR_GATE", HEADER_GLOBAL, 'h20C, 'h0040_0008, "CM_MSR_GATE_RESET");
    spec_register("CM_MSR_DELAY", HEADER_GLOBAL, 'h210, 'h0000_0800, "CM_MSR_DELAY_RESET");
    spec_register("CM_MSR_COUNT_LO", HEADER_GLOBAL, 'h214, 0);
    spec_register("CM_MSR_COUNT_HI", HEADER_GLOBAL, 'h218, 0);

    spec_field("CM_MSR_CTRL_START", "CM_MSR_CTRL", 0, 1, 0, 1'b0);
    spec_field("CM_MSR_CTRL_STOP", "CM_MSR_CTRL", 1, 1, 0, 1'b0);
    spec_field("CM_MSR_CTRL_CLEAR", "CM_MSR_CTRL", 2, 1, 0, 1'b0);
    spec_field("CM_MSR_STATUS_BUSY", "CM_MSR_STATUS", 0, 1, 0, 1'b0);
    spec_field("CM_MSR_STATUS_CLEARING", "CM_MSR_STATUS", 1, 1, 0, 1'b0);
    spec_field("CM_MSR_STATUS_FILLING", "CM_MSR_STATUS", 2, 1, 0, 1'b0);
    spec_field("CM_MSR_STATUS_COUNTING", "CM_MSR_STATUS", 3, 1, 0, 1'b0);
    spec_field("CM_MSR_STATUS_DRAINING", "CM_MSR_STATUS", 4, 1, 0, 1'b0);
    spec_field("CM_MSR_STATUS_DONE", "CM_MSR_STATUS", 8, 1, 0, 1'b0);
    spec_field("CM_MSR_STATUS_SATURATED", "CM_MSR_STATUS", 9, 1, 0, 1'b0);
    spec_field("CM_MSR_SELECT_CHANNELS", "CM_MSR_SELECT", 0, 16, 'hFFFF, 1'b1);
    spec_field("CM_MSR_SELECT_CLASSES", "CM_MSR_SELECT", 16, 4, 'h2, 1'b1);
    spec_field("CM_MSR_GATE_P", "CM_MSR_GATE", 0, 10, 8, 1'b1);
    spec_field("CM_MSR_GATE_G", "CM_MSR_GATE", 16, 12, 64, 1'b1);
    spec_field("CM_MSR_DELAY_D", "CM_MSR_DELAY", 0, 13, 'h800, 1'b1);
    spec_field("", "CM_MSR_COUNT_LO", 0, 32, 0, 1'b1);
    spec_field("CM_MSR_COUNT_HI", "CM_MSR_COUNT_HI", 0, 16, 0, 1'b1);

    // Time of flight, slot registers at 0x320 + 8 s and 0x324 + 8 s
    spec_register("CM_TOF_CTRL", HEADER_GLOBAL, 'h300, 0);
    spec_register("CM_TOF_STATUS", HEADER_GLOBAL, 'h304, 0);
    spec_register("CM_TOF_SLOT", HEADER_TOF, 'h320, 'h0000_2110, "CM_TOF_SLOT_RESET", HEADER_EXACT,
                  1'b0, 'h22);
    spec_register("CM_TOF_WINDOW", HEADER_TOF, 'h324, 0, "CM_TOF_WINDOW_RESET");

    spec_field("CM_TOF_CTRL_ENABLE", "CM_TOF_CTRL", 0, 1, 0, 1'b0);
    spec_field("CM_TOF_CTRL_CLEAR", "CM_TOF_CTRL", 1, 1, 0, 1'b0);
    spec_field("CM_TOF_STATUS_BUSY", "CM_TOF_STATUS", 0, 1, 0, 1'b0);
    spec_field("CM_TOF_STATUS_CLEARING", "CM_TOF_STATUS", 1, 1, 0, 1'b0);
    spec_field("CM_TOF_STATUS_PAIRING", "CM_TOF_STATUS", 2, 1, 0, 1'b0);
    spec_field("CM_TOF_STATUS_DRAINING", "CM_TOF_STATUS", 3, 1, 0, 1'b0);
    spec_field("CM_TOF_STATUS_SATURATED", "CM_TOF_STATUS", 8, 1, 0, 1'b0);
    spec_field("CM_TOF_SLOT_START", "CM_TOF_SLOT", 0, 4, 0, 1'b1, 1'b0, -1, 2);
    spec_field("CM_TOF_SLOT_STOP", "CM_TOF_SLOT", 4, 4, 1, 1'b1, 1'b0, -1, 2);
    spec_field("CM_TOF_SLOT_START_CLASSES", "CM_TOF_SLOT", 8, 4, 1, 1'b1);
    spec_field("CM_TOF_SLOT_STOP_CLASSES", "CM_TOF_SLOT", 12, 4, 2, 1'b1);
    spec_field("CM_TOF_SLOT_ENABLE", "CM_TOF_SLOT", 16, 1, 0, 1'b1);
    spec_field("CM_TOF_WINDOW_T0", "CM_TOF_WINDOW", 0, 16, 0, 1'b1);
    spec_field("CM_TOF_WINDOW_W", "CM_TOF_WINDOW", 16, 3, 0, 1'b1);

    // Channel registers, relative to the channel
    spec_register("CM_CH_CTRL", HEADER_CHANNEL, 'h00, 'h0000_0240, "CM_CH_CTRL_RESET");
    spec_register("CM_CH_SAT", HEADER_CHANNEL, 'h04, 'h3FFF_0000, "CM_CH_SAT_RESET");
    spec_register("CM_CH_TRIGGER", HEADER_CHANNEL, 'h08, 'h0032_0064, "CM_CH_TRIGGER_RESET");
    spec_register("CM_CH_PILEUP", HEADER_CHANNEL, 'h0C, 'h0000_0064, "CM_CH_PILEUP_RESET");
    spec_register("CM_CH_DEAD_TIME", HEADER_CHANNEL, 'h10, 'h0400_0000, "CM_CH_DEAD_TIME_RESET");
    spec_register("CM_CH_DEAD_TIME_EFF", HEADER_CHANNEL, 'h14, 64);
    spec_register("CM_CH_GATE0", HEADER_CHANNEL, 'h18, 'h0840_1008, "CM_CH_GATE0_RESET");
    spec_register("CM_CH_GATE1", HEADER_CHANNEL, 'h1C, 'h8000_1810, "CM_CH_GATE1_RESET");
    spec_register("CM_CH_ENERGY", HEADER_CHANNEL, 'h20, 'h0008_0100, "CM_CH_ENERGY_RESET");
    spec_register("CM_CH_ENERGY_OFFSET", HEADER_CHANNEL, 'h24, 0);
    spec_register("CM_CH_SCORE_THRESHOLD", HEADER_CHANNEL, 'h28, 0);
    spec_register("CM_CH_SINKS", HEADER_CHANNEL, 'h2C, 'h003F_0249, "CM_CH_SINKS_RESET");
    spec_register("CM_CH_TRIGGERS", HEADER_CHANNEL, 'h30, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_CH_LOSSES", HEADER_CHANNEL, 'h34, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_CH_OVERRUNS", HEADER_CHANNEL, 'h38, 0, "", HEADER_EXACT, 1'b1);
    spec_register("CM_CH_UNDERRUNS", HEADER_CHANNEL, 'h3C, 0, "", HEADER_EXACT, 1'b1);

    spec_field("CM_CH_CTRL_ENABLE", "CM_CH_CTRL", 0, 1, 0, 1'b1);
    spec_field("CM_CH_CTRL_POLARITY", "CM_CH_CTRL", 1, 1, 0, 1'b1);
    spec_field("CM_CH_CTRL_BASELINE_SHIFT", "CM_CH_CTRL", 4, 4, 4, 1'b1);
    spec_field("CM_CH_CTRL_DERIV_LAG", "CM_CH_CTRL", 8, 4, 2, 1'b1);
    spec_field("CM_CH_SAT_LOW", "CM_CH_SAT", 0, 14, 0, 1'b1);
    spec_field("CM_CH_SAT_HIGH", "CM_CH_SAT", 16, 14, 'h3FFF, 1'b1);
    spec_field("CM_CH_TRIGGER_THR", "CM_CH_TRIGGER", 0, 14, 'h64, 1'b1);
    spec_field("CM_CH_TRIGGER_REARM", "CM_CH_TRIGGER", 16, 14, 'h32, 1'b1);
    spec_field("CM_CH_PILEUP_THR", "CM_CH_PILEUP", 0, 14, 'h64, 1'b1);
    spec_field("CM_CH_DEAD_TIME", "CM_CH_DEAD_TIME", 0, 12, 0, 1'b1);
    spec_field("CM_CH_REARM_TIMEOUT", "CM_CH_DEAD_TIME", 16, 12, 'h400, 1'b1);
    spec_field("CM_CH_DEAD_TIME_EFF", "CM_CH_DEAD_TIME_EFF", 0, 12, 64, 1'b0);
    spec_field("CM_CH_GATE0_PRE", "CM_CH_GATE0", 0, 5, 8, 1'b1);
    spec_field("CM_CH_GATE0_SHORT", "CM_CH_GATE0", 8, 8, 'h10, 1'b1);
    spec_field("CM_CH_GATE0_LONG", "CM_CH_GATE0", 16, 8, 'h40, 1'b1);
    spec_field("CM_CH_GATE0_PEAK_WINDOW", "CM_CH_GATE0", 24, 5, 8, 1'b1);
    spec_field("CM_CH_GATE1_TAIL1", "CM_CH_GATE1", 0, 8, 'h10, 1'b1);
    spec_field("CM_CH_GATE1_TAIL2", "CM_CH_GATE1", 8, 8, 'h18, 1'b1);
    spec_field("CM_CH_GATE1_SUM_SHIFT", "CM_CH_GATE1", 16, 3, 0, 1'b1);
    spec_field("CM_CH_GATE1_CFD_FRACTION", "CM_CH_GATE1", 24, 8, 'h80, 1'b1);
    spec_field("CM_CH_ENERGY_GAIN", "CM_CH_ENERGY", 0, 16, 'h100, 1'b1);
    spec_field("CM_CH_ENERGY_SHIFT", "CM_CH_ENERGY", 16, 5, 8, 1'b1);
    spec_field("CM_CH_ENERGY_OFFSET", "CM_CH_ENERGY_OFFSET", 0, 16, 0, 1'b1);
    spec_field("CM_CH_SCORE_THRESHOLD", "CM_CH_SCORE_THRESHOLD", 0, 24, 0, 1'b1);
    spec_field("CM_CH_SINKS", "CM_CH_SINKS", 0, 12, 'h249, 1'b1, 1'b1);
    spec_field("CM_CH_CAPTURE_LEN", "CM_CH_SINKS", 16, 8, 'h3F, 1'b1);

    spec_map_gain();
  endfunction

  function automatic int spec_register_index(string name);
    foreach (header_registers[index]) begin
      if (header_registers[index].name == name) return index;
    end
    tb_error($sformatf("register_header: no specification entry for %s", name));
    return 0;
  endfunction

  function automatic int spec_instances(header_register_t entry);
    case (entry.group)
      HEADER_RING:    return 2;
      HEADER_CHANNEL: return NUM_CHANNELS;
      HEADER_TOF:     return 8;
      HEADER_LIVE:    return NUM_CHANNELS;
      default:        return 1;
    endcase
  endfunction

  // Byte address from the specification
  function automatic int spec_address(header_register_t entry, int number);
    case (entry.group)
      HEADER_RING:    return 'h100 + 'h40 * number + entry.offset;
      HEADER_CHANNEL: return 'h400 + 'h40 * number + entry.offset;
      HEADER_TOF:     return entry.offset + 8 * number;
      HEADER_LIVE:    return entry.offset + 4 * number;
      default:        return entry.offset;
    endcase
  endfunction

  // Byte address through the header
  function automatic int header_address(header_register_t entry, int number);
    int unsigned ring;
    case (entry.group)
      HEADER_RING: begin
        ring = number == 0 ? hdr32("CM_EVENT_RING") : hdr32("CM_WAVE_RING");
        return int'(hdr_apply32("CM_RING_REG", ring, hdr32(entry.name)));
      end
      HEADER_CHANNEL: return int'(hdr_apply32("CM_CH_REG", number, hdr32(entry.name)));
      HEADER_TOF:     return int'(hdr_apply32(entry.name, number));
      HEADER_LIVE:    return int'(hdr_apply32(entry.name, number));
      default:        return int'(hdr32(entry.name));
    endcase
  endfunction

  function automatic int unsigned spec_mask(header_field_t field);
    longint unsigned mask;
    mask = ((longint'(1) << field.width) - 1) << field.lsb;
    return 32'(mask);
  endfunction

  function automatic int unsigned header_field_mask(header_field_t field);
    if (field.index >= 0) return hdr_apply32("CM_CLASSES_MAP_MASK", field.index);
    if (field.stem == "") return spec_mask(field);
    return hdr32({field.stem, "_MASK"});
  endfunction

  // A mask-only field starts at bit 0, as software uses it
  function automatic int header_field_shift(header_field_t field);
    if (field.index >= 0) return int'(hdr_apply32("CM_CLASSES_MAP_SHIFT", field.index));
    if (field.stem == "" || field.mask_only) return field.lsb;
    return int'(hdr32({field.stem, "_SHIFT"}));
  endfunction

  function automatic string field_label(header_field_t field);
    if (field.index >= 0) return $sformatf("CM_CLASSES_MAP_MASK(%0d)", field.index);
    if (field.stem == "") return $sformatf("%s bits %0d:%0d", field.register_name,
                                           field.lsb + field.width - 1, field.lsb);
    return {field.stem, "_MASK"};
  endfunction

  // ==========================================================================
  // Header against the specification
  // ==========================================================================
  function automatic void header_static_map();
    foreach (header_registers[index]) begin
      header_register_t entry;
      entry = header_registers[index];
      if (entry.group != HEADER_TOF && entry.group != HEADER_LIVE) header_expect(entry.name, longint'(entry.offset));
      if (entry.reset_macro == "CM_TOF_SLOT_RESET") begin
        for (int s = 0; s < 8; s += 3) header_expect_apply(entry.reset_macro, s, 0, entry.reset + 'h22 * s);
        header_expect_apply(entry.reset_macro, 7, 0, entry.reset + 'h22 * 7);
      end else if (entry.reset_macro != "") begin
        header_expect(entry.reset_macro, longint'(entry.reset));
      end
    end
    foreach (header_fields[index]) begin
      header_field_t field;
      field = header_fields[index];
      if (field.index >= 0) begin
        header_expect_apply("CM_CLASSES_MAP_SHIFT", field.index, 0, longint'(field.lsb));
        header_expect_apply("CM_CLASSES_MAP_MASK", field.index, 0, longint'(spec_mask(field)));
        header_expect_apply("CM_CLASSES_MAP", spec_mask(field), field.index, 3);
        header_expect_apply("CM_CLASSES_MAP", ~spec_mask(field), field.index, 0);
      end else if (field.stem != "") begin
        header_expect_field(field.stem, field.lsb, field.width, field.mask_only);
      end
    end
  endfunction

  function automatic void header_static_constants();
    // Values and limits of the register sections
    header_expect("CM_MODEL_T_MAX", 64);
    header_expect("CM_CLASSES_N_MAX", 4);
    header_expect("CM_BANK_COUNT", 2);
    header_expect("CM_SWAP_WINDOW", longint'(1) << 47);
    header_expect("CM_BANK_STANDBY", 0);
    header_expect("CM_BANK_ACTIVE", 1);
    header_expect("CM_BANK_DRAINING", 2);
    header_expect("CM_MSR_STATUS_RESET", 3);
    header_expect("CM_MSR_GATE_P_MAX", 1023);
    header_expect("CM_MSR_GATE_G_MIN", 1);
    header_expect("CM_MSR_GATE_G_MAX", 4095);
    header_expect("CM_MSR_DELAY_D_MAX", 8191);
    header_expect("CM_MSR_DRAIN_EDGES", 48);
    header_expect("CM_MSR_CLEAR_EDGES", 80);
    header_expect("CM_TOF_STATUS_RESET", 3);
    header_expect("CM_TOF_SLOT_BASE", 'h320);
    header_expect("CM_TOF_WINDOW_BASE", 'h324);
    header_expect("CM_TOF_SLOT_STRIDE", 8);
    header_expect("CM_TOF_SLOTS", 8);
    header_expect("CM_TOF_WINDOW_W_MAX", 7);
    header_expect("CM_TOF_REACH", 16384);
    header_expect("CM_TOF_DRAIN_EDGES", 16);
    header_expect("CM_TOF_CLEAR_EDGES", 136);
    header_expect("CM_EVENT_RING", 'h100);
    header_expect("CM_WAVE_RING", 'h140);
    header_expect("CM_RING_SIZE_MIN", 64);
    header_expect("CM_CHANNEL_BASE", 'h400);
    header_expect("CM_CHANNEL_STRIDE", 'h40);
    header_expect("CM_CHANNEL_COUNT", 16);

    // Interrupt causes of section 14.6
    header_expect("CM_IRQ_CFG_ERROR", 0);
    header_expect("CM_IRQ_OVERRUN", 1);
    header_expect("CM_IRQ_UNDERRUN", 2);
    header_expect("CM_IRQ_LATE", 3);
    header_expect("CM_IRQ_EVENT_WATERMARK", 4);
    header_expect("CM_IRQ_EVENT_ERROR", 5);
    header_expect("CM_IRQ_EVENT_DROP", 6);
    header_expect("CM_IRQ_WAVE_WATERMARK", 7);
    header_expect("CM_IRQ_WAVE_ERROR", 8);
    header_expect("CM_IRQ_WAVE_DROP", 9);
    header_expect("CM_IRQ_FAB_DROP", 10);
    header_expect("CM_IRQ_HIST_DROP", 11);
    header_expect("CM_IRQ_LOSS", 12);
    header_expect("CM_IRQ_BANK_DRAINED", 13);
    header_expect("CM_IRQ_MSR_DONE", 14);
    header_expect("CM_IRQ_GAIN_LIMIT", 15);
    header_expect("CM_IRQ_COUNT", 16);
    for (int cause = 0; cause < 16; cause += 7) header_expect_apply("CM_IRQ_BIT", cause, 0, longint'(1) << cause);
    header_expect_apply("CM_IRQ_BIT", 15, 0, longint'(1) << 15);

    // Decision classes and sinks of sections 8.1 and 11
    header_expect("CM_CLASS_GAMMA", 0);
    header_expect("CM_CLASS_NEUTRON", 1);
    header_expect("CM_CLASS_PILEUP", 2);
    header_expect("CM_CLASS_SATURATED", 3);
    header_expect("CM_SINK_EVENT", 0);
    header_expect("CM_SINK_WAVEFORM", 1);
    header_expect("CM_SINK_HISTOGRAM", 2);
    for (int class_code = 0; class_code < 4; class_code++) begin
      for (int sink = 0; sink < 3; sink++) begin
        header_expect_apply("CM_CH_SINKS_BIT", class_code, sink, longint'(1) << (3 * class_code + sink));
      end
    end

    // Event record and waveform header word 0 of sections 11.2 and 12.1
    header_expect_field("CM_W0_CHANNEL", 0, 4, 1'b0);
    header_expect_field("CM_W0_CLASS", 4, 2, 1'b0);
    header_expect_field("CM_W0_BANK", 6, 1, 1'b0);
    header_expect_field("CM_W0_SEQ", 8, 16, 1'b0);
    header_expect_field("CM_W0_SCORE", 24, 24, 1'b0);
    header_expect_field("CM_W0_MODEL_CLASS", 61, 2, 1'b0);
    header_expect_field("CM_EVENT_W0_STAMP", 48, 13, 1'b0);
    header_expect_field("CM_WAVE_W0_SAMPLES", 48, 9, 1'b0);

    // Node words and leaf pairs of section 8.2
    header_expect_field("CM_NODE_RATIO", 24, 1, 1'b0);
    header_expect_field("CM_NODE_FEATURE_I", 21, 3, 1'b0);
    header_expect_field("CM_NODE_THRESHOLD", 0, 21, 1'b0);
    header_expect_field("CM_NODE_FEATURE_J", 18, 3, 1'b0);
    header_expect_field("CM_NODE_K", 14, 4, 1'b0);
    header_expect_field("CM_NODE_C", 2, 12, 1'b0);
    header_expect_field("CM_LEAF0", 0, 16, 1'b0);
    header_expect_field("CM_LEAF1", 16, 16, 1'b0);
  endfunction

  // Window formulas of section 14.2 at the first, a middle and the last index
  function automatic void header_static_windows();
    int middle_tree[3] = '{0, 31, 63};
    int middle_node[3] = '{0, 31, 62};
    int middle_pair[3] = '{0, 15, 31};
    int middle_bin[3]  = '{0, 32, 63};
    int results[3]     = '{0, 66, 132};
    int slots[3]       = '{0, 4, 7};
    int tof_bins[3]    = '{0, 64, 127};

    header_expect("CM_MODEL_WINDOW", 'h8000);
    header_expect("CM_MODEL_TREE_STRIDE", 'h200);
    header_expect("CM_MODEL_LEAF_OFFSET", 'h100);
    header_expect("CM_MODEL_NODES", 63);
    header_expect("CM_MODEL_LEAF_PAIRS", 32);
    header_expect("CM_HIST_WINDOW", 'h4000);
    header_expect("CM_HIST_BINS", 64);
    header_expect("CM_HIST_BIN_MASK", 'hFF_FFFF);
    header_expect("CM_MSR_WINDOW", 'h800);
    header_expect("CM_MSR_RESULT_STRIDE", 8);
    header_expect("CM_MSR_RESULT_HI_MASK", 'hFFFF);
    header_expect("CM_MSR_RESULT_MAX", (longint'(1) << 48) - 1);
    header_expect("CM_MSR_BINS", 64);
    header_expect("CM_MSR_RESULT_TRIGGERS", 128);
    header_expect("CM_MSR_RESULT_RA_SUM", 129);
    header_expect("CM_MSR_RESULT_A_SUM", 130);
    header_expect("CM_MSR_RESULT_EDGES", 131);
    header_expect("CM_MSR_RESULT_START_TS", 132);
    header_expect("CM_MSR_RESULTS", 133);
    header_expect("CM_TOF_BIN_WINDOW", 'h1000);
    header_expect("CM_TOF_BIN_SLOT_STRIDE", 'h200);
    header_expect("CM_TOF_BINS", 128);
    header_expect("CM_TOF_BIN_MAX", 'hFFFF_FFFF);

    foreach (middle_tree[a]) begin
      foreach (middle_node[b]) begin
        header_expect_apply("CM_MODEL_NODE", middle_tree[a], middle_node[b],
                            'h8000 + 'h200 * middle_tree[a] + 4 * middle_node[b]);
        header_expect_apply("CM_MODEL_LEAF", middle_tree[a], middle_pair[b],
                            'h8000 + 'h200 * middle_tree[a] + 'h100 + 4 * middle_pair[b]);
      end
    end
    foreach (middle_bin[a]) begin
      foreach (middle_bin[b]) begin
        header_expect_apply("CM_HIST_BIN", middle_bin[a], middle_bin[b],
                            'h4000 + 4 * (64 * middle_bin[a] + middle_bin[b]));
      end
    end
    foreach (results[a]) begin
      header_expect_apply("CM_MSR_RESULT_LO", results[a], 0, 'h0800 + 8 * results[a]);
      header_expect_apply("CM_MSR_RESULT_HI", results[a], 0, 'h0804 + 8 * results[a]);
    end
    foreach (middle_bin[a]) begin
      header_expect_apply("CM_MSR_RESULT_RA", middle_bin[a], 0, middle_bin[a]);
      header_expect_apply("CM_MSR_RESULT_A", middle_bin[a], 0, 64 + middle_bin[a]);
    end
    foreach (slots[a]) begin
      header_expect_apply("CM_TOF_SLOT", slots[a], 0, 'h320 + 8 * slots[a]);
      header_expect_apply("CM_TOF_WINDOW", slots[a], 0, 'h324 + 8 * slots[a]);
      foreach (tof_bins[b]) begin
        header_expect_apply("CM_TOF_BIN", slots[a], tof_bins[b], 'h1000 + 'h200 * slots[a] + 4 * tof_bins[b]);
      end
    end
    for (int ch = 0; ch < 16; ch += 15) begin
      header_expect_apply("CM_CH_REG", ch, 'h2C, 'h400 + 'h40 * ch + 'h2C);
    end
    header_expect_apply("CM_CH_REG", 7, 'h14, 'h400 + 'h40 * 7 + 'h14);
    header_expect_apply("CM_RING_REG", 'h100, 'h14, 'h114);
    header_expect_apply("CM_RING_REG", 'h140, 'h1C, 'h15C);
    for (int k = 0; k < 4; k++) header_expect_apply("CM_BASE_SCORE_REG", k, 0, k == 0 ? 'h01C : 'h07C + 4 * k);
    for (int bank = 0; bank < 2; bank++) begin
      header_expect_apply("CM_BANK_STATUS_STATE_SHIFT", bank, 0, 4 + 2 * bank);
      header_expect_apply("CM_BANK_STATUS_STATE", 'h90, bank, 1 + bank);
    end
  endfunction

  // Macros that the test compares with the specification but cannot bring to
  // the ports in a test of this length
  function automatic void header_static_list();
    header_static.delete();
    header_static["CM_SWAP_WINDOW"] = "the host's bound on a swap time, about three days ahead";
    header_static["CM_BANK_DRAINING"] = "a bank drains only after a swap, which the bank swap tests read";
    header_static["CM_MSR_RESULT_MAX"] = "a result saturates after 2^48 counts, which msr_saturation presets";
    header_static["CM_TOF_BIN_MAX"] = "a bin saturates after 2^32 pairs, which tof_saturation presets";
  endfunction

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
