// ============================================================================
// cm_tb_test_msr_access.svh : multiplicity analyzer access and test steps
// ============================================================================

  // ==========================================================================
  // Analyzer access
  // ==========================================================================
  // Every analyzer access is served by one process, so that the bus and check
  // sequences exist once. The bus is driven directly, as the bank tests do, so
  // that each transfer's setup and completion edges are known; writes still
  // go to the model through cm_model_apb_write, whose PSLVERR must match.
  localparam int MSR_OP_WRITE   = 0;
  localparam int MSR_OP_READ    = 1;
  localparam int MSR_OP_RESULT  = 2;
  localparam int MSR_OP_COMPARE = 3;

  bit          msr_op_busy;
  bit          msr_op_request;
  bit          msr_op_response;
  int          msr_op_kind;
  int          msr_op_addr;
  int unsigned msr_op_data;
  int          msr_op_strb;
  int          msr_op_expect;
  longint      msr_op_target;
  string       msr_op_label;
  int unsigned msr_op_rdata;
  bit          msr_op_error;
  bit          msr_op_cause;
  longint      msr_op_value;
  longint      msr_op_setup;
  longint      msr_op_done;
  int          msr_op_mismatches;

  task automatic msr_op(input int kind, input int addr, input int unsigned data, input int strb,
                        input int expect_refused, input longint target, input string label);
    while (msr_op_busy) #(CLOCK_PERIOD);
    msr_op_busy    = 1'b1;
    msr_op_kind    = kind;
    msr_op_addr    = addr;
    msr_op_data    = data;
    msr_op_strb    = strb;
    msr_op_expect  = expect_refused;
    msr_op_target  = target;
    msr_op_label   = label;
    msr_op_request = 1'b1;
    wait (msr_op_response);
    msr_op_response = 1'b0;
    msr_op_busy     = 1'b0;
  endtask

  // One transfer; setup is the edge of its setup phase, done its completion
  task automatic msr_bus(input bit write, input int addr, input int unsigned data, input int strb,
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

  // MSR_STATUS as read over a transfer, against the model at its edges
  function automatic void msr_status_judge(int unsigned value, longint setup, longint done,
                                           string label);
    bit found;
    if (value[0] != |value[4:1] || $countones(value[4:1]) > 1 || (value & ~32'h0000_031F) != 0) begin
      tb_error($sformatf("%s: MSR_STATUS 0x%08h is not a state of section 18.2", label, value));
    end
    found = 1'b0;
    for (longint edge_k = setup; edge_k <= done; edge_k++) begin
      if (cm_msr_status(edge_k) == value) found = 1'b1;
    end
    tb_reads_checked++;
    if (!found) begin
      tb_error($sformatf("%s: MSR_STATUS 0x%08h, model 0x%08h to 0x%08h over edges %0d to %0d",
                         label, value, cm_msr_status(setup), cm_msr_status(done), setup, done));
    end
  endfunction

  task automatic msr_serve_write();
    int unsigned unused;
    bit          error;
    bit          cause;
    longint      setup;
    longint      done;
    int          model_error;
    int          busy;
    int          spec;
    msr_bus(1'b1, msr_op_addr, msr_op_data, msr_op_strb, msr_op_target, unused, error, setup, done);
    // The block's idle state is not read here, so the model is told nothing of
    // it. It is told the transfer, so that a write meeting the end of BUSY
    // takes the outcome the block gave.
    cm_model_apb_transfer(setup, int'(error), 0);
    model_error = cm_model_apb_write(msr_op_addr, msr_op_data, msr_op_strb, done, 0);
    #(AT_MSR - AT_HOST);
    busy = msr_register(msr_op_addr) ? cm_msr_busy_window(setup, done) : 0;
    spec = msr_refusal(msr_op_addr, msr_op_data, msr_op_strb, busy, cause);
    if (model_error != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h: PSLVERR %0d, model %0d", msr_op_label,
                         msr_op_addr, msr_op_data, msr_op_strb, error, model_error));
    end
    if (spec != MSR_EITHER && spec != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h at edges %0d to %0d: PSLVERR %0d, %0d expected (busy %0d)",
                         msr_op_label, msr_op_addr, msr_op_data, msr_op_strb, setup, done, error,
                         spec, busy));
    end
    if (msr_op_expect != MSR_EITHER && msr_op_expect != int'(error)) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h at edges %0d to %0d %s, the test needs it %s (busy %0d)",
                         msr_op_label, msr_op_addr, msr_op_data, setup, done,
                         error ? "refused" : "accepted", msr_op_expect != 0 ? "refused" : "accepted",
                         busy));
    end
    if (msr_register(msr_op_addr) && int'(cause && error) != cm_msr_cfg_error()) begin
      tb_error($sformatf("%s: write 0x%04h: CFG_ERROR %0d expected, model %0d", msr_op_label,
                         msr_op_addr, cause && error, cm_msr_cfg_error()));
    end
    if (!error) msr_accepted(msr_op_addr, msr_op_data, msr_op_strb, done);
    msr_op_error = error;
    msr_op_cause = cause && error;
    msr_op_setup = setup;
    msr_op_done  = done;
  endtask

  task automatic msr_serve_read();
    int unsigned value;
    bit          error;
    longint      setup;
    longint      done;
    int          model_error;
    msr_bus(1'b0, msr_op_addr, 0, 0, msr_op_target, value, error, setup, done);
    #(AT_MSR - AT_HOST);
    if (msr_op_addr[1:0] != 0 || msr_unmapped(msr_op_addr)) begin
      model_error = cm_model_apb_read_error(msr_op_addr, 1);
      tb_reads_checked++;
      if (!error) tb_error($sformatf("%s: read 0x%04h accepted, PSLVERR expected", msr_op_label, msr_op_addr));
      if (model_error != int'(error)) begin
        tb_error($sformatf("%s: read 0x%04h PSLVERR %0d, model %0d", msr_op_label, msr_op_addr,
                           error, model_error));
      end
    end else if (error) begin
      tb_error($sformatf("%s: read 0x%04h refused", msr_op_label, msr_op_addr));
    end else if (msr_op_addr == REG_MSR_STATUS) begin
      msr_status_judge(value, setup, done, msr_op_label);
    end else if (msr_register(msr_op_addr)) begin
      tb_reads_checked++;
      if (value != msr_shadow(msr_op_addr) || value != cm_msr_register(msr_op_addr)) begin
        tb_error($sformatf("%s: 0x%04h reads 0x%08h, 0x%08h written, model 0x%08h", msr_op_label,
                           msr_op_addr, value, msr_shadow(msr_op_addr),
                           cm_msr_register(msr_op_addr)));
      end
    end
    msr_op_rdata = value;
    msr_op_error = error;
    msr_op_setup = setup;
    msr_op_done  = done;
  endtask

  // Low word then high word. While idle the value is exact; while a run is
  // in progress it is the model's after some edge m from the setup edge
  // minus 64 to the completion edge; while clearing it is 0.
  task automatic msr_serve_result();
    int unsigned low;
    int unsigned high;
    bit          error;
    bit          high_error;
    longint      setup;
    longint      done;
    longint      unused_setup;
    longint      unused_done;
    longint      value;
    longint      expected;
    longint      first;
    int          r;
    int          busy;
    bit          clearing;
    bit          found;
    r = msr_op_addr;
    msr_bus(1'b0, MSR_WINDOW + 8 * r, 0, 0, msr_op_target, low, error, setup, done);
    msr_bus(1'b0, MSR_WINDOW + 8 * r + 4, 0, 0, -1, high, high_error, unused_setup, unused_done);
    #(AT_MSR - AT_HOST);
    value = longint'({high[15:0], low});
    tb_reads_checked++;
    if (error || high_error) begin
      tb_error($sformatf("%s: result %0d read refused", msr_op_label, r));
    end else if (high[31:16] != 0) begin
      tb_error($sformatf("%s: result %0d high word 0x%08h has bits above 47", msr_op_label, r, high));
    end
    busy     = cm_msr_busy_window(setup, done);
    clearing = 1'b1;
    for (longint edge_k = setup; edge_k <= done; edge_k++) begin
      int unsigned status;
      status = cm_msr_status(edge_k);
      if (!status[MSR_ST_CLEARING]) clearing = 1'b0;
    end
    if (busy == 0) begin
      expected = longint'(cm_msr_result(r));
      if (value != expected) begin
        msr_op_mismatches++;
        tb_error($sformatf("%s: result %0d is %0d (0x%012h), model %0d (0x%012h)", msr_op_label,
                           r, value, value, expected, expected));
      end
    end else if (clearing && r != MSR_R_START_TS) begin
      if (value != 0) begin
        msr_op_mismatches++;
        tb_error($sformatf("%s: result %0d is %0d while CLEARING", msr_op_label, r, value));
      end
    end else begin
      first = setup - longint'(MSR_READ_BOUND);
      if (first < 0) first = 0;
      if (first < cm_msr_last_edge() - 1000) first = cm_msr_last_edge() - 1000;
      found = 1'b0;
      for (longint edge_k = done; edge_k >= first && !found; edge_k--) begin
        if (longint'(cm_msr_result_at(r, edge_k)) == value) found = 1'b1;
      end
      if (!found) begin
        msr_op_mismatches++;
        tb_error($sformatf("%s: result %0d read %0d while busy, model %0d at edge %0d to %0d at edge %0d",
                           msr_op_label, r, value, cm_msr_result_at(r, first), first,
                           cm_msr_result_at(r, done), done));
      end
    end
    msr_op_value = value;
    msr_op_setup = setup;
    msr_op_done  = done;
  endtask

  // Every result against the model once BUSY reads 0, with the sums of the
  // histograms and the testbench's own count
  task automatic msr_serve_compare();
    int unsigned status;
    bit          error;
    longint      setup;
    longint      done;
    longint      start;
    longint      values[MSR_RESULTS_ALL];
    longint      ra_bins;
    longint      a_bins;
    longint      n0;
    longint      c0;
    longint      u;
    int          runs;
    int          wrong;
    int          tally_wrong;
    start = tb_edge;
    do begin
      msr_bus(1'b0, REG_MSR_STATUS, 0, 0, -1, status, error, setup, done);
      #(AT_MSR - AT_HOST);
      msr_status_judge(status, setup, done, {msr_op_label, " wait"});
      if (status[MSR_ST_BUSY]) cycles(16);
    end while (status[MSR_ST_BUSY] && tb_edge - start < 4000000);
    if (status[MSR_ST_BUSY]) begin
      tb_error($sformatf("%s: MSR_STATUS.BUSY still set %0d edges on", msr_op_label, tb_edge - start));
      return;
    end
    msr_close_run();

    // Run edges by the testbench and by the model
    cm_msr_run(n0, c0, u, runs);
    if (msr_runs > 0 && (n0 != msr_run_n0 || c0 != msr_run_c0 || u != msr_run_u)) begin
      tb_error($sformatf("%s: run edges n0 %0d, c0 %0d, u %0d, model %0d, %0d, %0d", msr_op_label,
                         msr_run_n0, msr_run_c0, msr_run_u, n0, c0, u));
    end
    if (cm_msr_done_count() != msr_runs_ended) begin
      tb_error($sformatf("%s: %0d runs ended, model %0d", msr_op_label, msr_runs_ended,
                         cm_msr_done_count()));
    end

    wrong = msr_op_mismatches;
    for (int r = 0; r < MSR_RESULTS_ALL; r++) begin
      msr_op_addr   = r;
      msr_op_target = -1;
      msr_serve_result();
      values[r] = msr_op_value;
    end
    wrong = msr_op_mismatches - wrong;

    ra_bins = 0;
    a_bins  = 0;
    for (int b = 0; b < MSR_BINS; b++) begin
      ra_bins += values[b];
      a_bins  += values[MSR_R_A+b];
    end
    if (msr_tally_on && !status[MSR_ST_SATURATED] && (ra_bins != values[MSR_R_TRIGGERS] || a_bins != values[MSR_R_TRIGGERS])) begin
      tb_error($sformatf("%s: R+A bins hold %0d and A bins %0d triggers, TRIGGERS %0d", msr_op_label,
                         ra_bins, a_bins, values[MSR_R_TRIGGERS]));
    end

    tally_wrong = 0;
    if (msr_tally_on) begin
      for (int r = 0; r < MSR_R_START_TS; r++) begin
        longint expected;
        expected = r < 2 * MSR_BINS ? msr_tally_bin[r] : msr_tally_total[r-2*MSR_BINS];
        if (values[r] != expected) begin
          tally_wrong++;
          if (tally_wrong <= 10) begin
            tb_error($sformatf("%s: result %0d is %0d, %0d by the formulas of section 18 from the strobes",
                               msr_op_label, r, values[r], expected));
          end
        end
      end
      if (msr_tally_ts != 0 && values[MSR_R_START_TS] != msr_tally_ts) begin
        tb_error($sformatf("%s: START_TS 0x%012h, TS(c0) 0x%012h", msr_op_label,
                           values[MSR_R_START_TS], msr_tally_ts));
      end
    end

    tb_note($sformatf("%s: TRIGGERS %0d, RA_SUM %0d, A_SUM %0d, EDGES %0d, START_TS 0x%012h, MSR_STATUS 0x%03h; %0d results differ from the model, %0d from the formulas%s",
                      msr_op_label, values[MSR_R_TRIGGERS], values[MSR_R_RA_SUM],
                      values[MSR_R_A_SUM], values[MSR_R_EDGES], values[MSR_R_START_TS], status,
                      wrong, tally_wrong, msr_tally_on ? "" : " (not counted)"));
    for (int r = 0; r < MSR_RESULTS_ALL; r++) msr_last[r] = values[r];
  endtask

  initial begin : p_msr_server
    msr_op_busy       = 1'b0;
    msr_op_request    = 1'b0;
    msr_op_response   = 1'b0;
    msr_op_mismatches = 0;
    forever begin
      wait (msr_op_request);
      msr_op_request = 1'b0;
      case (msr_op_kind)
        MSR_OP_WRITE:  msr_serve_write();
        MSR_OP_READ:   msr_serve_read();
        MSR_OP_RESULT: msr_serve_result();
        default:       msr_serve_compare();
      endcase
      msr_op_response = 1'b1;
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================
  task automatic msr_write(input int addr, input int unsigned data, input int strb,
                           input int expect_refused, input string what);
    msr_op(MSR_OP_WRITE, addr, data, strb, expect_refused, -1, what);
  endtask

  // Write whose setup edge is planned
  task automatic msr_write_at(input int addr, input int unsigned data, input longint setup,
                              input int expect_refused, input string what);
    msr_op(MSR_OP_WRITE, addr, data, 'hF, expect_refused, setup, what);
    if (msr_op_setup != setup) begin
      tb_error($sformatf("%s: write set up at edge %0d, planned %0d", what, msr_op_setup, setup));
    end
  endtask

  task automatic msr_read(input int addr, input string what, output int unsigned value);
    msr_op(MSR_OP_READ, addr, 0, 0, MSR_EITHER, -1, what);
    value = msr_op_rdata;
  endtask

  // Read whose setup edge is planned
  task automatic msr_read_at(input int addr, input longint setup, input string what,
                             output int unsigned value);
    msr_op(MSR_OP_READ, addr, 0, 0, MSR_EITHER, setup, what);
    value = msr_op_rdata;
    if (msr_op_setup != setup) begin
      tb_error($sformatf("%s: read set up at edge %0d, planned %0d", what, msr_op_setup, setup));
    end
  endtask

  task automatic msr_result(input int r, input string what, output longint value);
    msr_op(MSR_OP_RESULT, r, 0, 0, MSR_EITHER, -1, what);
    value = msr_op_value;
  endtask

  task automatic msr_compare(input string label);
    msr_op(MSR_OP_COMPARE, 0, 0, 0, MSR_EITHER, -1, label);
  endtask

  task automatic msr_wait_edge(input longint edge_k);
    while (tb_edge < edge_k) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
  endtask

  task automatic msr_status(input string what, output int unsigned status);
    msr_read(REG_MSR_STATUS, what, status);
  endtask

  task automatic msr_wait_idle(input string what);
    int unsigned status;
    longint      start;
    start = tb_edge;
    do begin
      msr_status(what, status);
      if (status[MSR_ST_BUSY]) cycles(8);
    end while (status[MSR_ST_BUSY] && tb_edge - start < 4000000);
    if (status[MSR_ST_BUSY]) tb_error($sformatf("%s: analyzer busy %0d edges on", what, tb_edge - start));
  endtask

  task automatic msr_irq_status(input string what, output int unsigned value);
    msr_read(REG_IRQ_STATUS, what, value);
  endtask

  task automatic msr_cause_expect(input int cause, input bit set, input string what);
    int unsigned value;
    msr_irq_status(what, value);
    tb_reads_checked++;
    if (value[cause] != set) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h, cause %0d expected %0d", what, value, cause, set));
    end
  endtask

  task automatic msr_cause_clear(input int cause);
    msr_write(REG_IRQ_STATUS, 1 << cause, 'hF, MSR_ACCEPT, "IRQ_STATUS clear");
  endtask

  // Every analyzer register against the values written and the model
  task automatic msr_read_back(input string what);
    int unsigned value;
    int          addrs[5] = '{REG_MSR_SELECT, REG_MSR_GATE, REG_MSR_DELAY, REG_MSR_COUNT_LO,
                              REG_MSR_COUNT_HI};
    foreach (addrs[index]) msr_read(addrs[index], what, value);
    msr_read(REG_MSR_CTRL, what, value);
    tb_reads_checked++;
    if (value != 0) tb_error($sformatf("%s: MSR_CTRL reads 0x%08h", what, value));
  endtask

  // P, G and D written in an order that every intermediate value allows
  task automatic msr_setup(input int p, input int g, input int d, input longint count,
                           input int unsigned select, input string what);
    msr_write(REG_MSR_DELAY, 8191, 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_GATE, (g << 16) | p, 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_DELAY, d, 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_COUNT_LO, count[31:0], 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_COUNT_HI, 32'(count[47:32]), 'hF, MSR_ACCEPT, what);
    msr_write(REG_MSR_SELECT, select, 'hF, MSR_ACCEPT, what);
  endtask

  task automatic msr_start(input string what);
    msr_write(REG_MSR_CTRL, MSR_START, 'hF, MSR_ACCEPT, what);
    tb_note($sformatf("%s: run from edge %0d, counted from %0d%s, P %0d, G %0d, D %0d", what,
                      msr_run_n0, msr_run_c0,
                      msr_run_u < 0 ? " until a stop" : $sformatf(" to %0d", msr_run_u - 1),
                      msr_predelay(), msr_gate_length(), msr_long_delay()));
  endtask

  task automatic msr_stop(input string what);
    msr_write(REG_MSR_CTRL, MSR_STOP, 'hF, MSR_ACCEPT, what);
  endtask

  task automatic msr_clear(input string what);
    msr_write(REG_MSR_CTRL, MSR_CLEAR, 'hF, MSR_ACCEPT, what);
    msr_wait_idle(what);
  endtask

  // Refused write with CFG_ERROR as given and every register unchanged
  task automatic msr_refuse(input int addr, input int unsigned data, input int strb, input bit cause,
                            input string what);
    msr_cause_clear(IRQ_CFG_ERROR);
    msr_write(addr, data, strb, MSR_REFUSE, what);
    msr_cause_expect(IRQ_CFG_ERROR, cause, what);
    msr_read_back(what);
  endtask

  // A refusal of each kind while the analyzer is busy
  function automatic int msr_busy_addr(int kind);
    int addrs[7] = '{REG_MSR_CTRL, REG_MSR_CTRL, REG_MSR_SELECT, REG_MSR_GATE, REG_MSR_DELAY,
                     REG_MSR_COUNT_LO, REG_MSR_COUNT_HI};
    return addrs[kind % 7];
  endfunction

  function automatic int unsigned msr_busy_data(int kind);
    case (kind % 7)
      0:       return MSR_START;
      1:       return MSR_CLEAR;
      2:       return msr_select ^ 'h000F_00FF;
      3:       return msr_gate[27:16] > 1 ? msr_gate - 'h0001_0000 : msr_gate + 'h0001_0000;
      4:       return msr_delay[12:0] < 8191 ? msr_delay + 1 : msr_delay;
      5:       return msr_count_lo ^ 'h0000_1234;
      default: return msr_count_hi ^ 'h0000_0005;
    endcase
  endfunction

  // Refused at a planned setup edge while BUSY holds at every edge of the
  // transfer; CFG_ERROR must be clear beforehand
  task automatic msr_busy_refusal(input int kind, input longint setup, input string what);
    int unsigned value;
    msr_write_at(msr_busy_addr(kind), msr_busy_data(kind), setup, MSR_REFUSE, what);
    if (cm_msr_busy_window(msr_op_setup, msr_op_done) != 1) begin
      tb_error($sformatf("%s: write at edges %0d to %0d is not inside BUSY", what, msr_op_setup, msr_op_done));
    end
    msr_cause_expect(IRQ_CFG_ERROR, 1'b1, what);
    if (kind % 7 >= 2) msr_read(msr_busy_addr(kind), what, value);
  endtask

  // irq_o against MSR_DONE at u + 49, delayed by at most two cycles
  task automatic msr_watch_irq(input longint u, input bit enabled, input string what);
    longint rise;
    rise = -1;
    msr_wait_edge(u + 40);
    for (longint edge_k = u + 40; edge_k <= u + 56; edge_k++) begin
      msr_wait_edge(edge_k);
      #(AT_CHECK + 3 - AT_HOST);
      if (rise < 0 && cm_tb.irq_at_edge === 1'b1) rise = edge_k;
      if (edge_k < u + MSR_DONE_EDGES && cm_tb.irq_at_edge !== 1'b0) begin
        tb_error($sformatf("%s: irq_o high at edge %0d, before MSR_DONE at %0d", what, edge_k,
                           u + MSR_DONE_EDGES));
      end
      if (edge_k >= u + MSR_DONE_EDGES + 2 && cm_tb.irq_at_edge !== enabled) begin
        tb_error($sformatf("%s: irq_o %b at edge %0d, MSR_DONE raised at %0d with its enable %0d",
                           what, cm_tb.irq_at_edge, edge_k, u + MSR_DONE_EDGES, enabled));
      end
    end
    if (enabled) tb_note($sformatf("%s: irq_o first high at u + %0d", what, rise - u));
  endtask

  // IRQ_STATUS read set up at u + 49 holds MSR_DONE, one done by u + 48 not
  task automatic msr_watch_cause(input longint u, input string what);
    int unsigned value;
    msr_read_at(REG_IRQ_STATUS, u + 40, what, value);
    tb_reads_checked++;
    if (msr_op_done >= u + MSR_DONE_EDGES) begin
      tb_error($sformatf("%s: IRQ_STATUS read from u + 40 completed at u + %0d", what, msr_op_done - u));
    end else if (value[IRQ_MSR_DONE]) begin
      tb_error($sformatf("%s: MSR_DONE set at edge %0d, before u + 49 = %0d", what, msr_op_done,
                         u + MSR_DONE_EDGES));
    end
    msr_read_at(REG_IRQ_STATUS, u + MSR_DONE_EDGES, what, value);
    tb_reads_checked++;
    if (!value[IRQ_MSR_DONE]) begin
      tb_error($sformatf("%s: MSR_DONE clear in IRQ_STATUS read over edges %0d to %0d, raised at u + 49 = %0d",
                         what, msr_op_setup, msr_op_done, u + MSR_DONE_EDGES));
    end
  endtask

  // Block set-up shared by the tests: every channel, identical pulses on one
  // edge when fired together
  task automatic msr_block_begin(input string model, input string second_model,
                                 input bit [NUM_CHANNELS-1:0] channels, input int host_period);
    generator_defaults();
    pg_set(-1, "noise_rms", 0.0);
    cm_tb.u_adc.set_phase('0);
    cm_tb.u_adc.start();
    enable_channels(channels);
    swap_reset();
    load_model(model);
    bank_trees[0] = tree_count;
    if (second_model != "") begin
      load_bank(1, second_model, 1'b0);
      cm_tb.u_apb.write(REG_BANK_SEL, 0);
    end
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    start_run();
    if (host_period > 0) host_start(host_period);
    samples(80);
  endtask

  // Pulse offset for fire_at, from one calibration pulse on channel 0
  task automatic msr_calibrate();
    real    placed;
    real    unused;
    longint previous;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    previous = cm_model_trigger_edge(0);
    fire(0, 4.0, 2000.0, 0);
    void'(pg_truth(0, pg_count(0) - 1, placed, unused));
    samples(400);
    if (cm_model_trigger_edge(0) == previous) begin
      tb_error("analyzer calibration pulse did not trigger");
      pulse_offset = 0;
      return;
    end
    pulse_offset = cm_model_trigger_edge(0) - (cm_tb.u_adc.first_edge[0] + 2 * longint'(placed));
  endtask

  // Strobe of channel ch at port edge `strobe`, which must have its parity
  task automatic msr_strobe_at(input int ch, input longint strobe, input real height);
    fire_at(ch, strobe - longint'(latency), height);
  endtask

  // Every channel samples on even edges, so strobes land on edges of the
  // parity of L
  function automatic bit msr_parity();
    return 1'(latency % 2);
  endfunction

  // Most channels with a strobe on one edge since the last start
  function automatic int msr_widest_edge();
    int widest;
    widest = 0;
    foreach (msr_strobe_bits[index]) begin
      logic [NUM_CHANNELS-1:0] any;
      any = '0;
      for (int c = 0; c < NUM_CLASSES; c++) any |= msr_strobe_bits[index][NUM_CHANNELS*c+:NUM_CHANNELS];
      if ($countones(any) > widest) widest = $countones(any);
    end
    return widest;
  endfunction

  // Result r summed into a value for a report
  function automatic longint msr_bin_sum(int first, int count);
    longint sum;
    sum = 0;
    for (int b = first; b < first + count; b++) sum += msr_last[b];
    return sum;
  endfunction
