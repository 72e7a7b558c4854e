// ============================================================================
// cm_tb_test_regs.svh : register map and histogram edge tests
// ============================================================================

  // ==========================================================================
  // Register access helpers
  // ==========================================================================
  localparam int IRQ_HIST_DROP = 11;

  int unsigned regs_accepted;
  int unsigned regs_refused;
  int unsigned unused_word;

  function automatic int unsigned strobe_merge(int unsigned old, int unsigned data, int strb);
    int unsigned mask;
    mask = 0;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) mask |= 32'hFF << (8 * lane);
    end
    return (old & ~mask) | (data & mask);
  endfunction

  // Field bits of the writable channel registers
  function automatic int unsigned channel_fields(int offset);
    case (offset)
      CH_CTRL:            return 'h0000_0FF3;
      CH_SAT:             return 'h3FFF_3FFF;
      CH_TRIGGER:         return 'h3FFF_3FFF;
      CH_PILEUP:          return 'h0000_3FFF;
      CH_DEAD_TIME:       return 'h0FFF_0FFF;
      CH_GATE0:           return 'h1FFF_FF1F;
      CH_GATE1:           return 'hFF07_FFFF;
      CH_ENERGY:          return 'h001F_FFFF;
      CH_ENERGY_OFFSET:   return 'h0000_FFFF;
      CH_SCORE_THRESHOLD: return 'h00FF_FFFF;
      CH_SINKS:           return 'h00FF_0FFF;
      default:            return 0;
    endcase
  endfunction

  // Field ranges of the channel registers, on the merged word
  function automatic bit channel_legal(int offset, int unsigned value);
    case (offset)
      CH_CTRL:    return value[11:8] >= 1 && value[11:8] <= 8;
      CH_TRIGGER: return value[29:16] >= 1 && value[29:16] <= value[13:0];
      CH_GATE0: begin
        return value[4:0] <= 16 && value[15:8] >= 1 && value[23:16] >= 1 &&
               value[28:24] >= 1 && value[28:24] <= 16;
      end
      CH_GATE1:   return value[31:24] >= 1;
      default:    return 1'b1;
    endcase
  endfunction

  // Random word moved into the field ranges
  function automatic int unsigned channel_in_range(int offset, int unsigned value);
    int unsigned threshold;
    case (offset)
      CH_CTRL: value[11:8] = 4'(1 + 32'(value[11:8]) % 8);
      CH_TRIGGER: begin
        threshold    = value[13:0] == 0 ? 1 : 32'(value[13:0]);
        value[13:0]  = 14'(threshold);
        value[29:16] = 14'(1 + 32'(value[29:16]) % threshold);
      end
      CH_GATE0: begin
        value[4:0]   = 5'(32'(value[4:0]) % 17);
        value[15:8]  = 8'(1 + 32'(value[15:8]) % 255);
        value[23:16] = 8'(1 + 32'(value[23:16]) % 255);
        value[28:24] = 5'(1 + 32'(value[28:24]) % 16);
      end
      CH_GATE1: value[31:24] = 8'(1 + 32'(value[31:24]) % 255);
      default: ;
    endcase
    return value;
  endfunction

  // The outcome is the specification's, and the driver also checks the model's
  task automatic regs_write(input int addr, input int unsigned data, input int strb, input bit idle,
                            input bit refused, input string what);
    bit error;
    cm_tb.u_apb.write_known(addr, data, strb, idle, error);
    if (error != refused) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h %s, expected %s", what, addr, data,
                         strb, error ? "refused" : "accepted", refused ? "PSLVERR" : "no PSLVERR"));
    end
    if (error) regs_refused++;
    else regs_accepted++;
  endtask

  // Read compared with the model where it knows the value, and with the expected value
  task automatic regs_check(input int addr, input int unsigned expected, input string what);
    int unsigned value;
    bit          error;
    cm_tb.u_apb.read(addr, value, error);
    tb_reads_checked++;
    if (error || value != expected) begin
      tb_error($sformatf("%s: read 0x%04h gave 0x%08h (PSLVERR %0d), expected 0x%08h", what, addr,
                         value, error, expected));
    end
  endtask

  task automatic regs_refused_both(input int addr, input bit idle, input string what);
    cm_tb.u_apb.read_error_expect(addr, idle);
    regs_write(addr, prng_next(prng), 'hF, idle, 1'b1, what);
  endtask

  task automatic irq_clear_all();
    cm_tb.u_apb.write(REG_IRQ_STATUS, 'h3FFF);
  endtask

  task automatic irq_expect(input int cause, input bit set, input string what);
    int unsigned status;
    cm_tb.u_apb.read_ok(REG_IRQ_STATUS, status);
    if (status[cause] != set) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h, cause %0d expected %0d", what, status, cause, set));
    end
  endtask

  // ==========================================================================
  // Global registers
  // ==========================================================================
  task automatic regs_global();
    int unsigned minimum;
    int unsigned value;
    int          read_only[7] = '{REG_ID, REG_VERSION, REG_STATUS, REG_LATENCY_MIN, REG_TS_LO, REG_TS_HI,
                                  REG_BANK_STATUS};
    int          counters[8] = '{REG_ENGINE_BUSY, REG_ENGINE_CYCLES, REG_WAIT_MAX, REG_LATE_COUNT,
                                 REG_FAB_DROP_EVENT, REG_FAB_DROP_WAVE, REG_FAB_DROP_HIST,
                                 REG_HIST_DROPS};

    // Read-only registers refuse writes and keep their value
    foreach (read_only[index]) regs_write(read_only[index], 'hFFFF_FFFF, 'hF, 1'b1, 1'b1, "read-only");
    regs_check(REG_ID, 'h4350_5344, "ID after a write");
    regs_check(REG_VERSION, 'h0006_0000, "VERSION after a write");
    regs_check(REG_BANK_STATUS, 'h10, "BANK_STATUS after a write");

    // Counters take any write as a clear
    foreach (counters[index]) begin
      regs_write(counters[index], 'h1234_5678, 'hF, 1'b1, 1'b0, "counter");
      if (counters[index] != REG_ENGINE_CYCLES) regs_check(counters[index], 0, "cleared counter");
    end

    // T from 1 to 64, with merges
    regs_write(REG_MODEL, 0, 'hF, 1'b1, 1'b1, "MODEL 0");
    regs_write(REG_MODEL, 65, 'hF, 1'b1, 1'b1, "MODEL 65");
    regs_write(REG_MODEL, 'h7F, 'hF, 1'b1, 1'b1, "MODEL 127");
    regs_write(REG_MODEL, 'hFFFF_FF80, 'hE, 1'b1, 1'b0, "MODEL upper bytes");
    regs_check(REG_MODEL, 1, "MODEL after an upper-byte write");
    irq_clear_all();
    regs_write(REG_MODEL, 2, 'hF, 1'b1, 1'b1, "MODEL above TREE_MAX");
    irq_expect(IRQ_CFG_ERROR, 1'b1, "MODEL above TREE_MAX");
    regs_check(REG_MODEL, 1, "MODEL after a write above TREE_MAX");
    regs_write(REG_TREE_MAX, 64, 'hF, 1'b1, 1'b0, "TREE_MAX 64");
    regs_write(REG_MODEL, 'h80 | 64, 'hF, 1'b1, 1'b0, "MODEL 64");
    regs_check(REG_MODEL, 64, "MODEL 64");
    irq_clear_all();
    regs_write(REG_TREE_MAX, 63, 'hF, 1'b1, 1'b1, "TREE_MAX below T");
    irq_expect(IRQ_CFG_ERROR, 1'b1, "TREE_MAX below T");
    regs_check(REG_TREE_MAX, 64, "TREE_MAX after a write below T");

    // At T = 64 the reset LATENCY is below LATENCY_MIN, so RUN is refused
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    if (minimum <= 1024) tb_error($sformatf("LATENCY_MIN %0d at T = 64, above 1024 expected", minimum));
    irq_clear_all();
    regs_write(REG_CTRL, 1, 'hF, 1'b1, 1'b1, "RUN with LATENCY below LATENCY_MIN");
    irq_expect(IRQ_CFG_ERROR, 1'b0, "refused RUN");
    regs_write(REG_LATENCY, minimum - 1, 'hF, 1'b1, 1'b1, "LATENCY below LATENCY_MIN");
    regs_write(REG_LATENCY, 'h0000_0F00, 'h1, 1'b1, 1'b1, "LATENCY low byte 0");
    regs_write(REG_LATENCY, 'hFFFF_F000 | minimum, 'hF, 1'b1, 1'b0, "LATENCY at LATENCY_MIN");
    regs_check(REG_LATENCY, minimum, "LATENCY at LATENCY_MIN");
    regs_write(REG_LATENCY, 'h0000_0F00, 'h2, 1'b1, 1'b0, "LATENCY high byte");
    regs_check(REG_LATENCY, 'hF00 | (minimum & 'hFF), "LATENCY high byte");
    regs_write(REG_LATENCY, 4095, 'hF, 1'b1, 1'b0, "LATENCY 4095");
    regs_write(REG_MODEL, 1, 'h1, 1'b1, 1'b0, "MODEL 1");
    regs_write(REG_TREE_MAX, 1, 'hF, 1'b1, 1'b0, "TREE_MAX 1");
    regs_write(REG_LATENCY, 1024, 'hF, 1'b1, 1'b0, "LATENCY 1024");
    regs_check(REG_LATENCY, 1024, "LATENCY 1024");

    // Plain fields, with merges
    regs_write(REG_BASE_SCORE, 'hDEAD_8001, 'hF, 1'b1, 1'b0, "BASE_SCORE");
    regs_check(REG_BASE_SCORE, 'h8001, "BASE_SCORE");
    regs_write(REG_BASE_SCORE, 'h0000_7F00, 'h2, 1'b1, 1'b0, "BASE_SCORE high byte");
    regs_check(REG_BASE_SCORE, 'h7F01, "BASE_SCORE high byte");
    regs_write(REG_BASE_SCORE, 0, 'hF, 1'b1, 1'b0, "BASE_SCORE 0");
    for (int trial = 0; trial < 4; trial++) begin
      int          strb;
      int unsigned lo;
      int unsigned hi;
      strb = trial == 0 ? 'hF : prng_range(prng, 1, 14);
      cm_tb.u_apb.read_ok(REG_SYNC_LO, lo);
      cm_tb.u_apb.read_ok(REG_SYNC_HI, hi);
      value = prng_next(prng);
      regs_write(REG_SYNC_LO, value, strb, 1'b1, 1'b0, "SYNC_LO");
      regs_check(REG_SYNC_LO, strobe_merge(lo, value, strb), "SYNC_LO");
      value = prng_next(prng);
      regs_write(REG_SYNC_HI, value, strb, 1'b1, 1'b0, "SYNC_HI");
      regs_check(REG_SYNC_HI, strobe_merge(hi, value, strb) & 'hFFFF, "SYNC_HI");
    end
    regs_write(REG_IRQ_ENABLE, 'hFFFF_FFFF, 'hF, 1'b1, 1'b0, "IRQ_ENABLE");
    regs_check(REG_IRQ_ENABLE, 'hFFFF, "IRQ_ENABLE");
    regs_write(REG_IRQ_ENABLE, 0, 'h2, 1'b1, 1'b0, "IRQ_ENABLE byte 1");
    regs_check(REG_IRQ_ENABLE, 'h00FF, "IRQ_ENABLE byte 1");
    regs_write(REG_IRQ_ENABLE, 0, 'hF, 1'b1, 1'b0, "IRQ_ENABLE 0");
    regs_write(REG_HIST_SCORE, 'hFFFF_FFFF, 'hF, 1'b1, 1'b0, "HIST_SCORE");
    regs_check(REG_HIST_SCORE, 'h1FFF_FFFF, "HIST_SCORE");
    regs_write(REG_HIST_SCORE, 0, 'h8, 1'b1, 1'b0, "HIST_SCORE shift byte");
    regs_check(REG_HIST_SCORE, 'h00FF_FFFF, "HIST_SCORE shift byte");
    regs_write(REG_HIST_ENERGY, 'hFFFF_FFFF, 'hF, 1'b1, 1'b0, "HIST_ENERGY");
    regs_check(REG_HIST_ENERGY, 'h1F1F_FFFF, "HIST_ENERGY");
    regs_write(REG_HIST_ENERGY, 0, 'h3, 1'b1, 1'b0, "HIST_ENERGY low bytes");
    regs_check(REG_HIST_ENERGY, 'h1F1F_0000, "HIST_ENERGY low bytes");
    regs_write(REG_HIST_SCORE, 0, 'hF, 1'b1, 1'b0, "HIST_SCORE 0");
    regs_write(REG_HIST_ENERGY, 0, 'hF, 1'b1, 1'b0, "HIST_ENERGY 0");
    regs_write(REG_HIST_CTRL, 0, 'hF, 1'b1, 1'b0, "HIST_CTRL 0");
    regs_check(REG_HIST_CTRL, 0, "HIST_CTRL without a sweep");
  endtask

  // ==========================================================================
  // Bank registers
  // ==========================================================================
  task automatic regs_bank_reset_values();
    regs_check(REG_TREE_MAX, 1, "TREE_MAX reset value");
    regs_check(REG_BANK_SEL, 0, "BANK_SEL reset value");
    regs_check(REG_SWAP_CTRL, 0, "SWAP_CTRL reset value");
    regs_check(REG_SWAP_LO, 0, "SWAP_LO reset value");
    regs_check(REG_SWAP_HI, 0, "SWAP_HI reset value");
    regs_check(REG_BANK_STATUS, 'h10, "BANK_STATUS reset value");
  endtask

  task automatic regs_banks();
    int node;
    int leaf;
    int threshold;
    node      = MODEL_WINDOW + 2 * MODEL_TREE_STRIDE + 4 * 5;
    leaf      = MODEL_WINDOW + 2 * MODEL_TREE_STRIDE + MODEL_LEAF_OFFSET + 4 * 7;
    threshold = ch_reg(3, CH_SCORE_THRESHOLD);

    // TREE_MAX from 1 to 64, with merges
    regs_write(REG_TREE_MAX, 0, 'hF, 1'b1, 1'b1, "TREE_MAX 0");
    regs_write(REG_TREE_MAX, 65, 'hF, 1'b1, 1'b1, "TREE_MAX 65");
    regs_write(REG_TREE_MAX, 'hFFFF_FF85, 'hE, 1'b1, 1'b0, "TREE_MAX upper bytes");
    regs_check(REG_TREE_MAX, 1, "TREE_MAX after an upper-byte write");
    regs_write(REG_TREE_MAX, 'hFFFF_FF85, 'hF, 1'b1, 1'b0, "TREE_MAX 5");
    regs_check(REG_TREE_MAX, 5, "TREE_MAX 5");

    // BANK_SEL names the page that MODEL, BASE_SCORE, thresholds and the window reach
    regs_write(REG_BANK_SEL, 'hFFFF_FFFF, 'hF, 1'b1, 1'b0, "BANK_SEL 1");
    regs_check(REG_BANK_SEL, 1, "BANK_SEL 1");
    regs_write(REG_BANK_SEL, 0, 'h0, 1'b1, 1'b0, "BANK_SEL without strobes");
    regs_check(REG_BANK_SEL, 1, "BANK_SEL without strobes");
    regs_write(REG_MODEL, 4, 'hF, 1'b1, 1'b0, "bank 1 MODEL");
    regs_write(REG_BASE_SCORE, 'h0000_8123, 'hF, 1'b1, 1'b0, "bank 1 BASE_SCORE");
    regs_write(threshold, 'h00AB_CDEF, 'hF, 1'b1, 1'b0, "bank 1 threshold");
    regs_write(node, 'h0123_4567, 'hF, 1'b1, 1'b0, "bank 1 node word");
    regs_write(leaf, 'h89AB_CDEF, 'hF, 1'b1, 1'b0, "bank 1 leaf pair");
    irq_clear_all();
    regs_write(REG_TREE_MAX, 3, 'hF, 1'b1, 1'b1, "TREE_MAX below bank 1 T");
    irq_expect(IRQ_CFG_ERROR, 1'b1, "TREE_MAX below bank 1 T");
    regs_write(REG_BANK_SEL, 0, 'hF, 1'b1, 1'b0, "BANK_SEL 0");
    regs_write(node, 'h0076_5432, 'hF, 1'b1, 1'b0, "bank 0 node word");
    regs_check(REG_MODEL, 1, "bank 0 MODEL");
    regs_check(REG_BASE_SCORE, 0, "bank 0 BASE_SCORE");
    regs_check(threshold, 0, "bank 0 threshold");
    regs_check(node, 'h0076_5432, "bank 0 node word");
    regs_write(REG_BANK_SEL, 1, 'h1, 1'b1, 1'b0, "BANK_SEL 1");
    regs_check(REG_MODEL, 4, "bank 1 MODEL");
    regs_check(REG_BASE_SCORE, 'h8123, "bank 1 BASE_SCORE");
    regs_check(threshold, 'h00AB_CDEF, "bank 1 threshold");
    regs_check(node, 'h0123_4567, "bank 1 node word");
    regs_check(leaf, 'h89AB_CDEF, "bank 1 leaf pair");
    regs_write(REG_MODEL, 1, 'hF, 1'b1, 1'b0, "bank 1 MODEL 1");
    regs_write(REG_BASE_SCORE, 0, 'hF, 1'b1, 1'b0, "bank 1 BASE_SCORE 0");
    regs_write(threshold, 0, 'hF, 1'b1, 1'b0, "bank 1 threshold 0");
    regs_write(REG_BANK_SEL, 0, 'hF, 1'b1, 1'b0, "BANK_SEL 0");
    regs_write(REG_TREE_MAX, 1, 'hF, 1'b1, 1'b0, "TREE_MAX 1");

    // Swap time, with merges
    regs_write(REG_SWAP_LO, 'hDEAD_BEEF, 'hF, 1'b1, 1'b0, "SWAP_LO");
    regs_check(REG_SWAP_LO, 'hDEAD_BEEF, "SWAP_LO");
    regs_write(REG_SWAP_LO, 0, 'h6, 1'b1, 1'b0, "SWAP_LO middle bytes");
    regs_check(REG_SWAP_LO, 'hDE00_00EF, "SWAP_LO middle bytes");
    regs_write(REG_SWAP_HI, 'hFFFF_FFFF, 'hF, 1'b1, 1'b0, "SWAP_HI");
    regs_check(REG_SWAP_HI, 'hFFFF, "SWAP_HI");

    // Armed 2^46 cycles ahead: S held, pages still writable while idle
    regs_write(REG_SWAP_LO, 0, 'hF, 1'b1, 1'b0, "SWAP_LO 0");
    regs_write(REG_SWAP_HI, 'h4000, 'hF, 1'b1, 1'b0, "SWAP_HI 2^46");
    regs_write(REG_SWAP_CTRL, 'hFFFF_FFFF, 'hF, 1'b1, 1'b0, "ARM");
    regs_check(REG_SWAP_CTRL, 1, "ARM");
    irq_clear_all();
    regs_write(REG_SWAP_LO, 5, 'hF, 1'b1, 1'b1, "SWAP_LO while armed");
    irq_expect(IRQ_CFG_ERROR, 1'b1, "SWAP_LO while armed");
    irq_clear_all();
    regs_write(REG_SWAP_HI, 5, 'h1, 1'b1, 1'b1, "SWAP_HI while armed");
    irq_expect(IRQ_CFG_ERROR, 1'b1, "SWAP_HI while armed");
    regs_check(REG_SWAP_LO, 0, "SWAP_LO kept while armed");
    regs_check(REG_SWAP_HI, 'h4000, "SWAP_HI kept while armed");
    regs_write(REG_BANK_SEL, 1, 'hF, 1'b1, 1'b0, "BANK_SEL 1 while armed");
    regs_write(REG_BASE_SCORE, 7, 'hF, 1'b1, 1'b0, "bank 1 BASE_SCORE while idle and armed");
    regs_check(REG_BASE_SCORE, 7, "bank 1 BASE_SCORE while idle and armed");
    regs_write(REG_BASE_SCORE, 0, 'hF, 1'b1, 1'b0, "bank 1 BASE_SCORE 0");
    regs_write(REG_BANK_SEL, 0, 'hF, 1'b1, 1'b0, "BANK_SEL 0");
    regs_check(REG_BANK_STATUS, 'h10, "BANK_STATUS while armed");
    regs_write(REG_SWAP_CTRL, 0, 'hF, 1'b1, 1'b0, "disarm");
    regs_check(REG_SWAP_CTRL, 0, "disarm");
    regs_write(REG_SWAP_HI, 0, 'hF, 1'b1, 1'b0, "SWAP_HI 0");
    regs_check(REG_BANK_STATUS, 'h10, "BANK_STATUS after a disarm");

    // Histogram bank filter beside CLEAR
    regs_write(REG_HIST_CTRL, 'hFFFF_FFFE, 'hF, 1'b1, 1'b0, "HIST_CTRL BANK");
    regs_check(REG_HIST_CTRL, 'h10, "HIST_CTRL BANK");
    regs_write(REG_HIST_CTRL, 0, 'hF, 1'b1, 1'b0, "HIST_CTRL 0");
    regs_check(REG_HIST_CTRL, 0, "HIST_CTRL 0");
  endtask

  // ==========================================================================
  // Ring registers
  // ==========================================================================
  task automatic regs_rings();
    for (int ring = 0; ring < 2; ring++) begin
      int          base;
      int unsigned status;
      string       label;
      base  = RING_EVENT + 'h40 * ring;
      label = $sformatf("ring %0d", ring);

      regs_write(base + RING_CTRL, 1, 'hF, 1'b1, 1'b1, {label, " enable at size 0"});
      regs_write(base + RING_BASE, 'h0012_3457, 'hF, 1'b1, 1'b0, {label, " base"});
      regs_check(base + RING_BASE, 'h0012_3450, {label, " base"});
      regs_write(base + RING_BASE, 'h0000_00A8, 'h1, 1'b1, 1'b0, {label, " base low byte"});
      regs_check(base + RING_BASE, 'h0012_34A8, {label, " base low byte"});
      regs_write(base + RING_SIZE, 'h3F, 'hF, 1'b1, 1'b0, {label, " size 56"});
      regs_check(base + RING_SIZE, 'h38, {label, " size 56"});
      regs_write(base + RING_CTRL, 1, 'hF, 1'b1, 1'b1, {label, " enable at size 56"});
      regs_write(base + RING_SIZE, 'h1007, 'hF, 1'b1, 1'b0, {label, " size"});
      regs_write(base + RING_RPTR, 'h1000, 'hF, 1'b1, 1'b1, {label, " read pointer at the size"});
      regs_write(base + RING_RPTR, 'h0FFF, 'hF, 1'b1, 1'b0, {label, " read pointer"});
      regs_check(base + RING_RPTR, 'h0FF8, {label, " read pointer"});
      regs_write(base + RING_SIZE, 'h0FF8, 'hF, 1'b1, 1'b0, {label, " size at the read pointer"});
      regs_write(base + RING_CTRL, 1, 'hF, 1'b1, 1'b1, {label, " enable with the read pointer at the size"});
      regs_write(base + RING_SIZE, 'h1000, 'hF, 1'b1, 1'b0, {label, " size"});
      regs_write(base + RING_RPTR, 0, 'hF, 1'b1, 1'b0, {label, " read pointer 0"});
      regs_write(base + RING_WMARK, 'hA5A5_5A5A, 'hF, 1'b1, 1'b0, {label, " watermark"});
      regs_check(base + RING_WMARK, 'hA5A5_5A5A, {label, " watermark"});
      regs_write(base + RING_WMARK, 0, 'h6, 1'b1, 1'b0, {label, " watermark middle bytes"});
      regs_check(base + RING_WMARK, 'hA500_005A, {label, " watermark middle bytes"});
      regs_write(base + RING_WMARK, 0, 'hF, 1'b1, 1'b0, {label, " watermark 0"});
      regs_write(base + RING_STATUS, 0, 'hF, 1'b1, 1'b1, {label, " status"});
      regs_write(base + RING_WPTR, 0, 'hF, 1'b1, 1'b1, {label, " write pointer"});
      regs_write(base + RING_DROPS, 'hFFFF, 'hF, 1'b1, 1'b0, {label, " drops"});
      regs_check(base + RING_DROPS, 0, {label, " drops"});

      // Base and size are refused while the ring is enabled
      regs_write(base + RING_CTRL, 1, 'hF, 1'b1, 1'b0, {label, " enable"});
      cm_tb.u_apb.read_ok(base + RING_STATUS, status);
      if (!status[RING_ST_ENABLED]) tb_error($sformatf("%s: RING_STATUS 0x%02h not ENABLED", label, status));
      regs_check(base + RING_WPTR, 0, {label, " write pointer after the enable"});
      regs_write(base + RING_BASE, 'h0040_0000, 'hF, 1'b1, 1'b1, {label, " base while enabled"});
      regs_write(base + RING_SIZE, 'h2000, 'h2, 1'b1, 1'b1, {label, " size while enabled"});
      regs_check(base + RING_BASE, 'h0012_34A8, {label, " base kept"});
      regs_write(base + RING_CTRL, 0, 'hF, 1'b1, 1'b0, {label, " disable"});
      cm_tb.u_apb.read_ok(base + RING_STATUS, status);
      if (status[RING_ST_ENABLED]) tb_error($sformatf("%s: RING_STATUS 0x%02h ENABLED after the disable", label, status));
      regs_write(base + RING_BASE, 0, 'hF, 1'b1, 1'b0, {label, " base 0"});
      regs_write(base + RING_SIZE, 0, 'hF, 1'b1, 1'b0, {label, " size 0"});

      // Words past RING_DROPS
      regs_refused_both(base + 'h20, 1'b1, {label, " +0x20"});
      regs_refused_both(base + 'h3C, 1'b1, {label, " +0x3C"});
    end
  endtask

  // ==========================================================================
  // Channel registers
  // ==========================================================================
  task automatic regs_channel_directed();
    int unsigned refused_words[10] = '{'h0000_0041, 'h0000_0941, 'h0000_0064, 'h0065_0064,
                                       'h0840_1011, 'h0840_0008, 'h0800_1008, 'h0040_1008,
                                       'h1140_1008, 'h0000_1810};
    int          refused_offsets[10] = '{CH_CTRL, CH_CTRL, CH_TRIGGER, CH_TRIGGER, CH_GATE0, CH_GATE0,
                                         CH_GATE0, CH_GATE0, CH_GATE0, CH_GATE1};
    int unsigned legal_words[8] = '{'h0000_0841, 'h0000_0141, 'h0064_0064, 'h0001_0064,
                                    'h1040_1010, 'h0101_0100, 'hFF00_1810, 'h0100_1810};
    int          legal_offsets[8] = '{CH_CTRL, CH_CTRL, CH_TRIGGER, CH_TRIGGER, CH_GATE0, CH_GATE0,
                                      CH_GATE1, CH_GATE1};
    int          ch;
    ch = 0;

    // Field limits on full words
    foreach (refused_words[index]) begin
      regs_write(ch_reg(ch, refused_offsets[index]), refused_words[index], 'hF, 1'b1, 1'b1,
                 "channel field out of range");
    end
    foreach (legal_words[index]) begin
      regs_write(ch_reg(ch, legal_offsets[index]), legal_words[index], 'hF, 1'b1, 1'b0,
                 "channel field at its limit");
      regs_check(ch_reg(ch, legal_offsets[index]), legal_words[index], "channel field at its limit");
    end

    // Ranges judged on the merged word
    regs_write(ch_reg(ch, CH_TRIGGER), 'h0032_0064, 'hF, 1'b1, 1'b0, "CH_TRIGGER reset value");
    regs_write(ch_reg(ch, CH_TRIGGER), 'h0000_0010, 'h1, 1'b1, 1'b1, "CH_TRIGGER THR below REARM");
    regs_write(ch_reg(ch, CH_TRIGGER), 'h0064_0000, 'h4, 1'b1, 1'b0, "CH_TRIGGER REARM at THR");
    regs_check(ch_reg(ch, CH_TRIGGER), 'h0064_0064, "CH_TRIGGER REARM at THR");
    regs_write(ch_reg(ch, CH_GATE1), 'h0000_0000, 'h8, 1'b1, 1'b1, "CH_GATE1 CFD_FRACTION byte 0");
    regs_write(ch_reg(ch, CH_GATE1), 'h0000_0000, 'h1, 1'b1, 1'b0, "CH_GATE1 TAIL1 byte 0");
    regs_check(ch_reg(ch, CH_GATE1), 'h0100_1800, "CH_GATE1 TAIL1 byte 0");
    regs_write(ch_reg(ch, CH_CTRL), 'h0000_0000, 'h2, 1'b1, 1'b1, "CH_CTRL DERIV_LAG byte 0");
    regs_write(ch_reg(ch, CH_CTRL), 'h0000_0000, 'h0, 1'b1, 1'b0, "CH_CTRL without strobes");
    regs_check(ch_reg(ch, CH_CTRL), 'h0000_0141, "CH_CTRL without strobes");

    // Read-only effective dead time, counters cleared by any write
    regs_write(ch_reg(ch, CH_DEAD_TIME_EFF), 'h100, 'hF, 1'b1, 1'b1, "CH_DEAD_TIME_EFF");
    for (int which = 0; which < 4; which++) begin
      regs_write(ch_reg(ch, CH_TRIGGERS + 4 * which), 'hFFFF_FFFF, 'hF, 1'b1, 1'b0, "channel counter");
      regs_check(ch_reg(ch, CH_TRIGGERS + 4 * which), 0, "channel counter");
    end
  endtask

  // Random words, full and partial, on every writable register of every channel
  task automatic regs_channel_random();
    int offsets[11] = '{CH_CTRL, CH_SAT, CH_TRIGGER, CH_PILEUP, CH_DEAD_TIME, CH_GATE0, CH_GATE1,
                        CH_ENERGY, CH_ENERGY_OFFSET, CH_SCORE_THRESHOLD, CH_SINKS};
    int refused_seen[11];
    int accepted_seen[11];
    foreach (refused_seen[index]) begin
      refused_seen[index]  = 0;
      accepted_seen[index] = 0;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      foreach (offsets[index]) begin
        int          offset;
        int unsigned current;
        bit          error;
        string       label;
        offset = offsets[index];
        label  = $sformatf("channel %0d register +0x%02h", ch, offset);
        cm_tb.u_apb.read(ch_reg(ch, offset), current, error);
        for (int trial = 0; trial < 8; trial++) begin
          int unsigned data;
          int unsigned merged;
          int          strb;
          bit          legal;
          data = prng_next(prng);
          if (trial < 3) data = channel_in_range(offset, data);
          strb   = trial < 5 ? 'hF : prng_range(prng, 1, 14);
          merged = strobe_merge(current, data, strb) & channel_fields(offset);
          legal  = channel_legal(offset, merged);
          regs_write(ch_reg(ch, offset), data, strb, 1'b1, !legal, label);
          if (legal) begin
            current = merged;
            accepted_seen[index]++;
          end else begin
            refused_seen[index]++;
          end
          regs_check(ch_reg(ch, offset), current, label);
        end
      end
      wait_calc();
      cm_tb.u_apb.read_ok(ch_reg(ch, CH_DEAD_TIME_EFF), unused_word);
    end
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, unused_word);
    // A random word breaks the DERIV_LAG, REARM or gate ranges often enough
    // to be refused somewhere in the loop
    foreach (offsets[index]) begin
      if (accepted_seen[index] == 0) tb_error($sformatf("channel register +0x%02h: no write accepted", offsets[index]));
      if (offsets[index] inside {CH_CTRL, CH_TRIGGER, CH_GATE0} && refused_seen[index] == 0) begin
        tb_error($sformatf("channel register +0x%02h: no write refused", offsets[index]));
      end
    end
  endtask

  // ==========================================================================
  // Windows, unaligned and unmapped addresses
  // ==========================================================================
  task automatic regs_windows();
    int unaligned[8] = '{'h0001, 'h000A, 'h0103, 'h0402, 'h0433, 'h4002, 'h8001, 'h8103};
    int unmapped[9] = '{'h008C, 'h0090, 'h00FC, 'h019C, 'h03FC, 'h0C28, 'h3FFC, 'h80FC, 'hFFFC};
    int node;
    int leaf;
    node = MODEL_WINDOW + 5 * MODEL_TREE_STRIDE + 4 * 10;
    leaf = MODEL_WINDOW + 5 * MODEL_TREE_STRIDE + MODEL_LEAF_OFFSET + 4 * 3;

    // Model window: full words only, node words 25 bits wide
    regs_write(node, 'hFFFF_FFFF, 'hF, 1'b1, 1'b0, "node word");
    regs_check(node, 'h01FF_FFFF, "node word");
    regs_write(node, 'h0000_0000, 'h7, 1'b1, 1'b1, "node word, three strobes");
    regs_write(node, 'h0000_0000, 'h0, 1'b1, 1'b1, "node word, no strobe");
    regs_check(node, 'h01FF_FFFF, "node word after refused writes");
    regs_write(leaf, 'h8001_7FFE, 'hF, 1'b1, 1'b0, "leaf pair");
    regs_check(leaf, 'h8001_7FFE, "leaf pair");
    regs_write(leaf, 0, 'h1, 1'b1, 1'b1, "leaf pair, one strobe");
    regs_write(MODEL_WINDOW + 63 * MODEL_TREE_STRIDE + 4 * 62, 'h0123_4567, 'hF, 1'b1, 1'b0,
               "last node word of tree 63");
    regs_write(MODEL_WINDOW + 63 * MODEL_TREE_STRIDE + MODEL_LEAF_OFFSET + 4 * 31, 'h7654_3210,
               'hF, 1'b1, 1'b0, "last leaf pair of tree 63");
    regs_refused_both(MODEL_WINDOW + MODEL_LEAF_OFFSET + 4 * 32, 1'b1, "word past the leaf pairs");

    // Histogram window: read-only bins, 0 after the reset sweep
    regs_check(HIST_WINDOW, 0, "bin 0");
    regs_check(HIST_WINDOW + 4 * 4095, 0, "bin 4095");
    regs_write(HIST_WINDOW + 4 * 7, 1, 'hF, 1'b1, 1'b1, "histogram bin");

    foreach (unaligned[index]) regs_refused_both(unaligned[index], 1'b1, "unaligned address");
    foreach (unmapped[index]) regs_refused_both(unmapped[index], 1'b1, "unmapped address");
  endtask

  // ==========================================================================
  // Idle-only writes outside a run and while a run goes on
  // ==========================================================================
  // Refused whatever the strobes, with CFG_ERROR raised
  task automatic regs_idle_only_refused(input string what);
    int          offsets[10] = '{CH_CTRL, CH_SAT, CH_TRIGGER, CH_PILEUP, CH_DEAD_TIME, CH_GATE0,
                                 CH_GATE1, CH_ENERGY, CH_ENERGY_OFFSET, CH_SCORE_THRESHOLD};
    int unsigned kept;
    int          ch;
    ch = prng_range(prng, 0, NUM_CHANNELS - 1);
    foreach (offsets[index]) begin
      int strb;
      strb = index % 3 == 0 ? 'hF : (index % 3 == 1 ? 'h0 : 'h1 << (index % 4));
      cm_tb.u_apb.read_ok(ch_reg(ch, offsets[index]), kept);
      irq_clear_all();
      regs_write(ch_reg(ch, offsets[index]), channel_in_range(offsets[index], prng_next(prng)), strb,
                 1'b0, 1'b1, what);
      irq_expect(IRQ_CFG_ERROR, 1'b1, what);
      regs_check(ch_reg(ch, offsets[index]), kept, what);
    end
    regs_write(REG_LATENCY, 2000, 'hF, 1'b0, 1'b1, what);
    regs_write(REG_TREE_MAX, 2, 'hF, 1'b0, 1'b1, what);
    regs_check(REG_TREE_MAX, 1, what);
    regs_write(REG_MODEL, 2, 'h1, 1'b0, 1'b1, what);
    regs_write(REG_BASE_SCORE, 7, 'h0, 1'b0, 1'b1, what);
    regs_write(MODEL_WINDOW + 4, 0, 'hF, 1'b0, 1'b1, what);
    regs_write(MODEL_WINDOW + MODEL_LEAF_OFFSET, 0, 'h3, 1'b0, 1'b1, what);
    cm_tb.u_apb.read_error_expect(MODEL_WINDOW + MODEL_LEAF_OFFSET, 1'b0);
    irq_expect(IRQ_CFG_ERROR, 1'b1, what);
  endtask

  task automatic regs_during_sweep();
    int unsigned status;
    longint      write_edge;
    regs_write(REG_HIST_CTRL, 1, 'hF, 1'b1, 1'b0, "HIST_CTRL clear");
    write_edge = tb_edge;
    read_status(status);
    if (!status[STATUS_HIST_CLEARING] || status[STATUS_IDLE]) begin
      tb_error($sformatf("STATUS 0x%02h during a sweep, HIST_CLEARING without IDLE expected", status));
    end
    regs_check(REG_HIST_CTRL, 1, "HIST_CTRL during a sweep");
    regs_idle_only_refused("idle-only write during a sweep");
    hist_wait_sweep(write_edge, "register_access sweep");
    regs_check(REG_HIST_CTRL, 0, "HIST_CTRL after a sweep");
  endtask

  task automatic regs_while_running();
    int unsigned sinks;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    load_model("model_one_tree.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    start_run();
    host_start(6000);
    samples(80);

    for (int index = 0; index < 8; index++) begin
      fire(index % 2, 1.0, amplitude(400, 5000), coin());
      samples(prng_range(prng, 150, 250));
    end
    regs_idle_only_refused("idle-only write while running");

    // RUN again and ring base changes are refused, but raise no CFG_ERROR
    irq_clear_all();
    regs_write(REG_CTRL, 1, 'hF, 1'b0, 1'b1, "RUN while running");
    regs_write(RING_EVENT + RING_BASE, 'h0030_0000, 'hF, 1'b0, 1'b1, "RING_BASE while enabled");
    regs_write(RING_EVENT + RING_SIZE, 'h8000, 'hF, 1'b0, 1'b1, "RING_SIZE while enabled");
    irq_expect(IRQ_CFG_ERROR, 1'b0, "refused RUN and ring writes");

    // Writable at any time
    cm_tb.u_apb.read_ok(ch_reg(0, CH_SINKS), sinks);
    regs_write(ch_reg(0, CH_SINKS), sinks, 'hF, 1'b0, 1'b0, "CH_SINKS while running");
    regs_write(RING_WAVE + RING_WMARK, 'h100, 'hF, 1'b0, 1'b0, "RING_WMARK while running");
    regs_write(REG_IRQ_ENABLE, 'h1, 'hF, 1'b0, 1'b0, "IRQ_ENABLE while running");
    regs_write(REG_IRQ_ENABLE, 0, 'hF, 1'b0, 1'b0, "IRQ_ENABLE while running");
    regs_write(REG_SYNC_HI, 'h12, 'h1, 1'b0, 1'b0, "SYNC_HI while running");
    regs_write(REG_HIST_ENERGY, 'h0300_0000, 'h8, 1'b0, 1'b0, "HIST_ENERGY while running");
    regs_write(REG_HIST_DROPS, 0, 'hF, 1'b0, 1'b0, "HIST_DROPS while running");
    regs_write(REG_HIST_CTRL, 0, 'h1, 1'b0, 1'b0, "HIST_CTRL BANK while running");
    regs_write(REG_SWAP_LO, 'h1000, 'hF, 1'b0, 1'b0, "SWAP_LO while running");
    regs_write(REG_SWAP_HI, 'h1, 'hF, 1'b0, 1'b0, "SWAP_HI while running");
    regs_check(REG_SWAP_HI, 'h1, "SWAP_HI while running");
    regs_write(REG_SWAP_LO, 0, 'hF, 1'b0, 1'b0, "SWAP_LO while running");
    regs_write(REG_SWAP_HI, 0, 'hF, 1'b0, 1'b0, "SWAP_HI while running");

    // The standby bank is writable while running, the active one is not
    regs_write(REG_BANK_SEL, 1, 'hF, 1'b0, 1'b0, "BANK_SEL while running");
    regs_write(REG_BASE_SCORE, 'h55, 'hF, 1'b0, 1'b0, "standby BASE_SCORE while running");
    regs_check(REG_BASE_SCORE, 'h55, "standby BASE_SCORE while running");
    regs_write(REG_BASE_SCORE, 0, 'hF, 1'b0, 1'b0, "standby BASE_SCORE while running");
    regs_write(REG_BANK_SEL, 0, 'hF, 1'b0, 1'b0, "BANK_SEL while running");
    regs_write(REG_BASE_SCORE, 'h55, 'hF, 1'b0, 1'b1, "active BASE_SCORE while running");

    for (int index = 0; index < 8; index++) begin
      fire(index % 2, 1.0, amplitude(400, 5000), coin());
      samples(prng_range(prng, 150, 250));
    end
    host_stop();
    stop_run("register_access", 1'b0);
  endtask

  task automatic register_access();
    boot();
    regs_accepted = 0;
    regs_refused  = 0;
    reset_values();
    regs_bank_reset_values();
    regs_global();
    regs_banks();
    regs_rings();
    regs_channel_directed();
    regs_channel_random();
    regs_windows();
    regs_during_sweep();
    tb_note($sformatf("register_access: %0d writes accepted, %0d refused", regs_accepted,
                      regs_refused));

    // Reset restores every register
    cm_tb.apply_reset(8);
    boot();
    reset_values();
    regs_bank_reset_values();
    regs_while_running();
  endtask

  // ==========================================================================
  // Histogram edges
  // ==========================================================================
  // Bins from the records of the last run, computed here from the formula of
  // the histogram section
  int unsigned edge_bins[4096];
  int unsigned edge_low[2];
  int unsigned edge_high[2];
  int unsigned edge_inside[2];

  function automatic int clamp_bin(longint value, int shift);
    longint shifted;
    shifted = value >>> shift;
    if (shifted < 0) return -1;
    if (shifted > 63) return 64;
    return int'(shifted);
  endfunction

  task automatic edge_bins_from_records(input int unsigned score_reg, input int unsigned energy_reg);
    longint score_offset;
    longint energy_offset;
    foreach (edge_bins[bin]) edge_bins[bin] = 0;
    edge_low    = '{0, 0};
    edge_high   = '{0, 0};
    edge_inside = '{0, 0};
    score_offset  = longint'($signed(score_reg[23:0]));
    energy_offset = longint'($signed(energy_reg[20:0]));
    for (int index = 0; index < cm_tb.u_ring.records.size(); index++) begin
      longint score;
      longint energy;
      int     axis[2];
      int     channel;
      int     kind;
      channel = int'(cm_tb.u_ring.records[index].entry[0][3:0]);
      kind    = int'(cm_tb.u_ring.records[index].entry[0][5:4]);
      if (!tb_sinks[channel][3*kind+SINK_HISTOGRAM]) continue;
      score   = longint'($signed(cm_tb.u_ring.records[index].entry[0][47:24]));
      energy  = longint'($signed(cm_tb.u_ring.records[index].entry[4][20:0]));
      axis[0] = clamp_bin(score - score_offset, int'(score_reg[28:24]));
      axis[1] = clamp_bin(energy - energy_offset, int'(energy_reg[28:24]));
      for (int a = 0; a < 2; a++) begin
        if (axis[a] < 0) begin
          edge_low[a]++;
          axis[a] = 0;
        end else if (axis[a] > 63) begin
          edge_high[a]++;
          axis[a] = 63;
        end else begin
          edge_inside[a]++;
        end
      end
      edge_bins[64*axis[0]+axis[1]]++;
    end
  endtask

  // Every bin against the model and the formula
  task automatic edge_bins_check(input string label);
    int unsigned value;
    int          hits;
    hits = 0;
    for (int bin = 0; bin < 4096; bin++) begin
      cm_tb.u_apb.read_ok(HIST_WINDOW + 4 * bin, value);
      if (value != cm_model_hist_bin(bin)) begin
        tb_error($sformatf("%s: bin %0d is %0d, model %0d", label, bin, value, cm_model_hist_bin(bin)));
      end
      if (value != edge_bins[bin]) begin
        tb_error($sformatf("%s: bin %0d is %0d, %0d from the records", label, bin, value,
                           edge_bins[bin]));
      end
      hits += int'(value);
    end
    tb_note($sformatf("%s: %0d hits; score bins below %0d, inside %0d, above %0d; energy bins below %0d, inside %0d, above %0d",
                      label, hits, edge_low[0], edge_inside[0], edge_high[0], edge_low[1],
                      edge_inside[1], edge_high[1]));
  endtask

  task automatic edge_setup(input bit [NUM_CHANNELS-1:0] mask, input int unsigned sinks);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (mask[ch]) cm_tb.u_apb.write(ch_reg(ch, CH_SINKS), sinks);
    end
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
  endtask

  task automatic edge_clear(input string label);
    longint write_edge;
    cm_tb.u_apb.write(REG_HIST_CTRL, 1);
    write_edge = tb_edge;
    hist_wait_sweep(write_edge, label);
  endtask

  // One run of pulses on channels 0 to 3 under the given bin selection
  task automatic edge_clamp_run(input int unsigned score_reg, input int unsigned energy_reg,
                                input string label, input bit edges_needed);
    cm_tb.u_apb.write(REG_HIST_SCORE, score_reg);
    cm_tb.u_apb.write(REG_HIST_ENERGY, energy_reg);
    start_run();
    host_start(6000);
    samples(80);
    for (int index = 0; index < 40; index++) begin
      fire(index % 4, 1.0, amplitude(150, 12000), coin());
      samples(prng_range(prng, 40, 90));
    end
    host_stop();
    stop_run(label, 1'b0);
    edge_bins_from_records(score_reg, energy_reg);
    edge_bins_check(label);
    if (edges_needed) begin
      for (int a = 0; a < 2; a++) begin
        if (edge_low[a] == 0 || edge_inside[a] == 0 || edge_high[a] == 0) begin
          tb_error($sformatf("%s: %s bins not clamped at both ends and inside (%0d, %0d, %0d)", label,
                             a == 0 ? "score" : "energy", edge_low[a], edge_inside[a], edge_high[a]));
        end
      end
    end
    edge_clear(label);
  endtask

  // Offset at the second smallest value seen, so that the smallest clamps at
  // 0, and the largest shift that still clamps the largest value at 63
  function automatic int unsigned edge_selection(bit energy_axis);
    longint values[$];
    longint offset;
    longint span;
    int     shift;
    for (int index = 0; index < cm_tb.u_ring.records.size(); index++) begin
      if (energy_axis) values.push_back(longint'($signed(cm_tb.u_ring.records[index].entry[4][20:0])));
      else values.push_back(longint'($signed(cm_tb.u_ring.records[index].entry[0][47:24])));
    end
    values.sort();
    offset = values[values.size() - 1];
    foreach (values[index]) begin
      if (values[index] > values[0]) begin
        offset = values[index];
        break;
      end
    end
    span  = values[values.size() - 1] - offset;
    shift = 0;
    while (shift < 31 && (span >>> (shift + 1)) > 63) shift++;
    if (energy_axis) return (shift << 24) | (int'(offset) & 'h1F_FFFF);
    return (shift << 24) | (int'(offset) & 'hFF_FFFF);
  endfunction

  // Clear restarted in mid-sweep, bin reads and hits during the sweep
  task automatic edge_sweep_run();
    int unsigned filled[$];
    int unsigned value;
    int unsigned status;
    int unsigned drops;
    int unsigned triggers_before;
    int unsigned dropped;
    longint      first_write;
    longint      second_write;
    bit          error;
    cm_tb.u_apb.write(REG_HIST_SCORE, 0);
    cm_tb.u_apb.write(REG_HIST_ENERGY, 6 << 24);
    cm_tb.u_apb.write(REG_HIST_DROPS, 0);
    irq_clear_all();
    start_run();
    host_start(6000);
    samples(80);
    for (int index = 0; index < 24; index++) begin
      fire(index % 4, 1.0, amplitude(300, 8000), coin());
      samples(prng_range(prng, 60, 90));
    end
    samples(400);
    for (int bin = 0; bin < 4096 && filled.size() < 6; bin++) begin
      if (cm_model_hist_bin(bin) != 0) filled.push_back(bin);
    end
    if (filled.size() == 0) tb_error("histogram_edges: no bin filled before the sweep");

    // Bins read during the sweep return 0
    cm_tb.u_apb.write_known(REG_HIST_CTRL, 1, 'hF, 1'b0, error);
    first_write = tb_edge;
    if (error) tb_error("histogram_edges: HIST_CTRL write refused");
    foreach (filled[index]) cm_tb.u_apb.read_expect(HIST_WINDOW + 4 * filled[index], 0, "bin during a sweep");

    // The second clear restarts the sweep from bin 0
    while (tb_edge < first_write + 1500) cycles(1);
    cm_tb.u_apb.write_known(REG_HIST_CTRL, 1, 'hF, 1'b0, error);
    second_write = tb_edge;
    if (error) tb_error("histogram_edges: second HIST_CTRL write refused");

    // Hits in the middle of the restarted sweep are dropped and counted
    samples(150);
    triggers_before = cm_model_counter_sum(0);
    for (int index = 0; index < 12; index++) begin
      fire(index % 4, 1.0, amplitude(300, 8000), coin());
      samples(prng_range(prng, 60, 90));
    end
    samples(300);
    dropped = cm_model_counter_sum(0) - triggers_before;
    foreach (filled[index]) cm_tb.u_apb.read_expect(HIST_WINDOW + 4 * filled[index], 0, "bin during a restarted sweep");

    while (tb_edge < first_write + 4300) cycles(1);
    read_status(status);
    if (!status[STATUS_HIST_CLEARING]) begin
      tb_error($sformatf("histogram_edges: sweep over at edge %0d, restarted at %0d", tb_edge, second_write));
    end
    hist_wait_sweep(second_write, "histogram_edges restarted sweep");
    tb_note($sformatf("histogram_edges: clears written at edges %0d and %0d, sweep over by %0d",
                      first_write, second_write, tb_edge));

    cm_tb.u_apb.read_ok(REG_HIST_DROPS, drops);
    if (drops != dropped) tb_error($sformatf("histogram_edges: HIST_DROPS %0d, %0d hits during the sweep", drops, dropped));
    if (dropped == 0) tb_error("histogram_edges: no hit during the sweep");
    irq_expect(IRQ_HIST_DROP, 1'b1, "hits during a sweep");
    host_stop();
    stop_run("histogram_edges sweep", 1'b0);
    hist_bins_expect("histogram_edges after the restarted sweep", 1'b1);
  endtask

  // Fewest drops of a four-entry queue served every second cycle, over both
  // slot phases and both orders of a service and an arrival on one edge
  function automatic int queue_drops_fewest(longint arrivals[$]);
    int fewest;
    fewest = arrivals.size();
    for (int phase = 0; phase < 2; phase++) begin
      for (int order = 0; order < 2; order++) begin
        int     depth;
        int     drops;
        int     arrival;
        longint slot;
        bit     slot_free;
        bit     serve_first;
        serve_first = order == 1;
        depth   = 0;
        drops   = 0;
        arrival = 0;
        slot    = arrivals[0];
        while (arrival < arrivals.size() || depth > 0) begin
          slot_free = (slot + longint'(phase)) % 2 == 0;
          if (slot_free && serve_first && depth > 0) depth--;
          while (arrival < arrivals.size() && arrivals[arrival] == slot) begin
            if (depth < 4) depth++;
            else drops++;
            arrival++;
          end
          if (slot_free && !serve_first && depth > 0) depth--;
          slot++;
        end
        if (drops < fewest) fewest = drops;
      end
    end
    return fewest;
  endfunction

  // Sixteen coincident pulses at T = 1 decide on consecutive edges, faster
  // than the histogram takes hits
  task automatic edge_queue_run();
    longint      arrivals[$];
    int unsigned value;
    int unsigned fab_drops;
    int unsigned hist_drops;
    int          fewest;
    longint      model_hits;
    longint      block_hits;
    cm_tb.u_apb.write(REG_HIST_SCORE, 2 << 24);
    cm_tb.u_apb.write(REG_HIST_ENERGY, 8 << 24);
    cm_tb.u_apb.write(REG_FAB_DROP_HIST, 0);
    cm_tb.u_apb.write(REG_HIST_DROPS, 0);
    irq_clear_all();
    start_run();
    host_start(8000);
    samples(80);
    for (int round = 0; round < 4; round++) begin
      real height;
      height = amplitude(500, 6000);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0, height, coin());
      samples(400);
    end
    host_stop();
    stop_run("histogram_edges queue", 1'b0);

    for (int index = 0; index < cm_tb.u_ring.records.size(); index++) begin
      arrivals.push_back(cm_tb.u_ring.records[index].edge_issue);
    end
    arrivals.sort();
    fewest = arrivals.size() == 0 ? 0 : queue_drops_fewest(arrivals);

    cm_tb.u_apb.read_ok(REG_FAB_DROP_HIST, fab_drops);
    cm_tb.u_apb.read_ok(REG_HIST_DROPS, hist_drops);
    irq_expect(IRQ_FAB_DROP, 1'b1, "histogram queue drops");
    // The model takes no queue drop, so its bins are compared here instead
    model_hits = 0;
    block_hits = 0;
    cm_tb.u_apb.compare_reads = 1'b0;
    for (int bin = 0; bin < 4096; bin++) begin
      cm_tb.u_apb.read_ok(HIST_WINDOW + 4 * bin, value);
      model_hits += longint'(cm_model_hist_bin(bin));
      block_hits += longint'(value);
      if (value > cm_model_hist_bin(bin)) begin
        tb_error($sformatf("histogram_edges queue: bin %0d is %0d, above the model's %0d", bin, value,
                           cm_model_hist_bin(bin)));
      end
    end
    cm_tb.u_apb.compare_reads = 1'b1;
    tb_note($sformatf("histogram_edges queue: %0d hits, %0d in bins, FAB_DROP_HIST %0d, HIST_DROPS %0d, at least %0d drops from the issue edges",
                      model_hits, block_hits, fab_drops, hist_drops, fewest));
    if (model_hits != longint'(arrivals.size())) begin
      tb_error($sformatf("histogram_edges queue: model holds %0d hits for %0d records", model_hits,
                         arrivals.size()));
    end
    if (block_hits + longint'(fab_drops) + longint'(hist_drops) != model_hits) begin
      tb_error($sformatf("histogram_edges queue: %0d hits in bins and %0d dropped, %0d records", block_hits,
                         fab_drops + hist_drops, model_hits));
    end
    if (hist_drops != 0) tb_error($sformatf("histogram_edges queue: HIST_DROPS %0d without a sweep", hist_drops));
    if (fab_drops == 0 || int'(fab_drops) < fewest) begin
      tb_error($sformatf("histogram_edges queue: FAB_DROP_HIST %0d, at least %0d expected", fab_drops,
                         fewest > 0 ? fewest : 1));
    end
  endtask

  task automatic histogram_edges();
    int unsigned score_reg;
    int unsigned energy_reg;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels(16'h000F);
    load_random_model(1);
    safe_latency();
    edge_setup(16'h000F, 'hB6D);

    // Clamped at 0 on both axes, at 63 on both axes, then on both sides at once
    edge_clamp_run('h007F_FFFF, 'h000F_FFFF, "histogram_edges low", 1'b0);
    if (edge_low[0] == 0 || edge_low[1] == 0) tb_error("histogram_edges low: no bin clamped at 0");
    edge_clamp_run('h0080_0000, 'h0010_0000, "histogram_edges high", 1'b0);
    if (edge_high[0] == 0 || edge_high[1] == 0) tb_error("histogram_edges high: no bin clamped at 63");
    score_reg  = edge_selection(1'b0);
    energy_reg = edge_selection(1'b1);
    tb_note($sformatf("histogram_edges: HIST_SCORE 0x%08h, HIST_ENERGY 0x%08h", score_reg, energy_reg));
    edge_clamp_run(score_reg, energy_reg, "histogram_edges both ends", 1'b1);

    edge_sweep_run();

    // Every channel to the histogram alone
    pg_set(-1, "noise_rms", 0.0);
    enable_channels('1);
    safe_latency();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) cm_tb.u_apb.write(ch_reg(ch, CH_SINKS), 'h924);
    edge_queue_run();
  endtask
