// ============================================================================
// cm_tb_axi_mem.sv : AXI4 write slave with sparse memory and delays
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_axi_mem
  import cm_pkg::*;
  import cm_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awlock,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  import "DPI-C" function void cm_model_wave_ring_error(input longint edge_k);

  // ==========================================================================
  // Settings
  // ==========================================================================
  int                awready_percent = 100;
  int                wready_percent = 100;
  int                bdelay_max = 0;
  int                outstanding_max = 8;

  // Ring bounds per ID, checked on every burst when size is not 0
  int unsigned       ring_base                [ 2];
  int unsigned       ring_size                [ 2];

  // Error response on the burst of a given number on an ID (counted from reset)
  int                error_id = -1;
  int                error_burst = -1;
  logic        [1:0] error_resp = RESP_SLVERR;

  // Further planned error responses, each used once
  typedef struct {
    int         id;
    int         burst;
    logic [1:0] resp;
  } planned_error_t;
  planned_error_t    planned_errors[$];

  // AW handshakes still allowed, or -1 for no limit; 0 holds AWREADY low
  int                aw_credit = -1;

  // Response of the burst of a given number on an ID held until released
  int                b_hold_id = -1;
  int                b_hold_burst = -1;

  // ==========================================================================
  // Statistics
  // ==========================================================================
  int unsigned       bursts;
  int unsigned       beats;
  int unsigned       errors_sent;
  int unsigned       burst_count              [16];
  int unsigned       max_outstanding;
  int unsigned       aw_stalls;
  int unsigned       w_stalls;

  typedef struct {
    int unsigned id;
    int unsigned addr;
    int unsigned len;
    logic [1:0]  resp;
    int unsigned number;
    int          entry;
  } burst_t;

  typedef struct {
    int unsigned id;
    logic [1:0]  resp;
    longint      due;
    int unsigned number;
    bit          held;
    int          entry;
  } response_t;

  // Waveform entries as issued, by the channel and sequence number of their
  // header, with edges counted as the specification counts them
  typedef struct {
    int unsigned channel;
    int unsigned seq;
    longint      first_beat;
    longint      last_beat;
    longint      last_response;
    int unsigned bursts;
    int unsigned responses;
    bit          failed;
  } wave_issue_t;

  wave_issue_t wave_issued[$];

  // Edge of the last response of a complete entry once every burst has one
  function automatic longint wave_response(int index);
    if (wave_issued[index].last_beat < 0 || wave_issued[index].responses != wave_issued[index].bursts) begin
      return -1;
    end
    return wave_issued[index].last_response;
  endfunction

  localparam longint HELD_DUE = 64'h7FFF_FFFF_FFFF_FFFF;

  // Ring words written and not yet read by the host
  bit          unread[int unsigned];

  // Burst split per ID: words left in the current entry, next address
  int unsigned entry_left[2];
  int unsigned next_addr[2];
  bit          next_known[2];
  int unsigned entries_started[2];

  // Edge of the first W beat of each waveform entry, by channel and sequence
  longint      wave_first_beat[int unsigned];

  // Alternation between the rings: bursts of one ring taken in a row while
  // the other ring's entry is part way through, whose next burst is ready
  bit          alternation_check;
  int unsigned other_bursts[2];
  int unsigned alternation_faults;
  int unsigned alternation_chances;

  burst_t    aw_queue[$];
  response_t b_queue [$];
  int unsigned beat;
  int unsigned prng;

  function automatic void configure_delays(int unsigned new_seed, int aw_percent, int w_percent,
                                           int b_max);
    prng            = new_seed;
    awready_percent = aw_percent;
    wready_percent  = w_percent;
    bdelay_max      = b_max;
  endfunction

  function automatic void inject_error(int id, int burst, logic [1:0] resp);
    error_id    = id;
    error_burst = burst;
    error_resp  = resp;
  endfunction

  function automatic void add_error(int id, int burst, logic [1:0] resp);
    planned_error_t planned;
    planned.id    = id;
    planned.burst = burst;
    planned.resp  = resp;
    planned_errors.push_back(planned);
  endfunction

  function automatic void hold_response(int id, int burst);
    b_hold_id    = id;
    b_hold_burst = burst;
  endfunction

  // Held responses return in order from the next edge on
  function automatic void release_responses();
    b_hold_id    = -1;
    b_hold_burst = -1;
    foreach (b_queue[index]) begin
      if (b_queue[index].held) begin
        b_queue[index].held = 1'b0;
        b_queue[index].due  = tb_edge + 1;
      end
    end
  endfunction

  function automatic bit response_held();
    foreach (b_queue[index]) if (b_queue[index].held) return 1'b1;
    return 1'b0;
  endfunction

  // Host read or ring restart: the words may be written again
  function automatic void forget(int unsigned base, int unsigned size);
    for (int unsigned addr = base; addr < base + size; addr += 8) begin
      if (unread.exists(addr >> 3)) unread.delete(addr >> 3);
    end
  endfunction

  // The next entry of ring id starts at the given address
  function automatic void expect_entry(int id, int unsigned addr);
    entry_left[id] = 0;
    next_addr[id]  = addr;
    next_known[id] = 1'b1;
  endfunction

  function automatic bit chance(int percent);
    return prng_range(prng, 0, 99) < percent;
  endfunction

  // ==========================================================================
  // Channel checks and memory
  // ==========================================================================
  logic                  aw_pending;
  logic [  AXI_ID_W-1:0] aw_hold_id;
  logic [AXI_ADDR_W-1:0] aw_hold_addr;
  logic [ AXI_LEN_W-1:0] aw_hold_len;
  logic                  w_pending;
  logic [AXI_DATA_W-1:0] w_hold_data;
  logic                  w_hold_last;
  logic                  b_pending;
  int                    reset_edges;

  initial begin
    awready     = 1'b0;
    wready      = 1'b0;
    bvalid      = 1'b0;
    bid         = '0;
    bresp       = '0;
    prng        = 1;
    reset_edges = 0;
    forever begin
      @(posedge clk);
      reset_edges = rst_n ? 0 : reset_edges + 1;
      if (!rst_n) begin
        // From a random start state the reset takes hold at the first edge
        if (reset_edges > 1 && (awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0)) begin
          tb_error($sformatf(
                   "AXI: valid or bready not low during reset (awvalid %b wvalid %b bready %b)",
                   awvalid,
                   wvalid,
                   bready
                   ));
        end
        aw_queue.delete();
        b_queue.delete();
        beat       = 0;
        aw_pending = 1'b0;
        entry_left = '{0, 0};
        next_known = '{1'b0, 1'b0};
        unread.delete();
        wave_issued.delete();
        w_pending  = 1'b0;
        b_pending  = 1'b0;
        foreach (burst_count[id]) burst_count[id] = 0;
        #(AT_DRIVE);
        awready = 1'b0;
        wready  = 1'b0;
        bvalid  = 1'b0;
        continue;
      end
      sample_edge();
      #(AT_DRIVE);
      drive_next();
    end
  end

  task automatic sample_edge();
    // AW channel
    if (aw_pending && !(awvalid === 1'b1 && awid == aw_hold_id && awaddr == aw_hold_addr
                        && awlen == aw_hold_len)) begin
      tb_error("AXI: AW payload changed or valid dropped before AWREADY");
    end
    aw_pending = 1'b0;
    if (awvalid === 1'b1) begin
      if (awready) begin
        accept_aw();
      end else begin
        aw_pending   = 1'b1;
        aw_hold_id   = awid;
        aw_hold_addr = awaddr;
        aw_hold_len  = awlen;
        aw_stalls++;
      end
    end

    // W channel
    if (w_pending && !(wvalid === 1'b1 && wdata === w_hold_data && wlast === w_hold_last)) begin
      tb_error("AXI: W payload changed or valid dropped before WREADY");
    end
    w_pending = 1'b0;
    if (wvalid === 1'b1) begin
      if (wready) begin
        accept_w();
      end else begin
        w_pending   = 1'b1;
        w_hold_data = wdata;
        w_hold_last = wlast;
        w_stalls++;
      end
    end

    // B channel
    if (bvalid && bready === 1'b1) begin
      if (b_queue[0].entry >= 0) begin
        wave_issued[b_queue[0].entry].responses++;
        wave_issued[b_queue[0].entry].last_response = tb_edge + 1;
        if (b_queue[0].resp[1]) wave_issued[b_queue[0].entry].failed = 1'b1;
      end
      if (b_queue[0].id == 1 && b_queue[0].resp[1]) cm_model_wave_ring_error(tb_edge + 1);
      void'(b_queue.pop_front());
      b_pending = 1'b0;
    end
  endtask

  function automatic void accept_aw();
    burst_t burst;
    int unsigned bytes;
    int unsigned id;
    id         = int'(awid);
    burst.id   = id;
    burst.addr = awaddr;
    burst.len  = int'(awlen);
    burst.resp = RESP_OKAY;
    burst.entry = -1;
    bytes      = (burst.len + 1) * 8;
    burst.number = burst_count[id];
    if (id == error_id && int'(burst_count[id]) == error_burst) begin
      burst.resp = error_resp;
      errors_sent++;
    end
    foreach (planned_errors[index]) begin
      if (planned_errors[index].id == int'(id)
          && planned_errors[index].burst == int'(burst_count[id])) begin
        burst.resp = planned_errors[index].resp;
        errors_sent++;
        planned_errors.delete(index);
        break;
      end
    end
    if (aw_credit > 0) aw_credit--;
    burst_count[id]++;
    bursts++;

    if (awsize !== 3'd3) tb_error($sformatf("AXI: AWSIZE %0d, expected 3", awsize));
    if (awburst !== 2'd1) tb_error($sformatf("AXI: AWBURST %0d, expected INCR", awburst));
    if (awlock !== 1'b0 || awcache !== 4'b0011 || awprot !== 3'b000) begin
      tb_error($sformatf(
               "AXI: AWLOCK %b AWCACHE %b AWPROT %b not the fixed values", awlock, awcache, awprot
               ));
    end
    if (awlen > 15) tb_error($sformatf("AXI: AWLEN %0d above 15", awlen));
    if (awaddr[2:0] != 3'b000) tb_error($sformatf("AXI: AWADDR 0x%08h not 8-byte aligned", awaddr));
    if ((awaddr & 32'hFFF) + bytes > 32'h1000) begin
      tb_error($sformatf(
               "AXI: burst at 0x%08h of %0d beats crosses a 4 KB boundary", awaddr, burst.len + 1));
    end
    if (id > 1) tb_error($sformatf("AXI: AWID %0d is neither ring", id));
    else if (ring_size[id] != 0) begin
      if (awaddr < ring_base[id] || awaddr + bytes > ring_base[id] + ring_size[id]) begin
        tb_error($sformatf(
                 "AXI: burst at 0x%08h of %0d beats leaves ring %0d (0x%08h + 0x%0h)",
                 awaddr,
                 burst.len + 1,
                 id,
                 ring_base[id],
                 ring_size[id]
                 ));
      end
    end
    aw_queue.push_back(burst);
    if (aw_queue.size() + b_queue.size() > max_outstanding) begin
      max_outstanding = aw_queue.size() + b_queue.size();
    end
  endfunction

  function automatic void accept_w();
    burst_t    burst;
    response_t response;
    if (aw_queue.size() == 0) begin
      tb_error("AXI: W beat before its burst's AW handshake");
      return;
    end
    burst = aw_queue[0];
    if (wstrb !== 8'hFF) tb_error($sformatf("AXI: WSTRB 0x%02h, expected 0xFF", wstrb));
    if (wlast !== (beat == burst.len)) begin
      tb_error($sformatf(
               "AXI: WLAST %b on beat %0d of a %0d-beat burst at 0x%08h",
               wlast,
               beat,
               burst.len + 1,
               burst.addr
               ));
    end
    if (beat == 0 && burst.id < 2) begin
      check_split(burst);
      if (burst.id == 1 && wave_issued.size() > 0) begin
        aw_queue[0].entry = wave_issued.size() - 1;
        burst.entry = aw_queue[0].entry;
        wave_issued[burst.entry].bursts++;
      end
    end
    if (burst.entry >= 0 && beat == burst.len && entry_left[1] == 0) begin
      wave_issued[burst.entry].last_beat = tb_edge + 1;
    end
    if (burst.resp == RESP_OKAY) begin
      int unsigned index;
      index = (burst.addr >> 3) + beat;
      if (burst.id < 2 && ring_size[burst.id] != 0) begin
        if (unread.exists(index)) begin
          tb_error($sformatf("AXI: ring %0d word at 0x%08h written again before the host read it",
                             burst.id, 8 * index));
        end
        unread[index] = 1'b1;
      end
      tb_memory[index] = wdata;
    end
    beats++;
    if (beat == burst.len) begin
      void'(aw_queue.pop_front());
      beat = 0;
      response.id = burst.id;
      response.resp = burst.resp;
      response.number = burst.number;
      response.entry = burst.entry;
      response.held = int'(burst.id) == b_hold_id && int'(burst.number) == b_hold_burst;
      response.due = tb_edge + 1 +
          (bdelay_max > 0 ? longint'(prng_range(prng, 0, bdelay_max)) : longint'(0));
      if (response.held) response.due = HELD_DUE;
      b_queue.push_back(response);
    end else begin
      beat++;
    end
  endfunction

  // Each burst starts where the ring's previous one ended and ends at the
  // entry's end, after 16 beats, at a 4 KB boundary or at the ring end,
  // whichever comes first. The first beat of an entry gives its length.
  function automatic void check_split(burst_t burst);
    int unsigned id;
    int unsigned words;
    int unsigned expected;
    int unsigned ring_end;
    id = burst.id;
    if (next_known[id] && burst.addr != next_addr[id]) begin
      tb_error($sformatf("AXI: ring %0d burst at 0x%08h, expected at 0x%08h", id, burst.addr,
                         next_addr[id]));
    end
    if (alternation_check) check_alternation(id, burst.addr);
    if (entry_left[id] == 0) begin
      entries_started[id]++;
      if (id == 0) words = EVENT_WORDS;
      else begin
        wave_issue_t issue;
        wave_first_beat[32'({wdata[3:0], wdata[23:8]})] = tb_edge;
        issue.channel       = int'(wdata[3:0]);
        issue.seq           = int'(wdata[23:8]);
        issue.first_beat    = tb_edge + 1;
        issue.last_beat     = -1;
        issue.last_response = -1;
        issue.bursts        = 0;
        issue.responses     = 0;
        issue.failed        = 1'b0;
        wave_issued.push_back(issue);
        words = WAVE_HEADER_WORDS + (int'(wdata[56:48]) + 3) / 4;
        if (wdata[56:48] == 0 || int'(wdata[56:48]) > CAPTURE_MAX) begin
          tb_error($sformatf("AXI: waveform entry at 0x%08h gives N = %0d", burst.addr,
                             wdata[56:48]));
          words = burst.len + 1;
        end
      end
      entry_left[id] = words;
    end
    expected = entry_left[id];
    if (expected > AXI_MAX_BEATS) expected = AXI_MAX_BEATS;
    if ((4096 - (burst.addr & 32'hFFF)) / 8 < expected) expected = (4096 - (burst.addr & 32'hFFF)) / 8;
    ring_end = ring_base[id] + ring_size[id];
    if (ring_size[id] != 0 && burst.addr < ring_end && (ring_end - burst.addr) / 8 < expected) begin
      expected = (ring_end - burst.addr) / 8;
    end
    if (burst.len + 1 != expected) begin
      tb_error($sformatf("AXI: ring %0d burst at 0x%08h has %0d beats, the split rule gives %0d",
                         id, burst.addr, burst.len + 1, expected));
    end
    entry_left[id] = entry_left[id] > burst.len + 1 ? entry_left[id] - (burst.len + 1) : 0;
    next_addr[id] = burst.addr + 8 * (burst.len + 1);
    if (ring_size[id] != 0 && next_addr[id] >= ring_end) next_addr[id] = ring_base[id];
    next_known[id] = ring_size[id] != 0;
  endfunction

  // At most one burst of a ring between two bursts of one entry of the other
  function automatic void check_alternation(int unsigned id, int unsigned addr);
    int unsigned other;
    other = 1 - id;
    other_bursts[id] = 0;
    if (entry_left[other] == 0) return;
    alternation_chances++;
    other_bursts[other]++;
    if (other_bursts[other] > 1) begin
      alternation_faults++;
      tb_error($sformatf("AXI: ring %0d burst at 0x%08h is its second in a row while ring %0d has an entry part way through",
                         id, addr, other));
    end
  endfunction

  function automatic void alternation_start();
    alternation_check   = 1'b1;
    other_bursts        = '{0, 0};
    alternation_faults  = 0;
    alternation_chances = 0;
  endfunction

  // Ready and response for the next edge; BVALID holds until taken
  function automatic void drive_next();
    int outstanding;
    outstanding = aw_queue.size() + b_queue.size();
    awready = outstanding < outstanding_max && aw_credit != 0 && chance(awready_percent);
    wready = aw_queue.size() > 0 && chance(wready_percent);
    if (!b_pending && b_queue.size() > 0 && b_queue[0].due <= tb_edge + 1) b_pending = 1'b1;
    bvalid = b_pending;
    if (b_pending) begin
      bid   = AXI_ID_W'(b_queue[0].id);
      bresp = b_queue[0].resp;
    end
  endfunction

endmodule
