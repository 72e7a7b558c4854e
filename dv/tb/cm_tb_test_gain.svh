// ============================================================================
// cm_tb_test_gain.svh : gain tracking registers, shadow and pulse placement
// ============================================================================

  localparam int REG_GAIN_CTRL      = 'h180;
  localparam int REG_GAIN_EDGE      = 'h184;
  localparam int REG_GAIN_HALF      = 'h188;
  localparam int REG_GAIN_WEIGHT    = 'h18C;
  localparam int REG_GAIN_THRESHOLD = 'h190;
  localparam int REG_GAIN_STEP      = 'h194;
  localparam int REG_GAIN_LIMIT     = 'h198;
  localparam int REG_GAIN_LIVE      = 'h1C0;
  localparam int IRQ_GAIN_LIMIT     = 15;

  // Timing of the loop: G_1, G_2, the read lags of G, A and the limit bits,
  // and t_d - t_i - (T_b - 1)
  localparam longint GAIN_UPDATE_EDGES = 4;
  localparam longint GAIN_LOAD_EDGES   = 20;
  localparam longint GAIN_LAG_G        = 5;
  localparam longint GAIN_LAG_A        = 4;
  localparam longint GAIN_LAG_LIMIT    = 6;
  localparam longint GAIN_DECIDE_EDGES = 28;

  localparam int GAIN_ENERGY_LOW  = -(1 << 20);
  localparam int GAIN_ENERGY_HIGH = (1 << 20) - 1;
  localparam int GAIN_K_MAX       = 32767;
  localparam int GAIN_G_MAX       = 65535;

  // Score thresholds that make every pulse of a one-score bank gamma or neutron
  localparam int unsigned GAIN_ALL_GAMMA   = 'h7F_FFFF;
  localparam int unsigned GAIN_ALL_NEUTRON = 'h80_0000;

  // ==========================================================================
  // Loop shadow
  // ==========================================================================
  // Settings as accepted over APB, and G, A and the limit bits after every
  // decision replayed from the records of the runs so far
  int unsigned gain_enable;
  int          gain_edge;
  int          gain_half;
  int          gain_low;
  int          gain_high;
  int          gain_threshold;
  int          gain_step;
  int          gain_limit_m;
  int          gain_base    [NUM_CHANNELS];
  int          gain_shift   [NUM_CHANNELS];
  int          gain_offset  [NUM_CHANNELS];
  int          gain_value   [NUM_CHANNELS];
  int          gain_accum   [NUM_CHANNELS];
  int unsigned gain_flags;
  bit          gain_cause;

  // Replay counts since reset
  int          gain_ups     [NUM_CHANNELS];
  int          gain_downs   [NUM_CHANNELS];
  longint      gain_last_decide[NUM_CHANNELS];
  int          gain_last_direction[NUM_CHANNELS];
  int          gain_counted;
  int          gain_at_plus_k;
  int          gain_at_minus_k;
  int          gain_cut;
  int          gain_stopped;
  int          gain_energies_checked;

  // Pulse placement and T_b of each bank
  int          gain_long    [NUM_CHANNELS];
  int          gain_pre     [NUM_CHANNELS];
  longint      gain_trigger_offset[NUM_CHANNELS];
  int          gain_bank_trees[NUM_BANKS];

  // Wait states of each register, measured by a transfer
  longint      gain_read_waits[int];
  longint      gain_write_waits[int];

  function automatic void gain_shadow_reset();
    gain_enable    = 0;
    gain_edge      = 'h1000;
    gain_half      = 'h400;
    gain_low       = 1;
    gain_high      = 1;
    gain_threshold = 'h40;
    gain_step      = 1;
    gain_limit_m   = 'h40;
    gain_flags     = 0;
    gain_cause     = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gain_base[ch]           = 256;
      gain_shift[ch]          = 8;
      gain_offset[ch]         = 0;
      gain_value[ch]          = 256;
      gain_accum[ch]          = 0;
      gain_ups[ch]            = 0;
      gain_downs[ch]          = 0;
      gain_last_decide[ch]    = -1;
      gain_last_direction[ch] = 0;
      gain_long[ch]           = 64;
      gain_pre[ch]            = 8;
      gain_trigger_offset[ch] = 0;
    end
    gain_bank_trees = '{1, 1};
    gain_read_waits.delete();
    gain_write_waits.delete();
  endfunction

  function automatic int gain_live_addr(int ch);
    return REG_GAIN_LIVE + 4 * ch;
  endfunction

  function automatic int unsigned gain_live_word(int ch);
    return (int'(gain_value[ch]) & 'hFFFF) | ((gain_accum[ch] & 'hFFFF) << 16);
  endfunction

  function automatic int gain_sign21(int unsigned value);
    return int'({{11{value[20]}}, value[20:0]});
  endfunction

  // Register value that the shadow expects to read
  function automatic int unsigned gain_register(int addr);
    case (addr)
      REG_GAIN_CTRL:      return gain_enable;
      REG_GAIN_EDGE:      return gain_edge & 'h1F_FFFF;
      REG_GAIN_HALF:      return gain_half;
      REG_GAIN_WEIGHT:    return gain_low | (gain_high << 8);
      REG_GAIN_THRESHOLD: return gain_threshold;
      REG_GAIN_STEP:      return gain_step | (gain_limit_m << 16);
      REG_GAIN_LIMIT:     return gain_flags;
      default: begin
        if (addr >= REG_GAIN_LIVE && addr < REG_GAIN_LIVE + 4 * NUM_CHANNELS) begin
          return gain_live_word((addr - REG_GAIN_LIVE) / 4);
        end
        return 0;
      end
    endcase
  endfunction

  function automatic bit gain_window_legal(int edge_value, int half);
    return longint'(edge_value) - longint'(half) >= longint'(GAIN_ENERGY_LOW)
           && longint'(edge_value) + longint'(half) <= longint'(GAIN_ENERGY_HIGH);
  endfunction

  function automatic int gain_channel_of(int addr);
    if (addr < CH_BASE || addr >= CH_BASE + CH_STRIDE * NUM_CHANNELS) return -1;
    return (addr - CH_BASE) / CH_STRIDE;
  endfunction

  // ==========================================================================
  // Refusal rules
  // ==========================================================================
  // PSLVERR of a write by the specification, with whether it raises CFG_ERROR
  function automatic bit gain_refused(int addr, int unsigned data, int strb, bit idle,
                                      output bit cause);
    int unsigned merged;
    int          ch;
    cause = 1'b0;
    ch    = gain_channel_of(addr);
    if (ch >= 0) begin
      if ((addr - CH_BASE) % CH_STRIDE != CH_ENERGY && (addr - CH_BASE) % CH_STRIDE != CH_ENERGY_OFFSET) return 1'b0;
      cause = !idle;
      return !idle;
    end
    if (addr == REG_GAIN_LIMIT) return 1'b0;
    if (addr >= REG_GAIN_LIVE) return 1'b1;
    if (addr > REG_GAIN_LIMIT) return 1'b1;
    cause = 1'b1;
    if (!idle) return 1'b1;
    merged = strobe_merge(gain_register(addr), data, strb);
    case (addr)
      REG_GAIN_EDGE: begin
        if (!gain_window_legal(gain_sign21(merged), gain_half)) return 1'b1;
      end
      REG_GAIN_HALF: begin
        if ((merged & 'h1F_FFFF) == 0) return 1'b1;
        if (!gain_window_legal(gain_edge, int'(merged & 'h1F_FFFF))) return 1'b1;
      end
      REG_GAIN_WEIGHT: begin
        if ((merged & 'hFF) == 0 || ((merged >> 8) & 'hFF) == 0) return 1'b1;
        if (int'(merged & 'hFF) > gain_threshold || int'((merged >> 8) & 'hFF) > gain_threshold) return 1'b1;
      end
      REG_GAIN_THRESHOLD: begin
        if (int'(merged & 'hFFFF) < gain_low || int'(merged & 'hFFFF) < gain_high) return 1'b1;
        if (int'(merged & 'hFFFF) > GAIN_K_MAX) return 1'b1;
      end
      REG_GAIN_STEP: begin
        if ((merged & 'hFFFF) == 0) return 1'b1;
      end
      default: ;
    endcase
    cause = 1'b0;
    return 1'b0;
  endfunction

  // Effects of an accepted write on the settings, G and A
  function automatic void gain_accepted(int addr, int unsigned data, int strb);
    int unsigned merged;
    int          ch;
    ch = gain_channel_of(addr);
    if (ch >= 0) begin
      if ((addr - CH_BASE) % CH_STRIDE == CH_ENERGY) begin
        merged          = strobe_merge(gain_base[ch] | (gain_shift[ch] << 16), data, strb);
        gain_base[ch]   = int'(merged & 'hFFFF);
        gain_shift[ch]  = int'((merged >> 16) & 'h1F);
        gain_value[ch]  = gain_base[ch];
        gain_accum[ch]  = 0;
      end else if ((addr - CH_BASE) % CH_STRIDE == CH_ENERGY_OFFSET) begin
        merged          = strobe_merge(gain_offset[ch] & 'hFFFF, data, strb);
        gain_offset[ch] = int'($signed(merged[15:0]));
      end
      return;
    end
    merged = strobe_merge(gain_register(addr), data, strb);
    case (addr)
      REG_GAIN_CTRL: begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (merged[c] && !gain_enable[c]) gain_accum[c] = 0;
        end
        gain_enable = merged & 'hFFFF;
      end
      REG_GAIN_EDGE:      gain_edge      = gain_sign21(merged);
      REG_GAIN_HALF:      gain_half      = int'(merged & 'h1F_FFFF);
      REG_GAIN_WEIGHT: begin
        gain_low  = int'(merged & 'hFF);
        gain_high = int'((merged >> 8) & 'hFF);
      end
      REG_GAIN_THRESHOLD: gain_threshold = int'(merged & 'hFFFF);
      REG_GAIN_STEP: begin
        gain_step    = int'(merged & 'hFFFF);
        gain_limit_m = int'(merged >> 16);
      end
      REG_GAIN_LIMIT:     gain_flags     = gain_flags & ~(strobe_merge(0, data, strb) & 'hFFFF);
      default: ;
    endcase
    if (addr == REG_GAIN_EDGE || addr == REG_GAIN_HALF || addr == REG_GAIN_WEIGHT
        || addr == REG_GAIN_THRESHOLD) begin
      for (int c = 0; c < NUM_CHANNELS; c++) gain_accum[c] = 0;
    end
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================
  // PSLVERR compared with the rules above, and through the driver with the model
  task automatic gain_write(input int addr, input int unsigned data, input int strb, input bit idle,
                            input string what);
    bit refused;
    bit cause;
    bit error;
    refused = gain_refused(addr, data, strb, idle, cause);
    cm_tb.u_apb.write_known(addr, data, strb, idle, error);
    if (error != refused) begin
      tb_error($sformatf("%s: write 0x%04h <- 0x%08h strb %h %s, the specification %s it", what,
                         addr, data, strb, error ? "refused" : "accepted",
                         refused ? "refuses" : "accepts"));
    end
    if (!error) gain_accepted(addr, data, strb);
  endtask

  task automatic gain_set(input int addr, input int unsigned data);
    gain_write(addr, data, 'hF, 1'b1, $sformatf("idle write of 0x%04h", addr));
  endtask

  // Windows written in an order whose middle state is legal
  task automatic gain_set_windows(input int edge_value, input int half);
    if (gain_window_legal(edge_value, gain_half)) begin
      gain_set(REG_GAIN_EDGE, edge_value & 'h1F_FFFF);
      gain_set(REG_GAIN_HALF, half);
    end else if (gain_window_legal(gain_edge, half)) begin
      gain_set(REG_GAIN_HALF, half);
      gain_set(REG_GAIN_EDGE, edge_value & 'h1F_FFFF);
    end else begin
      gain_set(REG_GAIN_HALF, 1);
      gain_set(REG_GAIN_EDGE, edge_value & 'h1F_FFFF);
      gain_set(REG_GAIN_HALF, half);
    end
  endtask

  task automatic gain_set_weights(input int low, input int high, input int threshold);
    if (low <= gain_threshold && high <= gain_threshold) begin
      gain_set(REG_GAIN_WEIGHT, low | (high << 8));
      gain_set(REG_GAIN_THRESHOLD, threshold);
    end else begin
      gain_set(REG_GAIN_THRESHOLD, GAIN_K_MAX);
      gain_set(REG_GAIN_WEIGHT, low | (high << 8));
      gain_set(REG_GAIN_THRESHOLD, threshold);
    end
  endtask

  task automatic gain_set_energy(input int ch, input int gain, input int shift, input int offset);
    gain_set(ch_reg(ch, CH_ENERGY), (gain & 'hFFFF) | ((shift & 'h1F) << 16));
    gain_set(ch_reg(ch, CH_ENERGY_OFFSET), offset & 'hFFFF);
  endtask

  // Every channel of the mask enabled and every other disabled
  task automatic gain_channels(input bit [NUM_CHANNELS-1:0] mask);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cm_tb.u_apb.write(ch_reg(ch, CH_CTRL), mask[ch] ? 'h241 : 'h240);
    end
  endtask

  task automatic gain_gates(input int ch, input int unsigned gate0, input int unsigned gate1);
    cm_tb.u_apb.write(ch_reg(ch, CH_GATE0), gate0);
    cm_tb.u_apb.write(ch_reg(ch, CH_GATE1), gate1);
    gain_pre[ch]  = int'(gate0 & 'h1F);
    gain_long[ch] = int'((gate0 >> 16) & 'hFF);
  endtask

  // LATENCY set to LATENCY_MIN, so that the dead time is the shortest
  task automatic gain_latency_min();
    int unsigned minimum;
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    cm_tb.u_apb.write(REG_LATENCY, minimum);
    latency = int'(minimum);
    wait_calc();
  endtask

  task automatic gain_read(input int addr, input string what, output int unsigned value);
    bit error;
    cm_tb.u_apb.read(addr, value, error);
    if (error) tb_error($sformatf("%s: read of 0x%04h refused", what, addr));
  endtask

  // Read against the shadow; only while no decision is in flight
  task automatic gain_expect(input int addr, input string what);
    int unsigned value;
    gain_read(addr, what, value);
    tb_reads_checked++;
    if (value != gain_register(addr)) begin
      tb_error($sformatf("%s: 0x%04h reads 0x%08h, expected 0x%08h", what, addr, value,
                         gain_register(addr)));
    end
  endtask

  task automatic gain_live(input int ch, input string what, output int gain, output int accum);
    int unsigned value;
    gain_read(gain_live_addr(ch), what, value);
    gain  = int'(value & 'hFFFF);
    accum = int'($signed(value[31:16]));
  endtask

  task automatic gain_irq_clear();
    cm_tb.u_apb.write(REG_IRQ_STATUS, 'hFFFF);
    gain_cause = 1'b0;
  endtask

  task automatic gain_cause_expect(input int cause, input bit set, input string what);
    int unsigned status;
    cm_tb.u_apb.read_ok(REG_IRQ_STATUS, status);
    tb_reads_checked++;
    if (status[cause] != set) begin
      tb_error($sformatf("%s: IRQ_STATUS 0x%04h, cause %0d expected %0d", what, status, cause, set));
    end
  endtask

  // Refused with PSLVERR, CFG_ERROR as the rules give, and the register
  // unchanged where it can be read
  task automatic gain_refuse(input int addr, input int unsigned data, input int strb, input bit idle,
                             input string what);
    bit          refused;
    bit          cause;
    bit          readable;
    int unsigned previous;
    int unsigned current;
    refused  = gain_refused(addr, data, strb, idle, cause);
    readable = !(addr > REG_GAIN_LIMIT && addr < REG_GAIN_LIVE);
    if (!refused) tb_error($sformatf("%s: the rules accept 0x%08h at 0x%04h", what, data, addr));
    if (readable) gain_read(addr, what, previous);
    cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << IRQ_CFG_ERROR);
    gain_write(addr, data, strb, idle, what);
    gain_cause_expect(IRQ_CFG_ERROR, cause, what);
    if (readable) begin
      gain_read(addr, what, current);
      if (current != previous) begin
        tb_error($sformatf("%s: 0x%04h changed from 0x%08h to 0x%08h", what, addr, previous, current));
      end
      if (idle && addr >= REG_GAIN_CTRL && addr < REG_GAIN_LIVE + 4 * NUM_CHANNELS) gain_expect(addr, what);
    end
  endtask

  // ==========================================================================
  // Pulse placement
  // ==========================================================================
  function automatic longint gain_slot_edge(int ch, longint port);
    return port + (((port + 1) % 2) == longint'(ch) % 2 ? 1 : 2);
  endfunction

  function automatic longint gain_hold_edge(int ch, longint port);
    return gain_slot_edge(ch, port) + 2 * (longint'(gain_long[ch]) - longint'(gain_pre[ch])) + 102;
  endfunction

  // First edge at or after `from` on which the channel's samples arrive
  function automatic longint gain_port_edge(int ch, longint from);
    return (from & 1) == longint'(cm_tb.u_adc.phase[ch]) ? from : from + 1;
  endfunction

  // Edges from a pulse's first sample to its trigger sample, from the model
  task automatic gain_calibrate(input int ch, input real height, input string label);
    real    placed;
    real    unused;
    longint previous;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    previous = cm_model_trigger_edge(ch);
    fire(ch, 4.0, height, 0);
    void'(pg_truth(ch, pg_count(ch) - 1, placed, unused));
    samples(300);
    if (cm_model_trigger_edge(ch) == previous) begin
      tb_error($sformatf("%s: calibration pulse on channel %0d did not trigger", label, ch));
      return;
    end
    gain_trigger_offset[ch] = cm_model_trigger_edge(ch)
                              - (cm_tb.u_adc.first_edge[ch] + 2 * longint'(placed));
  endtask

  // A pulse whose trigger sample arrives at port edge `port`
  task automatic gain_fire_at(input int ch, input longint port, input real height);
    longint start;
    longint drawn;
    real    placed;
    real    unused;
    @(posedge cm_tb.clk);
    #(AT_HOST);
    if (((port - gain_trigger_offset[ch] - cm_tb.u_adc.first_edge[ch]) & 1) != 0) begin
      tb_error($sformatf("channel %0d: trigger edge %0d has the other phase", ch, port));
      return;
    end
    start = (port - gain_trigger_offset[ch] - cm_tb.u_adc.first_edge[ch]) / 2;
    drawn = (tb_edge - cm_tb.u_adc.first_edge[ch]) / 2 + 1;
    if (start - drawn < 2) begin
      tb_error($sformatf("channel %0d: trigger at %0d is too close to edge %0d", ch, port, tb_edge));
      return;
    end
    fire(ch, real'(start - drawn), height, 0);
    void'(pg_truth(ch, pg_count(ch) - 1, placed, unused));
    if (longint'(placed) != start) begin
      tb_error($sformatf("channel %0d: pulse placed at sample %0d, %0d planned", ch,
                         longint'(placed), start));
    end
  endtask

  task automatic gain_wait_until(input longint edge_k);
    while (tb_edge < edge_k) begin
      @(posedge cm_tb.clk);
      #(AT_HOST);
    end
  endtask

  // Wait states of a register, so that a transfer can be timed to an edge
  task automatic gain_measure(input int addr, input bit write);
    int unsigned value;
    bit          error;
    if (write) begin
      cm_tb.u_apb.write_known(addr, 0, 'hF, 1'b0, error);
      gain_write_waits[addr] = tb_edge - cm_tb.u_apb.setup_edge - 1;
    end else begin
      cm_tb.u_apb.read(addr, value, error);
      gain_read_waits[addr] = tb_edge - cm_tb.u_apb.setup_edge - 1;
    end
  endtask

  task automatic gain_irq_expect(input bit level, input string what);
    cycles(4);
    #(AT_CHECK);
    if (cm_tb.irq !== level) tb_error($sformatf("%s: irq_o %b, expected %b", what, cm_tb.irq, level));
  endtask

  // A read whose transfer completes at edge `done`. The driver samples PSEL
  // two edges after the call and completes one edge later plus the waits.
  task automatic gain_read_at(input int addr, input longint done, input string what,
                              output int unsigned value, output bit on_time);
    bit     error;
    longint waits;
    waits = gain_read_waits.exists(addr) ? gain_read_waits[addr] : 0;
    if (tb_edge > done - 3 - waits) begin
      tb_error($sformatf("%s: a read to complete at edge %0d starts too late at %0d", what, done,
                         tb_edge));
      on_time = 1'b0;
      return;
    end
    gain_wait_until(done - 3 - waits);
    cm_tb.u_apb.read(addr, value, error);
    on_time = !error && tb_edge == done;
    if (!on_time) begin
      tb_error($sformatf("%s: read of 0x%04h completed at edge %0d, planned %0d (PSLVERR %0d)", what,
                         addr, tb_edge, done, error));
    end
  endtask

