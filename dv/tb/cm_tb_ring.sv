// ============================================================================
// cm_tb_ring.sv : event ring reader and record scoreboard
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_ring
  import cm_pkg::*;
  import cm_tb_pkg::*;
();

  localparam int unsigned ENTRY_BYTES = EVENT_BYTES;

  typedef logic [EVENT_WORDS-1:0][AXI_DATA_W-1:0] entry_t;

  typedef struct {
    entry_t entry;
    longint edge_hold;
    longint edge_issue;
  } record_t;

  int unsigned base;
  int unsigned size;
  int unsigned read_ptr;
  entry_t      entries[$];
  record_t     records[$];

  // Results of the last check
  int unsigned model_records;
  int unsigned routed_records;
  int unsigned matched;
  int unsigned missing;
  int unsigned drops_counted;
  longint      wait_max;
  longint      issue_first;
  longint      issue_last;

  function automatic int unsigned entry_channel(entry_t entry);
    return int'(entry[0][3:0]);
  endfunction

  function automatic int unsigned entry_class(entry_t entry);
    return int'(entry[0][5:4]);
  endfunction

  function automatic int unsigned entry_seq(entry_t entry);
    return int'(entry[0][23:8]);
  endfunction

  function automatic int unsigned entry_model_class(entry_t entry);
    return int'(entry[0][62:61]);
  endfunction

  // Every entry read from the ring since begin_run, kept while keep is set
  bit          keep;
  entry_t      kept[$];

  int          records_log;
  int unsigned flag_count[8];
  int unsigned times_before_wrap;
  int unsigned times_after_wrap;

  // Features 0 to 7 as signed decimals
  function automatic string features_text(entry_t entry);
    logic [20:0] feature[8];
    string       text;
    feature[0] = entry[2][20:0];
    feature[1] = entry[2][41:21];
    feature[2] = entry[2][62:42];
    feature[3] = entry[3][20:0];
    feature[4] = entry[3][41:21];
    feature[5] = entry[3][62:42];
    feature[6] = entry[4][20:0];
    feature[7] = entry[4][41:21];
    text = "";
    for (int index = 0; index < 8; index++) begin
      text = {text, $sformatf("%s%0d", index == 0 ? "" : " ", $signed(feature[index]))};
    end
    return text;
  endfunction

  function automatic string describe(entry_t entry);
    return $sformatf("ch %0d class %0d bank %0d model class %0d seq %0d score %0d stamp %0d time 0x%012h.%0d",
                     entry[0][3:0], entry[0][5:4], entry[0][6], entry[0][62:61], entry[0][23:8],
                     $signed(entry[0][47:24]), entry[0][60:48], entry[1][51:4], entry[1][3:0]);
  endfunction

  // ==========================================================================
  // Ring set-up and host reads
  // ==========================================================================
  task automatic configure(input int unsigned ring_base, input int unsigned ring_size);
    base     = ring_base;
    size     = ring_size;
    read_ptr = 0;
    cm_tb.u_axi.ring_base[0] = ring_base;
    cm_tb.u_axi.ring_size[0] = ring_size;
    cm_tb.u_axi.forget(ring_base, ring_size);
    cm_tb.u_axi.expect_entry(0, ring_base);
    cm_tb.u_apb.write(RING_EVENT + RING_BASE, ring_base);
    cm_tb.u_apb.write(RING_EVENT + RING_SIZE, ring_size);
    cm_tb.u_apb.write(RING_EVENT + RING_RPTR, 0);
    cm_tb.u_apb.write(RING_EVENT + RING_CTRL, 1);
  endtask

  // Restart after a stop: the block sets its write pointer to the read pointer
  task automatic restart();
    cm_tb.u_axi.forget(base, size);
    cm_tb.u_axi.expect_entry(0, base + read_ptr);
    cm_tb.u_apb.write(RING_EVENT + RING_CTRL, 1);
  endtask

  // Start of a run: drop counters cleared and nothing collected
  task automatic begin_run();
    cm_tb.u_apb.write(REG_FAB_DROP_EVENT, 0);
    cm_tb.u_apb.write(RING_EVENT + RING_DROPS, 0);
    entries.delete();
    records.delete();
    kept.delete();
  endtask

  task automatic consume_body();
    int unsigned write_ptr;
    int unsigned used;
    int unsigned start_ptr;
    cm_tb.u_apb.read_ok(RING_EVENT + RING_WPTR, write_ptr);
    if (write_ptr >= size || write_ptr % 8 != 0) begin
      tb_error($sformatf("RING_WPTR 0x%0h outside a ring of 0x%0h bytes", write_ptr, size));
      return;
    end
    used = (write_ptr + size - read_ptr) % size;
    if (used % ENTRY_BYTES != 0) begin
      tb_error($sformatf("ring holds %0d bytes from 0x%0h to 0x%0h, not whole records", used,
                         read_ptr, write_ptr));
    end
    start_ptr = read_ptr;
    while (used >= ENTRY_BYTES) begin
      entry_t entry;
      for (int word = 0; word < EVENT_WORDS; word++) begin
        int unsigned addr;
        addr = base + (read_ptr + 8 * word) % size;
        if (!tb_memory.exists(addr >> 3)) begin
          tb_error($sformatf("ring word at 0x%08h was never written", addr));
          entry[word] = 'x;
        end else begin
          entry[word] = tb_memory[addr>>3];
        end
      end
      entries.push_back(entry);
      if (keep) kept.push_back(entry);
      read_ptr = (read_ptr + ENTRY_BYTES) % size;
      used -= ENTRY_BYTES;
    end
    cm_tb.u_apb.write(RING_EVENT + RING_RPTR, read_ptr);
    for (int unsigned offset = start_ptr; offset != read_ptr; offset = (offset + 8) % size) begin
      cm_tb.u_axi.forget(base + offset, 8);
    end
  endtask

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  task automatic check_body(input string label, input bit drops_allowed);
    int unsigned words[10];
    longint      edge_hold;
    longint      edge_issue;
    record_t     routed[$];
    int unsigned fab_drops;
    int unsigned ring_drops;
    int          next;
    int unsigned routed_by_table;

    consume_body();
    routed_by_table = 0;

    model_records  = 0;
    wait_max       = -1;
    issue_first    = -1;
    issue_last     = -1;
    while (cm_model_next_record(words, edge_hold, edge_issue) != 0) begin
      record_t record;
      for (int word = 0; word < EVENT_WORDS; word++) begin
        record.entry[word] = {words[2*word+1], words[2*word]};
      end
      record.edge_hold  = edge_hold;
      record.edge_issue = edge_issue;
      records.push_back(record);
      model_records++;
      if (edge_issue - edge_hold > wait_max) wait_max = edge_issue - edge_hold;
      if (issue_first < 0) issue_first = edge_issue;
      issue_last = edge_issue;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (record.entry[4][21+bit_index]) flag_count[bit_index]++;
      end
      if (tb_sinks[entry_channel(record.entry)][3*entry_class(record.entry)+SINK_EVENT]) begin
        routed_by_table++;
      end
      if (records_log != 0) begin
        $fdisplay(records_log, "%0d %0d %0d %s %0d", entry_channel(record.entry),
                  entry_class(record.entry), $signed(record.entry[0][47:24]),
                  features_text(record.entry), entry_model_class(record.entry));
      end
    end
    while (cm_model_next_event(words) != 0) begin
      record_t record;
      for (int word = 0; word < EVENT_WORDS; word++) begin
        record.entry[word] = {words[2*word+1], words[2*word]};
      end
      routed.push_back(record);
    end
    routed_records = routed.size();
    if (routed_records != routed_by_table) begin
      tb_error($sformatf("%s: model routes %0d records to the event ring, CH_SINKS select %0d",
                         label, routed_records, routed_by_table));
    end

    cm_tb.u_apb.read_ok(REG_FAB_DROP_EVENT, fab_drops);
    cm_tb.u_apb.read_ok(RING_EVENT + RING_DROPS, ring_drops);
    drops_counted = fab_drops + ring_drops;

    matched = 0;
    missing = 0;
    next    = 0;
    foreach (entries[index]) begin
      int found;
      found = -1;
      for (int j = next; j < routed.size(); j++) begin
        if (entry_channel(routed[j].entry) == entry_channel(entries[index])
            && entry_seq(routed[j].entry) == entry_seq(entries[index])) begin
          found = j;
          break;
        end
      end
      if (found < 0) begin
        tb_error($sformatf("%s: ring entry %0d (%s) matches no later model record", label, index,
                           describe(entries[index])));
        continue;
      end
      for (int j = next; j < found; j++) begin
        missing++;
        if (!drops_allowed) begin
          tb_error($sformatf("%s: model record missing from the ring: %s", label,
                             describe(routed[j].entry)));
        end
      end
      next = found + 1;
      if (entries[index] !== routed[found].entry) begin
        tb_error($sformatf("%s: ring entry %0d differs from the model", label, index));
        for (int word = 0; word < EVENT_WORDS; word++) begin
          if (entries[index][word] !== routed[found].entry[word]) begin
            $display("    word %0d: expected 0x%016h, seen 0x%016h", word,
                     routed[found].entry[word], entries[index][word]);
          end
        end
        $display("    expected %s", describe(routed[found].entry));
        $display("    seen     %s", describe(entries[index]));
      end else begin
        matched++;
        tb_records_checked++;
        if (entries[index][1][51:4] >= 48'hFFFF_FFFF_F000) times_before_wrap++;
        if (entries[index][1][51:4] < 48'd2500) times_after_wrap++;
      end
    end
    for (int j = next; j < routed.size(); j++) begin
      missing++;
      if (!drops_allowed) begin
        tb_error($sformatf("%s: model record missing from the ring: %s", label,
                           describe(routed[j].entry)));
      end
    end

    if (missing != drops_counted) begin
      tb_error($sformatf("%s: %0d records missing from the ring, %0d counted (FAB_DROP_EVENT %0d, RING_DROPS %0d)",
                         label, missing, drops_counted, fab_drops, ring_drops));
    end
    if (!drops_allowed && drops_counted != 0) begin
      tb_error($sformatf("%s: %0d drops counted where none may happen", label, drops_counted));
    end
    tb_note($sformatf("%s: %0d model records, %0d routed to the ring, %0d matched, %0d missing, %0d drops counted",
                      label, model_records, routed_records, matched, missing, drops_counted));
    entries.delete();
  endtask

  // ==========================================================================
  // Operation slot
  // ==========================================================================
  // consume and check run in one server process, so that their bodies are
  // not copied into every caller.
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

  // Copy every entry up to the write pointer and hand the space back
  task automatic consume();
    call(1'b0, "", 1'b0);
  endtask

  // Every model record routed to the event ring must be in the ring or be a
  // counted drop; with drops_allowed clear the ring must equal the model.
  task automatic check(input string label, input bit drops_allowed);
    call(1'b1, label, drops_allowed);
  endtask

endmodule
