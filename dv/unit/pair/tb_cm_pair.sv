// ============================================================================
// tb_cm_pair.sv : pair 0 datapath unit test against the model
// ============================================================================

module tb_cm_pair;

  import cm_pkg::*;

  // ==========================================================================
  // Reference model and pulse generator
  // ==========================================================================
  import "DPI-C" function void cm_model_reset();
  import "DPI-C" function int cm_model_apb_write(
    input int          addr,
    input int unsigned data,
    input int          strb,
    input longint      at_edge,
    input int          idle
  );
  import "DPI-C" function int cm_model_apb_read(
    input  int          addr,
    output int unsigned data
  );
  import "DPI-C" function void cm_model_sample(
    input int     ch,
    input longint at_edge,
    input int     code
  );
  import "DPI-C" function void cm_model_advance(input longint at_edge);
  import "DPI-C" function int cm_model_next_record(
    output int unsigned words     [10],
    output longint      edge_hold,
    output longint      edge_issue
  );
  import "DPI-C" function int unsigned cm_model_counter(
    input int ch,
    input int which
  );
  import "DPI-C" function longint cm_model_trigger_edge(input int ch);

  import "DPI-C" function void pg_reset(input int unsigned seed);
  import "DPI-C" function void pg_set(
    input int    ch,
    input string key,
    input real   value
  );
  import "DPI-C" function int pg_next(input int ch);
  import "DPI-C" function void pg_pulse(
    input int  ch,
    input real delay_samples,
    input real amplitude,
    input int  neutron
  );
  import "DPI-C" function int pg_count(input int ch);
  import "DPI-C" function void pg_step(
    input int  ch,
    input real delay_samples,
    input real height,
    input real rise_samples
  );

  localparam int unsigned PAIR = 0;
  localparam int unsigned DRIVEN = 2;
  localparam int unsigned COUNTER_KINDS = 4;
  localparam longint RUN_EDGE = 400;
  localparam int unsigned DRAIN_CYCLES = 3000;
  localparam int unsigned CHANNEL_BASE = 'h400;
  localparam int unsigned CHANNEL_STEP = 'h40;

  // ==========================================================================
  // Clock, reset and cycle number
  // ==========================================================================
  logic   clk;
  logic   rst_ni;
  logic   rst_n;
  longint high_edges;
  longint edge_now;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  cm_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Edge 0 is the third rising edge that samples rst_ni high
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      high_edges <= 0;
    end else begin
      high_edges <= high_edges + 1;
    end
  end

  assign edge_now = high_edges - 2;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic             [NUM_CHANNELS-1:0]                  adc_valid;
  logic             [NUM_CHANNELS-1:0][   SAMPLE_W-1:0] adc_data;
  global_cfg_t                                          global_static;
  global_cfg_t                                          global_cfg;
  logic                                                 run_q;
  channel_cfg_vec_t                                     channel_cfg;
  logic             [NUM_CHANNELS-1:0][DEAD_TIME_W-1:0] dead_time;

  logic             [     STAMP_W-1:0]                  time_cycle;
  logic             [        TS_W-1:0]                  time_ts;
  ts_hist_t                                             time_front_ts;
  cfd_request_t     [   NUM_PAIRS-1:0]                  feat_time_cfd;
  cfd_result_t      [   NUM_PAIRS-1:0]                  time_feat_cfd;
  pair_sample_t     [   NUM_PAIRS-1:0]                  pair_sample;
  channel_mask_t                                        overrun;
  channel_mask_t                                        underrun;
  trigger_t                                             trigger;
  gate_end_t                                            gate_end;
  logic             [             1:0]                  front_trigger;
  logic             [             1:0]                  front_loss;
  logic                                                 front_busy;
  readback_t                                            readback;
  wbuf_read_t                                           wbuf_read;
  wbuf_data_t                                           wbuf_data;
  feature_record_t                                      record;
  logic                                                 feat_busy;

  always_comb begin
    global_cfg     = global_static;
    global_cfg.run = run_q;
  end

  cfd_request_t feat_time_cfd_pair;

  // Only pair 0 has a feature unit, the other lanes idle
  always_comb begin
    feat_time_cfd = '0;
    feat_time_cfd[PAIR] = feat_time_cfd_pair;
  end

  assign wbuf_read = '0;

  cm_time u_time (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .sync_i            (1'b0),
      .regs_time_global_i(global_cfg),
      .time_all_cycle_o  (time_cycle),
      .time_all_ts_o     (time_ts),
      .time_front_ts_o   (time_front_ts),
      .feat_time_cfd_i   (feat_time_cfd),
      .time_feat_cfd_o   (time_feat_cfd)
  );

  cm_adc u_adc (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .adc_valid_i        (adc_valid),
      .adc_data_i         (adc_data),
      .regs_adc_global_i  (global_cfg),
      .regs_adc_channel_i (channel_cfg),
      .time_adc_cycle_i   (time_cycle),
      .adc_pair_sample_o  (pair_sample),
      .adc_regs_overrun_o (overrun),
      .adc_regs_underrun_o(underrun)
  );

  cm_front #(
      .PAIR(PAIR)
  ) u_front (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .adc_front_sample_i    (pair_sample[PAIR]),
      .regs_front_global_i   (global_cfg),
      .regs_front_channel_i  (channel_cfg[2*PAIR+1:2*PAIR]),
      .regs_front_dead_time_i(dead_time[2*PAIR+1:2*PAIR]),
      .time_front_cycle_i    (time_cycle),
      .time_front_ts_i       (time_front_ts),
      .front_feat_trigger_o  (trigger),
      .front_feat_gate_end_o (gate_end),
      .front_regs_trigger_o  (front_trigger),
      .front_regs_loss_o     (front_loss),
      .front_regs_busy_o     (front_busy)
  );

  cm_wbuf u_wbuf (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .adc_wbuf_sample_i   (pair_sample[PAIR]),
      .wbuf_feat_readback_o(readback),
      .fab_wbuf_read_i     (wbuf_read),
      .wbuf_fab_data_o     (wbuf_data)
  );

  cm_feat #(
      .PAIR(PAIR)
  ) u_feat (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .front_feat_trigger_i (trigger),
      .front_feat_gate_end_i(gate_end),
      .wbuf_feat_readback_i (readback),
      .regs_feat_channel_i  (channel_cfg[2*PAIR+1:2*PAIR]),
      .feat_time_cfd_o      (feat_time_cfd_pair),
      .time_feat_cfd_i      (time_feat_cfd[PAIR]),
      .time_feat_cycle_i    (time_cycle),
      .feat_arb_record_o    (record),
      .feat_regs_busy_o     (feat_busy)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned errors;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 30) begin
        $display("TEST FAILED at edge %0d: %s", edge_now, message);
      end
    end
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  typedef struct {
    int polarity;
    int baseline_shift;
    int deriv_lag;
    int sat_low;
    int sat_high;
    int threshold;
    int rearm;
    int pileup_threshold;
    int dead_time;
    int rearm_timeout;
    int pre;
    int short_len;
    int long_len;
    int peak_window;
    int tail1;
    int tail2;
    int sum_shift;
    int cfd_fraction;
    int gain;
    int energy_shift;
    int energy_offset;
  } settings_t;

  settings_t settings[DRIVEN];

  // Register reset values
  function automatic settings_t default_settings();
    settings_t value;
    value.polarity         = 0;
    value.baseline_shift   = 4;
    value.deriv_lag        = 2;
    value.sat_low          = 0;
    value.sat_high         = 'h3FFF;
    value.threshold        = 100;
    value.rearm            = 50;
    value.pileup_threshold = 100;
    value.dead_time        = 0;
    value.rearm_timeout    = 1024;
    value.pre              = 8;
    value.short_len        = 16;
    value.long_len         = 64;
    value.peak_window      = 8;
    value.tail1            = 16;
    value.tail2            = 24;
    value.sum_shift        = 0;
    value.cfd_fraction     = 128;
    value.gain             = 256;
    value.energy_shift     = 8;
    value.energy_offset    = 0;
    return value;
  endfunction

  task automatic model_write(input int addr, input int unsigned data, input longint at_edge = 0);
    check(cm_model_apb_write(addr, data, 'hF, at_edge, 1) == 0, $sformatf(
          "model refused write of %08h to %04h", data, addr));
  endtask

  // Drives the channel struct and mirrors it into the model's registers
  task automatic apply_channel(input int ch, input settings_t value, input longint at_edge = 0);
    int base;
    base                             = CHANNEL_BASE + CHANNEL_STEP * ch;

    channel_cfg[ch].enable           = 1'b1;
    channel_cfg[ch].polarity         = value.polarity[0];
    channel_cfg[ch].baseline_shift   = 4'(value.baseline_shift);
    channel_cfg[ch].deriv_lag        = 4'(value.deriv_lag);
    channel_cfg[ch].sat_low          = SAMPLE_W'(value.sat_low);
    channel_cfg[ch].sat_high         = SAMPLE_W'(value.sat_high);
    channel_cfg[ch].trig_threshold   = SAMPLE_W'(value.threshold);
    channel_cfg[ch].rearm_threshold  = SAMPLE_W'(value.rearm);
    channel_cfg[ch].pileup_threshold = SAMPLE_W'(value.pileup_threshold);
    channel_cfg[ch].dead_time        = DEAD_TIME_W'(value.dead_time);
    channel_cfg[ch].rearm_timeout    = REARM_TIMEOUT_W'(value.rearm_timeout);
    channel_cfg[ch].pre_trigger      = 5'(value.pre);
    channel_cfg[ch].short_len        = GATE_W'(value.short_len);
    channel_cfg[ch].long_len         = GATE_W'(value.long_len);
    channel_cfg[ch].tail1_start      = GATE_W'(value.tail1);
    channel_cfg[ch].tail2_start      = GATE_W'(value.tail2);
    channel_cfg[ch].peak_window      = 5'(value.peak_window);
    channel_cfg[ch].sum_shift        = 3'(value.sum_shift);
    channel_cfg[ch].cfd_fraction     = 8'(value.cfd_fraction);
    channel_cfg[ch].energy_gain      = 16'(value.gain);
    channel_cfg[ch].energy_shift     = 5'(value.energy_shift);
    channel_cfg[ch].energy_offset    = 16'(value.energy_offset);
    channel_cfg[ch].score_threshold  = '0;
    channel_cfg[ch].sink_table       = SINK_TABLE_W'('h249);

    model_write(base + 'h00,
                1 | (value.polarity << 1) | (value.baseline_shift << 4) |
                  (value.deriv_lag << 8), at_edge);
    model_write(base + 'h04, value.sat_low | (value.sat_high << 16), at_edge);
    model_write(base + 'h08, value.threshold | (value.rearm << 16), at_edge);
    model_write(base + 'h0C, value.pileup_threshold, at_edge);
    model_write(base + 'h10, value.dead_time | (value.rearm_timeout << 16), at_edge);
    model_write(base + 'h18,
                value.pre | (value.short_len << 8) | (value.long_len << 16) |
                  (value.peak_window << 24), at_edge);
    model_write(base + 'h1C,
                value.tail1 | (value.tail2 << 8) | (value.sum_shift << 16) |
                  (value.cfd_fraction << 24), at_edge);
    model_write(base + 'h20, value.gain | (value.energy_shift << 16), at_edge);
    model_write(base + 'h24, value.energy_offset & 'hFFFF, at_edge);
  endtask

  // Effective dead times come from the model once every channel is written
  task automatic apply_dead_times();
    int unsigned effective;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      effective = 0;
      check(cm_model_apb_read(CHANNEL_BASE + CHANNEL_STEP * ch + 'h14, effective) == 1, $sformatf(
            "model does not know CH_DEAD_TIME_EFF of channel %0d", ch));
      dead_time[ch] = DEAD_TIME_W'(effective);
    end
    $display("effective dead time %0d %0d samples", dead_time[0], dead_time[1]);
  endtask

  // ==========================================================================
  // Sample drive
  // ==========================================================================
  longint next_arrival   [DRIVEN];
  int     jitter_percent;

  // Every code driven since the start, indexed as the generator counts them
  int     sample_code    [DRIVEN] [$];
  longint sample_port    [DRIVEN] [$];

  // Codes planned by a test replace the generator's, each with the spacing
  // to the next arrival
  int     planned_code   [DRIVEN] [$];
  int     planned_gap    [DRIVEN] [$];

  function automatic int next_spacing();
    int draw;
    draw = $urandom_range(199);
    if (draw < jitter_percent) begin
      return 1;
    end
    if (draw < 2 * jitter_percent) begin
      return 3;
    end
    return 2;
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================
  typedef struct {
    longint at_edge;
    pulse_t pulse;
  } seen_t;

  seen_t       dut_records     [NUM_CHANNELS] [            $];
  seen_t       model_records   [NUM_CHANNELS] [            $];
  int unsigned records_checked;
  int unsigned flag_seen       [NUM_FEATURES];
  int unsigned dut_counts      [NUM_CHANNELS] [COUNTER_KINDS];
  longint      start_edge;
  longint      stop_edge;
  logic        front_busy_last;
  longint      front_busy_rise;
  longint      loss_edges      [DRIVEN]       [            $];

  function automatic pulse_t unpack_record(input int unsigned words[10]);
    logic [63:0] word[EVENT_WORDS];
    pulse_t pulse;
    for (int i = 0; i < EVENT_WORDS; i++) begin
      word[i] = {words[2*i+1], words[2*i]};
    end
    pulse.channel     = word[0][3:0];
    pulse.seq         = word[0][23:8];
    pulse.stamp       = word[0][60:48];
    pulse.time_stamp  = word[1][51:0];
    pulse.features[0] = word[2][20:0];
    pulse.features[1] = word[2][41:21];
    pulse.features[2] = word[2][62:42];
    pulse.features[3] = word[3][20:0];
    pulse.features[4] = word[3][41:21];
    pulse.features[5] = word[3][62:42];
    pulse.features[6] = word[4][20:0];
    pulse.features[7] = word[4][41:21];
    pulse.baseline    = word[4][55:42];
    return pulse;
  endfunction

  task automatic compare_record(input seen_t seen, input seen_t expected);
    string               where;
    logic  [STAMP_W-1:0] offset_bits;
    int                  twice_offset;
    int                  seen_offset;
    where = $sformatf(
        "channel %0d seq %0d held at %0d",
        expected.pulse.channel,
        expected.pulse.seq,
        expected.at_edge
    );
    records_checked++;
    check(seen.at_edge == expected.at_edge, $sformatf(
          "%s: record presented at edge %0d", where, seen.at_edge));
    check(seen.pulse.seq == expected.pulse.seq, $sformatf("%s: seq %0d", where, seen.pulse.seq));
    check(seen.pulse.stamp == expected.pulse.stamp, $sformatf(
          "%s: stamp %0d, expected %0d", where, seen.pulse.stamp, expected.pulse.stamp));
    check(seen.pulse.time_stamp == expected.pulse.time_stamp, $sformatf(
          "%s: time base %0d q %0d, expected %0d q %0d",
          where,
          seen.pulse.time_stamp[TIME_W-1:FRAC_W],
          seen.pulse.time_stamp[FRAC_W-1:0],
          expected.pulse.time_stamp[TIME_W-1:FRAC_W],
          expected.pulse.time_stamp[FRAC_W-1:0]
          ));
    check(seen.pulse.baseline == expected.pulse.baseline, $sformatf(
          "%s: baseline %0d, expected %0d", where, seen.pulse.baseline, expected.pulse.baseline));

    // The timestamp is never loaded here, so TS(n_t) = n_t, whose low bits
    // are the stamp, and the model's time base TS(n_t) + 2 o gives o
    offset_bits  = expected.pulse.time_stamp[FRAC_W+:STAMP_W] - expected.pulse.stamp;
    twice_offset = int'($signed(offset_bits));
    seen_offset  = int'($signed(seen.pulse.cfd_offset));
    check(
        twice_offset % 2 == 0 && twice_offset / 2 >= -int'(PRE_MAX) &&
          twice_offset / 2 <= int'(PEAK_WIN_MAX) - 2,
        $sformatf("%s: model time base less trigger edge is %0d", where, twice_offset));
    check(seen_offset == twice_offset / 2, $sformatf(
          "%s: crossing offset %0d, expected %0d", where, seen_offset, twice_offset / 2));
    for (int f = 0; f < NUM_FEATURES; f++) begin
      check(seen.pulse.features[f] == expected.pulse.features[f], $sformatf(
            "%s: feature %0d is %0d, expected %0d",
            where,
            f,
            seen.pulse.features[f],
            expected.pulse.features[f]
            ));
    end
    for (int bit_index = 0; bit_index < NUM_FEATURES; bit_index++) begin
      flag_seen[bit_index] += expected.pulse.features[FEAT_FLAGS][bit_index];
    end
  endtask

  // Stamp, flags and baseline of each record, kept for the scenario checks
  typedef struct {
    int stamp;
    int flags;
    int baseline;
  } note_t;

  note_t dut_notes  [DRIVEN][$];
  note_t model_notes[DRIVEN][$];

  task automatic note_record(input bit from_model, input pulse_t pulse);
    note_t note;
    int    ch;
    ch = int'(pulse.channel);
    if (ch < DRIVEN) begin
      note.stamp    = int'(pulse.stamp);
      note.flags    = int'(pulse.features[FEAT_FLAGS]);
      note.baseline = int'(pulse.baseline);
      if (from_model) begin
        model_notes[ch].push_back(note);
      end else begin
        dut_notes[ch].push_back(note);
      end
    end
  endtask

  // Set while a write in the order-free window can give the design and the
  // model different triggers, so that records are paired only afterwards.
  // counts_apart keeps the trigger and loss counts by which the design
  // passed the model in such a window, both outcomes having been checked.
  bit records_held[NUM_CHANNELS];
  int counts_apart [NUM_CHANNELS][2];

  task automatic match_records(input int ch);
    while (!records_held[ch] && dut_records[ch].size() > 0 && model_records[ch].size() > 0) begin
      compare_record(dut_records[ch].pop_front(), model_records[ch].pop_front());
    end
  endtask

  // ==========================================================================
  // Per-edge stimulus and checks
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_ni || edge_now < 0) begin
      adc_valid <= '0;
      adc_data  <= '0;
      run_q     <= 1'b0;
    end else begin
      int unsigned words [10];
      longint      hold;
      longint      issue;
      longint      k;
      k = edge_now;

      // Time base
      check(time_cycle == STAMP_W'(k), $sformatf("cycle counter %0d", time_cycle));
      check(time_ts == TS_W'(k), $sformatf("timestamp %0d", time_ts));
      if (k >= longint'(TS_HIST_DEPTH)) begin
        for (int i = 0; i < TS_HIST_DEPTH; i++) begin
          check(time_front_ts[i] == TS_W'(k - i), $sformatf(
                "front timestamp %0d is %0d", i, time_front_ts[i]));
        end
      end

      // Records and counting pulses
      if (record.valid) begin
        seen_t seen;
        seen.at_edge = k;
        seen.pulse   = record.pulse;
        check(
            record.pulse.channel == CHANNEL_W'(2 * PAIR) ||
              record.pulse.channel == CHANNEL_W'(2 * PAIR + 1),
            $sformatf("record for channel %0d", record.pulse.channel));
        dut_records[record.pulse.channel].push_back(seen);
        note_record(1'b0, seen.pulse);
        match_records(int'(record.pulse.channel));
      end
      for (int ch = 0; ch < 2; ch++) begin
        dut_counts[2*PAIR+ch][0] += front_trigger[ch];
        dut_counts[2*PAIR+ch][1] += front_loss[ch];
        if (front_loss[ch]) begin
          loss_edges[ch].push_back(k);
        end
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        dut_counts[ch][2] += overrun[ch];
        dut_counts[ch][3] += underrun[ch];
      end

      if (front_busy && !front_busy_last) begin
        front_busy_rise = k;
      end
      front_busy_last = front_busy;

      // Run start, loaded as the CTRL write completion would load it
      if (k == start_edge) begin
        run_q <= 1'b1;
        check(cm_model_apb_write('h008, 1, 'hF, k, 1) == 0, "model refused CTRL.RUN = 1");
      end

      // Run stop, with every pulse already triggered left to finish
      if (k == stop_edge) begin
        run_q <= 1'b0;
        check(cm_model_apb_write('h008, 0, 'hF, k, 0) == 0, "model refused CTRL.RUN = 0");
      end

      // Samples arriving at edge k + 1
      for (int ch = 0; ch < DRIVEN; ch++) begin
        if (next_arrival[ch] == k + 1) begin
          int code;
          int gap;
          code = pg_next(ch);
          gap  = next_spacing();
          if (planned_code[ch].size() > 0) begin
            code = planned_code[ch].pop_front();
            gap  = planned_gap[ch].pop_front();
          end
          rule_sample(ch, k + 1, code);
          sample_code[ch].push_back(code);
          sample_port[ch].push_back(k + 1);
          adc_valid[ch] <= 1'b1;
          adc_data[ch]  <= SAMPLE_W'(code);
          cm_model_sample(ch, k + 1, code);
          next_arrival[ch] += longint'(gap);
        end else begin
          adc_valid[ch] <= 1'b0;
          adc_data[ch]  <= SAMPLE_W'($urandom());
        end
      end

      // Expected records
      cm_model_advance(k);
      while (cm_model_next_record(
          words, hold, issue
      ) != 0) begin
        seen_t expected;
        expected.at_edge = hold;
        expected.pulse   = unpack_record(words);
        model_records[expected.pulse.channel].push_back(expected);
        note_record(1'b1, expected.pulse);
        match_records(int'(expected.pulse.channel));
      end
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic real amplitude(input int low, input int high);
    return real'($urandom_range(high, low)) + real'($urandom_range(99)) / 100.0;
  endfunction

  function automatic real fraction();
    return real'($urandom_range(999)) / 1000.0;
  endfunction

  task automatic single_pulses(input int count, input int low, input int high);
    for (int i = 0; i < count; i++) begin
      pg_pulse(0, 4.0 + fraction(), amplitude(low, high), $urandom_range(1));
      pg_pulse(1, 4.0 + real'($urandom_range(300)) + fraction(), amplitude(low, high),
               $urandom_range(1));
      wait_cycles(1400);
    end
  endtask

  task automatic close_pulses(input int count);
    for (int i = 0; i < count; i++) begin
      real offset;
      offset = real'($urandom_range(6)) * 0.5 + fraction();
      if ($urandom_range(1) != 0) begin
        pg_pulse(0, 4.0, amplitude(300, 3000), $urandom_range(1));
        pg_pulse(1, 4.0 + offset, amplitude(300, 3000), $urandom_range(1));
      end else begin
        pg_pulse(1, 4.0, amplitude(300, 3000), $urandom_range(1));
        pg_pulse(0, 4.0 + offset, amplitude(300, 3000), $urandom_range(1));
      end
      wait_cycles(1000);
    end
  endtask

  // A second pulse at first + offset on each channel, then a clean pulse
  task automatic pulse_pairs(input int count, input int offset_low, input int offset_high);
    for (int i = 0; i < count; i++) begin
      for (int ch = 0; ch < DRIVEN; ch++) begin
        real start;
        start = 4.0 + 0.5 * ch;
        pg_pulse(ch, start, amplitude(400, 1500), 0);
        pg_pulse(ch, start + real'($urandom_range(offset_high, offset_low)) + fraction(), amplitude(
                 600, 2500), $urandom_range(1));
        pg_pulse(ch, start + real'(offset_high) + 300.0, amplitude(300, 2000), $urandom_range(1));
      end
      wait_cycles(2 * (offset_high + 300) + 1200);
    end
  endtask

  task automatic random_spacing(input int count, input int low, input int high);
    for (int i = 0; i < count; i++) begin
      for (int ch = 0; ch < DRIVEN; ch++) begin
        pg_pulse(ch, 4.0 + real'($urandom_range(200)) + fraction(), amplitude(low, high),
                 $urandom_range(1));
      end
      wait_cycles($urandom_range(1800, 900));
    end
  endtask

  // DC step of 60 codes with pulses in its dead time, in WAIT_REARM and after
  // the tracker has absorbed it (REARM_TIMEOUT plus PRE + 1 plus about 14
  // samples). Without the time-out every pulse after the step is a loss.
  task automatic step_pulses(input int count);
    int timeout;
    int recover;
    timeout = settings[0].rearm_timeout;
    recover = int'(dead_time[0]) + timeout + 9 + 14;
    for (int i = 0; i < count; i++) begin
      for (int ch = 0; ch < DRIVEN; ch++) begin
        real at;
        at = 4.0 + 3.0 * ch + fraction();
        pg_pulse(ch, at, amplitude(400, 3000), $urandom_range(1));
        pg_step(ch, at + 150.0, 60.0, 1.5);
        pg_pulse(ch, at + 180.0, amplitude(400, 3000), $urandom_range(1));
        pg_pulse(ch, at + 150.0 + real'(dead_time[0]) + real'(timeout / 2) + 5.0, amplitude(
                 400, 3000), $urandom_range(1));
        if (timeout != 0) begin
          pg_pulse(ch, at + 150.0 + real'(recover) + 40.0, amplitude(400, 3000), $urandom_range(1));
        end
      end
      wait_cycles(2 * (150 + recover + 300));
    end
  endtask

  // Pulse A, B and D inside its dead time, C after it on their tails, E clear
  task automatic tail_pulses(input int count);
    for (int i = 0; i < count; i++) begin
      for (int ch = 0; ch < DRIVEN; ch++) begin
        real at;
        at = 4.0 + 3.0 * ch + fraction();
        pg_pulse(ch, at, amplitude(1000, 3000), $urandom_range(1));
        pg_pulse(ch, at + real'(dead_time[0]) - 11.0, amplitude(1500, 3000), $urandom_range(1));
        pg_pulse(ch, at + real'(dead_time[0]) - 3.0, amplitude(1500, 3000), $urandom_range(1));
        pg_pulse(ch, at + real'(dead_time[0]) + 6.0, amplitude(1500, 3000), $urandom_range(1));
        pg_pulse(ch, at + real'(dead_time[0]) + 600.0, amplitude(1000, 3000), $urandom_range(1));
      end
      wait_cycles(2 * (int'(dead_time[0]) + 1200));
    end
  endtask

  // Noise-free levels built from steps, LAG 3. The trigger at 0 holds y at
  // 100 through the dead time. Near its end y steps down below REARM, then
  // up by 60 into the last but one DEAD sample (d = 20), an edge of both
  // kinds and a loss that clears the attempt flag. The last DEAD sample
  // (60) does not set it again. The first WAIT_REARM sample is a derivative
  // crossing (d = 45) with y below REARM (55 < 60), and an edge because d
  // was at PU_THR at the edge before, so that sample must not re-arm. The
  // next sample at 100 would trigger a channel re-armed there. Its step
  // crossing completes the edge before, so a group has two losses.
  task automatic rearm_loss_levels(input int count);
    int levels[10] = '{100, 45, 50, 55, 10, 70, 60, 55, 100, 0};
    int offsets[10];
    for (int i = 0; i < 10; i++) begin
      offsets[i] = i == 0 ? 0 : int'(dead_time[0]) - 7 + i;
    end
    offsets[9] = int'(dead_time[0]) + 25;
    for (int i = 0; i < count; i++) begin
      for (int ch = 0; ch < DRIVEN; ch++) begin
        int level;
        level = 0;
        for (int step = 0; step < 10; step++) begin
          pg_step(ch, real'(8 + 3 * ch + offsets[step]), real'(levels[step] - level), 0.0);
          level = levels[step];
        end
        pg_pulse(ch, real'(8 + 3 * ch + int'(dead_time[0]) + 200), amplitude(500, 2000),
                 $urandom_range(1));
      end
      wait_cycles(2 * (int'(dead_time[0]) + 500));
    end
  endtask

  // ==========================================================================
  // Runs, timing writes and sample lookup
  // ==========================================================================
  // Returns at rising edge at_edge, before that edge's updates
  task automatic wait_edge(input longint at_edge);
    do begin
      @(posedge clk);
    end while (edge_now < at_edge);
    check(edge_now == at_edge, $sformatf("edge %0d was scheduled too late", at_edge));
  endtask

  // A run stop, then every record out and the unit quiet, as STATUS.IDLE
  // would show it
  task automatic stop_run();
    stop_edge = edge_now + 2;
    wait_cycles(4);
    while (front_busy || feat_busy) begin
      @(posedge clk);
    end
    wait_cycles(400);
  endtask

  task automatic start_run();
    stop_edge  = -1;
    start_edge = edge_now + 2;
    wait_cycles(204);
  endtask

  // CH_DEAD_TIME written at at_edge. The model takes it after it has stepped
  // the slots up to at_edge, and the unit sees it from at_edge + 1, as from a
  // write completing at at_edge. With RUN set the register block refuses this
  // write, so callers say whether theirs is unit-only.
  task automatic timing_write(input int ch, input longint at_edge, input int dead,
                              input int timeout);
    int unsigned effective;
    wait_edge(at_edge - 1);
    @(negedge clk);
    model_write(CHANNEL_BASE + CHANNEL_STEP * ch + 'h10, dead | (timeout << 16), at_edge);
    effective = 0;
    check(cm_model_apb_read(CHANNEL_BASE + CHANNEL_STEP * ch + 'h14, effective) == 1, $sformatf(
          "model does not know CH_DEAD_TIME_EFF of channel %0d", ch));
    @(negedge clk);
    channel_cfg[ch].dead_time     = DEAD_TIME_W'(dead);
    channel_cfg[ch].rearm_timeout = REARM_TIMEOUT_W'(timeout);
    dead_time[ch]                 = DEAD_TIME_W'(effective);
    settings[ch].dead_time        = dead;
    settings[ch].rearm_timeout    = timeout;
  endtask

  function automatic int sample_at_port(input int ch, input longint port);
    for (int n = sample_port[ch].size() - 1; n >= 0; n--) begin
      if (sample_port[ch][n] == port) begin
        return n;
      end
      if (sample_port[ch][n] < port) begin
        break;
      end
    end
    return -1;
  endfunction

  // Slot edge of sample n, for a channel driven every second edge
  function automatic longint slot_edge(input int ch, input int n);
    int     last;
    longint port;
    last = sample_port[ch].size() - 1;
    port = sample_port[ch][last] + 2 * (longint'(n) - longint'(last));
    return (port + 1) % 2 == longint'(ch) ? port + 1 : port + 2;
  endfunction

  `include "tb_cm_pair_edges.svh"

  `include "tb_cm_pair_close_rise.svh"

  `include "tb_cm_pair_rearm_midwait.svh"

  `include "tb_cm_pair_long_wait.svh"

  `include "tb_cm_pair_seed_step.svh"

  `include "tb_cm_pair_idle_write.svh"

  `include "tb_cm_pair_rise_cases.svh"

  `include "tb_cm_pair_idle_lag.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed;
  string       test_name;
  int unsigned poisson_pulses;
  int unsigned model_counts   [NUM_CHANNELS][COUNTER_KINDS];
  int unsigned lost_total;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "single";
    end
    if (!$value$plusargs("pulses=%d", poisson_pulses)) begin
      poisson_pulses = 1500;
    end
    void'($urandom(seed));
    errors          = 0;
    records_checked = 0;
    jitter_percent  = 0;
    front_busy_last = 1'b0;
    start_edge      = RUN_EDGE;
    stop_edge       = -1;
    front_busy_rise = -1;
    for (int f = 0; f < NUM_FEATURES; f++) begin
      flag_seen[f] = 0;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int kind = 0; kind < COUNTER_KINDS; kind++) begin
        dut_counts[ch][kind] = 0;
      end
    end

    // Settings of the test
    pg_reset(seed);
    for (int ch = 0; ch < DRIVEN; ch++) begin
      settings[ch] = default_settings();
      pg_set(ch, "baseline", 1000.0);
      pg_set(ch, "noise_rms", 2.0);
    end
    case (test_name)
      "long255": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].pre         = 16;
          settings[ch].long_len    = 255;
          settings[ch].short_len   = 40;
          settings[ch].peak_window = 16;
          settings[ch].tail1       = 24;
          settings[ch].tail2       = 100;
          settings[ch].sum_shift   = 2;
        end
      end
      "saturated": begin
        settings[0].sat_high = 15000;
        settings[1].polarity = 1;
        settings[1].sat_low  = 300;
        pg_set(1, "polarity", 1.0);
        pg_set(1, "baseline", 15000.0);
      end
      "undershoot": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          pg_set(ch, "undershoot", 1.0);
          settings[ch].short_len = 20;
          settings[ch].long_len  = 120;
          settings[ch].tail1     = 60;
          settings[ch].tail2     = 90;
        end
      end
      "wander": begin
        settings[1].baseline_shift = 2;
        for (int ch = 0; ch < DRIVEN; ch++) begin
          pg_set(ch, "wander_amp", 150.0);
          pg_set(ch, "wander_period", 4000.0 + 1500.0 * ch);
        end
      end
      "poisson": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].dead_time = 80;
        end
      end
      "adjacent": begin
        settings[0].pre          = 2;
        settings[1].pre          = 1;
        settings[1].cfd_fraction = 1;
      end
      "step", "step_hold": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].threshold        = 50;
          settings[ch].rearm            = 25;
          settings[ch].pileup_threshold = 40;
          settings[ch].rearm_timeout    = test_name == "step" ? 150 : 0;
        end
      end
      "tail": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].rearm = 25;
        end
      end
      "own_late": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].threshold        = 50;
          settings[ch].rearm            = 25;
          settings[ch].pileup_threshold = 300;
          settings[ch].deriv_lag        = 1;
          pg_set(ch, "tau_rise", 6.0);
          pg_set(ch, "tau_fast", 12.0);
        end
      end
      "rearm_midwait": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].rearm_timeout = 200;
        end
      end
      "seed_step": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].pileup_threshold = 0;
        end
      end
      "idle_threshold": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          pg_set(ch, "noise_rms", 0.0);
        end
      end
      "idle_lag": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].deriv_lag = 1;
          pg_set(ch, "noise_rms", 0.0);
        end
      end
      "fall_edge", "one_edge_rise", "repeat_rise", "slow_start", "complete_window": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          pg_set(ch, "noise_rms", 0.0);
        end
        if (test_name == "slow_start") begin
          settings[1].deriv_lag = 4;
        end
        if (test_name == "complete_window") begin
          settings[0].deriv_lag = 4;
          settings[1].deriv_lag = 8;
        end
      end
      "rearm_loss": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          settings[ch].threshold        = 80;
          settings[ch].rearm            = 60;
          settings[ch].pileup_threshold = 20;
          settings[ch].deriv_lag        = 3;
          pg_set(ch, "noise_rms", 0.0);
        end
      end
      default: ;
    endcase

    // Registers before edge 0
    cm_model_reset();
    global_static            = '0;
    global_static.tree_max   = TREE_COUNT_W'(1);
    global_static.tree_count = {NUM_BANKS{TREE_COUNT_W'(1)}};
    global_static.latency    = LATENCY_RESET;
    channel_cfg              = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      channel_cfg[ch].sat_high  = '1;
      channel_cfg[ch].deriv_lag = 4'd2;
    end
    for (int ch = 0; ch < DRIVEN; ch++) begin
      apply_channel(ch, settings[ch]);
    end
    apply_dead_times();

    // Odd seeds give channel 0 age 1 and channel 1 age 2, even seeds the reverse
    next_arrival[0] = 8 + longint'(seed[0]);
    next_arrival[1] = 8 + longint'(seed[0]);

    // Slots of the run that pass before the first sample count no underrun
    if (test_name == "late_first_sample") begin
      next_arrival[0] = RUN_EDGE + 40 + longint'(seed[0]);
      next_arrival[1] = RUN_EDGE + 40 + longint'(seed[0]);
    end
    $display("first arrivals at edges %0d and %0d", next_arrival[0], next_arrival[1]);

    // Reset released the way the specification numbers edges
    rst_ni = 1'b1;
    #0.2 rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;
    wait (edge_now == RUN_EDGE + 200);
    @(posedge clk);

    case (test_name)
      "single": single_pulses(16, 200, 4000);
      "close": close_pulses(24);
      "pileup": pulse_pairs(16, 28, 44);
      "dead_end": pulse_pairs(16, int'(dead_time[0]) - 7, int'(dead_time[0]) - 1);
      "long255": pulse_pairs(10, int'(dead_time[0]) - 1, int'(dead_time[0]) + 2);
      // The second gate follows the first, and its crossing is found before
      // the first record is presented. Channel 1 has one pre-trigger sample
      // and a CFD level of P / 256, so some of its crossings are early.
      "adjacent": pulse_pairs(16, int'(dead_time[0]) + 1, int'(dead_time[0]) + 3);
      "saturated": single_pulses(16, 8000, 16000);
      "undershoot": single_pulses(16, 3000, 12000);
      "wander": random_spacing(30, 200, 3000);
      "step": step_pulses(4);
      "step_hold": step_pulses(1);
      "tail": tail_pulses(6);
      "own_late": single_pulses(24, 1500, 2500);
      "rearm_loss": rearm_loss_levels(6);
      "close_rise": close_rise();
      "rearm_midwait": rearm_midwait();
      "long_wait": long_wait();
      "seed_step": seed_step();
      "idle_threshold": idle_threshold();
      "idle_lag": idle_lag();
      "fall_edge": fall_edge();
      "one_edge_rise": one_edge_rise();
      "repeat_rise": repeat_rise();
      "slow_start": slow_start();
      "complete_window": complete_window();
      "late_first_sample": begin
        wait_cycles(2000);
        single_pulses(8, 300, 3000);
      end
      "overrun_underrun": begin
        jitter_percent = 6;
        single_pulses(16, 300, 3000);
        jitter_percent = 0;
      end
      "poisson": begin
        for (int ch = 0; ch < DRIVEN; ch++) begin
          pg_set(ch, "rate_cps", 3.0e6);
          pg_set(ch, "amp_min", 150.0);
          pg_set(ch, "amp_max", 5000.0);
        end
        while (pg_count(
            0
        ) < poisson_pulses || pg_count(
            1
        ) < poisson_pulses) begin
          @(posedge clk);
        end
        for (int ch = 0; ch < DRIVEN; ch++) begin
          pg_set(ch, "rate_cps", 0.0);
        end
      end
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    stop_edge = edge_now + 2;
    wait_cycles(DRAIN_CYCLES);

    // Leftovers on either side
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int i = 0; i < dut_records[ch].size(); i++) begin
        check(1'b0, $sformatf(
              "extra record: channel %0d seq %0d at edge %0d",
              ch,
              dut_records[ch][i].pulse.seq,
              dut_records[ch][i].at_edge
              ));
      end
      for (int i = 0; i < model_records[ch].size(); i++) begin
        check(1'b0, $sformatf(
              "missing record: channel %0d seq %0d held at %0d",
              ch,
              model_records[ch][i].pulse.seq,
              model_records[ch][i].at_edge
              ));
      end
    end

    // Counters
    lost_total = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int kind = 0; kind < COUNTER_KINDS; kind++) begin
        model_counts[ch][kind] = cm_model_counter(ch, kind);
        check(dut_counts[ch][kind] - (kind < 2 ? counts_apart[ch][kind] : 0) ==
                model_counts[ch][kind], $sformatf(
              "channel %0d counter %0d (triggers, losses, overruns, underruns) is %0d, expected %0d",
              ch,
              kind,
              dut_counts[ch][kind] - (kind < 2 ? counts_apart[ch][kind] : 0),
              model_counts[ch][kind]
              ));
      end
      lost_total += model_counts[ch][1];
    end
    check(!front_busy, $sformatf(
          "front_regs_busy_o high since edge %0d, after the run stop", front_busy_rise));
    check(!feat_busy, "feat_regs_busy_o high after the run stop");

    // The scenario must have reached its corner
    check(records_checked > 0, "no record checked");
    case (test_name)
      "pileup": check(flag_seen[FLAG_PILEUP] > 0 && lost_total > 0, "no pile-up record or no loss");
      "dead_end": check(lost_total > 0, "no loss at the end of the dead time");
      "adjacent":
      check(lost_total == 0 && flag_seen[FLAG_CFD_EARLY] > 0,
            "a pulse after the dead time was lost, or no crossing was early");
      "long255":
      check(model_counts[0][0] > 20 && model_counts[1][0] > 20,
            "second pulses did not trigger after the dead time");
      "saturated": check(flag_seen[FLAG_SATURATED] > 0, "no saturated record");
      "undershoot": check(flag_seen[FLAG_NEG_TAIL] > 0, "no negative-tail record");
      "overrun_underrun":
      check(
          model_counts[0][2] + model_counts[1][2] > 0 &&
            model_counts[0][3] + model_counts[1][3] > 0,
          "no overrun or no underrun");
      "poisson": check(lost_total > 0 && records_checked > 1000, "rate too low for the test");
      "late_first_sample":
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        check(dut_counts[ch][3] == 0, $sformatf(
              "channel %0d: %0d underruns before or without a gap in its samples", ch,
              dut_counts[ch][3]));
      end
      "step":
      for (int ch = 0; ch < DRIVEN; ch++) begin
        check(model_counts[ch][0] == 12 && model_counts[ch][1] == 8, $sformatf(
              "channel %0d: %0d triggers and %0d losses, 12 and 8 expected", ch,
              model_counts[ch][0], model_counts[ch][1]));
      end
      "step_hold":
      for (int ch = 0; ch < DRIVEN; ch++) begin
        check(model_counts[ch][0] == 2 && model_counts[ch][1] == 2, $sformatf(
              "channel %0d: %0d triggers and %0d losses, 2 and 2 expected", ch,
              model_counts[ch][0], model_counts[ch][1]));
      end
      "own_late":
      for (int ch = 0; ch < DRIVEN; ch++) begin
        check(model_counts[ch][0] == 24 && model_counts[ch][1] == 0, $sformatf(
              "channel %0d: %0d triggers and %0d losses, 24 and 0 expected", ch,
              model_counts[ch][0], model_counts[ch][1]));
      end
      "rearm_loss":
      for (int ch = 0; ch < DRIVEN; ch++) begin
        check(model_counts[ch][0] == 12 && model_counts[ch][1] == 12, $sformatf(
              "channel %0d: %0d triggers and %0d losses, 12 and 12 expected", ch,
              model_counts[ch][0], model_counts[ch][1]));
      end
      "close_rise":
      check(rise_checked > 0 && rise_level > 0 && rise_step > 0 && rise_together > 0,
            "no noise-free group checked, or no second pulse of one edge form, or none ran together");
      "rearm_midwait": check(midwait_checked == 2 * MIDWAIT_CASES, "a case did not reach its trigger");
      "long_wait": check(long_wait_checked == 2 * LONG_WAIT_CASES, "a case did not reach its trigger");
      "seed_step":
      check(seed_step_runs == SEED_STEP_RUNS && seed_step_drops[0] > 0 && seed_step_drops[1] > 0,
            "a run did not start, or no seed was below the sample before it");
      "fall_edge", "one_edge_rise", "repeat_rise", "slow_start", "complete_window": begin
        int losses;
        int underruns;
        losses    = test_name == "fall_edge" ? 6 : test_name == "complete_window" ? 8 : 0;
        underruns = test_name == "repeat_rise" ? 6 : test_name == "complete_window" ? 2 : 0;
        check(groups_checked == DRIVEN * GROUP_COUNT, "a group was not checked");
        for (int ch = 0; ch < DRIVEN; ch++) begin
          check(model_counts[ch][0] == 6 && model_counts[ch][1] == losses &&
                  model_counts[ch][3] == underruns, $sformatf(
                "channel %0d: %0d triggers, %0d losses and %0d underruns, 6, %0d and %0d expected",
                ch, model_counts[ch][0], model_counts[ch][1], model_counts[ch][3], losses,
                underruns));
        end
      end
      "tail":
      for (int ch = 0; ch < DRIVEN; ch++) begin
        check(model_counts[ch][0] == 12 && model_counts[ch][1] == 18, $sformatf(
              "channel %0d: %0d triggers and %0d losses, 12 and 18 expected", ch,
              model_counts[ch][0], model_counts[ch][1]));
      end
      default: ;
    endcase

    $display("records %0d triggers %0d %0d losses %0d %0d overruns %0d %0d underruns %0d %0d",
             records_checked, model_counts[0][0], model_counts[1][0], model_counts[0][1],
             model_counts[1][1], model_counts[0][2], model_counts[1][2], model_counts[0][3],
             model_counts[1][3]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
