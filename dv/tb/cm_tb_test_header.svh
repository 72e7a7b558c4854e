// ============================================================================
// cm_tb_test_header.svh : software register header against the specification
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
