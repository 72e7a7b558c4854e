// ============================================================================
// cm_tb_test_tof_access.svh : time-of-flight register access and pulse placement
// ============================================================================

  // ==========================================================================
  // Expected outcome of a write
  // ==========================================================================
  function automatic bit tof_register(int addr);
    return addr >= REG_TOF_CTRL && addr <= tof_window_addr(TOF_SLOTS - 1) && addr[1:0] == 0
           && (addr <= REG_TOF_STATUS || addr >= REG_TOF_SLOT);
  endfunction

  function automatic bit tof_bin_window(int addr);
    return addr >= TOF_BIN_BASE && addr < TOF_BIN_BASE + TOF_BIN_STRIDE * TOF_SLOTS;
  endfunction

  function automatic int unsigned tof_shadow(int addr);
    if (addr == REG_TOF_CTRL) return int'(tof_pairing);
    if (addr == REG_TOF_STATUS) return 0;
    if ((addr - REG_TOF_SLOT) % TOF_SLOT_STRIDE == 0) return tof_slot_reg[(addr-REG_TOF_SLOT)/TOF_SLOT_STRIDE];
    return tof_window_reg[(addr-REG_TOF_WINDOW)/TOF_SLOT_STRIDE];
  endfunction

  // Refusal of a write checked at one edge in a given state
  function automatic bit tof_refused_in(int addr, int unsigned data, int strb, int state);
    int unsigned merged;
    bit          busy;
    busy = state != TOF_IS_IDLE;
    if (addr == REG_TOF_CTRL) begin
      merged = strobe_merge(int'(tof_pairing), data, strb) & 3;
      if (merged == 3) return 1'b1;
      if (merged[1] && busy) return 1'b1;
      return merged[0] && (state == TOF_IS_DRAINING || state == TOF_IS_CLEARING);
    end
    if (busy) return 1'b1;
    merged = strobe_merge(tof_shadow(addr), data, strb);
    if ((addr - REG_TOF_SLOT) % TOF_SLOT_STRIDE == 0) return merged[3:0] == merged[7:4];
    return longint'($signed(merged[15:0])) < -TOF_WINDOW_REACH
           || longint'($signed(merged[15:0])) + (longint'(128) << merged[18:16]) > TOF_WINDOW_REACH;
  endfunction

  // 1 refused, 0 accepted, -1 either over the edges of the transfer; cause
  // tells whether a refusal raises CFG_ERROR
  function automatic int tof_refusal(int addr, int unsigned data, int strb, longint first,
                                     longint last, output bit cause);
    int refused;
    int accepted;
    cause = 1'b0;
    if (addr[1:0] != 0) return TOF_REFUSE;
    if (tof_bin_window(addr) || addr == REG_TOF_STATUS) return TOF_REFUSE;
    if (addr >= REG_TOF_CTRL && addr < 'h0400 && !tof_register(addr)) return TOF_REFUSE;
    if (addr >= TOF_BIN_BASE + TOF_BIN_STRIDE * TOF_SLOTS && addr < 'h4000) return TOF_REFUSE;
    if (!tof_register(addr)) return TOF_EITHER;
    refused  = 0;
    accepted = 0;
    for (longint edge_k = first; edge_k <= last; edge_k++) begin
      if (tof_refused_in(addr, data, strb, tof_state_at(edge_k))) refused++;
      else accepted++;
    end
    cause = refused > 0;
    if (accepted == 0) return TOF_REFUSE;
    if (refused == 0) return TOF_ACCEPT;
    return TOF_EITHER;
  endfunction

  // An accepted write, with its effect from the edge after its completion
  function automatic void tof_accepted(int addr, int unsigned data, int strb, longint done);
    int unsigned merged;
    if (addr == REG_CTRL && (strobe_merge(0, data, strb) & 1) != 0) begin
      tof_breaks.push_back(done);
      return;
    end
    if (!tof_register(addr) || addr == REG_TOF_STATUS) return;
    if (addr == REG_TOF_CTRL) begin
      merged = strobe_merge(int'(tof_pairing), data, strb) & 3;
      if (merged[1]) begin
        tof_spans.push_back('{first: done + 1, last: done + TOF_SWEEP_EDGES, state: TOF_IS_CLEARING});
        tof_own_clear();
      end else if (merged[0] && !tof_pairing && tof_state_at(done) == TOF_IS_IDLE) begin
        tof_pairing    = 1'b1;
        tof_pair_first = done + 1;
        tof_spans.push_back('{first: done + 1, last: TOF_NEVER, state: TOF_IS_PAIRING});
        while (tof_events.size() > 0 && tof_events[0].edge_k <= done) void'(tof_events.pop_front());
      end else if (!merged[0] && tof_pairing) begin
        tof_pairing       = 1'b0;
        tof_spans[$].last = done;
        tof_spans.push_back('{first: done + 1, last: done + TOF_DRAIN_EDGES, state: TOF_IS_DRAINING});
        tof_tally_due = done;
      end
      return;
    end
    merged = strobe_merge(tof_shadow(addr), data, strb);
    if ((addr - REG_TOF_SLOT) % TOF_SLOT_STRIDE == 0) begin
      tof_slot_reg[(addr-REG_TOF_SLOT)/TOF_SLOT_STRIDE] = merged & TOF_SLOT_FIELDS;
    end else begin
      tof_window_reg[(addr-REG_TOF_WINDOW)/TOF_SLOT_STRIDE] = merged & TOF_WINDOW_FIELDS;
    end
  endfunction

  // ==========================================================================
  // Time-of-flight access
  // ==========================================================================
  // One process serves every access, so that the bus and check sequences exist
  // once. Each transfer's setup and completion edges are known. A write whose
  // transfer meets a change of state may go either way; the model is then
  // given the outcome the block chose, at an edge of the transfer that has it.
  localparam int TOF_OP_WRITE = 0;
  localparam int TOF_OP_READ  = 1;

  bit          tof_op_busy;
  bit          tof_op_request;
  bit          tof_op_response;
  int          tof_op_kind;
  int          tof_op_addr;
  int unsigned tof_op_data;
  int          tof_op_strb;
  int          tof_op_expect;
  bit          tof_op_idle;
  longint      tof_op_target;
  string       tof_op_label;
  int unsigned tof_op_rdata;
  bit          tof_op_error;
  bit          tof_op_cause;
  longint      tof_op_setup;
  longint      tof_op_done;
  int          tof_op_mismatches;

  // Outcomes of the writes to the unit's registers by section 19.5 (refused,
  // accepted, either), states seen in TOF_STATUS reads, and bin reads made
  // while pairs are formed
  int          tof_outcomes[3];
  int unsigned tof_states_seen;
  int          tof_busy_reads;

  task automatic tof_op(input int kind, input int addr, input int unsigned data, input int strb,
                        input int expect_refused, input bit idle, input longint target,
                        input string label);
    while (tof_op_busy) #(CLOCK_PERIOD);
    tof_op_busy    = 1'b1;
    tof_op_kind    = kind;
    tof_op_addr    = addr;
    tof_op_data    = data;
    tof_op_strb    = strb;
    tof_op_expect  = expect_refused;
    tof_op_idle    = idle;
    tof_op_target  = target;
    tof_op_label   = label;
    tof_op_request = 1'b1;
    wait (tof_op_response);
    tof_op_response = 1'b0;
    tof_op_busy     = 1'b0;
  endtask

  // One transfer whose setup edge is `target` when that is not yet past
  task automatic tof_bus(input bit write, input int addr, input int unsigned data, input int strb,
                         input longint target, output int unsigned rdata, output bit error,
                         output longint setup, output longint done);
    if (target >= 0) begin
      while (tb_edge < target - 2) begin
        @(posedge cm_tb.clk);
        #(AT_HOST);
      end
    end
    while (cm_tb.u_apb.busy) @(posedge cm_tb.clk);
    cm_tb.u_apb.busy = 1'b1;
    #(AT_HOST);
    setup = tb_edge + 2;
    cm_tb.u_apb.transfer(write, addr, data, strb, rdata, error, done);
    cm_tb.u_apb.busy = 1'b0;
  endtask

  // The first edge of the transfer at which the block's outcome holds
  function automatic longint tof_outcome_edge(int addr, int unsigned data, int strb, longint first,
                                              longint last, bit error);
    for (longint edge_k = first; edge_k <= last; edge_k++) begin
      if (cm_tof_refuse_window(addr, data, strb, edge_k, edge_k) == int'(error)) return edge_k;
    end
    return -1;
  endfunction

  task automatic tof_serve_write();
    int unsigned unused;
    bit          error;
    bit          cause;
    longint      setup;
    longint      done;
    int          spec;
    int          window;
    int          model_error;
    longint      check;
    tof_bus(1'b1, tof_op_addr, tof_op_data, tof_op_strb, tof_op_target, unused, error, setup, done);
    spec = tof_refusal(tof_op_addr, tof_op_data, tof_op_strb, setup, done, cause);
    if (tof_register(tof_op_addr) && tof_op_addr != REG_TOF_STATUS) begin
      window = cm_tof_refuse_window(tof_op_addr, tof_op_data, tof_op_strb, setup, done);
      if (window != spec) begin
        tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h over edges %0d to %0d: the model's window gives %0d, section 19.5 %0d",
                           tof_op_label, tof_op_addr, tof_op_data, tof_op_strb, setup, done, window,
                           spec));
      end
      if (window == TOF_EITHER) begin
        check = tof_outcome_edge(tof_op_addr, tof_op_data, tof_op_strb, setup, done, error);
        if (check < 0) begin
          tb_error($sformatf("%s: write 0x%04h %s, the model's outcome at no edge of %0d to %0d",
                             tof_op_label, tof_op_addr, error ? "refused" : "accepted", setup, done));
        end
      end
      cm_model_apb_transfer(setup, int'(error), 0);
      model_error = cm_model_apb_write(tof_op_addr, tof_op_data, tof_op_strb, done, int'(tof_op_idle));
      if (int'(cause && error) != cm_tof_cfg_error()) begin
        tb_error($sformatf("%s: write 0x%04h <- 0x%08h: CFG_ERROR %0d by section 19.5, model %0d",
                           tof_op_label, tof_op_addr, tof_op_data, cause && error, cm_tof_cfg_error()));
      end
    end else begin
      model_error = cm_model_apb_write(tof_op_addr, tof_op_data, tof_op_strb, done, int'(tof_op_idle));
    end
    if (model_error != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h at edges %0d to %0d: PSLVERR %0d, model %0d",
                         tof_op_label, tof_op_addr, tof_op_data, tof_op_strb, setup, done, error,
                         model_error));
    end
    if (spec != TOF_EITHER && spec != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h at edges %0d to %0d (state %0d to %0d): PSLVERR %0d, %0d expected",
                         tof_op_label, tof_op_addr, tof_op_data, tof_op_strb, setup, done,
                         tof_state_at(setup), tof_state_at(done), error, spec));
    end
    if (tof_op_expect != TOF_EITHER && tof_op_expect != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h at edges %0d to %0d %s, the test needs it %s",
                         tof_op_label, tof_op_addr, tof_op_data, setup, done,
                         error ? "refused" : "accepted", tof_op_expect != 0 ? "refused" : "accepted"));
    end
    if (tof_register(tof_op_addr)) tof_outcomes[spec == TOF_EITHER ? 2 : (spec == TOF_REFUSE ? 0 : 1)]++;
    if (!error) tof_accepted(tof_op_addr, tof_op_data, tof_op_strb, done);
    tof_op_error = error;
    tof_op_cause = cause && error;
    tof_op_setup = setup;
    tof_op_done  = done;
  endtask

  // TOF_STATUS against the states of section 19.3 and the model
  // SATURATED may be set as late as 8 edges after the later edge of the pair
  // that passes 2^32 - 1 (section 19.4), so it is free at the first 8 edges
  // at which the model shows it
  function automatic bit tof_saturated_free(longint edge_k);
    int unsigned current;
    int unsigned earlier;
    current = cm_tof_status(edge_k);
    if (!current[TOF_ST_SATURATED]) return 1'b0;
    if (edge_k < TOF_SATURATE_EDGES) return 1'b1;
    earlier = cm_tof_status(edge_k - TOF_SATURATE_EDGES);
    return !earlier[TOF_ST_SATURATED];
  endfunction

  function automatic void tof_status_judge(int unsigned value, longint setup, longint done,
                                           string label);
    bit          state_found;
    bit          model_found;
    int unsigned model_value;
    int unsigned mask;
    if ((value & ~32'h0000_010F) != 0 || value[TOF_ST_BUSY] != |value[TOF_ST_DRAINING:TOF_ST_CLEARING]
        || $countones(value[TOF_ST_DRAINING:TOF_ST_CLEARING]) > 1) begin
      tb_error($sformatf("%s: TOF_STATUS 0x%08h is not a state of section 19.3", label, value));
    end
    tof_states_seen |= 1 << (value[TOF_ST_DRAINING:TOF_ST_BUSY] == 0 ? 0 : $clog2(value[TOF_ST_DRAINING:TOF_ST_CLEARING]) + 1);
    if (value[TOF_ST_SATURATED]) tof_states_seen |= 1 << 4;
    state_found = 1'b0;
    model_found = 1'b0;
    for (longint edge_k = setup; edge_k <= done; edge_k++) begin
      if (tof_state_bits(tof_state_at(edge_k)) == (value & 'hF)) state_found = 1'b1;
      mask = tof_saturated_free(edge_k) ? ~(32'h1 << TOF_ST_SATURATED) : '1;
      if (((cm_tof_status(edge_k) ^ value) & mask) == 0) model_found = 1'b1;
    end
    tb_reads_checked++;
    if (int'(model_found) != cm_tof_status_allowed(setup, done, value)) begin
      tb_error($sformatf("%s: TOF_STATUS 0x%08h over edges %0d to %0d: the model's status window gives %0d, section 19.4 %0d",
                         label, value, setup, done, cm_tof_status_allowed(setup, done, value),
                         model_found));
    end
    if (!state_found) begin
      tb_error($sformatf("%s: TOF_STATUS 0x%08h over edges %0d to %0d, state 0x%0h to 0x%0h by section 19.3",
                         label, value, setup, done, tof_state_bits(tof_state_at(setup)),
                         tof_state_bits(tof_state_at(done))));
    end
    if (cm_tof_status_window(setup, done, model_value) != 0) begin
      if (value != model_value) begin
        tb_error($sformatf("%s: TOF_STATUS 0x%08h over edges %0d to %0d, model 0x%08h", label, value,
                           setup, done, model_value));
      end
    end else if (!model_found) begin
      tb_error($sformatf("%s: TOF_STATUS 0x%08h, model 0x%08h to 0x%08h over edges %0d to %0d, SATURATED free for 8 edges after its pair",
                         label, value, cm_tof_status(setup), cm_tof_status(done), setup, done));
    end
  endfunction

  // A bin read: exact while IDLE, 0 while CLEARING, and otherwise the model's
  // value after the pairs of the event edges up to an edge m from the setup
  // edge minus 64 to the completion edge
  function automatic void tof_bin_judge(int s, int bin, int unsigned value, longint setup,
                                        longint done, string label);
    bit     idle;
    bit     clearing;
    bit     found;
    longint first;
    idle     = 1'b1;
    clearing = 1'b1;
    for (longint edge_k = setup; edge_k <= done; edge_k++) begin
      if (tof_state_at(edge_k) != TOF_IS_IDLE) idle = 1'b0;
      if (tof_state_at(edge_k) != TOF_IS_CLEARING) clearing = 1'b0;
    end
    tb_reads_checked++;
    if (idle) begin
      if (value != cm_tof_bin(s, bin)) begin
        tof_op_mismatches++;
        tb_error($sformatf("%s: slot %0d bin %0d reads %0d, model %0d", label, s, bin, value,
                           cm_tof_bin(s, bin)));
      end
      return;
    end
    if (clearing) begin
      if (value != 0) begin
        tof_op_mismatches++;
        tb_error($sformatf("%s: slot %0d bin %0d reads %0d while CLEARING", label, s, bin, value));
      end
      return;
    end
    tof_busy_reads++;
    first = setup - TOF_READ_BACK;
    if (first < 0) first = 0;
    if (first < cm_tof_last_edge() - 1000) first = cm_tof_last_edge() - 1000;
    found = 1'b0;
    for (longint edge_k = done; edge_k >= first && !found; edge_k--) begin
      if (cm_tof_bin_at(s, bin, edge_k) == value) found = 1'b1;
    end
    if (!found) begin
      tof_op_mismatches++;
      tb_error($sformatf("%s: slot %0d bin %0d reads %0d while pairs are formed, model %0d at edge %0d to %0d at edge %0d",
                         label, s, bin, value, cm_tof_bin_at(s, bin, first), first,
                         cm_tof_bin_at(s, bin, done), done));
    end
  endfunction

  task automatic tof_serve_read();
    int unsigned value;
    bit          error;
    longint      setup;
    longint      done;
    int          addr;
    addr = tof_op_addr;
    tof_bus(1'b0, addr, 0, 0, tof_op_target, value, error, setup, done);
    if (addr >= REG_TOF_CTRL && addr < 'h0360 && int'(tof_register(addr)) != cm_tof_mapped(addr)) begin
      tb_error($sformatf("%s: 0x%04h is %s in section 19.5 and %s in the model", tof_op_label, addr,
                         tof_register(addr) ? "a register" : "unmapped",
                         cm_tof_mapped(addr) != 0 ? "a register" : "unmapped"));
    end
    if (addr[1:0] != 0 || (addr >= REG_TOF_CTRL && addr < 'h0400 && !tof_register(addr))
        || (addr >= TOF_BIN_BASE + TOF_BIN_STRIDE * TOF_SLOTS && addr < 'h4000)) begin
      tb_reads_checked++;
      if (!error) tb_error($sformatf("%s: read 0x%04h accepted, PSLVERR expected", tof_op_label, addr));
      if (cm_model_apb_read_error(addr, 1) != int'(error)) begin
        tb_error($sformatf("%s: read 0x%04h PSLVERR %0d, model %0d", tof_op_label, addr, error,
                           cm_model_apb_read_error(addr, 1)));
      end
    end else if (error) begin
      tb_error($sformatf("%s: read 0x%04h refused", tof_op_label, addr));
    end else if (addr == REG_TOF_STATUS) begin
      tof_status_judge(value, setup, done, tof_op_label);
    end else if (tof_register(addr)) begin
      tb_reads_checked++;
      if (value != tof_shadow(addr) || value != cm_tof_register(addr)) begin
        tb_error($sformatf("%s: 0x%04h reads 0x%08h, 0x%08h by the writes, model 0x%08h", tof_op_label,
                           addr, value, tof_shadow(addr), cm_tof_register(addr)));
      end
    end else if (tof_bin_window(addr)) begin
      tof_bin_judge((addr - TOF_BIN_BASE) / TOF_BIN_STRIDE, ((addr - TOF_BIN_BASE) % TOF_BIN_STRIDE) / 4,
                    value, setup, done, tof_op_label);
    end
    tof_op_rdata = value;
    tof_op_error = error;
    tof_op_setup = setup;
    tof_op_done  = done;
  endtask

  initial begin : p_tof_server
    tof_op_busy       = 1'b0;
    tof_op_request    = 1'b0;
    tof_op_response   = 1'b0;
    tof_op_mismatches = 0;
    tof_outcomes      = '{0, 0, 0};
    tof_states_seen   = 0;
    tof_busy_reads    = 0;
    forever begin
      wait (tof_op_request);
      tof_op_request = 1'b0;
      if (tof_op_kind == TOF_OP_WRITE) tof_serve_write();
      else tof_serve_read();
      tof_op_response = 1'b1;
    end
  end

  // ==========================================================================
  // Access steps
  // ==========================================================================
  task automatic tof_write(input int addr, input int unsigned data, input int strb,
                           input int expect_refused, input string what);
    tof_op(TOF_OP_WRITE, addr, data, strb, expect_refused, 1'b0, -1, what);
  endtask

  // Write whose setup edge is planned
  task automatic tof_write_at(input int addr, input int unsigned data, input longint setup,
                              input int expect_refused, input string what);
    tof_op(TOF_OP_WRITE, addr, data, 'hF, expect_refused, 1'b0, setup, what);
    if (tof_op_setup != setup) begin
      tb_error($sformatf("%s: write set up at edge %0d, planned %0d", what, tof_op_setup, setup));
    end
  endtask

  task automatic tof_read(input int addr, input string what, output int unsigned value);
    tof_op(TOF_OP_READ, addr, 0, 0, TOF_EITHER, 1'b0, -1, what);
    value = tof_op_rdata;
  endtask

  task automatic tof_read_at(input int addr, input longint setup, input string what,
                             output int unsigned value);
    tof_op(TOF_OP_READ, addr, 0, 0, TOF_EITHER, 1'b0, setup, what);
    value = tof_op_rdata;
    if (tof_op_setup != setup) begin
      tb_error($sformatf("%s: read set up at edge %0d, planned %0d", what, tof_op_setup, setup));
    end
  endtask

  task automatic tof_status(input string what, output int unsigned value);
    tof_read(REG_TOF_STATUS, what, value);
  endtask

  task automatic tof_wait_idle(input string what);
    int unsigned status;
    longint      start;
    start = tb_edge;
    do begin
      tof_status(what, status);
      if (status[TOF_ST_BUSY]) cycles(8);
    end while (status[TOF_ST_BUSY] && tb_edge - start < 100000);
    if (status[TOF_ST_BUSY]) tb_error($sformatf("%s: time-of-flight unit busy %0d edges on", what, tb_edge - start));
  endtask

  task automatic tof_cause_expect(input bit set, input string what);
    int unsigned value;
    tof_read(REG_IRQ_STATUS, what, value);
    tb_reads_checked++;
    if (value[IRQ_CFG_ERROR] != set) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h, CFG_ERROR expected %0d", what, value, set));
    end
  endtask

  task automatic tof_cause_clear();
    tof_write(REG_IRQ_STATUS, 1 << IRQ_CFG_ERROR, 'hF, TOF_ACCEPT, "IRQ_STATUS clear");
  endtask

  // Every register against the writes and the model
  task automatic tof_read_back(input string what);
    int unsigned value;
    tof_read(REG_TOF_CTRL, what, value);
    tof_status(what, value);
    for (int s = 0; s < TOF_SLOTS; s++) begin
      tof_read(tof_slot_addr(s), what, value);
      tof_read(tof_window_addr(s), what, value);
    end
  endtask

  task automatic tof_enable(input string what);
    tof_write(REG_TOF_CTRL, TOF_ENABLE, 'hF, TOF_ACCEPT, what);
    if (!tof_pairing) tb_error($sformatf("%s: pairing not turned on by an accepted ENABLE", what));
  endtask

  task automatic tof_disable(input string what);
    tof_write(REG_TOF_CTRL, 0, 'hF, TOF_ACCEPT, what);
    cycles(2);
  endtask

  task automatic tof_clear(input string what);
    tof_write(REG_TOF_CTRL, TOF_CLEAR, 'hF, TOF_ACCEPT, what);
    tof_wait_idle(what);
  endtask

  // Refused write with CFG_ERROR and every register unchanged
  task automatic tof_refuse(input int addr, input int unsigned data, input int strb, input bit cause,
                            input string what);
    tof_cause_clear();
    tof_write(addr, data, strb, TOF_REFUSE, what);
    tof_cause_expect(cause, what);
    tof_read_back(what);
  endtask

  task automatic tof_set_slot(input int s, input int unsigned slot, input int unsigned window,
                              input string what);
    tof_write(tof_window_addr(s), window, 'hF, TOF_ACCEPT, what);
    tof_write(tof_slot_addr(s), slot, 'hF, TOF_ACCEPT, what);
  endtask

  // A run start that the pairing rule sees
  task automatic tof_start_run(input string what);
    int unsigned status;
    cm_tb.u_ring.begin_run();
    cm_tb.u_apb.write(REG_ENGINE_BUSY, 0);
    cm_tb.u_apb.write(REG_WAIT_MAX, 0);
    wait_calc();
    read_status(status);
    if (!status[STATUS_IDLE]) tb_error($sformatf("%s: STATUS.IDLE clear before the run start", what));
    tof_op(TOF_OP_WRITE, REG_CTRL, 1, 'hF, TOF_ACCEPT, status[STATUS_IDLE], -1, what);
  endtask

  // Every bin once the unit is IDLE, against the model and the testbench's
  // own count of the strobes where it is kept
  task automatic tof_compare(input string label);
    int     wrong;
    int     own_wrong;
    longint sums[TOF_SLOTS];
    tof_wait_idle(label);
    cycles(4);
    wrong = tof_op_mismatches;
    for (int s = 0; s < TOF_SLOTS; s++) begin
      sums[s] = 0;
      for (int bin = 0; bin < TOF_BINS; bin++) begin
        int unsigned value;
        tof_read(tof_bin_addr(s, bin), label, value);
        tof_last[s][bin] = value;
        sums[s] += longint'(value);
      end
    end
    wrong     = tof_op_mismatches - wrong;
    own_wrong = 0;
    if (tof_own_valid) begin
      for (int s = 0; s < TOF_SLOTS; s++) begin
        for (int bin = 0; bin < TOF_BINS; bin++) begin
          if (longint'(tof_last[s][bin]) != tof_own[s][bin]) begin
            own_wrong++;
            if (own_wrong <= 10) begin
              tb_error($sformatf("%s: slot %0d bin %0d reads %0d, %0d by the pairing rule of section 19.2 from the strobes",
                                 label, s, bin, tof_last[s][bin], tof_own[s][bin]));
            end
          end
        end
      end
    end
    for (int s = 0; s < TOF_SLOTS; s++) begin
      $display("TOF %s slot %0d: 0x%05h window 0x%05h, %0d counts in the bins; model %0d pairs, %0d in the window%s",
               label, s, tof_slot_reg[s], tof_window_reg[s], sums[s], cm_tof_pairs(s),
               cm_tof_counted(s),
               tof_own_valid ? $sformatf("; own count %0d pairs, %0d in the window", tof_own_pairs[s], tof_own_count[s]) : "");
    end
    tb_note($sformatf("%s: %0d bins differ from the model, %0d from the testbench's own count%s", label,
                      wrong, own_wrong, tof_own_valid ? "" : " (not kept)"));
  endtask

  // A planned count of one bin, from the settings and the strobe times
  task automatic tof_expect_bin(input string label, input int s, input longint flight, input longint count);
    longint t0;
    longint width;
    longint bin;
    t0    = longint'($signed(tof_window_reg[s][15:0]));
    width = longint'(1) << tof_window_reg[s][18:16];
    tb_reads_checked++;
    if (flight < t0 || flight >= t0 + 128 * width) begin
      if (count != 0) tb_error($sformatf("%s: slot %0d planned T %0d lies outside its window", label, s, flight));
      return;
    end
    bin = (flight - t0) / width;
    if (longint'(tof_last[s][int'(bin)]) != count) begin
      tb_error($sformatf("%s: slot %0d bin %0d (T %0d) reads %0d, %0d planned", label, s, bin, flight,
                         tof_last[s][int'(bin)], count));
    end
  endtask

  task automatic tof_expect_sum(input string label, input int s, input longint count);
    longint sum;
    sum = 0;
    for (int bin = 0; bin < TOF_BINS; bin++) sum += longint'(tof_last[s][bin]);
    tb_reads_checked++;
    if (sum != count) tb_error($sformatf("%s: slot %0d bins hold %0d counts, %0d planned", label, s, sum, count));
  endtask

  // ==========================================================================
  // Block set-up and pulse placement
  // ==========================================================================
  // Short pulses with no slow component fall below REARM within a few samples,
  // so a channel triggers again exactly one dead time later and its strobes
  // can be placed on chosen edges
  task automatic tof_short_pulses();
    pg_set(-1, "noise_rms", 0.0);
    pg_set(-1, "tau_rise", 0.3);
    pg_set(-1, "tau_fast", 1.2);
    pg_set(-1, "slow_gamma", 0.0);
    pg_set(-1, "slow_neutron", 0.0);
  endtask

  // With smallest set, L is written to LATENCY_MIN
  task automatic tof_block_begin(input string model, input string second_model,
                                 input bit [NUM_CHANNELS-1:0] phase, input int host_period,
                                 input bit smallest);
    int unsigned minimum;
    cm_tb.u_adc.set_phase(phase);
    cm_tb.u_adc.start();
    swap_reset();
    load_model(model);
    bank_trees[0] = tree_count;
    if (second_model != "") begin
      load_bank(1, second_model, 1'b0);
      cm_tb.u_apb.write(REG_BANK_SEL, 0);
    end
    safe_latency();
    if (smallest) begin
      cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
      cm_tb.u_apb.write(REG_LATENCY, minimum);
      latency = int'(minimum);
      wait_calc();
    end
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    tof_start_run("run start");
    if (host_period > 0) host_start(host_period);
    samples(80);
  endtask

  // Generator samples of a channel already drawn at the current edge
  function automatic longint tof_drawn(int ch);
    if (cm_tb.u_adc.first_edge[ch] < 0) return 0;
    return (tb_edge - cm_tb.u_adc.first_edge[ch]) / 2 + 1;
  endfunction

  // A pulse whose trigger sample arrives at edge `target`, which must have the
  // channel's phase; `fraction` delays it by part of a sample. The count of
  // samples drawn holds at AT_HOST, so the placement waits for it.
  task automatic tof_fire_at(input int ch, input longint target, input real height,
                             input real fraction);
    longint start;
    longint drawn;
    real    placed;
    real    unused;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    if (((target - tof_offset[ch] - cm_tb.u_adc.first_edge[ch]) & 1) != 0) begin
      tb_error($sformatf("channel %0d: trigger edge %0d has the other phase", ch, target));
      return;
    end
    start = (target - tof_offset[ch] - cm_tb.u_adc.first_edge[ch]) / 2;
    drawn = tof_drawn(ch);
    if (start - drawn < 2) begin
      tb_error($sformatf("channel %0d: trigger at %0d is too close to edge %0d", ch, target, tb_edge));
      return;
    end
    fire(ch, real'(start - drawn) + fraction, height, 0);
    void'(pg_truth(ch, pg_count(ch) - 1, placed, unused));
    if (placed < real'(start) || placed > real'(start) + 0.999) begin
      tb_error($sformatf("channel %0d: pulse placed at sample %0.2f, %0d planned", ch, placed, start));
    end
  endtask

  // A pulse whose strobe is driven at edge `strobe`
  task automatic tof_strobe_at(input int ch, input longint strobe, input real height);
    tof_fire_at(ch, strobe - longint'(latency), height, 0.0);
  endtask

  // Parity of the strobe edges of a channel
  function automatic int tof_parity(int ch);
    return int'(cm_tb.u_adc.phase[ch]) ^ (latency & 1);
  endfunction

  // First edge at or after `edge_k` on which channel ch can strobe
  function automatic longint tof_align(int ch, longint edge_k);
    return (edge_k & 1) == longint'(tof_parity(ch)) ? edge_k : edge_k + 1;
  endfunction

  // Last collected strobe of a channel at or after an edge
  function automatic int tof_event_on(int ch, longint from, output int class_id, output int fine,
                                      output longint edge_k);
    for (int index = tof_events.size() - 1; index >= 0; index--) begin
      if (tof_events[index].edge_k < from) break;
      if (tof_events[index].channel == ch) begin
        class_id = tof_events[index].class_id;
        edge_k   = tof_events[index].edge_k;
        fine     = int'(tof_events[index].time_c - 8 * edge_k);
        return 1;
      end
    end
    return 0;
  endfunction

  // Trigger offsets and the fine field and class of a pulse of the given
  // height on each channel of the mask, four channels at a time so that the
  // event ring takes every record
  task automatic tof_calibrate(input bit [NUM_CHANNELS-1:0] channels, input real height,
                               input string label);
    real    placed;
    real    unused;
    longint previous[NUM_CHANNELS];
    longint placed_edge[NUM_CHANNELS];
    longint from;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    from = tb_edge + longint'(latency);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tof_offset[ch] = 0;
      if (!channels[ch]) continue;
      if (ch % 4 == 0) begin
        samples(200);
        #(AT_HOST);
      end
      previous[ch] = cm_model_trigger_edge(ch);
      fire(ch, 4.0, height, 0);
      void'(pg_truth(ch, pg_count(ch) - 1, placed, unused));
      placed_edge[ch] = cm_tb.u_adc.first_edge[ch] + 2 * longint'(placed);
    end
    samples(latency / 2 + 300);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int     class_id;
      int     fine;
      longint edge_k;
      if (!channels[ch]) continue;
      if (cm_model_trigger_edge(ch) == previous[ch]) begin
        tb_error($sformatf("%s: calibration pulse on channel %0d did not trigger", label, ch));
        continue;
      end
      tof_offset[ch] = cm_model_trigger_edge(ch) - placed_edge[ch];
      if (tof_event_on(ch, from, class_id, fine, edge_k) == 0) begin
        tb_error($sformatf("%s: no strobe of the calibration pulse on channel %0d", label, ch));
        continue;
      end
      if (edge_k != cm_model_trigger_edge(ch) + longint'(latency)) begin
        tb_error($sformatf("%s: channel %0d strobe at edge %0d, trigger %0d plus L %0d", label, ch,
                           edge_k, cm_model_trigger_edge(ch), latency));
      end
      tof_std_fine[ch]  = fine;
      tof_std_class[ch] = class_id;
      tb_note($sformatf("%s: channel %0d, trigger %0d edges after the first pulse sample, fine field %0d, class %0d",
                        label, ch, tof_offset[ch], fine, class_id));
    end
  endtask

  // Waits until the strobes planned up to `edge_k` have been driven
  task automatic tof_wait_strobes(input longint edge_k);
    while (tb_edge < edge_k + 4) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
  endtask

  // Slots of a phase, each written while the unit is IDLE
  int unsigned tof_plan_slot  [TOF_SLOTS];
  int unsigned tof_plan_window[TOF_SLOTS];

  task automatic tof_phase_begin(input string label);
    tof_clear(label);
    for (int s = 0; s < TOF_SLOTS; s++) tof_set_slot(s, tof_plan_slot[s], tof_plan_window[s], label);
    tof_enable(label);
  endtask

  task automatic tof_phase_end(input string label, input longint last_strobe);
    tof_wait_strobes(last_strobe);
    tof_disable(label);
    tof_compare(label);
  endtask

  // Edge far enough ahead to place pulses on
  function automatic longint tof_ahead(int margin);
    return tb_edge + longint'(latency) + longint'(margin);
  endfunction
