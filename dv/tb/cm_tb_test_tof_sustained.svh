// ============================================================================
// cm_tb_test_tof_sustained.svh : sustained time-of-flight rate
// ============================================================================

  // ==========================================================================
  // Sustained rate with flight pairs
  // ==========================================================================
  // Sixteen channels of 1 Mcps on the trained model. Channels 0 to 7 take
  // 700 kcps of flight pairs, one flight pair for each of slots 0 to 3, and
  // 300 kcps of Poisson pulses of their own; slots 4 to 7 pair the Poisson
  // pulses of channels 8 to 15. Every record goes to the event ring, and the
  // testbench bins the records' CFD times itself.
  localparam int TOF_FLIGHT_SLOTS = 4;

  real tof_flight_mean [TOF_FLIGHT_SLOTS] = '{12.0, 5.5, -3.0, 30.0};
  int  tof_flight_kind [TOF_FLIGHT_SLOTS] = '{0, 1, 0, 1};
  real tof_flight_sigma = 0.2;
  real tof_flight_rate  = 700.0e3;

  // Events from the ring's records: c = 8 x time base + q, released at the
  // trigger's port edge plus L. TS counts edges, as no sync load is made.
  function automatic void tof_events_from_ring();
    tof_events.delete();
    foreach (cm_tb.u_ring.kept[index]) begin
      logic [63:0] word0;
      logic [63:0] word1;
      longint      base;
      longint      offset;
      tof_event_t  item;
      int          place;
      word0  = cm_tb.u_ring.kept[index][0];
      word1  = cm_tb.u_ring.kept[index][1];
      base   = longint'(word1[51:4]);
      offset = (base - longint'(word0[60:48])) & 8191;
      if (offset >= 4096) offset -= 8192;
      item.edge_k   = base - offset + longint'(latency);
      item.channel  = int'(word0[3:0]);
      item.class_id = int'(word0[5:4]);
      item.time_c   = 8 * base + longint'(word1[3:0]);
      place = tof_events.size();
      while (place > 0 && tof_events[place-1].edge_k > item.edge_k) place--;
      tof_events.insert(place, item);
    end
  endfunction

  // Centroid and width of the peak of one slot, background taken from the
  // bins far from it
  task automatic tof_peak(input int s, input real truth, input string label);
    longint t0;
    longint width;
    int     top;
    real    floor_sum;
    int     floor_bins;
    real    floor_level;
    real    weight;
    real    first;
    real    second;
    real    centroid;
    real    spread;
    t0    = longint'($signed(tof_window_reg[s][15:0]));
    width = longint'(1) << tof_window_reg[s][18:16];
    top   = 0;
    for (int bin = 1; bin < TOF_BINS; bin++) if (tof_last[s][bin] > tof_last[s][top]) top = bin;
    floor_sum  = 0.0;
    floor_bins = 0;
    for (int bin = 0; bin < TOF_BINS; bin++) begin
      if (bin < top - 24 || bin > top + 24) begin
        floor_sum += real'(tof_last[s][bin]);
        floor_bins++;
      end
    end
    floor_level = floor_bins == 0 ? 0.0 : floor_sum / real'(floor_bins);
    weight = 0.0;
    first  = 0.0;
    second = 0.0;
    for (int bin = top - 8; bin <= top + 8; bin++) begin
      real center;
      real net;
      if (bin < 0 || bin >= TOF_BINS) continue;
      center = real'(t0) + (real'(bin) + 0.5) * real'(width);
      net    = real'(tof_last[s][bin]) - floor_level;
      weight += net;
      first  += net * center;
      second += net * center * center;
    end
    centroid = weight > 0.0 ? first / weight : 0.0;
    spread   = weight > 0.0 ? second / weight - centroid * centroid : 0.0;
    spread   = spread > 0.0 ? $sqrt(spread) : 0.0;
    $display("TOF %s slot %0d peak: %0.1f pairs over a floor of %0.2f a bin, centroid %0.2f units (%0.3f cycles), width %0.2f units rms; flight time %0.2f units (%0.3f cycles), difference %0.2f cycles",
             label, s, weight, floor_level, centroid, centroid / 8.0, spread, truth, truth / 8.0,
             (centroid - truth) / 8.0);
    if (weight < 5.0) tb_error($sformatf("%s: slot %0d peak holds %0.1f pairs", label, s, weight));
    if (centroid - truth > 4.0 || truth - centroid > 4.0) begin
      tb_error($sformatf("%s: slot %0d centroid %0.2f units, %0.2f cycles from the flight time %0.2f units",
                         label, s, centroid, (centroid - truth) / 8.0, truth));
    end
  endtask

  task automatic tof_sustained(input int microseconds);
    real    start;
    real    flight;
    real    sums[TOF_FLIGHT_SLOTS];
    int     drawn[TOF_FLIGHT_SLOTS];
    int     starts;
    int     stops;
    string  label;
    label = "tof_sustained";
    tof_active = 1'b1;
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    enable_channels('1);
    tof_collect = 1'b0;
    cm_tb.u_ring.keep = 1'b1;
    for (int s = 0; s < TOF_SLOTS; s++) begin
      if (s < TOF_FLIGHT_SLOTS) begin
        // Slot 0 takes the reset masks, gamma starts and neutron stops; the
        // others take both classes but pile-up and saturated
        tof_plan_slot[s] = tof_slot_word(2 * s, 2 * s + 1, s == 0 ? 1 : 3, s == 0 ? 2 : 3, 1'b1);
        tof_plan_window[s] = tof_window_word(longint'(tof_flight_mean[s] * 16.0) - 256, 2);
      end else begin
        tof_plan_slot[s]   = tof_slot_word(2 * s, 2 * s + 1, 'hF, 'hF, 1'b1);
        tof_plan_window[s] = tof_window_word(-2048, 5);
      end
    end
    tof_phase_begin(label);
    tof_block_begin("model_trained.apb", "", 16'(prng_next(prng)), 10000, 1'b0);
    for (int k = 0; k < TOF_FLIGHT_SLOTS; k++) begin
      pg_flight_set(k, "kind", real'(tof_flight_kind[k]));
      pg_flight_set(k, "flight_mean", tof_flight_mean[k]);
      pg_flight_set(k, "flight_sigma", tof_flight_sigma);
      pg_flight_set(k, "amp_min", 800.0);
      pg_flight_set(k, "rate_cps", tof_flight_rate);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pg_set(ch, "rate_cps", ch < 8 ? 1.0e6 - tof_flight_rate : 1.0e6);
    cycles(int'(longint'(microseconds) * 53333 / 100));
    pg_set(-1, "rate_cps", 0.0);
    pg_flight_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 400);
    host_stop();
    stop_run(label, 1'b0);
    tof_events_from_ring();
    tb_note($sformatf("%s: %0d records from the event ring", label, tof_events.size()));
    tof_disable(label);
    tof_compare(label);
    cm_tb.u_ring.keep = 1'b0;
    tof_collect       = 1'b1;

    // Flight pairs drawn, and their mean flight time in units
    foreach (sums[k]) begin
      sums[k]  = 0.0;
      drawn[k] = 0;
    end
    for (int index = 0; index < pg_flight_count(); index++) begin
      int k;
      k = pg_flight_truth(index, start, flight);
      if (k >= 0 && k < TOF_FLIGHT_SLOTS) begin
        void'(pg_flight_route(index, starts, stops));
        sums[k] += flight;
        drawn[k]++;
      end
    end
    // The expected T is the flight time on the two channels' sample edges,
    // which lie one edge apart where the channels take different phases
    for (int k = 0; k < TOF_FLIGHT_SLOTS; k++) begin
      $display("TOF %s flight pair %0d: kind %0d, %0d pairs drawn, mean %0.3f samples (%0.3f set), %0d pairs in slot %0d's window",
               label, k, tof_flight_kind[k], drawn[k], drawn[k] == 0 ? 0.0 : sums[k] / real'(drawn[k]),
               tof_flight_mean[k], tof_own_count[k], k);
      tof_peak(k, 16.0 * tof_flight_mean[k] + 8.0 * real'(cm_tb.u_adc.first_edge[2 * k + 1]
                                                         - cm_tb.u_adc.first_edge[2 * k]), label);
    end
  endtask
