// ============================================================================
// cm_tb_test_bank.svh : model bank access rules and swap edge tests
// ============================================================================

  localparam longint TS_MASK   = (longint'(1) << 48) - 1;
  localparam longint TS_WINDOW = longint'(1) << 47;
  localparam longint NEVER     = longint'(1) << 60;
  localparam int     IRQ_ALL   = 'h3FFF;

  // ==========================================================================
  // Bus access with its edges
  // ==========================================================================
  // The bank tests drive the bus here, past the driver's model check, so that
  // their expected values come from the specification alone and each
  // transfer's edges are known. A read samples its register at some edge
  // from bank_lo (setup) to bank_hi (completion).
  longint bank_lo;
  longint bank_hi;
  longint bank_write_latency;

  task automatic bank_transfer(input bit write, input int addr, input int unsigned data,
                               output int unsigned rdata, output bit error);
    while (cm_tb.u_apb.busy) @(posedge cm_tb.clk);
    cm_tb.u_apb.busy = 1'b1;
    #(AT_HOST);
    bank_lo = tb_edge + 2;
    cm_tb.u_apb.transfer(write, addr, data, 'hF, rdata, error, bank_hi);
    cm_tb.u_apb.busy = 1'b0;
  endtask

  task automatic bank_read(input int addr, output int unsigned value, output bit error);
    bank_transfer(1'b0, addr, 0, value, error);
  endtask

  task automatic bank_write(input int addr, input int unsigned data, output bit error);
    int unsigned unused;
    bank_transfer(1'b1, addr, data, unused, error);
  endtask

  task automatic bank_expect(input int addr, input int unsigned expected, input string what);
    int unsigned value;
    bit          error;
    bank_read(addr, value, error);
    tb_reads_checked++;
    if (error || value != expected) begin
      tb_error($sformatf("%s: read 0x%04h gave 0x%08h (PSLVERR %0d), expected 0x%08h", what, addr,
                         value, error, expected));
    end
  endtask

  task automatic bank_accept(input int addr, input int unsigned data, input string what);
    bit error;
    bank_write(addr, data, error);
    if (error) tb_error($sformatf("%s: write 0x%04h <- 0x%08h refused", what, addr, data));
  endtask

  task automatic bank_cause(input int cause, input bit set, input string what);
    int unsigned status;
    bit          error;
    bank_read(REG_IRQ_STATUS, status, error);
    tb_reads_checked++;
    if (error || status[cause] != set) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h, cause %0d expected %0d", what, status, cause, set));
    end
  endtask

  // Refused write: PSLVERR and CFG_ERROR as given, then the register read back
  // unchanged where it is readable
  task automatic bank_refuse(input int addr, input int unsigned data, input bit cause,
                             input bit readable, input int unsigned kept, input string what);
    bit error;
    bank_accept(REG_IRQ_STATUS, 1 << IRQ_CFG_ERROR, what);
    bank_write(addr, data, error);
    if (!error) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h accepted, PSLVERR expected", what, addr, data));
    end
    bank_cause(IRQ_CFG_ERROR, cause, what);
    if (readable) bank_expect(addr, kept, {what, ", value kept"});
  endtask

  // Refused window read: PSLVERR without CFG_ERROR
  task automatic bank_read_refused(input int addr, input string what);
    int unsigned value;
    bit          error;
    bank_accept(REG_IRQ_STATUS, 1 << IRQ_CFG_ERROR, what);
    bank_read(addr, value, error);
    tb_reads_checked++;
    if (!error) tb_error($sformatf("%s: read 0x%04h accepted (0x%08h), PSLVERR expected", what, addr, value));
    bank_cause(IRQ_CFG_ERROR, 1'b0, what);
  endtask

  task automatic bank_select(input int bank);
    bank_accept(REG_BANK_SEL, bank, "BANK_SEL");
  endtask

  task automatic bank_wait_until(input longint edge_k);
    while (tb_edge < edge_k) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
  endtask

  // ==========================================================================
  // Timestamp
  // ==========================================================================
  // TS(k) as segments, each starting at an edge with a value
  longint ts_from_edge[$];
  longint ts_from_value[$];

  function automatic void ts_restart();
    ts_from_edge.delete();
    ts_from_value.delete();
    ts_from_edge.push_back(0);
    ts_from_value.push_back(0);
  endfunction

  function automatic longint ts_at(longint edge_k);
    for (int index = ts_from_edge.size() - 1; index >= 0; index--) begin
      if (edge_k >= ts_from_edge[index]) begin
        return (ts_from_value[index] + edge_k - ts_from_edge[index]) & TS_MASK;
      end
    end
    return edge_k & TS_MASK;
  endfunction

  function automatic longint ts_next_load(longint edge_k);
    longint next;
    next = NEVER;
    foreach (ts_from_edge[index]) begin
      if (ts_from_edge[index] > edge_k && ts_from_edge[index] < next) next = ts_from_edge[index];
    end
    return next;
  endfunction

  // TS_LO then TS_HI, against TS at an edge of the TS_LO transfer
  task automatic ts_check(input string what);
    int unsigned low;
    int unsigned high;
    longint      value;
    longint      first;
    longint      last;
    bit          error;
    bit          found;
    bank_read(REG_TS_LO, low, error);
    first = bank_lo;
    last  = bank_hi;
    bank_read(REG_TS_HI, high, error);
    value = longint'({high[15:0], low});
    found = 1'b0;
    for (longint edge_k = first; edge_k <= last; edge_k++) begin
      if (ts_at(edge_k) == value) found = 1'b1;
    end
    tb_reads_checked++;
    if (!found) begin
      tb_error($sformatf("%s: TS read 0x%012h, TS from 0x%012h to 0x%012h expected at edges %0d to %0d",
                         what, value, ts_at(first), ts_at(last), first, last));
    end
  endtask

  // sync_i is sampled high at edge e, and TS(e + 4) is the sync value
  task automatic ts_sync_load(input longint value);
    longint sync_edge;
    cm_tb.u_apb.write(REG_SYNC_LO, value[31:0]);
    cm_tb.u_apb.write(REG_SYNC_HI, 32'(value[47:32]));
    @(posedge cm_tb.clk);
    #(AT_HOST);
    sync_edge = tb_edge + 2;
    cm_tb.pulse_sync(2);
    ts_from_edge.push_back(sync_edge + 4);
    ts_from_value.push_back(value & TS_MASK);
    tb_note($sformatf("sync load of 0x%012h sampled at edge %0d", value & TS_MASK, sync_edge));
  endtask

  // ==========================================================================
  // Expected swap
  // ==========================================================================
  localparam int DRAIN_RUNNING = 0;
  localparam int DRAIN_IDLE    = 1;
  localparam int DRAIN_CLEARED = 2;

  localparam int WATCH_STATUS = 0;
  localparam int WATCH_ARM    = 1;
  localparam int WATCH_IDLE   = 2;

  int     bank_active;
  longint bank_latency;
  longint swap_time;
  longint arm_edge;
  longint disarm_edge;
  int     drain_mode;
  longint idle_low;
  longint idle_high;

  // Reads taken while a swap is watched, judged once the bounds are known
  int          watch_kind[$];
  int unsigned watch_value[$];
  longint      watch_lo[$];
  longint      watch_hi[$];

  function automatic int unsigned bank_status_code(int active, int other_state);
    return active | (BANK_ACTIVE << (4 + 2 * active)) | (other_state << (4 + 2 * (1 - active)));
  endfunction

  // Swap edge from the arming write, before any disarm
  function automatic longint swap_edge_armed();
    longint edge_k;
    edge_k = arm_edge;
    forever begin
      longint ts;
      longint distance;
      longint next;
      ts = ts_at(edge_k);
      if (((ts - swap_time) & TS_MASK) < TS_WINDOW) return edge_k;
      distance = (swap_time - ts) & TS_MASK;
      next     = ts_next_load(edge_k);
      if (edge_k + distance < next) return edge_k + distance;
      edge_k = next;
    end
  endfunction

  // NEVER when the swap is cancelled
  function automatic longint swap_edge();
    longint edge_k;
    edge_k = swap_edge_armed();
    if (disarm_edge >= 0 && edge_k > disarm_edge + 1) return NEVER;
    return edge_k;
  endfunction

  // First STANDBY edge of the old bank, earliest or latest
  function automatic longint drain_end(bit latest);
    longint edge_s;
    longint full;
    longint idle_edge;
    edge_s = swap_edge();
    if (edge_s == NEVER) return NEVER;
    full = edge_s + bank_latency + 3;
    if (drain_mode == DRAIN_RUNNING) return full;
    if (drain_mode == DRAIN_IDLE) return edge_s + 4;
    idle_edge = latest ? idle_high : idle_low;
    if (idle_edge < edge_s + 3) idle_edge = edge_s + 3;
    return idle_edge + 1 < full ? idle_edge + 1 : full;
  endfunction

  // First edge at which ARM reads 0, earliest or latest
  function automatic longint arm_off(bit latest);
    longint edge_s;
    edge_s = swap_edge();
    if (edge_s == NEVER) return disarm_edge >= 0 ? disarm_edge + 2 : NEVER;
    if (disarm_edge >= 0 && !latest && disarm_edge + 2 < edge_s + 3) return disarm_edge + 2;
    return edge_s + 3;
  endfunction

  task automatic swap_arm(input longint time_s, input int mode, input string what);
    int unsigned unused;
    bank_accept(REG_SWAP_LO, time_s[31:0], what);
    bank_accept(REG_SWAP_HI, 32'(time_s[47:32]), what);
    bank_accept(REG_IRQ_STATUS, 1 << IRQ_BANK_DRAINED, what);
    bank_accept(REG_SWAP_CTRL, 1, what);
    bank_write_latency = bank_hi - bank_lo + 2;
    arm_edge           = bank_hi + 1;
    swap_time          = time_s & TS_MASK;
    disarm_edge        = -1;
    drain_mode         = mode;
    idle_low           = -1;
    idle_high          = NEVER;
    watch_kind.delete();
    watch_value.delete();
    watch_lo.delete();
    watch_hi.delete();
  endtask

  task automatic swap_disarm(input string what);
    bank_accept(REG_SWAP_CTRL, 0, what);
    disarm_edge = bank_hi;
  endtask

  task automatic watch(input int kind, output int unsigned value);
    int addr;
    bit error;
    addr = kind == WATCH_STATUS ? REG_BANK_STATUS : (kind == WATCH_ARM ? REG_SWAP_CTRL : REG_STATUS);
    bank_read(addr, value, error);
    if (error) tb_error($sformatf("read 0x%04h refused while a swap is watched", addr));
    watch_kind.push_back(kind);
    watch_value.push_back(value);
    watch_lo.push_back(bank_lo);
    watch_hi.push_back(bank_hi);
    if (kind == WATCH_IDLE) begin
      if (value[STATUS_IDLE] && bank_hi < idle_high) idle_high = bank_hi;
      if (!value[STATUS_IDLE] && idle_high == NEVER && bank_lo + 1 > idle_low) idle_low = bank_lo + 1;
    end
  endtask

  // Polls BANK_STATUS (and ARM) until the old bank is STANDBY or the deadline
  task automatic watch_until_standby(input longint deadline, input bit with_arm);
    int unsigned value;
    int unsigned post;
    post = bank_status_code(1 - bank_active, BANK_STANDBY);
    forever begin
      watch(WATCH_STATUS, value);
      if (value == post || tb_edge >= deadline) break;
      if (with_arm) watch(WATCH_ARM, value);
    end
  endtask

  task automatic watch_until(input longint edge_k, input bit with_arm);
    int unsigned value;
    while (tb_edge < edge_k) begin
      watch(WATCH_STATUS, value);
      if (with_arm) watch(WATCH_ARM, value);
    end
  endtask

  task automatic watch_until_draining(input longint deadline);
    int unsigned value;
    int unsigned draining;
    draining = bank_status_code(1 - bank_active, BANK_DRAINING);
    forever begin
      watch(WATCH_STATUS, value);
      if (value == draining || tb_edge >= deadline) break;
    end
    if (value != draining) tb_error($sformatf("old bank not seen DRAINING by edge %0d", deadline));
  endtask

  // Every watched read against the expected edges, then the drain bounded by
  // the reads on each side of its ends. Returns 1 when the swap happened.
  function automatic bit swap_judge(string what, bit length_needed);
    longint      edge_s;
    longint      end_low;
    longint      end_high;
    longint      off_low;
    longint      off_high;
    longint      pre_low;
    longint      draining_first;
    longint      draining_last;
    longint      post_first;
    int unsigned pre;
    int unsigned draining;
    int unsigned post;
    edge_s   = swap_edge();
    end_low  = drain_end(1'b0);
    end_high = drain_end(1'b1);
    off_low  = arm_off(1'b0);
    off_high = arm_off(1'b1);
    pre      = bank_status_code(bank_active, BANK_STANDBY);
    draining = bank_status_code(1 - bank_active, BANK_DRAINING);
    post     = bank_status_code(1 - bank_active, BANK_STANDBY);
    pre_low        = -1;
    draining_first = NEVER;
    draining_last  = -1;
    post_first     = NEVER;

    foreach (watch_kind[index]) begin
      longint lo;
      longint hi;
      bit     legal;
      string  seen;
      lo    = watch_lo[index];
      hi    = watch_hi[index];
      legal = 1'b1;
      if (watch_kind[index] == WATCH_STATUS) begin
        if (watch_value[index] == pre) begin
          legal = lo < edge_s + 3;
          if (lo > pre_low) pre_low = lo;
          seen = "before the swap";
        end else if (watch_value[index] == draining) begin
          legal = edge_s != NEVER && hi >= edge_s + 3 && (lo > edge_s + 3 ? lo : edge_s + 3) < end_high;
          if (hi < draining_first) draining_first = hi;
          if (lo > draining_last) draining_last = lo;
          seen = "old bank DRAINING";
        end else if (watch_value[index] == post) begin
          legal = edge_s != NEVER && hi >= end_low;
          if (hi < post_first) post_first = hi;
          seen = "old bank STANDBY";
        end else begin
          legal = 1'b0;
          seen  = "no state of the swap";
        end
        if (!legal) begin
          tb_error($sformatf("%s: BANK_STATUS 0x%02h (%s) read at edges %0d to %0d; swap edge %0d, STANDBY from %0d to %0d",
                             what, watch_value[index], seen, lo, hi, edge_s, end_low, end_high));
        end
      end else if (watch_kind[index] == WATCH_ARM) begin
        if (watch_value[index] == 1) begin
          legal = hi >= arm_edge && (lo > arm_edge ? lo : arm_edge) < off_high;
        end else if (watch_value[index] == 0) begin
          legal = lo < arm_edge || hi >= off_low;
        end else begin
          legal = 1'b0;
        end
        if (!legal) begin
          tb_error($sformatf("%s: SWAP_CTRL 0x%02h read at edges %0d to %0d; armed from %0d, ARM 0 from %0d to %0d",
                             what, watch_value[index], lo, hi, arm_edge, off_low, off_high));
        end
      end
      tb_reads_checked++;
    end

    if (edge_s == NEVER) begin
      tb_note($sformatf("%s: no swap, S 0x%012h, armed from %0d, disarm completed at %0d", what,
                        swap_time, arm_edge, disarm_edge));
      return 1'b0;
    end
    tb_note($sformatf("%s: S 0x%012h, armed from %0d, swap edge %0d, DRAINING from %0d%s, STANDBY from %0d to %0d%s",
                      what, swap_time, arm_edge, edge_s, edge_s + 3,
                      pre_low >= 0 && draining_first != NEVER
                          ? $sformatf(" seen within %0d to %0d", pre_low + 1, draining_first) : "",
                      end_low, end_high,
                      draining_last >= 0 && post_first != NEVER
                          ? $sformatf(" seen within %0d to %0d", draining_last + 1, post_first) : ""));
    if (post_first == NEVER) tb_error($sformatf("%s: old bank never seen STANDBY", what));
    if (length_needed) begin
      longint shortest;
      longint longest;
      if (pre_low < 0 || draining_first == NEVER) begin
        tb_error($sformatf("%s: drain length not bounded, no read on each side of its start", what));
      end else begin
        shortest = draining_last + 1 - draining_first;
        longest  = post_first - (pre_low + 1);
        tb_note($sformatf("%s: DRAINING lasted %0d to %0d edges, L = %0d", what, shortest, longest,
                          bank_latency));
        if (bank_latency < shortest || bank_latency > longest) begin
          tb_error($sformatf("%s: DRAINING lasted %0d to %0d edges, L = %0d expected", what, shortest,
                             longest, bank_latency));
        end
      end
    end
    return 1'b1;
  endfunction

  // Judged swap, then the cause and the new active bank
  task automatic swap_close(input string what, input bit length_needed);
    bit swapped;
    swapped = swap_judge(what, length_needed);
    if (swapped) begin
      bank_cause(IRQ_BANK_DRAINED, 1'b1, what);
      bank_active = 1 - bank_active;
    end else begin
      bank_cause(IRQ_BANK_DRAINED, 1'b0, what);
    end
    bank_expect(REG_BANK_STATUS, bank_status_code(bank_active, BANK_STANDBY), {what, ", settled"});
    bank_expect(REG_SWAP_CTRL, 0, {what, ", settled"});
  endtask

  // Idle swap at a swap time given from TS at the arming write's completion
  task automatic swap_idle_case(input longint ahead, input string what);
    longint now;
    now = ts_at(tb_edge);
    swap_arm((now + ahead) & TS_MASK, DRAIN_IDLE, what);
    watch_until_standby(swap_edge() + 40, 1'b1);
    swap_close(what, 1'b0);
  endtask

  // Swap time S = TS(first armed edge) + 2^47 + beyond, held for 300 edges
  // and then disarmed. The first armed edge is predicted from the latency of
  // the last write, and an exact case is repeated until the prediction holds.
  task automatic swap_window_case(input longint beyond, input bit exact, input string what);
    for (int attempt = 0; attempt < 4; attempt++) begin
      longint predicted;
      bank_wait_until(tb_edge + 1);
      predicted = tb_edge + 4 * bank_write_latency + 1;
      swap_arm((ts_at(predicted) + TS_WINDOW + beyond) & TS_MASK, DRAIN_IDLE, what);
      tb_note($sformatf("%s: armed from %0d (predicted %0d), S - TS(armed) = 0x%012h", what,
                        arm_edge, predicted, (swap_time - ts_at(arm_edge)) & TS_MASK));
      watch_until(tb_edge + 300, 1'b1);
      swap_disarm(what);
      watch_until(tb_edge + 20, 1'b1);
      swap_close(what, 1'b0);
      if (!exact || arm_edge == predicted) return;
    end
    tb_error($sformatf("%s: first armed edge never met its prediction", what));
  endtask

  // ==========================================================================
  // Bank pages
  // ==========================================================================
  // Words of each bank's page written by this test
  localparam int PAGE_WORDS = 6;

  function automatic int page_addr(int index);
    case (index)
      0:       return MODEL_WINDOW;
      1:       return MODEL_WINDOW + MODEL_LEAF_OFFSET;
      2:       return MODEL_WINDOW + 4 * 62;
      3:       return REG_BASE_SCORE;
      4:       return ch_reg(0, CH_SCORE_THRESHOLD);
      default: return ch_reg(15, CH_SCORE_THRESHOLD);
    endcase
  endfunction

  function automatic int unsigned page_field_mask(int index);
    case (index)
      0, 2:    return 'h01FF_FFFF;
      1:       return 'hFFFF_FFFF;
      3:       return 'h0000_FFFF;
      default: return 'h00FF_FFFF;
    endcase
  endfunction

  function automatic bit page_window(int index);
    return index < 3;
  endfunction

  int unsigned page_value[NUM_BANKS][PAGE_WORDS];

  task automatic page_write(input int bank, input int index, input int unsigned data,
                            input string what);
    bank_accept(page_addr(index), data, what);
    page_value[bank][index] = data & page_field_mask(index);
  endtask

  task automatic page_expect(input int bank, input string what);
    for (int index = 0; index < PAGE_WORDS; index++) begin
      bank_expect(page_addr(index), page_value[bank][index],
                  $sformatf("%s, bank %0d word 0x%04h", what, bank, page_addr(index)));
    end
  endtask

  // Every page write of the selected bank refused with CFG_ERROR, the window
  // read back when it is readable
  task automatic page_refused(input int bank, input bit window_readable, input string what);
    for (int index = 0; index < PAGE_WORDS; index++) begin
      bank_refuse(page_addr(index), ~page_value[bank][index], 1'b1,
                  !page_window(index) || window_readable, page_value[bank][index],
                  $sformatf("%s, bank %0d word 0x%04h", what, bank, page_addr(index)));
    end
    bank_refuse(REG_MODEL, 1, 1'b1, 1'b1, 1, $sformatf("%s, bank %0d MODEL", what, bank));
  endtask

  // ==========================================================================
  // Phase 1: pages loaded while idle, refusals while running
  // ==========================================================================
  task automatic bank_running_rules();
    int unsigned value;
    bit          error;
    longint      now;
    string       what;

    // Reset values
    bank_expect(REG_BANK_STATUS, 'h10, "BANK_STATUS after reset");
    bank_expect(REG_SWAP_CTRL, 0, "SWAP_CTRL after reset");
    bank_expect(REG_BANK_SEL, 0, "BANK_SEL after reset");
    bank_expect(REG_TREE_MAX, 1, "TREE_MAX after reset");
    bank_expect(REG_SWAP_LO, 0, "SWAP_LO after reset");
    bank_expect(REG_SWAP_HI, 0, "SWAP_HI after reset");
    ts_check("TS after reset");

    // Bank 0 as the model file left it
    for (int index = 0; index < PAGE_WORDS; index++) begin
      bank_read(page_addr(index), page_value[0][index], error);
      if (error) tb_error($sformatf("bank 0 word 0x%04h refused while idle", page_addr(index)));
    end

    // Bank 1 loaded while idle, then bank 0 found unchanged
    what = "bank 1 loaded while idle";
    bank_select(1);
    page_write(1, 0, 'h0155_AA55, what);
    page_write(1, 1, 'h8001_7FFE, what);
    page_write(1, 2, 'h00AB_CDEF, what);
    page_write(1, 3, 'h0000_1234, what);
    page_write(1, 4, 'h0080_0001, what);
    page_write(1, 5, 'h007F_FFFF, what);
    bank_accept(REG_MODEL, 1, what);
    page_expect(1, what);
    bank_select(0);
    page_expect(0, "bank 0 after bank 1 was loaded");
    cm_tb.u_apb.read_ok(MODEL_WINDOW, value);

    start_run();
    samples(80);

    // Standby bank read back while running
    fire(0, 1.0, amplitude(400, 5000), coin());
    bank_accept(REG_IRQ_STATUS, 1 << IRQ_CFG_ERROR, "IRQ_STATUS clear");
    bank_select(1);
    page_expect(1, "standby bank read while running");
    bank_expect(REG_MODEL, 1, "standby bank MODEL while running");
    bank_cause(IRQ_CFG_ERROR, 1'b0, "standby bank read while running");
    samples(200);

    // Active bank: window reads and every page write refused
    fire(1, 1.0, amplitude(400, 5000), coin());
    bank_select(0);
    for (int index = 0; index < 3; index++) bank_read_refused(page_addr(index), "active bank window read");
    bank_expect(REG_MODEL, 1, "active bank MODEL read while running");
    bank_expect(REG_BASE_SCORE, page_value[0][3], "active bank BASE_SCORE read while running");
    page_refused(0, 1'b0, "active bank write while running");
    samples(200);

    // Tree-count limit is idle-only
    fire(0, 1.0, amplitude(400, 5000), coin());
    bank_refuse(REG_TREE_MAX, 2, 1'b1, 1'b1, 1, "TREE_MAX while running");
    samples(200);

    // Standby bank without a swap armed is writable while running
    fire(1, 1.0, amplitude(400, 5000), coin());
    what = "standby bank written while running";
    bank_select(1);
    page_write(1, 0, 'h0000_0777, what);
    page_write(1, 3, 'h0000_8765, what);
    bank_accept(REG_MODEL, 1, what);
    page_expect(1, what);
    bank_refuse(REG_MODEL, 2, 1'b1, 1'b1, 1, "standby bank MODEL above TREE_MAX while running");
    bank_refuse(REG_MODEL, 65, 1'b0, 1'b1, 1, "standby bank MODEL out of range while running");
    samples(200);

    // Armed: the standby page refused, S kept, then cancelled before the swap edge
    fire(0, 1.0, amplitude(400, 5000), coin());
    what = "armed while running";
    now  = ts_at(tb_edge);
    swap_arm((now + 1500) & TS_MASK, DRAIN_RUNNING, what);
    bank_expect(REG_SWAP_CTRL, 1, what);
    page_refused(1, 1'b1, what);
    bank_refuse(REG_SWAP_LO, 0, 1'b1, 1'b1, swap_time[31:0], "SWAP_LO while armed");
    bank_refuse(REG_SWAP_HI, 'h1234, 1'b1, 1'b1, 32'(swap_time[47:32]), "SWAP_HI while armed");
    bank_accept(REG_SWAP_CTRL, 1, "ARM written again while armed");
    bank_expect(REG_SWAP_LO, swap_time[31:0], "SWAP_LO after ARM written again");
    samples(100);
    fire(1, 1.0, amplitude(400, 5000), coin());
    watch_until(tb_edge + 20, 1'b1);
    swap_disarm("cancel before the swap edge");
    watch_until(swap_edge_armed() + 60, 1'b1);
    swap_close("cancel before the swap edge", 1'b0);
    bank_select(0);
    samples(200);

    stop_run("bank_access_rules", 1'b0);

    // Refused writes left bank 0 as it was
    page_expect(0, "active bank after the run");
    cm_tb.u_apb.read_ok(MODEL_WINDOW, value);
    cm_tb.u_apb.read_ok(MODEL_WINDOW + MODEL_LEAF_OFFSET, value);
  endtask

  // ==========================================================================
  // Phase 2: tree-count limit while idle
  // ==========================================================================
  task automatic bank_tree_limit();
    int unsigned minimum;
    bank_accept(REG_TREE_MAX, 8, "TREE_MAX 8");
    bank_select(0);
    bank_accept(REG_MODEL, 8, "bank 0 T 8");
    bank_select(1);
    bank_accept(REG_MODEL, 3, "bank 1 T 3");
    bank_refuse(REG_TREE_MAX, 7, 1'b1, 1'b1, 8, "TREE_MAX below bank 0 T");
    bank_refuse(REG_MODEL, 9, 1'b1, 1'b1, 3, "bank 1 MODEL above TREE_MAX");
    bank_select(0);
    bank_refuse(REG_MODEL, 9, 1'b1, 1'b1, 8, "bank 0 MODEL above TREE_MAX");
    bank_accept(REG_MODEL, 2, "bank 0 T 2");
    bank_select(1);
    bank_accept(REG_MODEL, 6, "bank 1 T 6");
    bank_refuse(REG_TREE_MAX, 5, 1'b1, 1'b1, 8, "TREE_MAX below bank 1 T");
    bank_refuse(REG_TREE_MAX, 65, 1'b0, 1'b1, 8, "TREE_MAX 65");
    bank_refuse(REG_MODEL, 0, 1'b0, 1'b1, 6, "bank 1 MODEL 0");

    // L_min follows T_max, not the tree counts: 2 + 214 + W + P_e + 3
    wait_calc();
    bank_expect(REG_LATENCY_MIN, 2 + 214 + engine_wait_bound(8) + 8 - 1 + 28 + 3, "LATENCY_MIN at T_max 8");
    bank_accept(REG_TREE_MAX, 6, "TREE_MAX at bank 1 T");
    wait_calc();
    bank_expect(REG_LATENCY_MIN, 2 + 214 + engine_wait_bound(6) + 6 - 1 + 28 + 3, "LATENCY_MIN at T_max 6");
    bank_expect(REG_TREE_MAX, 6, "TREE_MAX 6");
    bank_select(0);
    bank_expect(REG_MODEL, 2, "bank 0 T");

    // Back to the single-tree set-up of the model
    bank_accept(REG_MODEL, 1, "bank 0 T 1");
    bank_select(1);
    bank_accept(REG_MODEL, 1, "bank 1 T 1");
    bank_accept(REG_TREE_MAX, 1, "TREE_MAX 1");
    bank_select(0);
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    bank_latency = 1024;
  endtask

  // ==========================================================================
  // Phase 3: swap times, idle
  // ==========================================================================
  task automatic bank_swap_times();
    longint now;

    // Already passed, and a short wait
    swap_idle_case(-100, "S passed");
    swap_idle_case(150, "S 150 ahead");

    // Across the wrap, both ways
    ts_sync_load(TS_MASK - 59);
    bank_wait_until(ts_from_edge[ts_from_edge.size() - 1] + 2);
    ts_check("TS after a load near the wrap");
    swap_arm(40, DRAIN_IDLE, "S after the wrap");
    ts_check("TS while armed across the wrap");
    watch_until_standby(swap_edge() + 40, 1'b1);
    swap_close("S after the wrap", 1'b0);
    ts_check("TS after the wrap");
    swap_arm(TS_MASK - 20, DRAIN_IDLE, "S before the wrap, TS after it");
    watch_until_standby(swap_edge() + 40, 1'b1);
    swap_close("S before the wrap, TS after it", 1'b0);

    // Edges of the 2^47 window on both sides of TS
    swap_window_case(0, 1'b1, "S 2^47 ahead");
    swap_window_case(1, 1'b1, "S 2^47 - 1 behind");
    swap_window_case(-1000, 1'b0, "S 2^47 - 1000 ahead");
    swap_window_case(1000, 1'b0, "S 2^47 - 1000 behind");

    // Sync load over S while armed
    now = ts_at(tb_edge);
    swap_arm((now + 100000) & TS_MASK, DRAIN_IDLE, "sync load over S");
    watch_until(tb_edge + 30, 1'b1);
    ts_sync_load((swap_time + 500) & TS_MASK);
    watch_until_standby(swap_edge() + 40, 1'b1);
    swap_close("sync load over S", 1'b0);
    ts_check("TS after the load over S");
  endtask

  // ==========================================================================
  // Phase 4: disarm meeting the swap edge, idle
  // ==========================================================================
  int race_outcome[5];

  function automatic string edge_offset(longint offset);
    if (offset == 0) return "e_s";
    return offset > 0 ? $sformatf("e_s + %0d", offset) : $sformatf("e_s - %0d", -offset);
  endfunction

  task automatic bank_disarm_race();
    longint offsets[5] = '{-3, -2, -1, 0, 1};
    foreach (race_outcome[index]) race_outcome[index] = -1;
    foreach (offsets[index]) begin
      for (int attempt = 0; attempt < 4 && race_outcome[index] < 0; attempt++) begin
        longint now;
        longint edge_s;
        longint offset;
        string  what;
        bit     swapped;
        int unsigned arm_after;
        what = $sformatf("disarm at swap edge %0d, attempt %0d", offsets[index], attempt);
        now  = ts_at(tb_edge);
        swap_arm((now + 120) & TS_MASK, DRAIN_IDLE, what);
        edge_s = swap_edge_armed();
        bank_wait_until(edge_s + offsets[index] - bank_write_latency);
        swap_disarm(what);
        offset = disarm_edge - edge_s;
        watch(WATCH_ARM, arm_after);
        watch_until(edge_s + 30, 1'b1);
        swapped = swap_judge(what, 1'b0);
        if (swapped) bank_active = 1 - bank_active;
        bank_cause(IRQ_BANK_DRAINED, swapped, what);
        bank_expect(REG_BANK_STATUS, bank_status_code(bank_active, BANK_STANDBY), {what, ", settled"});
        bank_expect(REG_SWAP_CTRL, 0, {what, ", settled"});
        tb_note($sformatf("%s: completed at swap edge %s, %s, ARM read %0d at edges %0d to %0d", what,
                          edge_offset(offset), swapped ? "swapped" : "cancelled", arm_after,
                          watch_lo[0], watch_hi[0]));
        for (int other = 0; other < 5; other++) begin
          if (offsets[other] == offset && race_outcome[other] < 0) race_outcome[other] = int'(swapped);
        end
        // The bus is driven past the model here, so the race cover group is
        // sampled from the outcome seen, when it is the specified one
        if (offset == -1 && swapped) cm_tb.u_cover.u_disarm.sample(3);
        if (offset == -2 && !swapped) cm_tb.u_cover.u_disarm.sample(4);
      end
    end
    foreach (offsets[index]) begin
      if (race_outcome[index] < 0) begin
        tb_error($sformatf("disarm race: no disarm completed at swap edge %s", edge_offset(offsets[index])));
      end else begin
        tb_note($sformatf("disarm race: write completed at swap edge %s: %s", edge_offset(offsets[index]),
                          race_outcome[index] == 1 ? "swapped" : "cancelled"));
      end
    end
  endtask

  // ==========================================================================
  // Phase 5: drain under RUN, and RUN cleared mid-drain
  // ==========================================================================
  task automatic bank_drains();
    longint now;
    longint edge_s;
    int     old_bank;
    int     new_bank;
    string  what;
    int unsigned value;

    start_run();
    samples(40);
    bank_expect(REG_LATENCY, 32'(bank_latency), "LATENCY");

    // Armed: both pages refused, the active window unreadable
    what     = "swap while running";
    old_bank = bank_active;
    new_bank = 1 - bank_active;
    now      = ts_at(tb_edge);
    swap_arm((now + 1200) & TS_MASK, DRAIN_RUNNING, what);
    edge_s = swap_edge_armed();
    bank_select(new_bank);
    page_refused(new_bank, 1'b1, "standby bank while armed and running");
    bank_select(old_bank);
    bank_read_refused(MODEL_WINDOW, "active bank window while armed and running");
    bank_refuse(REG_BASE_SCORE, 1, 1'b1, 1'b1, page_value[old_bank][3], "active bank while armed and running");
    if (tb_edge > edge_s - 40) tb_error($sformatf("%s: checks ran past edge %0d", what, edge_s - 40));

    // Swap edge and the start of the drain
    bank_wait_until(edge_s - 30);
    watch_until_draining(edge_s + 60);

    // Draining: ARM refused, the old page refused, the cause still clear
    bank_refuse(REG_SWAP_CTRL, 1, 1'b1, 1'b1, 0, "ARM while the other bank is DRAINING");
    bank_refuse(REG_BASE_SCORE, 3, 1'b1, 1'b1, page_value[old_bank][3], "draining bank write");
    bank_read_refused(MODEL_WINDOW, "draining bank window read");
    bank_select(new_bank);
    bank_read_refused(MODEL_WINDOW, "new active bank window read");
    bank_refuse(ch_reg(0, CH_SCORE_THRESHOLD), 3, 1'b1, 1'b1, page_value[new_bank][4], "new active bank write");
    bank_cause(IRQ_BANK_DRAINED, 1'b0, "BANK_DRAINED during the drain");

    // End of the drain, exactly L edges
    bank_wait_until(edge_s + bank_latency - 30);
    watch_until_standby(edge_s + bank_latency + 100, 1'b0);
    swap_close(what, 1'b1);

    // The old bank is writable again while running
    bank_select(old_bank);
    page_write(old_bank, 0, 'h0000_1357, "old bank after the drain");
    page_write(old_bank, 3, 'h0000_2468, "old bank after the drain");
    page_expect(old_bank, "old bank after the drain");

    bank_drain_sweep();

    // RUN cleared mid-drain: STANDBY from the edge after IDLE is seen
    what     = "RUN cleared mid-drain";
    old_bank = bank_active;
    now      = ts_at(tb_edge);
    swap_arm((now + 200) & TS_MASK, DRAIN_CLEARED, what);
    edge_s = swap_edge_armed();
    bank_wait_until(edge_s - 20);
    watch_until_draining(edge_s + 60);
    samples(100);
    watch(WATCH_IDLE, value);
    cm_tb.u_apb.write(REG_CTRL, 0);
    forever begin
      watch(WATCH_IDLE, value);
      watch(WATCH_STATUS, value);
      if (value == bank_status_code(1 - old_bank, BANK_STANDBY) || tb_edge > edge_s + bank_latency) break;
    end
    watch(WATCH_IDLE, value);
    if (idle_high == NEVER) tb_error($sformatf("%s: IDLE not read 1 once the drain ended", what));
    if (tb_edge >= edge_s + bank_latency + 3) tb_error($sformatf("%s: the drain did not end at IDLE", what));
    tb_note($sformatf("%s: IDLE first read 1 at an edge from %0d to %0d", what, idle_low, idle_high));
    swap_close(what, 1'b0);
    stop_run("bank_access_rules after the drains", 1'b0);
  endtask

  // One BANK_STATUS read set to start at each offset from the first DRAINING
  // edge, and one at the same offset from the first STANDBY edge, in a swap
  // per offset. Reads of one register sample at one place in the transfer, so
  // the offset at which the drain is first seen and the offset at which its
  // end is first seen are equal exactly when the drain lasts L edges.
  localparam int SWEEP_FIRST = -4;
  localparam int SWEEP_LAST  = 2;

  task automatic bank_drain_sweep();
    int first_start;
    int first_end;
    bit start_seen[SWEEP_LAST-SWEEP_FIRST+1];
    bit end_seen[SWEEP_LAST-SWEEP_FIRST+1];
    for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) begin
      longint      edge_s;
      longint      read_start;
      int unsigned value;
      string       what;
      what = $sformatf("drain sweep at offset %0d", offset);
      swap_arm((ts_at(tb_edge) + 300) & TS_MASK, DRAIN_RUNNING, what);
      edge_s = swap_edge_armed();

      read_start = edge_s + 3 + longint'(offset);
      bank_wait_until(read_start - 2);
      watch(WATCH_STATUS, value);
      start_seen[offset-SWEEP_FIRST] = value == bank_status_code(1 - bank_active, BANK_DRAINING);
      if (bank_lo != read_start) tb_error($sformatf("%s: read started at %0d, not %0d", what, bank_lo, read_start));

      read_start = edge_s + bank_latency + 3 + longint'(offset);
      bank_wait_until(read_start - 2);
      watch(WATCH_STATUS, value);
      end_seen[offset-SWEEP_FIRST] = value == bank_status_code(1 - bank_active, BANK_STANDBY);
      if (bank_lo != read_start) tb_error($sformatf("%s: read started at %0d, not %0d", what, bank_lo, read_start));

      watch_until_standby(edge_s + bank_latency + 100, 1'b0);
      swap_close(what, 1'b0);
    end

    first_start = SWEEP_LAST + 1;
    first_end   = SWEEP_LAST + 1;
    for (int offset = SWEEP_LAST; offset >= SWEEP_FIRST; offset--) begin
      if (start_seen[offset-SWEEP_FIRST]) first_start = offset;
      if (end_seen[offset-SWEEP_FIRST]) first_end = offset;
    end
    for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) begin
      if (start_seen[offset-SWEEP_FIRST] != (offset >= first_start) || end_seen[offset-SWEEP_FIRST] != (offset >= first_end)) begin
        tb_error($sformatf("drain sweep: reads at offset %0d disagree with the offsets around them", offset));
      end
    end
    tb_note($sformatf("drain sweep: drain first seen by a read starting %0d edges after e_s + 3, its end %0d edges after e_s + L + 3",
                      first_start, first_end));
    if (first_start > SWEEP_LAST || first_end > SWEEP_LAST) begin
      tb_error("drain sweep: the start or the end of the drain was not seen within the offsets");
    end else if (first_start == SWEEP_FIRST || first_end == SWEEP_FIRST) begin
      tb_error("drain sweep: the drain was seen at the first offset, so its edge is not bounded");
    end else if (first_end != first_start) begin
      tb_error($sformatf("drain sweep: DRAINING lasted %0d edges, L = %0d", bank_latency + longint'(first_end) - longint'(first_start),
                         bank_latency));
    end
  endtask

  // ==========================================================================
  // Phase 6: reset while idle with a swap armed
  // ==========================================================================
  task automatic bank_reset_armed();
    longint now;
    if (bank_active == 0) swap_idle_case(-10, "swap to bank 1 before the reset");
    bank_accept(REG_TREE_MAX, 3, "TREE_MAX before the reset");
    bank_select(1);
    now = ts_at(tb_edge);
    swap_arm((now + 'h100_0000) & TS_MASK, DRAIN_IDLE, "armed at the reset");
    bank_expect(REG_SWAP_CTRL, 1, "armed at the reset");
    bank_expect(REG_BANK_STATUS, bank_status_code(1, BANK_STANDBY), "bank 1 active before the reset");

    cm_tb.apply_reset(8);
    boot();
    ts_restart();
    bank_active = 0;
    bank_expect(REG_SWAP_CTRL, 0, "SWAP_CTRL after a reset while armed");
    bank_expect(REG_BANK_STATUS, 'h10, "BANK_STATUS after a reset while armed");
    bank_expect(REG_BANK_SEL, 0, "BANK_SEL after a reset while armed");
    bank_expect(REG_TREE_MAX, 1, "TREE_MAX after a reset while armed");
    bank_expect(REG_SWAP_LO, 0, "SWAP_LO after a reset while armed");
    bank_expect(REG_SWAP_HI, 0, "SWAP_HI after a reset while armed");
    bank_cause(IRQ_BANK_DRAINED, 1'b0, "BANK_DRAINED after a reset while armed");
    ts_check("TS after a reset while armed");
    cycles(300);
    bank_expect(REG_BANK_STATUS, 'h10, "BANK_STATUS 300 edges after the reset");
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic bank_access_rules();
    boot();
    ts_restart();
    bank_active  = 0;
    bank_latency = 1024;
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    load_model("model_one_tree.apb");
    safe_latency();
    bank_latency = longint'(latency);
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    bank_accept(REG_IRQ_STATUS, IRQ_ALL, "IRQ_STATUS clear");

    bank_running_rules();
    bank_tree_limit();
    bank_swap_times();
    bank_disarm_race();
    bank_drains();
    bank_reset_armed();
  endtask
