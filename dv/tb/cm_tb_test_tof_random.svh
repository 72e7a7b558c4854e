// ============================================================================
// cm_tb_test_tof_random.svh : random time-of-flight slots and traffic
// ============================================================================

  localparam int     TOF_FLIGHTS        = 8;
  localparam longint TOF_TS_MASK        = (longint'(1) << 48) - 1;
  localparam longint TOF_OUTLIER        = 32;
  localparam real    TOF_BIAS_LIMIT     = 4.0;
  localparam longint TOF_GROUP_MINIMUM  = 10;
  localparam longint TOF_TRUTH_EDGES    = 2000;

  // Sources of the current round
  int          tof_random_start  [TOF_FLIGHTS];
  int          tof_random_stop   [TOF_FLIGHTS];
  int          tof_random_kind   [TOF_FLIGHTS];
  real         tof_random_mean   [TOF_FLIGHTS];
  real         tof_random_sigma  [TOF_FLIGHTS];
  real         tof_random_rate   [TOF_FLIGHTS];
  real         tof_random_poisson[NUM_CHANNELS];

  // Run and log bookkeeping
  bit          tof_random_running;
  int          tof_random_log_first;
  int          tof_random_flight_first;
  int          tof_random_syncs;
  int          tof_random_restarts;
  int          tof_random_refusals;
  int          tof_random_busy_reads;
  int          tof_random_live_enables;
  int          tof_random_live_disables;

  // Sync loads: TS(load edge) = value
  longint      tof_random_load_edge [$];
  longint      tof_random_load_value[$];

  // Flight pairs against the generator, grouped by kind and by the phases of
  // the start and stop channels
  longint      tof_truth_count   [2][4];
  real         tof_truth_sum     [2][4];
  real         tof_truth_square  [2][4];
  longint      tof_truth_outliers;
  longint      tof_truth_missing;
  longint      tof_truth_total;

  // Events against the event ring's records
  longint      tof_ring_matched;
  longint      tof_ring_fields;

  // ==========================================================================
  // Draws
  // ==========================================================================
  function automatic real tof_random_real(real low, real high);
    return low + (high - low) * real'(prng_next(prng) % 100001) / 100000.0;
  endfunction

  function automatic int tof_random_classes();
    case (prng_range(prng, 0, 7))
      0:       return 0;
      1, 2, 3: return 'hF;
      default: return prng_range(prng, 1, 14);
    endcase
  endfunction

  function automatic longint tof_random_clamp(longint t0, longint span);
    if (t0 < -TOF_WINDOW_REACH) return -TOF_WINDOW_REACH;
    if (t0 + span > TOF_WINDOW_REACH) return TOF_WINDOW_REACH - span;
    return t0;
  endfunction

  // Flight pairs on a random pairing of the sixteen channels, and Poisson
  // pulses beside them, at most 1 Mcps a channel
  function automatic void tof_random_sources();
    int  order[NUM_CHANNELS];
    real rates[4]  = '{0.0, 200.0e3, 350.0e3, 500.0e3};
    real sigmas[4] = '{0.0, 0.1, 0.5, 2.0};
    real poisson[5] = '{0.0, 20.0e3, 100.0e3, 300.0e3, 500.0e3};
    for (int ch = 0; ch < NUM_CHANNELS; ch++) order[ch] = ch;
    for (int ch = NUM_CHANNELS - 1; ch > 0; ch--) begin
      int other;
      int swap;
      other        = prng_range(prng, 0, ch);
      swap         = order[ch];
      order[ch]    = order[other];
      order[other] = swap;
    end
    for (int k = 0; k < TOF_FLIGHTS; k++) begin
      tof_random_start[k] = order[2 * k];
      tof_random_stop[k]  = order[2 * k + 1];
      tof_random_kind[k]  = prng_range(prng, 0, 1);
      case (prng_range(prng, 0, 3))
        0:       tof_random_mean[k] = tof_random_real(-40.0, 40.0);
        1:       tof_random_mean[k] = tof_random_real(-1.0, 1.0);
        2:       tof_random_mean[k] = 0.25 * real'(prng_range(prng, -2, 2));
        default: tof_random_mean[k] = tof_random_real(-8.0, 8.0);
      endcase
      tof_random_sigma[k] = sigmas[prng_range(prng, 0, 3)];
      tof_random_rate[k]  = rates[prng_range(prng, 0, 3)];
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) tof_random_poisson[ch] = poisson[prng_range(prng, 0, 4)];
  endfunction

  // T of the flight pair k on its start and stop channels, in units
  function automatic longint tof_random_flight_units(int k);
    return 8 * (cm_tb.u_adc.first_edge[tof_random_stop[k]] - cm_tb.u_adc.first_edge[tof_random_start[k]])
           + longint'(16.0 * tof_random_mean[k]);
  endfunction

  // Half the slots follow a flight pair either way round, with the peak in
  // the window; the others take any channels and a window anywhere in the
  // reach
  function automatic void tof_random_slots();
    for (int s = 0; s < TOF_SLOTS; s++) begin
      int     shift;
      int     k;
      int     start;
      int     stop;
      longint span;
      longint t0;
      longint center;
      shift = prng_range(prng, 0, 7);
      span  = longint'(TOF_BINS) << shift;
      k     = prng_range(prng, 0, TOF_FLIGHTS - 1);
      if (coin() == 1 && tof_random_rate[k] > 0.0) begin
        center = tof_random_flight_units(k);
        if (coin() == 1) begin
          start  = tof_random_start[k];
          stop   = tof_random_stop[k];
        end else begin
          start  = tof_random_stop[k];
          stop   = tof_random_start[k];
          center = -center;
        end
        t0 = tof_random_clamp(center - span * longint'(prng_range(prng, 8, 120)) / 128, span);
      end else begin
        start = prng_range(prng, 0, NUM_CHANNELS - 1);
        stop  = (start + prng_range(prng, 1, NUM_CHANNELS - 1)) % NUM_CHANNELS;
        t0    = -TOF_WINDOW_REACH + longint'(prng_range(prng, 0, int'(2 * TOF_WINDOW_REACH - span)));
      end
      tof_plan_slot[s]   = tof_slot_word(start, stop, tof_random_classes(), tof_random_classes(),
                                         prng_range(prng, 0, 7) != 0);
      tof_plan_window[s] = tof_window_word(t0, shift);
    end
  endfunction

  // ==========================================================================
  // Traffic and runs
  // ==========================================================================
  task automatic tof_random_traffic(input bit on);
    for (int k = 0; k < TOF_FLIGHTS; k++) begin
      if (on) begin
        pg_flight_set(k, "start_channel", real'(tof_random_start[k]));
        pg_flight_set(k, "stop_channel", real'(tof_random_stop[k]));
        pg_flight_set(k, "kind", real'(tof_random_kind[k]));
        pg_flight_set(k, "flight_mean", tof_random_mean[k]);
        pg_flight_set(k, "flight_sigma", tof_random_sigma[k]);
      end
      pg_flight_set(k, "rate_cps", on ? tof_random_rate[k] : 0.0);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pg_set(ch, "rate_cps", on ? tof_random_poisson[ch] : 0.0);
  endtask

  // Traffic off and every pulse released
  task automatic tof_random_quiet();
    tof_random_traffic(1'b0);
    samples(latency / 2 + 400);
  endtask

  task automatic tof_random_run_start(input string label);
    tof_start_run(label);
    tof_random_running   = 1'b1;
    tof_random_log_first = tof_log.size();
    samples(80);
  endtask

  // The block must be quiet. The event ring's records of the run are checked
  // against the fine fields of its strobes once the run has stopped.
  task automatic tof_random_run_stop(input string label);
    stop_run(label, 1'b0);
    tof_random_running = 1'b0;
    tof_ring_check(label);
  endtask

  // A new L between runs, from L_min to 4,095
  task automatic tof_random_latency();
    int unsigned minimum;
    wait_calc();
    cm_tb.u_apb.read_ok(REG_LATENCY_MIN, minimum);
    latency = prng_range(prng, int'(minimum), 4095);
    cm_tb.u_apb.write(REG_LATENCY, latency);
    wait_calc();
  endtask

  // A sync load of a random 48-bit value, sampled two edges after the call
  // and taking effect four edges later
  task automatic tof_random_sync(input string label);
    longint value;
    longint load_edge;
    value = longint'(prng_next(prng)) << 32;
    value = (value | longint'(prng_next(prng))) & TOF_TS_MASK;
    cm_tb.u_apb.write(REG_SYNC_LO, int'(value[31:0]));
    cm_tb.u_apb.write(REG_SYNC_HI, int'(value >> 32));
    cycles(4);
    @(posedge cm_tb.clk);
    #(AT_HOST);
    load_edge = tb_edge + 2 + 4;
    cm_tb.pulse_sync(3);
    tof_random_load_edge.push_back(load_edge);
    tof_random_load_value.push_back(value);
    tof_random_syncs++;
    tb_note($sformatf("%s: TS loaded with 0x%012h at edge %0d", label, value, load_edge));
  endtask

  // A slot or window write refused while pairing
  task automatic tof_random_refusal(input string label);
    int s;
    s = prng_range(prng, 0, TOF_SLOTS - 1);
    if (coin() == 1) begin
      tof_write(tof_slot_addr(s), tof_slot_word(1, 2, 'hF, 'hF, 1'b1), 'hF, TOF_REFUSE, label);
    end else begin
      tof_write(tof_window_addr(s), tof_window_word(0, 0), 'hF, TOF_REFUSE, label);
    end
    tof_random_refusals++;
    tof_cause_clear();
  endtask

  // Bin reads while pairs are formed, half of them of a slot's fullest bin
  task automatic tof_random_reads(input string label, input int count);
    int unsigned value;
    for (int index = 0; index < count; index++) begin
      int s;
      int bin;
      s   = prng_range(prng, 0, TOF_SLOTS - 1);
      bin = prng_range(prng, 0, TOF_BINS - 1);
      if (coin() == 1) begin
        for (int other = 0; other < TOF_BINS; other++) begin
          if (cm_tof_bin(s, other) > cm_tof_bin(s, bin)) bin = other;
        end
      end
      tof_read(tof_bin_addr(s, bin), label, value);
      tof_random_busy_reads++;
    end
  endtask

  // ==========================================================================
  // One round
  // ==========================================================================
  // Pairing is turned on in one of three ways: before a run start, inside a
  // new run with traffic already flowing, or inside the run of the previous
  // round. It ends with traffic flowing or after the block is quiet. Between
  // its parts come sync loads, refused writes, reads and a run restart with
  // a new L.
  task automatic tof_random_round(input int round, input int edges);
    string label;
    int    mode;
    int    part_edges;
    label = $sformatf("tof_random round %0d", round);
    if (prng_range(prng, 0, 2) == 0) tof_clear(label);
    tof_random_sources();
    tof_random_slots();
    for (int s = 0; s < TOF_SLOTS; s++) tof_set_slot(s, tof_plan_slot[s], tof_plan_window[s], label);
    tof_random_flight_first = pg_flight_count();

    mode = prng_range(prng, 0, 2);
    if (mode == 0) begin
      if (tof_random_running) tof_random_run_stop(label);
      if (coin() == 1) tof_random_latency();
      tof_enable(label);
      cycles(prng_range(prng, 2, 400));
      tof_random_run_start(label);
      tof_random_traffic(1'b1);
    end else begin
      if (mode == 1 && tof_random_running) tof_random_run_stop(label);
      if (!tof_random_running) tof_random_run_start(label);
      tof_random_traffic(1'b1);
      cycles(prng_range(prng, 200, 4000));
      tof_enable(label);
      tof_random_live_enables++;
    end
    tb_note($sformatf("%s: mode %0d, L %0d, pairing from edge %0d", label, mode, latency, tof_pair_first));

    part_edges = edges / 4;
    for (int part = 0; part < 4; part++) begin
      cycles(prng_range(prng, part_edges / 2, part_edges));
      tof_random_reads(label, 3);
      case (prng_range(prng, 0, 5))
        0:       tof_random_sync(label);
        1:       tof_random_refusal(label);
        2: begin
          if (part < 3) begin
            tof_random_quiet();
            tof_random_run_stop(label);
            if (coin() == 1) tof_random_latency();
            tof_random_run_start(label);
            tof_random_traffic(1'b1);
            tof_random_restarts++;
          end
        end
        default: ;
      endcase
    end

    if (coin() == 1) begin
      tof_disable(label);
      tof_random_live_disables++;
      tof_random_quiet();
    end else begin
      tof_random_quiet();
      tof_disable(label);
    end
    tof_compare(label);
    tof_truth_round(label);
    if (prng_range(prng, 0, 2) == 0) tof_random_run_stop(label);
  endtask

  // ==========================================================================
  // Flight times against the generator
  // ==========================================================================
  // Each drawn flight pair is found among the strobes by its two pulses'
  // crossings, and c_stop - c_start is compared with the generator's flight
  // time on the two channels' sample edges. This needs neither the model nor
  // the block's own fine fields to agree with the specification's units.
  function automatic longint tof_crossing_key(int ch, longint cycle);
    return (longint'(ch) << 40) + cycle;
  endfunction

  function automatic longint tof_event_time(int index);
    return 8 * (tof_log[index].edge_k - longint'(tof_log[index].latency)) + longint'(tof_log[index].fine);
  endfunction

  function automatic int tof_find_crossing(ref int crossings[longint], input int ch, input real edge_real);
    longint first;
    first = longint'($floor(edge_real));
    for (longint cycle = first - 4; cycle <= first + 12; cycle++) begin
      if (crossings.exists(tof_crossing_key(ch, cycle))) return crossings[tof_crossing_key(ch, cycle)];
    end
    return -1;
  endfunction

  task automatic tof_truth_round(input string label);
    int  crossings[longint];
    int  matched;
    real round_sum;
    for (int index = 0; index < tof_log.size(); index++) begin
      crossings[tof_crossing_key(tof_log[index].channel, tof_event_time(index) >>> 3)] = index;
    end
    matched   = 0;
    round_sum = 0.0;
    for (int index = tof_random_flight_first; index < pg_flight_count(); index++) begin
      real    start;
      real    flight;
      int     start_channel;
      int     stop_channel;
      int     kind;
      int     first;
      int     second;
      int     group;
      real    truth;
      real    residual;
      longint start_edge;
      longint stop_edge;
      void'(pg_flight_truth(index, start, flight));
      kind       = pg_flight_route(index, start_channel, stop_channel);
      start_edge = cm_tb.u_adc.first_edge[start_channel];
      stop_edge  = cm_tb.u_adc.first_edge[stop_channel];
      first      = tof_find_crossing(crossings, start_channel, real'(start_edge) + 2.0 * start);
      second     = tof_find_crossing(crossings, stop_channel, real'(stop_edge) + 2.0 * (start + flight));
      if (first < 0 || second < 0) begin
        tof_truth_missing++;
        continue;
      end
      truth    = 8.0 * real'(stop_edge - start_edge) + 16.0 * flight;
      residual = real'(tof_event_time(second) - tof_event_time(first)) - truth;
      tof_truth_total++;
      if (residual > real'(TOF_OUTLIER) || residual < -real'(TOF_OUTLIER)) begin
        tof_truth_outliers++;
        continue;
      end
      group = 2 * int'(cm_tb.u_adc.phase[start_channel]) + int'(cm_tb.u_adc.phase[stop_channel]);
      tof_truth_count[kind][group]++;
      tof_truth_sum[kind][group] += residual;
      tof_truth_square[kind][group] += residual * residual;
      round_sum += residual;
      matched++;
    end
    tb_note($sformatf("%s: %0d flight pairs drawn, %0d found among the strobes, mean c_stop - c_start %0.2f units from the flight time",
                      label, pg_flight_count() - tof_random_flight_first, matched,
                      matched == 0 ? 0.0 : round_sum / real'(matched)));
  endtask

  // A port-age or slot-edge error shows only where the two channels take
  // different phases, so the bias is judged for each phase relation, over
  // both kinds
  task automatic tof_truth_summary(input string label, input longint minimum);
    longint inliers;
    int     judged;
    inliers = 0;
    judged  = 0;
    for (int kind = 0; kind < 2; kind++) begin
      for (int group = 0; group < 4; group++) begin
        real    mean;
        real    rms;
        longint count;
        count = tof_truth_count[kind][group];
        inliers += count;
        if (count == 0) continue;
        mean = tof_truth_sum[kind][group] / real'(count);
        rms  = tof_truth_square[kind][group] / real'(count) - mean * mean;
        rms  = rms > 0.0 ? $sqrt(rms) : 0.0;
        $display("TOF %s flight kind %0d, start phase %0d, stop phase %0d: %0d pairs, T - flight time %0.2f units mean, %0.2f rms",
                 label, kind, group / 2, group % 2, count, mean, rms);
      end
    end
    for (int relation = 0; relation < 3; relation++) begin
      real    sum;
      longint count;
      real    mean;
      sum   = 0.0;
      count = 0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int group = 0; group < 4; group++) begin
          if (group % 2 - group / 2 + 1 != relation) continue;
          sum += tof_truth_sum[kind][group];
          count += tof_truth_count[kind][group];
        end
      end
      if (count < TOF_GROUP_MINIMUM) continue;
      judged++;
      mean = sum / real'(count);
      $display("TOF %s stop phase minus start phase %0d: %0d pairs, T - flight time %0.2f units mean",
               label, relation - 1, count, mean);
      if (mean > TOF_BIAS_LIMIT || mean < -TOF_BIAS_LIMIT) begin
        tb_error($sformatf("%s: stop phase minus start phase %0d: T is %0.2f units from the generator's flight time over %0d pairs",
                           label, relation - 1, mean, count));
      end
    end
    if (judged == 0) begin
      tb_error($sformatf("%s: no phase relation has %0d flight pairs to judge the bias", label,
                         TOF_GROUP_MINIMUM));
    end
    tb_note($sformatf("%s: %0d flight pairs found, %0d beyond %0d units of their flight time, %0d not found among the strobes",
                      label, tof_truth_total, tof_truth_outliers, TOF_OUTLIER, tof_truth_missing));
    if (inliers < minimum) begin
      tb_error($sformatf("%s: only %0d flight pairs compared with the generator, %0d needed", label,
                         inliers, minimum));
    end
    if (tof_truth_outliers * 10 > tof_truth_total) begin
      tb_error($sformatf("%s: %0d of %0d flight pairs beyond %0d units of their flight time", label,
                         tof_truth_outliers, tof_truth_total, TOF_OUTLIER));
    end
  endtask

  // ==========================================================================
  // Fine fields against the event ring
  // ==========================================================================
  // TS at an edge from the sync loads made by the test
  function automatic longint tof_ts_at(longint edge_k);
    for (int index = tof_random_load_edge.size() - 1; index >= 0; index--) begin
      if (tof_random_load_edge[index] <= edge_k) begin
        return (tof_random_load_value[index] + edge_k - tof_random_load_edge[index]) & TOF_TS_MASK;
      end
    end
    return edge_k & TOF_TS_MASK;
  endfunction

  // Each strobe of the run has a record of its channel and stamp whose time
  // base is TS(n_t) + 2 o, so its fine field must be 16 o + q of that record
  task automatic tof_ring_check(input string label);
    int     records[longint][$];
    longint wrong;
    longint missing;
    longint checked;
    foreach (cm_tb.u_ring.kept[index]) begin
      logic [63:0] word0;
      word0 = cm_tb.u_ring.kept[index][0];
      records[(longint'(word0[3:0]) << 16) + longint'(word0[60:48])].push_back(index);
    end
    wrong   = 0;
    missing = 0;
    checked = 0;
    for (int index = tof_random_log_first; index < tof_log.size(); index++) begin
      longint trigger;
      longint key;
      longint base_offset;
      int     found;
      trigger = tof_log[index].edge_k - longint'(tof_log[index].latency);
      key     = (longint'(tof_log[index].channel) << 16) + (trigger & 8191);
      found   = 0;
      if (records.exists(key)) begin
        for (int candidate = 0; candidate < records[key].size(); candidate++) begin
          logic [63:0] word1;
          int          fine;
          word1       = cm_tb.u_ring.kept[records[key][candidate]][1];
          base_offset = (longint'(word1[51:4]) - tof_ts_at(trigger)) & TOF_TS_MASK;
          if (base_offset >= (longint'(1) << 47)) base_offset -= longint'(1) << 48;
          if (base_offset < -32 || base_offset > 28) continue;
          found = 1;
          fine  = int'(8 * base_offset) + int'(word1[3:0]);
          if (base_offset % 2 != 0 || fine != tof_log[index].fine) begin
            wrong++;
            if (wrong <= 10) begin
              tb_error($sformatf("%s: channel %0d strobe at edge %0d: fine field %0d, record time base TS(n_t) %s%0d and q %0d give %0d",
                                 label, tof_log[index].channel, tof_log[index].edge_k, tof_log[index].fine,
                                 base_offset < 0 ? "- " : "+ ", base_offset < 0 ? -base_offset : base_offset,
                                 word1[3:0], fine));
            end
          end
          break;
        end
      end
      if (found == 0) begin
        missing++;
        if (missing <= 10) begin
          tb_error($sformatf("%s: no ring record for the strobe on channel %0d at edge %0d (trigger %0d)",
                             label, tof_log[index].channel, tof_log[index].edge_k, trigger));
        end
      end
      checked++;
    end
    tof_ring_fields  += checked;
    tof_ring_matched += checked - missing;
    tb_note($sformatf("%s: %0d fine fields against %0d ring records, %0d differ, %0d without a record",
                      label, checked, cm_tb.u_ring.kept.size(), wrong, missing));
    tof_random_log_first = tof_log.size();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic tof_random();
    int    rounds;
    int    edges;
    string label;
    label = "tof_random";
    if (!$value$plusargs("tof_rounds=%d", rounds)) rounds = 8;
    if (!$value$plusargs("tof_edges=%d", edges)) edges = 24000;
    tof_active  = 1'b1;
    tof_logging = 1'b1;
    cm_tb.u_ring.keep = 1'b1;
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    pg_flight_set(-1, "amp_min", 800.0);
    enable_channels('1);
    tof_block_begin("model_trained.apb", "", 16'(prng_next(prng)), 10000, 1'b0);
    tof_random_running   = 1'b1;
    tof_random_log_first = 0;
    tb_note($sformatf("%s: %0d rounds of about %0d edges, channel phases 0x%04h", label, rounds, edges,
                      cm_tb.u_adc.phase));

    for (int round = 0; round < rounds; round++) tof_random_round(round, edges);
    if (tof_random_running) tof_random_run_stop(label);
    host_stop();

    tof_truth_summary(label, longint'(rounds) * longint'(edges) / TOF_TRUTH_EDGES);
    tb_note($sformatf("%s: %0d sync loads, %0d run restarts while pairing, %0d enables and %0d disables with traffic flowing, %0d refused writes and %0d bin reads while pairing, %0d of %0d fine fields matched to ring records",
                      label, tof_random_syncs, tof_random_restarts, tof_random_live_enables, tof_random_live_disables,
                      tof_random_refusals, tof_random_busy_reads, tof_ring_matched, tof_ring_fields));
    if (tof_ring_fields == 0) tb_error($sformatf("%s: no fine field compared with the ring", label));
    cm_tb.u_ring.keep = 1'b0;
    tof_logging       = 1'b0;
  endtask
