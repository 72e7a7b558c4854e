// ============================================================================
// cm_tb_wave.sv : waveform ring reader and capture scoreboard
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_wave
  import cm_pkg::*;
  import cm_tb_pkg::*;
();

  import "DPI-C" function int cm_model_next_wave(output int unsigned words[132], output int count);
  import "DPI-C" function int unsigned cm_model_wave_count(input int which);
  import "DPI-C" function void cm_model_ring_draining(input int ring, input int draining);
  import "DPI-C" function void cm_model_wave_times(output longint decide, output longint gate);
  import "DPI-C" function int cm_model_wave_seen(
      input int channel, input int seq, input longint first_beat, input longint last_beat,
      input longint last_response, input int failed);
  import "DPI-C" function void cm_model_wave_written(input int index, input int unsigned offset);
  import "DPI-C" function void cm_model_wave_judge(input longint edge_k);
  import "DPI-C" function int unsigned cm_model_wave_fate(input int index);
  import "DPI-C" function void cm_model_wave_drops(
      output int unsigned fabric_low, output int unsigned fabric_high,
      output int unsigned ring_low, output int unsigned ring_high);

  // Fate bits of the model: bit 0 written, bits 5:1 the drops
  localparam int          FATES      = 6;
  localparam int unsigned FATE_DROPS = 'h3E;

  localparam int WORDS_MAX = WAVE_HEADER_WORDS + WAVE_SAMPLE_WORDS_MAX;

  typedef struct {
    int          count;
    int unsigned offset;
    logic [63:0] word[WORDS_MAX];
  } entry_t;

  // Fate of one model entry in the last check
  typedef struct {
    int unsigned channel;
    int unsigned seq;
    longint      decide;
    longint      gate;
    bit          written;
    bit          in_ring;
    longint      first_beat;
    int unsigned fate;
  } outcome_t;

  int unsigned base;
  int unsigned size;
  int unsigned read_ptr;
  entry_t      entries[$];

  // Every entry read from the ring since begin_run, kept while keep is set
  bit          keep;
  entry_t      kept[$];

  // Results of the last check
  int unsigned model_entries;
  int unsigned matched;
  int unsigned missing;
  int unsigned fab_drops;
  int unsigned ring_drops;
  int unsigned fabric_low;
  int unsigned fabric_high;
  int unsigned ring_low;
  int unsigned ring_high;
  int unsigned drops_by_fate[FATES];
  int unsigned drops_open;
  int unsigned written_open;
  longint      bytes_matched;
  longint      samples_matched;
  longint      saturated_matched;
  longint      repeated_matched;
  outcome_t    outcomes[$];
  longint      wait_max;
  string       wait_max_entry;

  // Totals over every check of the test
  longint      total_entries;
  longint      total_matched;
  longint      total_missing;
  longint      total_bytes;

  function automatic int unsigned entry_channel(entry_t entry);
    return int'(entry.word[0][3:0]);
  endfunction

  function automatic int unsigned entry_seq(entry_t entry);
    return int'(entry.word[0][23:8]);
  endfunction

  function automatic int unsigned entry_length(entry_t entry);
    return int'(entry.word[0][56:48]);
  endfunction

  function automatic bit same(entry_t seen, entry_t expected);
    if (seen.count != expected.count) return 1'b0;
    for (int word = 0; word < WORDS_MAX; word++) begin
      if (seen.word[word] !== expected.word[word]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string describe(entry_t entry);
    return $sformatf("ch %0d class %0d bank %0d model class %0d seq %0d score %0d N %0d time 0x%012h.%0d flags 0x%03h",
                     entry.word[0][3:0], entry.word[0][5:4], entry.word[0][6], entry.word[0][62:61],
                     entry.word[0][23:8],
                     $signed(entry.word[0][47:24]), entry.word[0][56:48], entry.word[1][51:4],
                     entry.word[1][3:0], entry.word[1][60:52]);
  endfunction

  function automatic int unsigned model_count(int which);
    return cm_model_wave_count(which);
  endfunction

  function automatic void model_draining(int ring, bit draining);
    cm_model_ring_draining(ring, int'(draining));
  endfunction

  // ==========================================================================
  // Ring set-up and host reads
  // ==========================================================================
  task automatic configure(input int unsigned ring_base, input int unsigned ring_size);
    base     = ring_base;
    size     = ring_size;
    read_ptr = 0;
    cm_tb.u_axi.ring_base[1] = ring_base;
    cm_tb.u_axi.ring_size[1] = ring_size;
    cm_tb.u_axi.forget(ring_base, ring_size);
    cm_tb.u_axi.expect_entry(1, ring_base);
    cm_tb.u_apb.write(RING_WAVE + RING_BASE, ring_base);
    cm_tb.u_apb.write(RING_WAVE + RING_SIZE, ring_size);
    cm_tb.u_apb.write(RING_WAVE + RING_RPTR, 0);
    cm_tb.u_apb.write(RING_WAVE + RING_CTRL, 1);
  endtask

  // The block restarts at the read pointer, so every unread word is free
  task automatic restart();
    cm_tb.u_axi.forget(base, size);
    cm_tb.u_axi.expect_entry(1, base + read_ptr);
    cm_tb.u_apb.write(RING_WAVE + RING_CTRL, 1);
  endtask

  task automatic begin_run();
    cm_tb.u_apb.write(REG_FAB_DROP_WAVE, 0);
    cm_tb.u_apb.write(RING_WAVE + RING_DROPS, 0);
    entries.delete();
    kept.delete();
  endtask

  task automatic consume_body();
    int unsigned write_ptr;
    int unsigned used;
    int unsigned start_ptr;
    cm_tb.u_apb.read_ok(RING_WAVE + RING_WPTR, write_ptr);
    if (size == 0) begin
      if (write_ptr != 0) tb_error($sformatf("waveform RING_WPTR 0x%0h of a ring never set up", write_ptr));
      return;
    end
    if (write_ptr >= size || write_ptr % 8 != 0) begin
      tb_error($sformatf("waveform RING_WPTR 0x%0h outside a ring of 0x%0h bytes", write_ptr, size));
      return;
    end
    used      = (write_ptr + size - read_ptr) % size;
    start_ptr = read_ptr;
    while (used > 0) begin
      entry_t      entry;
      int unsigned length;
      int unsigned bytes;
      bit          broken;
      broken = 1'b0;
      entry.offset  = read_ptr;
      entry.word[0] = read_word(read_ptr, broken);
      length = entry_length(entry);
      entry.count = WAVE_HEADER_WORDS + (int'(length) + 3) / 4;
      bytes = 8 * entry.count;
      if (broken || length == 0 || length > CAPTURE_MAX) begin
        tb_error($sformatf("waveform ring header at 0x%0h gives N = %0d", read_ptr, length));
        broken = 1'b1;
      end else if (bytes > used) begin
        tb_error($sformatf("waveform ring holds %0d bytes at 0x%0h, less than its %0d-byte entry",
                           used, read_ptr, bytes));
        broken = 1'b1;
      end
      if (broken) begin
        // No later header can be found, so the rest is handed back unread
        read_ptr = write_ptr;
        break;
      end
      for (int word = 1; word < entry.count; word++) begin
        entry.word[word] = read_word((read_ptr + 8 * word) % size, broken);
      end
      for (int word = entry.count; word < WORDS_MAX; word++) entry.word[word] = '0;
      entries.push_back(entry);
      if (keep) kept.push_back(entry);
      read_ptr = (read_ptr + bytes) % size;
      used -= bytes;
    end
    cm_tb.u_apb.write(RING_WAVE + RING_RPTR, read_ptr);
    for (int unsigned offset = start_ptr; offset != read_ptr; offset = (offset + 8) % size) begin
      cm_tb.u_axi.forget(base + offset, 8);
    end
  endtask

  function automatic string fate_text(int unsigned fate);
    string names[FATES] = '{"written", "queue full", "at the head", "ring space", "ring stopped",
                            "ring disabled"};
    string text;
    text = "";
    for (int index = 0; index < FATES; index++) begin
      if (fate[index]) text = {text, text == "" ? "" : " or ", names[index]};
    end
    return text == "" ? "none" : text;
  endfunction

  function automatic logic [63:0] read_word(input int unsigned offset, inout bit broken);
    int unsigned addr;
    addr = base + offset;
    if (!tb_memory.exists(addr >> 3)) begin
      tb_error($sformatf("waveform ring word at 0x%08h was never written", addr));
      broken = 1'b1;
      return 'x;
    end
    return tb_memory[addr>>3];
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  task automatic check_body(input string label, input bit drops_allowed);
    int unsigned words[132];
    int          count;
    entry_t      expected[$];
    int          next;

    consume_body();
    outcomes.delete();
    while (cm_model_next_wave(words, count) != 0) begin
      entry_t   entry;
      outcome_t outcome;
      entry.count = count;
      for (int word = 0; word < WORDS_MAX; word++) entry.word[word] = {words[2*word+1], words[2*word]};
      expected.push_back(entry);
      cm_model_wave_times(outcome.decide, outcome.gate);
      outcome.channel    = entry_channel(entry);
      outcome.seq        = entry_seq(entry);
      outcome.written    = 1'b0;
      outcome.in_ring    = 1'b0;
      outcome.first_beat = -1;
      outcome.fate       = 0;
      outcomes.push_back(outcome);
    end
    model_entries = expected.size();

    cm_tb.u_apb.read_ok(REG_FAB_DROP_WAVE, fab_drops);
    cm_tb.u_apb.read_ok(RING_WAVE + RING_DROPS, ring_drops);

    // Entries of one channel keep their order, so each ring entry matches the
    // next model entry of its channel and sequence number
    matched         = 0;
    missing         = 0;
    bytes_matched   = 0;
    samples_matched = 0;
    saturated_matched = 0;
    repeated_matched  = 0;
    next            = 0;
    wait_max        = -1;
    wait_max_entry  = "";
    foreach (entries[index]) begin
      int found;
      found = -1;
      for (int j = next; j < expected.size(); j++) begin
        if (entry_channel(expected[j]) == entry_channel(entries[index])
            && entry_seq(expected[j]) == entry_seq(entries[index])) begin
          found = j;
          break;
        end
      end
      if (found < 0) begin
        tb_error($sformatf("%s: waveform entry %0d (%s) matches no later model entry", label, index,
                           describe(entries[index])));
        continue;
      end
      for (int j = next; j < found; j++) begin
        missing++;
        if (!drops_allowed) begin
          tb_error($sformatf("%s: model entry missing from the waveform ring: %s", label,
                             describe(expected[j])));
        end
      end
      next = found + 1;
      outcomes[found].in_ring = 1'b1;
      cm_model_wave_written(found, entries[index].offset);
      if (!same(entries[index], expected[found])) begin
        int shown;
        shown = 0;
        tb_error($sformatf("%s: waveform entry %0d differs from the model", label, index));
        for (int word = 0; word < WORDS_MAX && shown < 6; word++) begin
          if (entries[index].word[word] !== expected[found].word[word]) begin
            $display("    word %0d: expected 0x%016h, seen 0x%016h", word,
                     expected[found].word[word], entries[index].word[word]);
            shown++;
          end
        end
        $display("    expected %s", describe(expected[found]));
        $display("    seen     %s", describe(entries[index]));
      end else begin
        int unsigned key;
        matched++;
        key = 32'({entries[index].word[0][3:0], entries[index].word[0][23:8]});
        outcomes[found].written = 1'b1;
        if (cm_tb.u_axi.wave_first_beat.exists(key)) begin
          outcomes[found].first_beat = cm_tb.u_axi.wave_first_beat[key];
          if (outcomes[found].first_beat - outcomes[found].decide > wait_max) begin
            wait_max       = outcomes[found].first_beat - outcomes[found].decide;
            wait_max_entry = describe(entries[index]);
          end
        end
        bytes_matched += 8 * entries[index].count;
        samples_matched += longint'(entry_length(entries[index]));
        for (int sample = 0; sample < int'(entry_length(entries[index])); sample++) begin
          logic [15:0] lane;
          lane = entries[index].word[WAVE_HEADER_WORDS + sample / 4][16 * (sample % 4) +: 16];
          if (lane[14]) saturated_matched++;
          if (lane[15]) repeated_matched++;
        end
      end
    end
    for (int j = next; j < expected.size(); j++) begin
      missing++;
      if (!drops_allowed) begin
        tb_error($sformatf("%s: model entry missing from the waveform ring: %s", label,
                           describe(expected[j])));
      end
    end

    if (missing != fab_drops + ring_drops) begin
      tb_error($sformatf("%s: %0d waveform entries missing, %0d counted (FAB_DROP_WAVE %0d, RING_DROPS %0d)",
                         label, missing, fab_drops + ring_drops, fab_drops, ring_drops));
    end
    judge(label, drops_allowed);
    if (!drops_allowed && fab_drops + ring_drops != 0) begin
      tb_error($sformatf("%s: %0d waveform drops counted where none may happen", label,
                         fab_drops + ring_drops));
    end
    if (cm_model_wave_count(3) != 0) begin
      tb_error($sformatf("%s: %0d capture requests still wait for their window at IDLE", label,
                         cm_model_wave_count(3)));
    end
    total_entries += longint'(model_entries);
    total_matched += longint'(matched);
    total_missing += longint'(missing);
    total_bytes   += bytes_matched;
    $display("WAVE %s: %0d model entries, %0d written and matched (%0d bytes, %0d samples), %0d missing, FAB_DROP_WAVE %0d, RING_DROPS %0d",
             label, model_entries, matched, bytes_matched, samples_matched, missing, fab_drops,
             ring_drops);
    if (wait_max >= 0) begin
      $display("WAVE %s: largest wait from record to first beat %0d cycles (%s)", label, wait_max,
               wait_max_entry);
    end
    entries.delete();
  endtask

  // Each request's fate against the fates that the model allows it, and the
  // drop counters against the sums of the fates of the missing requests
  function automatic void judge(input string label, input bit drops_allowed);
    foreach (cm_tb.u_axi.wave_issued[index]) begin
      int unsigned channel;
      int unsigned seq;
      longint      first_beat;
      channel    = cm_tb.u_axi.wave_issued[index].channel;
      seq        = cm_tb.u_axi.wave_issued[index].seq;
      first_beat = cm_tb.u_axi.wave_issued[index].first_beat;
      if (cm_model_wave_seen(int'(channel), int'(seq), first_beat,
                             cm_tb.u_axi.wave_issued[index].last_beat,
                             cm_tb.u_axi.wave_response(index),
                             int'(cm_tb.u_axi.wave_issued[index].failed)) == 0) begin
        tb_error($sformatf("%s: waveform entry of ch %0d seq %0d issued at edge %0d matches no capture request",
                           label, channel, seq, first_beat));
      end
    end
    cm_tb.u_axi.wave_issued.delete();
    cm_model_wave_judge(tb_edge);

    drops_by_fate = '{0, 0, 0, 0, 0, 0};
    drops_open    = 0;
    written_open  = 0;
    foreach (outcomes[index]) begin
      int unsigned fate;
      fate = cm_model_wave_fate(index);
      outcomes[index].fate = fate;
      if (outcomes[index].in_ring) begin
        if (!fate[0]) begin
          tb_error($sformatf("%s: waveform entry ch %0d seq %0d written, the model allows it only %s",
                             label, outcomes[index].channel, outcomes[index].seq, fate_text(fate)));
        end
        if ((fate & FATE_DROPS) != 0) written_open++;
      end else if (drops_allowed) begin
        if ((fate & FATE_DROPS) == 0) begin
          tb_error($sformatf("%s: waveform entry ch %0d seq %0d missing, the model allows it only %s",
                             label, outcomes[index].channel, outcomes[index].seq, fate_text(fate)));
        end else if ($countones(fate & FATE_DROPS) > 1) begin
          drops_open++;
        end else begin
          for (int bit_index = 1; bit_index < FATES; bit_index++) begin
            if (fate[bit_index]) drops_by_fate[bit_index]++;
          end
        end
        $display("WAVE %s: ch %0d seq %0d dropped, %s", label, outcomes[index].channel,
                 outcomes[index].seq, fate_text(fate & FATE_DROPS));
      end
    end

    cm_model_wave_drops(fabric_low, fabric_high, ring_low, ring_high);
    if (drops_allowed && (fab_drops < fabric_low || fab_drops > fabric_high
                          || ring_drops < ring_low || ring_drops > ring_high)) begin
      tb_error($sformatf("%s: FAB_DROP_WAVE %0d and RING_DROPS %0d, the fates of the missing requests give %0d to %0d and %0d to %0d",
                         label, fab_drops, ring_drops, fabric_low, fabric_high, ring_low, ring_high));
    end
    $display("WAVE %s: drops judged: %0d queue full, %0d at the head, %0d ring space, %0d ring stopped, %0d ring disabled, %0d of more than one allowed fate; %0d written where a drop was also allowed; FAB_DROP_WAVE allowed %0d to %0d, RING_DROPS %0d to %0d",
             label, drops_by_fate[1], drops_by_fate[2], drops_by_fate[3], drops_by_fate[4],
             drops_by_fate[5], drops_open, written_open, fabric_low, fabric_high, ring_low,
             ring_high);
  endfunction

  // ==========================================================================
  // Operation slot
  // ==========================================================================
  bit    busy;
  bit    request;
  bit    response;
  bit    request_check;
  string request_label;
  bit    request_drops;

  task automatic call(input bit do_check, input string label, input bit drops_allowed);
    while (busy) #(CLOCK_PERIOD);
    busy          = 1'b1;
    request_check = do_check;
    request_label = label;
    request_drops = drops_allowed;
    request       = 1'b1;
    wait (response);
    response = 1'b0;
    busy     = 1'b0;
  endtask

  initial begin
    forever begin
      wait (request);
      request = 1'b0;
      if (request_check) check_body(request_label, request_drops);
      else consume_body();
      response = 1'b1;
    end
  end

  task automatic consume();
    call(1'b0, "", 1'b0);
  endtask

  // Every model entry must be in the ring or be a counted drop; with
  // drops_allowed clear the ring must equal the model
  task automatic check(input string label, input bit drops_allowed);
    call(1'b1, label, drops_allowed);
  endtask

endmodule
