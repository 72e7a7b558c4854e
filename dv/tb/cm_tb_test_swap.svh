// ============================================================================
// cm_tb_test_swap.svh : model bank swap tests
// ============================================================================

  // ==========================================================================
  // Bank state of the tests
  // ==========================================================================
  int     bank_trees[2];
  int     active_bank;
  longint swap_times[$];
  int     swaps_made;

  localparam int unsigned SINKS_EVENT_HIST = 'h003F_0B6D;
  localparam longint      SWAP_MARGIN      = 2000;

  // ==========================================================================
  // Bank loads
  // ==========================================================================
  function automatic int unsigned page_mask(int unsigned addr);
    if (addr >= MODEL_WINDOW) begin
      return (addr - MODEL_WINDOW) % MODEL_TREE_STRIDE < MODEL_LEAF_OFFSET ? 'h01FF_FFFF : '1;
    end
    if (addr == REG_MODEL) return 'h7F;
    if (addr == REG_CLASSES) return CLASSES_FIELDS;
    if (addr == REG_BASE_SCORE || (addr >= REG_BASE_SCORE_1 && addr <= REG_BASE_SCORE_3)) return 'hFFFF;
    return 'h00FF_FFFF;
  endfunction

  // Writes a model file into one bank and reads every word back. While the
  // block runs the model is told it is not idle, so each write is checked
  // against the standby rules.
  task automatic load_bank(input int bank, input string name, input bit running);
    string       path;
    string       line;
    int          file;
    int unsigned addrs[$];
    int unsigned values[$];
    int unsigned addr;
    int unsigned data;
    int unsigned seen;
    bit          error;

    path = {"dv/tests/cases/", name};
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("model file %s cannot be opened", path));
      return;
    end
    while ($fgets(line, file) != 0) begin
      for (int index = 0; index < line.len(); index++) begin
        if (line[index] == "#") begin
          line = line.substr(0, index - 1);
          break;
        end
      end
      if ($sscanf(line, "%h %h", addr, data) == 2) begin
        addrs.push_back(addr);
        values.push_back(data);
      end
    end
    $fclose(file);
    if (addrs.size() == 0) begin
      tb_error($sformatf("model file %s holds no write", path));
      return;
    end

    cm_tb.u_apb.write(REG_BANK_SEL, bank);
    if (running) begin
      int unsigned status;
      swap_read(REG_BANK_STATUS, $sformatf("%s before loading bank %0d", name, bank), status);
      tb_note($sformatf("bank %0d: BANK_STATUS 0x%02h before the load", bank, status));
    end
    foreach (addrs[index]) begin
      if (addrs[index] == REG_MODEL && int'(values[index] & 'h7F) > tree_max) begin
        if (running) begin
          tb_error($sformatf("%s: T_b %0d above TREE_MAX %0d while running", name,
                             values[index] & 'h7F, tree_max));
        end else begin
          set_tree_max(int'(values[index] & 'h7F));
        end
      end
      cm_tb.u_apb.write_known(int'(addrs[index]), values[index], 'hF, !running, error);
      if (error) begin
        tb_error($sformatf("%s into bank %0d: write 0x%04h <- 0x%08h refused", name, bank,
                           addrs[index], values[index]));
      end
      if (addrs[index] == REG_MODEL) bank_trees[bank] = int'(values[index] & 'h7F);
    end

    // Read back, compared with the file and, through the driver, the model
    foreach (addrs[index]) begin
      cm_tb.u_apb.read_ok(int'(addrs[index]), seen);
      if (seen != (values[index] & page_mask(addrs[index]))) begin
        tb_error($sformatf("%s in bank %0d: 0x%04h reads 0x%08h, written 0x%08h", name, bank,
                           addrs[index], seen, values[index]));
      end
    end
    tb_reads_checked += addrs.size();
    tb_note($sformatf("bank %0d: %s, %0d writes read back%s, T_b %0d", bank, name, addrs.size(),
                      running ? " while running" : "", bank_trees[bank]));
  endtask

  // ==========================================================================
  // Swap registers against the model
  // ==========================================================================
  // The first edge the transfer can sample is after the current one
  task automatic swap_read(input int addr, input string what, output int unsigned value);
    longint      first;
    int unsigned expected;
    bit          error;
    first = tb_edge + 1;
    cm_tb.u_apb.read(addr, value, error);
    if (error) begin
      tb_error($sformatf("%s: read of 0x%04h refused", what, addr));
    end else if (cm_model_swap_read(addr, first, tb_edge, expected) != 0) begin
      tb_reads_checked++;
      if (value != expected) begin
        tb_error($sformatf("%s: 0x%04h reads 0x%02h, model 0x%02h over edges %0d to %0d", what,
                           addr, value, expected, first, tb_edge));
      end
    end
  endtask

  // BANK_DRAINED read and compared where the model knows it
  task automatic read_drained(input string what, output bit drained);
    longint      first;
    int unsigned status;
    int          expected;
    first = tb_edge + 1;
    cm_tb.u_apb.read_ok(REG_IRQ_STATUS, status);
    drained  = status[IRQ_BANK_DRAINED];
    expected = cm_model_drained(first, tb_edge);
    if (expected >= 0) begin
      tb_reads_checked++;
      if (int'(drained) != expected) begin
        tb_error($sformatf("%s: BANK_DRAINED %0d, model %0d", what, drained, expected));
      end
    end
  endtask

  task automatic arm_swap(input longint swap_time);
    int unsigned value;
    cm_tb.u_apb.write(REG_SWAP_LO, swap_time[31:0]);
    cm_tb.u_apb.write(REG_SWAP_HI, 32'(swap_time[47:32]));
    cm_tb.u_apb.write(REG_SWAP_CTRL, 1);
    swap_read(REG_SWAP_CTRL, "SWAP_CTRL after arming", value);
    if (value[0] !== 1'b1 && tb_edge < swap_time) tb_error("ARM does not read 1 after arming");
    swap_times.push_back(swap_time);
  endtask

  // Waits for ARM to clear, then checks the swap edge and the new states.
  // TS counts from 0 without a sync load in these tests, so e_s is S itself
  // whenever S lies ahead of the arming write.
  task automatic wait_swap(input string label);
    int unsigned value;
    longint      start;
    longint      swap_time;
    longint      swap_edge;
    swap_time = swap_times[$];
    start     = tb_edge;
    do begin
      cycles(16);
      swap_read(REG_SWAP_CTRL, label, value);
    end while (value[0] && tb_edge - start < 400000);
    if (value[0]) begin
      tb_error($sformatf("%s: ARM still set %0d edges after arming", label, tb_edge - start));
      return;
    end
    if (tb_edge < swap_time + 3) begin
      tb_error($sformatf("%s: ARM read 0 at edge %0d, before S + 3 = %0d", label, tb_edge,
                         swap_time + 3));
    end
    swaps_made++;
    active_bank = 1 - active_bank;
    swap_edge   = cm_model_swap_edge(swaps_made - 1);
    if (cm_model_swap_count() != swaps_made || swap_edge != swap_time) begin
      tb_error($sformatf("%s: model's swap %0d at edge %0d, S = %0d (%0d swaps)", label,
                         swaps_made - 1, swap_edge, swap_time, cm_model_swap_count()));
    end
    swap_read(REG_BANK_STATUS, label, value);
    if (int'(value[0]) != active_bank) begin
      tb_error($sformatf("%s: BANK_STATUS 0x%02h after the swap, bank %0d expected active",
                         label, value, active_bank));
    end
    tb_note($sformatf("%s: swap %0d to bank %0d at edge %0d, BANK_STATUS 0x%02h", label,
                      swaps_made, active_bank, swap_edge, value));
  endtask

  // Waits for BANK_DRAINED, checks the old bank STANDBY and clears the cause
  task automatic wait_drained(input string label);
    int unsigned value;
    longint      start;
    bit          drained;
    start = tb_edge;
    do begin
      cycles(16);
      read_drained(label, drained);
    end while (!drained && tb_edge - start < longint'(latency) + 2000);
    if (!drained) begin
      tb_error($sformatf("%s: BANK_DRAINED not raised %0d edges after the swap", label,
                         tb_edge - start));
    end
    swap_read(REG_BANK_STATUS, label, value);
    if (value[5:4] == 2'(BANK_DRAINING) || value[7:6] == 2'(BANK_DRAINING)) begin
      tb_error($sformatf("%s: BANK_STATUS 0x%02h still draining with BANK_DRAINED set", label,
                         value));
    end
    cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_BANK_DRAINED);
    tb_note($sformatf("%s: old bank STANDBY, BANK_STATUS 0x%02h", label, value));
  endtask

  task automatic wait_hist_sweep(input string label);
    int unsigned status;
    longint      start;
    start = tb_edge;
    do begin
      cycles(32);
      read_status(status);
    end while (status[STATUS_HIST_CLEARING] && tb_edge - start < 6000);
    if (status[STATUS_HIST_CLEARING]) tb_error($sformatf("%s: histogram sweep still running", label));
  endtask

  // ==========================================================================
  // Accesses at planned edges
  // ==========================================================================
  // A transfer starts at the setup edge it is given unless that edge has
  // passed, and its setup and completion edges are kept
  localparam int MODEL_IDLE_CLEAR  = 0;
  localparam int MODEL_IDLE_SET    = 1;
  localparam int MODEL_IDLE_RISING = 2;

  longint placed_setup;
  longint placed_done;

  task automatic placed_transfer(input bit write, input int addr, input int unsigned data,
                                 input longint target, output int unsigned rdata, output bit error);
    while (tb_edge < target - 2) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
    while (cm_tb.u_apb.busy) @(posedge cm_tb.clk);
    cm_tb.u_apb.busy = 1'b1;
    #(AT_HOST);
    placed_setup = tb_edge + 2;
    cm_tb.u_apb.transfer(write, addr, data, 'hF, rdata, error, placed_done);
    cm_tb.u_apb.busy = 1'b0;
    if (target >= 0 && placed_setup != target) begin
      tb_error($sformatf("transfer of 0x%04h set up at edge %0d, planned %0d", addr, placed_setup,
                         target));
    end
  endtask

  // The model is told the transfer and the IDLE state of its edges, and must
  // give the block's PSLVERR
  task automatic placed_write(input int addr, input int unsigned data, input longint target,
                              input int idle, input string what, output bit error);
    int unsigned unused;
    int          expected;
    placed_transfer(1'b1, addr, data, target, unused, error);
    cm_model_apb_transfer(placed_setup, int'(error), 0);
    expected = cm_model_apb_write(addr, data, 'hF, placed_done, idle);
    if (expected != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h over edges %0d to %0d: PSLVERR %0d, model %0d",
                         what, addr, data, placed_setup, placed_done, error, expected));
    end
  endtask

  // STATUS.IDLE, told to the model when set
  task automatic placed_idle(input longint target, output bit idle);
    int unsigned status;
    bit          error;
    placed_transfer(1'b0, REG_STATUS, 0, target, status, error);
    if (error) tb_error($sformatf("STATUS read over edges %0d to %0d refused", placed_setup, placed_done));
    idle = status[STATUS_IDLE];
    if (idle) cm_model_idle(placed_done);
  endtask

  // ==========================================================================
  // Writes at a change of bank state
  // ==========================================================================
  // Kinds of write, each placed at edges around one change. A side is known
  // when the transfer lies wholly before or after the change, and its
  // outcome is then the specification's. A write that meets the change may
  // go either way, and the model follows the block.
  localparam int EDGE_KINDS      = 7;
  localparam int KIND_SWAP_ARM   = 0;
  localparam int KIND_SWAP_TIME  = 1;
  localparam int KIND_SWAP_PAGE  = 2;
  localparam int KIND_DRAIN_PAGE = 3;
  localparam int KIND_DRAIN_ARM  = 4;
  localparam int KIND_IDLE_PAGE  = 5;
  localparam int KIND_IDLE_ARM   = 6;

  localparam int SIDE_BEFORE = 0;
  localparam int SIDE_MEETS  = 1;
  localparam int SIDE_AFTER  = 2;

  string kind_name[EDGE_KINDS] = '{"ARM = 1 at the swap edge", "SWAP_LO at the swap edge",
                                   "new bank's page at the swap edge",
                                   "old bank's page at the end of the drain",
                                   "ARM = 1 at the end of the drain",
                                   "active bank's page at the edge IDLE sets",
                                   "ARM = 1 at the end of a drain ended by IDLE"};
  bit    accepted_before[EDGE_KINDS] = '{1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
  bit    accepted_after[EDGE_KINDS]  = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1};
  int    edge_seen[EDGE_KINDS][3][2];

  function automatic int side_of(longint setup, longint done, longint change);
    if (done < change) return SIDE_BEFORE;
    if (setup >= change) return SIDE_AFTER;
    return SIDE_MEETS;
  endfunction

  // The outcome against its side, then CFG_ERROR, which every refusal of
  // these writes raises
  task automatic edge_judge(input int kind, input longint setup, input longint done, input int side,
                            input bit error, input string what);
    int unsigned status;
    bit          fixed;
    bit          accepted;
    edge_seen[kind][side][!error]++;
    fixed    = side != SIDE_MEETS || accepted_before[kind] == accepted_after[kind];
    accepted = side == SIDE_AFTER ? accepted_after[kind] : accepted_before[kind];
    if (fixed && error == accepted) begin
      tb_error($sformatf("%s: write over edges %0d to %0d %s, %s expected", what, setup, done,
                         error ? "refused" : "accepted", accepted ? "accepted" : "refused"));
    end
    cm_tb.u_apb.read_ok(REG_IRQ_STATUS, status);
    tb_reads_checked++;
    if (status[IRQ_CFG_ERROR] != error) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h after a write %s", what, status,
                         error ? "refused" : "accepted"));
    end
  endtask

  task automatic edge_cause_clear();
    bit error;
    cm_tb.u_apb.write_known(REG_IRQ_STATUS, 1 << IRQ_CFG_ERROR, 'hF, 1'b0, error);
  endtask

  // A register read back after a placed write, through the driver against
  // the model, and here against the outcome
  task automatic edge_read_back(input int addr, input int unsigned kept, input int unsigned written,
                                input bit error, input string what);
    int unsigned seen;
    cm_tb.u_apb.read_ok(addr, seen);
    tb_reads_checked++;
    if (seen != (error ? kept : written)) begin
      tb_error($sformatf("%s: 0x%04h reads 0x%08h after a write of 0x%08h %s over 0x%08h", what, addr,
                         seen, written, error ? "refused" : "accepted", kept));
    end
  endtask

  // ARM read after a placed ARM = 1 write, then a disarm of what it armed
  task automatic edge_arm_back(input bit error, input string what);
    int unsigned value;
    bit          refused;
    swap_read(REG_SWAP_CTRL, what, value);
    if (value[0] != !error) begin
      tb_error($sformatf("%s: ARM reads %0d after a write %s", what, value[0],
                         error ? "refused" : "accepted"));
    end
    if (value[0]) begin
      cm_tb.u_apb.write_known(REG_SWAP_CTRL, 0, 'hF, 1'b0, refused);
      swap_read(REG_SWAP_CTRL, {what, ", disarmed"}, value);
      if (value[0]) tb_error($sformatf("%s: ARM reads 1 after the disarm", what));
    end
  endtask

  // A swap time far ahead, so that an accepted ARM = 1 arms a swap that the
  // test then cancels
  task automatic edge_far_swap_time();
    longint far;
    bit     error;
    far = tb_edge + (longint'(1) << 40);
    cm_tb.u_apb.write_known(REG_SWAP_LO, far[31:0], 'hF, 1'b0, error);
    cm_tb.u_apb.write_known(REG_SWAP_HI, 32'(far[47:32]), 'hF, 1'b0, error);
    if (error) tb_error("swap time refused while ARM reads 0");
  endtask

  // ==========================================================================
  // Writes at the swap edge and at the end of the drain
  // ==========================================================================
  // Running with no pulses, so the old bank drains for exactly L edges. Each
  // swap takes one write set up at an offset from e_s + 3 and one at the same
  // offset from the first STANDBY edge e_s + L + 3.
  localparam int PLACED_FIRST = -5;
  localparam int PLACED_LAST  = 1;

  task automatic swap_edge_writes(input string label);
    int offsets;
    int page;
    offsets = PLACED_LAST - PLACED_FIRST + 1;
    page    = ch_reg(15, CH_SCORE_THRESHOLD);
    for (int trial = 0; trial < 3 * offsets; trial++) begin
      int          offset;
      int          swap_kind;
      int          drain_kind;
      int          old_bank;
      int          addr;
      longint      swap_time;
      longint      change;
      int unsigned kept;
      int unsigned data;
      bit          error;
      string       what;
      offset     = PLACED_FIRST + trial % offsets;
      swap_kind  = trial / offsets;
      drain_kind = KIND_DRAIN_PAGE + swap_kind % 2;
      old_bank   = active_bank;

      // Swap edge
      what = $sformatf("%s: %s, set up at e_s + 3 + (%0d)", label, kind_name[swap_kind], offset);
      cm_tb.u_apb.write_known(REG_BANK_SEL, 1 - old_bank, 'hF, 1'b0, error);
      @(posedge cm_tb.clk);
      #(AT_HOST);
      swap_time = tb_edge + 300;
      arm_swap(swap_time);
      change = swap_time + 3;
      case (swap_kind)
        KIND_SWAP_ARM: begin
          addr = REG_SWAP_CTRL;
          data = 1;
        end
        KIND_SWAP_TIME: begin
          addr = REG_SWAP_LO;
          data = swap_time[31:0] ^ 'h00A5_0000;
          kept = swap_time[31:0];
        end
        default: begin
          addr = page;
          data = 'h0040_0000 + trial;
          cm_tb.u_apb.read_ok(page, kept);
        end
      endcase
      edge_cause_clear();
      placed_write(addr, data, change + longint'(offset), MODEL_IDLE_CLEAR, what, error);
      edge_judge(swap_kind, placed_setup, placed_done, side_of(placed_setup, placed_done, change),
                 error, what);
      wait_swap(what);
      if (swap_kind == KIND_SWAP_TIME) edge_read_back(addr, kept, data, error, what);
      if (swap_kind == KIND_SWAP_PAGE) edge_read_back(addr, kept, data & 'hFF_FFFF, error, what);

      // End of the drain
      what   = $sformatf("%s: %s, set up at e_s + L + 3 + (%0d)", label, kind_name[drain_kind], offset);
      change = swap_time + longint'(latency) + 3;
      if (drain_kind == KIND_DRAIN_PAGE) begin
        cm_tb.u_apb.write_known(REG_BANK_SEL, old_bank, 'hF, 1'b0, error);
        cm_tb.u_apb.read_ok(page, kept);
        addr = page;
        data = 'h0050_0000 + trial;
      end else begin
        edge_far_swap_time();
        addr = REG_SWAP_CTRL;
        data = 1;
      end
      edge_cause_clear();
      placed_write(addr, data, change + longint'(offset), MODEL_IDLE_CLEAR, what, error);
      edge_judge(drain_kind, placed_setup, placed_done, side_of(placed_setup, placed_done, change),
                 error, what);
      if (drain_kind == KIND_DRAIN_PAGE) edge_read_back(page, kept, data & 'hFF_FFFF, error, what);
      else edge_arm_back(error, what);
      wait_drained(what);
    end
  endtask

  // ==========================================================================
  // Writes at the edge IDLE sets
  // ==========================================================================
  // A pulse triggered on channel 0 before the swap edge keeps IDLE clear
  // after RUN = 0 until about its strobe, and IDLE then ends the drain. The
  // specification does not give the edge IDLE sets, so each write is placed
  // at an offset from an estimate, and STATUS reads just before and after it
  // tell its side.
  localparam int     IDLE_FIRST    = -12;
  localparam int     IDLE_LAST     = 6;
  localparam longint IDLE_ESTIMATE = 2;

  task automatic idle_edge_writes(input string label);
    int offsets;
    int page;
    offsets = IDLE_LAST - IDLE_FIRST + 1;
    page    = ch_reg(15, CH_SCORE_THRESHOLD);
    for (int trial = 0; trial < 2 * offsets; trial++) begin
      int          offset;
      int          kind;
      int          side;
      int          addr;
      longint      swap_time;
      longint      prior;
      longint      trigger;
      longint      start;
      longint      target;
      longint      write_setup;
      longint      write_done;
      int unsigned kept;
      int unsigned data;
      bit          idle_before;
      bit          idle_after;
      bit          error;
      string       what;
      kind   = KIND_IDLE_PAGE + trial % 2;
      offset = IDLE_FIRST + trial / 2;
      what   = $sformatf("%s: %s, set up at the estimate + (%0d)", label, kind_name[kind], offset);

      // Swap, then the pulse that holds IDLE clear past RUN = 0
      start_run();
      samples(20);
      @(posedge cm_tb.clk);
      #(AT_HOST);
      swap_time = tb_edge + 200;
      arm_swap(swap_time);
      prior = cm_model_trigger_edge(0);
      fire(0, 1.0, 2000.0, 0);
      start = tb_edge;
      while (cm_model_trigger_edge(0) == prior && tb_edge - start < 400) cycles(1);
      trigger = cm_model_trigger_edge(0);
      if (trigger == prior || trigger > swap_time - 20) begin
        tb_error($sformatf("%s: pulse triggered at edge %0d, swap edge %0d", what, trigger, swap_time));
      end
      cm_tb.u_apb.write_known(REG_CTRL, 0, 'hF, 1'b0, error);
      wait_swap(what);

      if (kind == KIND_IDLE_PAGE) begin
        cm_tb.u_apb.write_known(REG_BANK_SEL, active_bank, 'hF, 1'b0, error);
        cm_tb.u_apb.read_ok(page, kept);
        addr = page;
        data = 'h0060_0000 + trial;
      end else begin
        edge_far_swap_time();
        addr = REG_SWAP_CTRL;
        data = 1;
      end
      edge_cause_clear();

      // IDLE read clear after the write leaves it wholly before the edge IDLE
      // sets, and read set before it leaves it wholly after
      target = trigger + longint'(latency) + IDLE_ESTIMATE + longint'(offset);
      placed_idle(target - 5, idle_before);
      placed_write(addr, data, target, idle_before ? MODEL_IDLE_SET : MODEL_IDLE_RISING, what, error);
      write_setup = placed_setup;
      write_done  = placed_done;
      placed_idle(-1, idle_after);
      if (idle_before && !idle_after) tb_error($sformatf("%s: IDLE read set, then clear", what));
      if (write_done >= swap_time + longint'(latency) + 3) begin
        tb_error($sformatf("%s: write completed at edge %0d, past the drain of L edges", what, write_done));
      end
      side = idle_before ? SIDE_AFTER : (idle_after ? SIDE_MEETS : SIDE_BEFORE);
      edge_judge(kind, write_setup, write_done, side, error, what);
      if (kind == KIND_IDLE_PAGE) edge_read_back(page, kept, data & 'hFF_FFFF, error, what);
      else edge_arm_back(error, what);
      stop_run(what, 1'b0);
      wait_drained(what);
    end
  endtask

  // Every kind at both sides of its change and meeting it
  task automatic edge_summary(input string label);
    for (int kind = 0; kind < EDGE_KINDS; kind++) begin
      tb_note($sformatf("%s: %s: before %0d accepted %0d refused, meeting %0d accepted %0d refused, after %0d accepted %0d refused",
                        label, kind_name[kind], edge_seen[kind][SIDE_BEFORE][1],
                        edge_seen[kind][SIDE_BEFORE][0], edge_seen[kind][SIDE_MEETS][1],
                        edge_seen[kind][SIDE_MEETS][0], edge_seen[kind][SIDE_AFTER][1],
                        edge_seen[kind][SIDE_AFTER][0]));
      for (int side = SIDE_BEFORE; side <= SIDE_AFTER; side++) begin
        if (edge_seen[kind][side][0] + edge_seen[kind][side][1] == 0) begin
          tb_error($sformatf("%s: no write of %s %s", label, kind_name[kind],
                             side == SIDE_BEFORE ? "before its change"
                                                 : (side == SIDE_AFTER ? "after its change" : "meeting its change")));
        end
      end
    end
  endtask

  // ==========================================================================
  // Checks on the records of a run
  // ==========================================================================
  // Trigger port edge from the 13-bit stamp, which the issue edge follows by
  // less than L
  function automatic longint trigger_edge(longint issue, int unsigned stamp);
    return issue - ((issue - longint'(stamp)) % 8192);
  endfunction

  // Bank of a trigger by the rule, from the swap times of the test
  function automatic int rule_bank(longint trigger);
    int bank;
    bank = 0;
    foreach (swap_times[index]) begin
      if (index < swaps_made && trigger >= swap_times[index]) bank = 1 - bank;
    end
    return bank;
  endfunction

  // Every model record of the run, already compared with the ring, against
  // the rule; returns the record count of each bank
  task automatic check_record_banks(input string label, output int counts[2]);
    int wrong;
    counts = '{0, 0};
    wrong  = 0;
    foreach (cm_tb.u_ring.records[index]) begin
      longint trigger;
      int     bank;
      trigger = trigger_edge(cm_tb.u_ring.records[index].edge_issue,
                             int'(cm_tb.u_ring.records[index].entry[0][60:48]));
      bank = int'(cm_tb.u_ring.records[index].entry[0][6]);
      counts[bank]++;
      if (bank != rule_bank(trigger)) begin
        wrong++;
        if (wrong <= 10) begin
          tb_error($sformatf("%s: record of channel %0d triggered at edge %0d has bank %0d, rule gives %0d",
                             label, cm_tb.u_ring.records[index].entry[0][3:0], trigger, bank,
                             rule_bank(trigger)));
        end
      end
    end
    tb_note($sformatf("%s: %0d bank-0 and %0d bank-1 records, %0d against the rule", label,
                      counts[0], counts[1], wrong));
  endtask

  // Every bin against the model, allowing the hits the spec leaves order free
  // at a filter change
  task automatic check_histogram(input string label, output longint hits);
    int unsigned value;
    int unsigned expected;
    int          fewer;
    int          more;
    int          wrong;
    hits  = 0;
    wrong = 0;
    for (int bin = 0; bin < 4096; bin++) begin
      cm_tb.u_apb.read_ok(HIST_WINDOW + 4 * bin, value);
      expected = cm_model_hist_bin(bin);
      void'(cm_model_hist_race(bin, fewer, more));
      hits += longint'(value);
      if (longint'(value) < longint'(expected) - longint'(fewer)
          || longint'(value) > longint'(expected) + longint'(more)) begin
        wrong++;
        if (wrong <= 10) begin
          tb_error($sformatf("%s: histogram bin %0d (score bin %0d, energy bin %0d) %0d, model %0d (-%0d/+%0d)",
                             label, bin, bin / 64, bin % 64, value, expected, fewer, more));
        end
      end
    end
    tb_reads_checked += 4096;
    tb_note($sformatf("%s: histogram holds %0d hits, %0d bins differ", label, hits, wrong));
  endtask

  function automatic void swap_reset();
    bank_trees  = '{1, 1};
    active_bank = 0;
    swaps_made  = 0;
    swap_times.delete();
  endfunction

  // ==========================================================================
  // Sustained rate across two swaps
  // ==========================================================================
  // Bank 1 is loaded under traffic and swapped in, then bank 0, reloaded
  // first unless reload_model is empty, is swapped back
  task automatic swap_sustained(input string label, input int microseconds, input string first_model,
                                input string second_model, input string reload_model);
    int          counts[2];
    int unsigned drops;
    int unsigned hist_drops;
    longint      hits;
    longint      clear_edge;
    int          racing;
    int          returned;
    int          phase_cycles;
    int          first_trees;
    boot();
    swap_reset();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) cm_tb.u_apb.write(ch_reg(ch, CH_SINKS), SINKS_EVENT_HIST);
    cm_tb.u_apb.write(REG_HIST_SCORE, (14 << 24) | 'hF8_0000);
    cm_tb.u_apb.write(REG_HIST_ENERGY, 10 << 24);
    load_model(first_model);
    bank_trees[0] = tree_count;
    first_trees   = tree_count;
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    start_run();
    host_start(10000);
    samples(80);
    pg_set(-1, "rate_cps", 1.0e6);
    phase_cycles = microseconds * 533 / 4;
    cycles(phase_cycles);

    // Bank 1 loaded and read back under traffic
    load_bank(1, second_model, 1'b1);
    cycles(phase_cycles / 4);

    // Filter on bank 1 with a clear in one write, then the swap
    cm_tb.u_apb.write(REG_HIST_CTRL, (1 << HIST_CTRL_BANK) | 1);
    clear_edge = tb_edge;
    wait_hist_sweep({label, " first sweep"});
    arm_swap(tb_edge + SWAP_MARGIN);
    wait_swap({label, " first swap"});
    wait_drained({label, " first drain"});
    cycles(phase_cycles);

    // No bank-0 record is left, so a filter on bank 0 freezes the bins
    cm_tb.u_apb.write(REG_HIST_CTRL, 0);
    cycles(100);
    check_histogram({label, " bank 1"}, hits);

    // Bank 0 reloaded with a third model, and the swap back to it
    if (reload_model != "") load_bank(0, reload_model, 1'b1);
    cm_tb.u_apb.write(REG_HIST_CTRL, 1);
    wait_hist_sweep({label, " second sweep"});
    arm_swap(tb_edge + SWAP_MARGIN);
    wait_swap({label, " second swap"});
    wait_drained({label, " second drain"});
    cycles(phase_cycles);

    pg_set(-1, "rate_cps", 0.0);
    samples(400);
    host_stop();
    stop_run(label, 1'b0);
    check_record_banks(label, counts);
    if (counts[0] == 0 || counts[1] == 0) tb_error({label, ": records of one bank only"});
    check_histogram({label, " bank 0 after the swap back"}, hits);
    returned = 0;
    foreach (cm_tb.u_ring.records[index]) begin
      if (cm_tb.u_ring.records[index].entry[0][6] == 1'b0
          && trigger_edge(cm_tb.u_ring.records[index].edge_issue,
                          int'(cm_tb.u_ring.records[index].entry[0][60:48])) >= swap_times[1]) begin
        returned++;
      end
    end
    if (hits == 0 || hits != longint'(returned)) begin
      tb_error($sformatf("%s: %0d hits for %0d records after the swap back", label, hits,
                         returned));
    end

    // Only bank-0 hits that met the first sweep's start can be dropped
    cm_tb.u_apb.read_ok(REG_FAB_DROP_HIST, drops);
    cm_tb.u_apb.read_ok(REG_HIST_DROPS, hist_drops);
    racing = 0;
    foreach (cm_tb.u_ring.records[index]) begin
      longint decide;
      decide = cm_tb.u_ring.records[index].edge_issue + longint'(first_trees) - 1 + 28;
      if (cm_tb.u_ring.records[index].entry[0][6] == 1'b0 && decide >= clear_edge - 210
          && decide <= clear_edge + 10 && cm_tb.u_ring.records[index].edge_issue < swap_times[0]) begin
        racing++;
      end
    end
    tb_note($sformatf({label, ": FAB_DROP_HIST %0d, HIST_DROPS %0d (at most %0d racing the first sweep)"},
                      drops, hist_drops, racing));
    if (drops != 0) tb_error($sformatf("%s: FAB_DROP_HIST %0d", label, drops));
    if (hist_drops > racing) tb_error($sformatf("%s: HIST_DROPS %0d", label, hist_drops));
  endtask

  task automatic bank_swap_sustained(input int microseconds);
    swap_sustained("bank_swap_sustained", microseconds, "model_trained.apb", "model_random_T24.apb",
                   "model_random_T12.apb");
  endtask

  // ==========================================================================
  // Triggers at the swap edge
  // ==========================================================================
  // Pair 0, pair 2 and pair 5 take triggers at S - 1, S and S + 1. Port
  // parities put both slot ages on every pair, and the other ten channels
  // trigger just before S so that both banks' pulses are in the engine.
  localparam int BOUNDARY_CHANNELS = 6;
  localparam real BOUNDARY_HEIGHT  = 2000.0;

  int     boundary_channel[BOUNDARY_CHANNELS] = '{0, 1, 4, 5, 10, 11};
  longint pulse_offset;

  // Generator samples of a channel already drawn at the current edge
  function automatic longint samples_drawn(int ch);
    if (cm_tb.u_adc.first_edge[ch] < 0) return 0;
    return (tb_edge - cm_tb.u_adc.first_edge[ch]) / 2 + 1;
  endfunction

  // Fires a pulse whose trigger sample arrives at edge `target`
  task automatic fire_at(input int ch, input longint target, input real height);
    longint start;
    longint drawn;
    real    placed;
    real    unused;
    start = (target - pulse_offset - cm_tb.u_adc.first_edge[ch]) / 2;
    drawn = samples_drawn(ch);
    if (start - drawn < 2) begin
      tb_error($sformatf("channel %0d: trigger at %0d is too close to edge %0d", ch, target, tb_edge));
      return;
    end
    fire(ch, real'(start - drawn), height, 0);
    void'(pg_truth(ch, pg_count(ch) - 1, placed, unused));
    if (longint'(placed) != start) begin
      tb_error($sformatf("channel %0d: pulse placed at sample %0d, %0d planned", ch,
                         longint'(placed), start));
    end
  endtask

  // Edges from a pulse's first sample to its trigger sample, from the model
  task automatic calibrate_trigger();
    real    placed;
    real    unused;
    longint previous;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    previous = cm_model_trigger_edge(0);
    fire(0, 4.0, BOUNDARY_HEIGHT, 0);
    void'(pg_truth(0, pg_count(0) - 1, placed, unused));
    samples(400);
    if (cm_model_trigger_edge(0) == previous) begin
      tb_error("bank_swap_boundary: calibration pulse did not trigger");
      pulse_offset = 0;
      return;
    end
    pulse_offset = cm_model_trigger_edge(0) - (cm_tb.u_adc.first_edge[0] + 2 * longint'(placed));
    tb_note($sformatf("bank_swap_boundary: trigger %0d edges after the first pulse sample",
                      pulse_offset));
  endtask

  task automatic boundary_round(input int round, input string label, ref int checked);
    longint swap_time;
    longint target[BOUNDARY_CHANNELS];
    int     expected[BOUNDARY_CHANNELS];
    int     index;

    // S parity alternates every second round, and channels off that parity
    // take S - 1 in even rounds and S + 1 in odd ones
    @(posedge cm_tb.clk);
    #(AT_HOST);
    swap_time = tb_edge + SWAP_MARGIN;
    if (swap_time[0] != 1'((round / 2) % 2)) swap_time++;
    arm_swap(swap_time);

    @(posedge cm_tb.clk);
    #(AT_HOST);
    for (index = 0; index < BOUNDARY_CHANNELS; index++) begin
      int ch;
      ch = boundary_channel[index];
      target[index] = swap_time;
      if (target[index][0] != cm_tb.u_adc.phase[ch]) target[index] += (round % 2 == 0) ? -1 : 1;
      expected[index] = target[index] >= swap_time ? 1 - active_bank : active_bank;
      fire_at(ch, target[index], BOUNDARY_HEIGHT);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      bit     boundary;
      longint early;
      int     lane;
      boundary = 1'b0;
      foreach (boundary_channel[other]) if (boundary_channel[other] == ch) boundary = 1'b1;
      lane  = ch % 8;
      early = swap_time - 60 + 2 * longint'(lane);
      if (early[0] != cm_tb.u_adc.phase[ch]) early--;
      if (!boundary) fire_at(ch, early, amplitude(400, 6000));
    end

    wait_swap(label);
    for (index = 0; index < BOUNDARY_CHANNELS; index++) begin
      longint seen;
      seen = cm_model_trigger_edge(boundary_channel[index]);
      if (seen != target[index]) begin
        tb_error($sformatf("%s: channel %0d triggered at edge %0d, planned %0d", label,
                           boundary_channel[index], seen, target[index]));
      end else begin
        if (cm_model_pulse_bank(seen) != expected[index]) begin
          tb_error($sformatf("%s: model gives bank %0d to the trigger at S + (%0d) on channel %0d",
                             label, cm_model_pulse_bank(seen), target[index] - swap_time,
                             boundary_channel[index]));
        end
        checked++;
      end
    end
    wait_drained(label);
    samples(300);
  endtask

  // Each planned trigger has its record, with the bank of the rule
  task automatic check_boundary_records(input string label, input longint first_swap);
    int found;
    int counts[2];
    found = 0;
    foreach (cm_tb.u_ring.records[index]) begin
      longint trigger;
      int     ch;
      ch      = int'(cm_tb.u_ring.records[index].entry[0][3:0]);
      trigger = trigger_edge(cm_tb.u_ring.records[index].edge_issue,
                             int'(cm_tb.u_ring.records[index].entry[0][60:48]));
      foreach (boundary_channel[slot]) begin
        if (boundary_channel[slot] == ch) begin
          foreach (swap_times[swap]) begin
            if (swap_times[swap] >= first_swap && trigger >= swap_times[swap] - 1
                && trigger <= swap_times[swap] + 1) begin
              found++;
            end
          end
        end
      end
    end
    check_record_banks(label, counts);
    tb_note($sformatf("%s: %0d records of triggers within one edge of a swap edge", label, found));
    if (found != 4 * BOUNDARY_CHANNELS) begin
      tb_error($sformatf("%s: %0d records at the swap edges, %0d planned", label, found,
                         4 * BOUNDARY_CHANNELS));
    end
  endtask

  task automatic bank_swap_boundary();
    int unsigned minimum;
    int          checked;
    longint      first_swap;
    boot();
    swap_reset();
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    // Port parities: pairs 0 and 5 mixed, pair 2 both even
    cm_tb.u_adc.set_phase(16'b0000_0100_0000_0011 | (16'(prng_next(prng)) & 16'b1111_0011_1100_1100));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_model("model_random_T8.apb");
    bank_trees[0] = tree_count;
    load_bank(1, "model_random_T12.apb", 1'b0);
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 2);
    checked = 0;

    for (int pass = 0; pass < 2; pass++) begin
      string label;
      wait_calc();
      cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
      latency = pass == 0 ? int'(minimum) : 4095;
      cm_tb.u_apb.write(REG_LATENCY, latency);
      label = $sformatf("bank_swap_boundary L %0d", latency);
      tb_note($sformatf("%s: TREE_MAX %0d, T_b %0d and %0d", label, tree_max, bank_trees[0],
                        bank_trees[1]));
      start_run();
      host_start(6000);
      samples(80);
      if (pass == 0) calibrate_trigger();
      first_swap = tb_edge;
      for (int round = 0; round < 4; round++) begin
        boundary_round(round, $sformatf("%s round %0d", label, round), checked);
      end
      host_stop();
      stop_run(label, 1'b0);
      check_boundary_records(label, first_swap);
    end
    tb_note($sformatf("bank_swap_boundary: %0d triggers placed at S - 1, S or S + 1", checked));
    if (checked != 8 * BOUNDARY_CHANNELS) tb_error("bank_swap_boundary: not every planned trigger was placed");
  endtask

  // ==========================================================================
  // Histogram across a swap
  // ==========================================================================
  // The filter is set before the clear, so no hit meets the sweep and no
  // drop may be counted. The second swap ends its drain by IDLE.
  task automatic bank_swap_histogram();
    int          counts[2];
    int unsigned value;
    int unsigned drops;
    longint      hits;
    longint      swap_edge;
    int          ending;
    longint      lower;
    longint      upper;
    boot();
    swap_reset();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h00FF);
    for (int ch = 0; ch < 8; ch++) cm_tb.u_apb.write(ch_reg(ch, CH_SINKS), SINKS_EVENT_HIST);
    cm_tb.u_apb.write(REG_HIST_SCORE, (12 << 24) | 'hF8_0000);
    cm_tb.u_apb.write(REG_HIST_ENERGY, 10 << 24);
    load_model("model_one_tree.apb");
    load_bank(1, "model_random_T8.apb", 1'b0);
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h8000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 80, 80, 4);
    start_run();
    host_start(6000);
    samples(80);
    for (int ch = 0; ch < 8; ch++) pg_set(ch, "rate_cps", 400.0e3);
    cycles(4000);

    cm_tb.u_apb.write(REG_HIST_CTRL, 1 << HIST_CTRL_BANK);
    cycles(300);
    cm_tb.u_apb.write(REG_HIST_CTRL, (1 << HIST_CTRL_BANK) | 1);
    wait_hist_sweep("bank_swap_histogram");
    arm_swap(tb_edge + SWAP_MARGIN);
    wait_swap("bank_swap_histogram first swap");
    wait_drained("bank_swap_histogram first drain");
    cycles(16000);

    // Second swap with triggering stopped, and RUN cleared during the drain
    pg_set(-1, "rate_cps", 0.0);
    samples(100);
    arm_swap(tb_edge + 600);
    wait_swap("bank_swap_histogram second swap");
    swap_edge = cm_model_swap_edge(1);
    host_stop();
    stop_run("bank_swap_histogram", 1'b0);
    swap_read(REG_BANK_STATUS, "bank_swap_histogram after IDLE", value);
    if (value != 'h10) tb_error($sformatf("bank_swap_histogram: BANK_STATUS 0x%02h at IDLE, 0x10 expected", value));
    ending = cm_model_drain_end(1, lower, upper);
    tb_note($sformatf("bank_swap_histogram: second drain from edge %0d, STANDBY by edge %0d to %0d, read at %0d (L %0d)",
                      swap_edge + 3, lower, upper, tb_edge, latency));
    if (ending != 2) tb_error("bank_swap_histogram: the model does not see the drain end by IDLE");
    if (tb_edge < swap_edge + longint'(latency) + 3 && value[7:6] != 2'(BANK_STANDBY)) begin
      tb_error("bank_swap_histogram: bank 1 not STANDBY at IDLE inside the drain");
    end
    wait_drained("bank_swap_histogram second drain");

    check_record_banks("bank_swap_histogram", counts);
    if (counts[0] == 0 || counts[1] == 0) tb_error("bank_swap_histogram: records of one bank only");
    check_histogram("bank_swap_histogram", hits);
    if (hits != longint'(counts[1])) begin
      tb_error($sformatf("bank_swap_histogram: %0d hits for %0d bank-1 records", hits, counts[1]));
    end
    cm_tb.u_apb.read_ok(REG_FAB_DROP_HIST, drops);
    if (drops != 0) tb_error($sformatf("bank_swap_histogram: FAB_DROP_HIST %0d", drops));
    cm_tb.u_apb.read_ok(REG_HIST_DROPS, drops);
    if (drops != 0) tb_error($sformatf("bank_swap_histogram: HIST_DROPS %0d", drops));
  endtask

  // ==========================================================================
  // Swap to a full bank
  // ==========================================================================
  // Bank 1 holds 64 trees, whose nodes reach the upper address range of every
  // node level, while bank 0 holds 8. Bank 1 is written and read back while
  // idle, then swapped in and run back to back on every channel.
  task automatic bank_swap_full();
    string label;
    int    counts[2];
    int    spacing;
    int    dead;
    label = "bank_swap_full";
    boot();
    swap_reset();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_model("model_random_T8.apb");
    bank_trees[0] = tree_count;
    load_bank(1, "model_random_T64.apb", 1'b0);
    cm_tb.u_apb.write(REG_BANK_SEL, 0);
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h10000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 100, 100, 2);
    start_run();
    host_start(8000);
    samples(80);

    // Bank 0
    for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0 + 8 * ch, amplitude(300, 6000), coin());
    samples(NUM_CHANNELS * 8 + 600);

    arm_swap(tb_edge + SWAP_MARGIN);
    wait_swap({label, " swap"});
    wait_drained({label, " drain"});

    // Bank 1, triggers T_b / 2 samples apart
    spacing = (bank_trees[1] + 1) / 2;
    dead = (engine_wait_bound(tree_max) + 2) / 2;
    if ((latency + 15) / 16 > dead) dead = (latency + 15) / 16;
    for (int round = 0; round < 4; round++) begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        fire((index * 5 + round * 3) % NUM_CHANNELS, 1.0 + index * spacing, amplitude(300, 6000), coin());
      end
      samples(NUM_CHANNELS * spacing + dead + 120);
    end

    host_stop();
    stop_run(label, 1'b0);
    check_record_banks(label, counts);
    if (counts[0] != NUM_CHANNELS || counts[1] != 4 * NUM_CHANNELS) begin
      tb_error($sformatf("%s: %0d bank-0 and %0d bank-1 records, %0d and %0d fired", label, counts[0],
                         counts[1], NUM_CHANNELS, 4 * NUM_CHANNELS));
    end
  endtask
