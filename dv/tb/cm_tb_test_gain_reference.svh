// ============================================================================
// cm_tb_test_gain_reference.svh : testbench loop replayed over a run's records
// ============================================================================

  // ==========================================================================
  // Reference loop
  // ==========================================================================
  // The loop of the specification, run by the testbench over the model's
  // records of the last run from the G and A read before its traffic. A
  // record's decision edge is its issue edge plus T - 1 + 28. The energy of
  // every record must be that of the gain in effect G_2 edges before its
  // holding edge, and every read must return the G and A after the
  // decisions its lags take in.
  localparam longint LOOP_ENGINE_DEPTH = 28;

  // G (which 0) or A (which 1) after every decision with t_d up to `last`
  function automatic int loop_reference_at(int ch, int which, longint last);
    for (int index = loop_reference_decide[ch].size() - 1; index >= 0; index--) begin
      if (loop_reference_decide[ch][index] <= last) begin
        return which == 0 ? loop_reference_gain[ch][index] : loop_reference_accum[ch][index];
      end
    end
    return loop_reference_first[ch][which];
  endfunction

  // One decision of the loop; returns 1 when it sets the limit flag
  function automatic bit loop_reference_decision(int ch, int energy, ref int gain, ref int accum);
    int sum;
    int lower;
    int upper;
    bit limit;
    limit = 1'b0;
    if (energy >= loop_edge_energy - loop_half_width && energy < loop_edge_energy) begin
      sum = accum + loop_low_weight;
    end else if (energy >= loop_edge_energy && energy < loop_edge_energy + loop_half_width) begin
      sum = accum - loop_high_weight;
    end else begin
      return 1'b0;
    end
    lower = loop_base[ch] - loop_limit > 0 ? loop_base[ch] - loop_limit : 0;
    upper = loop_base[ch] + loop_limit < 65535 ? loop_base[ch] + loop_limit : 65535;
    accum = sum;
    if (sum >= loop_threshold) begin
      accum = sum - loop_threshold;
      if (gain < upper) begin
        limit = gain + loop_step > upper;
        gain  = limit ? upper : gain + loop_step;
      end else begin
        limit = 1'b1;
      end
    end else if (sum <= -loop_threshold) begin
      accum = sum + loop_threshold;
      if (gain > lower) begin
        limit = gain - loop_step < lower;
        gain  = limit ? lower : gain - loop_step;
      end else begin
        limit = 1'b1;
      end
    end
    return limit;
  endfunction

  // Counted decisions of a channel shortly before a read that disagrees
  function automatic void loop_print_decisions(int ch, longint done);
    foreach (loop_reference_decide[ch][index]) begin
      if (loop_reference_decide[ch][index] > done - 12 && loop_reference_decide[ch][index] <= done) begin
        $display("    decision at t_d = x - %0d gives G %0d and A %0d",
                 done - loop_reference_decide[ch][index], loop_reference_gain[ch][index],
                 loop_reference_accum[ch][index]);
      end
    end
  endfunction

  task automatic loop_reference(input string label);
    longint energies_checked;
    longint reads_checked;
    energies_checked = 0;
    reads_checked    = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      loop_reference_decide[ch].delete();
      loop_reference_gain[ch].delete();
      loop_reference_accum[ch].delete();
      loop_reference_first[ch][0] = loop_track_gain[ch];
      loop_reference_first[ch][1] = loop_track_accum[ch];
    end

    // Records in decision order of each channel
    foreach (cm_tb.u_ring.records[index]) begin
      int unsigned ch;
      longint      decide;
      longint      long_sum;
      longint      energy;
      longint      expected;
      int          gain;
      int          accum;
      ch       = cm_tb.u_ring.entry_channel(cm_tb.u_ring.records[index].entry);
      decide   = cm_tb.u_ring.records[index].edge_issue + longint'(tree_count) - 1 + LOOP_ENGINE_DEPTH;
      long_sum = longint'($signed(cm_tb.u_ring.records[index].entry[2][41:21]));
      energy   = longint'($signed(cm_tb.u_ring.records[index].entry[4][20:0]));
      gain     = loop_reference_at(ch, 0, cm_tb.u_ring.records[index].edge_hold - LOOP_LOAD_LEAD
                                          - LOOP_UPDATE_LAG);
      expected = (long_sum * longint'(gain)) >>> LOOP_ENERGY_SHIFT;
      if (expected > (longint'(1) << 20) - 1) expected = (longint'(1) << 20) - 1;
      if (expected < -(longint'(1) << 20)) expected = -(longint'(1) << 20);
      if (energy != expected) begin
        tb_error($sformatf("%s: channel %0d record held at edge %0d with long %0d has energy %0d, %0d at the G %0d in effect at t_h - %0d",
                           label, ch, cm_tb.u_ring.records[index].edge_hold, long_sum, energy,
                           expected, gain, LOOP_LOAD_LEAD));
      end
      energies_checked++;
      if (loop_reference_decide[ch].size() > 0 && decide <= loop_reference_decide[ch][$]) begin
        tb_error($sformatf("%s: channel %0d decisions out of order at edge %0d", label, ch, decide));
      end
      if (!loop_tracked[ch] || cm_tb.u_ring.entry_class(cm_tb.u_ring.records[index].entry) != int'(CLASS_GAMMA)) begin
        continue;
      end
      gain  = loop_reference_at(ch, 0, decide);
      accum = loop_reference_at(ch, 1, decide);
      if (loop_reference_decision(ch, int'(energy), gain, accum) && !loop_reference_limits[ch]) begin
        loop_reference_limits[ch]  = 1'b1;
        loop_reference_flagged[ch] = decide;
      end
      loop_reference_decide[ch].push_back(decide);
      loop_reference_gain[ch].push_back(gain);
      loop_reference_accum[ch].push_back(accum);
    end

    // Every read of the run
    foreach (loop_track_read[index]) begin
      int ch;
      int gain;
      int accum;
      ch    = index % NUM_CHANNELS;
      gain  = loop_reference_at(ch, 0, loop_track_read[index] - LOOP_READ_GAIN_LAG);
      accum = loop_reference_at(ch, 1, loop_track_read[index] - LOOP_READ_ACCUM_LAG);
      if (loop_track_gain[index] != gain || loop_track_accum[index] != accum) begin
        tb_error($sformatf("%s: channel %0d read at edge %0d gives G %0d and A %0d, the reference loop G %0d and A %0d",
                           label, ch, loop_track_read[index], loop_track_gain[index],
                           loop_track_accum[index], gain, accum));
        loop_print_decisions(ch, loop_track_read[index]);
      end
      reads_checked++;
    end

    foreach (loop_burst_read[index]) begin
      int ch;
      int gain;
      int accum;
      ch    = loop_burst_channel[index];
      gain  = loop_reference_at(ch, 0, loop_burst_read[index] - LOOP_READ_GAIN_LAG);
      accum = loop_reference_at(ch, 1, loop_burst_read[index] - LOOP_READ_ACCUM_LAG);
      if (loop_burst_gain[index] != gain || loop_burst_accum[index] != accum) begin
        tb_error($sformatf("%s: channel %0d read at edge %0d gives G %0d and A %0d, the reference loop G %0d and A %0d",
                           label, ch, loop_burst_read[index], loop_burst_gain[index],
                           loop_burst_accum[index], gain, accum));
        loop_print_decisions(ch, loop_burst_read[index]);
      end
      reads_checked++;
    end

    // Sticky flags of every GAIN_LIMIT read
    foreach (loop_limit_read[index]) begin
      bit [15:0] expected;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        expected[ch] = loop_reference_flagged[ch] >= 0
                       && loop_reference_flagged[ch] <= loop_limit_read[index] - LOOP_READ_LIMIT_LAG;
      end
      if (loop_limit_value[index][15:0] != expected) begin
        tb_error($sformatf("%s: GAIN_LIMIT read at edge %0d gives 0x%04h, the reference loop 0x%04h",
                           label, loop_limit_read[index], loop_limit_value[index], expected));
      end
      reads_checked++;
    end
    tb_note($sformatf("%s: reference loop over %0d records, %0d energies and %0d GAIN_LIVE and GAIN_LIMIT reads equal",
                      label, cm_tb.u_ring.records.size(), energies_checked, reads_checked));
  endtask

  // At idle GAIN_LIMIT holds the flags of every step cut short or stopped
  // since the settings were written, and IRQ_STATUS the cause with them
  task automatic loop_check_limits(input string label);
    int unsigned limits;
    int unsigned causes;
    cm_tb.u_apb.read_ok(LOOP_LIMIT, limits);
    cm_tb.u_apb.read_ok(REG_IRQ_STATUS, causes);
    if (limits[15:0] != loop_reference_limits || causes[LOOP_IRQ_LIMIT] != (loop_reference_limits != 0)) begin
      tb_error($sformatf("%s: GAIN_LIMIT 0x%04h and cause %0d, the reference loop's flags 0x%04h",
                         label, limits, causes[LOOP_IRQ_LIMIT], loop_reference_limits));
    end
    tb_note($sformatf("%s: GAIN_LIMIT 0x%04h", label, limits));
  endtask
