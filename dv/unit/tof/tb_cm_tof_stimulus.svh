// ============================================================================
// tb_cm_tof_stimulus.svh : strobe drivers, scripts and noise writes
// ============================================================================

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic int between(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Fine fields at the ends of their range a third of the time
  function automatic int random_fine();
    case ($urandom_range(
        5
    ))
      0:       return fine_low;
      1:       return fine_high;
      default: return between(fine_low, fine_high);
    endcase
  endfunction

  // The tick that applies an entry: a strobe one edge early, a run start at
  // its completion edge. Run starts go first within a tick.
  function automatic longint script_tick(input script_t entry);
    return (entry.kind == SCRIPT_RUN) ? entry.at : entry.at - 1;
  endfunction

  function automatic longint script_key(input script_t entry);
    return 2 * script_tick(entry) + ((entry.kind == SCRIPT_RUN) ? 0 : 1);
  endfunction

  function automatic void script_add(input longint at, input int kind, input int channel,
                                     input int class_id, input int fine_field);
    script_t entry;
    int      index;
    entry.at       = at;
    entry.kind     = kind;
    entry.channel  = channel;
    entry.class_id = class_id;
    entry.fine     = fine_field;
    index          = script.size();
    while (index > 0 && script_key(
        script[index-1]
    ) > script_key(
        entry
    )) begin
      index--;
    end
    script.insert(index, entry);
  endfunction

  function automatic void script_strobe(input longint at, input int channel, input int class_id,
                                        input int fine_field);
    script_add(at, SCRIPT_STROBE, channel, class_id, fine_field);
  endfunction

  function automatic void script_run(input longint at);
    script_add(at, SCRIPT_RUN, 0, 0, 0);
  endfunction

  function automatic void put_ports();
    for (int c = 0; c < int'(NUM_CHAN); c++) begin
      neutron[c]   = strobe_class[c] == int'(CLASS_NEUTRON);
      gamma[c]     = strobe_class[c] == int'(CLASS_GAMMA);
      pileup[c]    = strobe_class[c] == int'(CLASS_PILEUP);
      saturated[c] = strobe_class[c] == int'(CLASS_SATURATED);
      if (strobe_class[c] >= 0) begin
        fine[c] = FINE_W'(strobe_fine[c]);
      end else if (fine_unknown && $urandom_range(1) == 0) begin
        fine[c] = 'x;
      end else begin
        fine[c] = FINE_W'($urandom());
      end
    end
  endfunction

  function automatic void quiet_strobes();
    for (int c = 0; c < int'(NUM_CHAN); c++) begin
      strobe_class[c] = -1;
      strobe_fine[c]  = 0;
    end
    put_ports();
  endfunction

  function automatic void place(input int channel, input int class_id, input int fine_field,
                                input longint at_edge);
    strobe_class[channel] = class_id;
    strobe_fine[channel]  = fine_field;
    last_strobe[channel]  = at_edge;
  endfunction

  function automatic void drive_strobes(input longint at_edge);
    int order  [NUM_CHAN];
    int other;
    int swap;
    int placed;
    for (int c = 0; c < int'(NUM_CHAN); c++) begin
      strobe_class[c] = -1;
      strobe_fine[c]  = 0;
    end
    case (strobe_mode)
      RANDOM: begin
        for (int c = 0; c < int'(NUM_CHAN); c++) begin
          if ($urandom_range(255) < strobe_level) begin
            place(c, $urandom_range(NUM_CLASSES - 1), random_fine(), at_edge);
          end
        end
      end
      LEGAL: begin
        for (int c = 0; c < int'(NUM_CHAN); c++) begin
          if (at_edge - last_strobe[c] >= strobe_spacing && $urandom_range(
                  255
              ) < strobe_level) begin
            place(c, $urandom_range(NUM_CLASSES - 1), random_fine(), at_edge);
          end
        end
      end
      FIXED: begin
        for (int c = 0; c < int'(NUM_CHAN); c++) begin
          order[c] = c;
        end
        for (int c = int'(NUM_CHAN) - 1; c > 0; c--) begin
          other        = $urandom_range(c);
          swap         = order[c];
          order[c]     = order[other];
          order[other] = swap;
        end
        placed = 0;
        foreach (order[i]) begin
          if (placed < strobe_level) begin
            place(order[i], $urandom_range(NUM_CLASSES - 1), random_fine(), at_edge);
            placed++;
          end
        end
      end
      default: ;
    endcase

    // Scripted strobes replace the random ones of their channel
    while (script.size() > 0 && script[0].kind == SCRIPT_STROBE && script[0].at == at_edge) begin
      place(script[0].channel, script[0].class_id, script[0].fine, at_edge);
      void'(script.pop_front());
    end
    check(script.size() == 0 || script_tick(script[0]) >= at_edge, $sformatf(
          "script entry for edge %0d missed", script[0].at));
    put_ports();
  endfunction

  // A write refused while busy, of a register that the unit must never see
  // change, or an ENABLE = 1 that changes nothing while pairing
  function automatic void noise_write();
    int            slot;
    tof_slot_cfg_t value;
    int            pick;
    slot  = $urandom_range(SLOTS - 1);
    value = cfg.slot[slot];
    pick  = $urandom_range(3);
    case (pick)
      0: begin
        value.stop_channel = value.stop_channel + 1'b1;
        if (value.stop_channel == value.start_channel) begin
          value.stop_channel = value.stop_channel + 1'b1;
        end
        void'(host_write(REG_SLOT + 8 * slot, slot_word(value), 'hF));
      end
      1: begin
        value.window_start = value.window_start - 16'sd1;
        void'(host_write(REG_WINDOW + 8 * slot, window_word(value), 'hF));
      end
      2: void'(host_write(REG_CTRL, {30'd0, 1'b1, cfg.enable}, 'hF));
      default: void'(host_write(REG_CTRL, {31'd0, cfg.enable}, 'hF));
    endcase
    noise_writes++;
  endfunction
