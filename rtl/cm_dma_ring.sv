// ============================================================================
// cm_dma_ring.sv : one ring writer, space check, bursts and commit
// ============================================================================

module cm_dma_ring
  import cm_pkg::*;
#(
    parameter int unsigned DATA_DEPTH  = 16,
    parameter int unsigned BURST_DEPTH = 4,
    parameter int unsigned OUTSTANDING = 8,
    parameter int unsigned BEAT_W      = $clog2(AXI_MAX_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and status
    input  ring_cfg_t    regs_ring_cfg_i,
    input  logic         regs_ring_restart_i,
    output ring_status_t ring_regs_status_o,
    output ring_event_t  ring_regs_event_o,

    // Entry words, the entry length given on its first word
    input  wave_word_t src_ring_word_i,
    output logic       ring_src_ready_o,

    // Burst requests to the AXI port
    output logic                  ring_axi_aw_valid_o,
    output logic [AXI_ADDR_W-1:0] ring_axi_aw_addr_o,
    output logic [    BEAT_W-1:0] ring_axi_aw_len_o,
    input  logic                  axi_ring_aw_take_i,
    output logic                  ring_axi_deliver_o,

    // Write data
    output logic                  ring_axi_w_valid_o,
    output logic [AXI_DATA_W-1:0] ring_axi_w_data_o,
    input  logic                  axi_ring_w_take_i,

    // Write responses of this ring, in order
    input logic       axi_ring_b_valid_i,
    input logic [1:0] axi_ring_b_resp_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned WORD_SHIFT = $clog2(AXI_DATA_W / 8);
  localparam int unsigned WORD_BYTES = AXI_DATA_W / 8;
  localparam int unsigned WORD_ADDR_W = AXI_ADDR_W - WORD_SHIFT;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned NEED_W = WAVE_WORDS_W + WORD_SHIFT;
  localparam int unsigned INFLIGHT_W = 16;
  localparam int unsigned ENTRY_COUNT_W = 8;
  localparam int unsigned OWED_W = $clog2(OUTSTANDING * AXI_MAX_BEATS + 1);
  localparam int unsigned SPACE_LATENCY = 3;
  localparam int unsigned SETTLE_W = $clog2(SPACE_LATENCY + 1);

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(AXI_MAX_BEATS - 1);

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef enum logic [1:0] {
    SPLIT_HEAD,
    SPLIT_WRITE,
    SPLIT_DROP
  } split_state_e;

  typedef struct packed {
    logic                    entry_last;
    logic [AXI_ADDR_W-1:0]   end_offset;
    logic [WAVE_WORDS_W-1:0] words;
  } pending_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEAT_W-1:0]     len;
    pending_t              pending;
  } burst_t;

  localparam int unsigned BURST_W = $bits(burst_t);
  localparam int unsigned PENDING_W = $bits(pending_t);

  // ==========================================================================
  // Configuration
  // ==========================================================================
  logic [AXI_ADDR_W-1:0] base;
  logic [AXI_ADDR_W-1:0] size;
  logic [AXI_ADDR_W-1:0] read_ptr;
  logic                  enable;

  assign base     = {regs_ring_cfg_i.base[AXI_ADDR_W-1:WORD_SHIFT], WORD_SHIFT'(0)};
  assign size     = {regs_ring_cfg_i.size[AXI_ADDR_W-1:WORD_SHIFT], WORD_SHIFT'(0)};
  assign read_ptr = {regs_ring_cfg_i.read_ptr[AXI_ADDR_W-1:WORD_SHIFT], WORD_SHIFT'(0)};
  assign enable   = regs_ring_cfg_i.enable;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  split_state_e                             split_state_q;
  logic         [           AXI_ADDR_W-1:0] split_offset_q;
  logic         [           AXI_ADDR_W-1:0] split_addr_q;
  logic         [          WORD_ADDR_W-1:0] split_to_end_q;
  logic         [               BEAT_W-1:0] split_beat_q;
  logic         [           AXI_ADDR_W-1:0] split_burst_addr_q;
  logic         [         WAVE_WORDS_W-1:0] split_words_q;

  logic                                     stopped_q;
  logic                                     was_disabled_q;
  logic         [             SETTLE_W-1:0] settle_q;
  logic         [           AXI_ADDR_W-1:0] write_ptr_q;
  logic         [             AXI_ADDR_W:0] space_diff_q;
  logic         [           AXI_ADDR_W-1:0] space_used_q;
  logic         [           AXI_ADDR_W-1:0] space_limit_q;
  logic         [           AXI_ADDR_W-1:0] space_free_q;
  logic                                     watermark_q;
  logic         [           INFLIGHT_W-1:0] inflight_q;
  logic                                     fit_valid_q;
  logic                                     fits_q;
  logic         [               NEED_W-1:0] need_q;
  logic         [               NEED_W-1:0] commit_bytes_q     [SPACE_LATENCY];
  logic         [        ENTRY_COUNT_W-1:0] entries_q;
  logic         [        ENTRY_COUNT_W-1:0] drop_pending_q;
  logic         [               OWED_W-1:0] owed_q;
  logic                                     error_q;
  logic         [                      1:0] error_resp_q;

  logic                                     data_in_ready;
  logic                                     data_out_valid;
  logic                                     data_pop;
  logic                                     burst_in_valid;
  logic                                     burst_in_ready;
  burst_t                                   burst_in;
  logic                                     burst_out_valid;
  logic         [              BURST_W-1:0] burst_out_bits;
  burst_t                                   burst_out;
  logic                                     burst_pop;
  logic                                     pending_in_ready;
  logic                                     pending_out_valid;
  logic         [            PENDING_W-1:0] pending_out_bits;
  pending_t                                 pending_out;
  logic                                     pending_pop;

  logic         [ $clog2(DATA_DEPTH+1)-1:0] data_count;
  logic         [$clog2(BURST_DEPTH+1)-1:0] burst_count;
  logic         [$clog2(OUTSTANDING+1)-1:0] pending_count;
  logic                                     b_okay;
  logic                                     commit;
  logic                                     error;

  // ==========================================================================
  // Restart
  // ==========================================================================
  // A restart pulse is taken only by a stopped ring or one that has been
  // disabled since its last restart, so an ENABLE write to a running ring
  // never moves its pointers. The ring must be enabled in the restart cycle.
  logic                                     restart;

  assign restart = regs_ring_restart_i && (stopped_q || was_disabled_q);

  // ==========================================================================
  // Entry head decision
  // ==========================================================================
  // The fit of a head word is registered, and it is used only when the same
  // word was waiting at the head in the previous cycle. The margin between
  // free space and inflight_q can shrink only at an accept, a restart or an
  // error, none of which happen while the word waits, so the registered
  // decision is exact. A head word that was not seen the cycle before waits
  // one cycle.
  logic                  head;
  logic                  head_waiting;
  logic [    NEED_W-1:0] need;
  logic [INFLIGHT_W-1:0] inflight_plus_need;
  logic                  fits;
  logic                  open;
  logic                  keep;
  logic                  room;
  logic                  word_take;
  logic                  word_write;
  logic                  entry_accept;
  logic                  entry_drop;

  assign head               = split_state_q == SPLIT_HEAD;
  assign head_waiting       = head && src_ring_word_i.valid && src_ring_word_i.first;
  assign need               = {src_ring_word_i.words, WORD_SHIFT'(0)};
  assign inflight_plus_need = inflight_q + INFLIGHT_W'(need);
  assign fits               = space_free_q >= AXI_ADDR_W'(inflight_plus_need);
  assign open               = enable && !stopped_q && !was_disabled_q;
  assign keep               = open && fits_q;
  assign room               = data_in_ready && burst_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_valid_q <= 1'b0;
      fits_q      <= 1'b0;
      need_q      <= '0;
    end else begin
      fit_valid_q <= head_waiting && !word_take && settle_q == '0 && !restart && !error;
      if (head_waiting) begin
        fits_q <= fits;
        need_q <= need;
      end
    end
  end

  always_comb begin
    ring_src_ready_o = 1'b0;
    unique case (split_state_q)
      SPLIT_HEAD: begin
        if (!src_ring_word_i.first) begin
          ring_src_ready_o = 1'b1;
        end else if (settle_q == '0 && fit_valid_q) begin
          ring_src_ready_o = keep ? room : 1'b1;
        end
      end
      SPLIT_WRITE: ring_src_ready_o = stopped_q || room;
      SPLIT_DROP:  ring_src_ready_o = 1'b1;
      default:     ring_src_ready_o = 1'b0;
    endcase
  end

  assign word_take    = src_ring_word_i.valid && ring_src_ready_o;
  assign entry_accept = word_take && head && src_ring_word_i.first && keep;
  assign entry_drop   = word_take && head && src_ring_word_i.first && !keep;
  assign word_write   = entry_accept
      || (word_take && split_state_q == SPLIT_WRITE && !stopped_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_state_q <= SPLIT_HEAD;
    end else if (word_take) begin
      if (src_ring_word_i.last) begin
        split_state_q <= SPLIT_HEAD;
      end else if (entry_accept) begin
        split_state_q <= SPLIT_WRITE;
      end else if (head || stopped_q) begin
        split_state_q <= SPLIT_DROP;
      end
    end else if (restart && split_state_q == SPLIT_WRITE) begin
      split_state_q <= SPLIT_DROP;
    end
  end

  // ==========================================================================
  // Burst splitting
  // ==========================================================================
  // Every word is placed at the split pointer. A burst ends on the entry's
  // last word, the sixteenth beat, the last word of a 4 KB page or the last
  // word before the ring end, where the pointer wraps to the base.
  logic                    wrap;
  logic                    page_end;
  logic                    burst_end;
  logic [  AXI_ADDR_W-1:0] offset_next;
  logic [WAVE_WORDS_W-1:0] entry_words;

  assign wrap        = split_to_end_q == WORD_ADDR_W'(1);
  assign page_end    = &split_addr_q[PAGE_SHIFT-1:WORD_SHIFT];
  assign burst_end   = src_ring_word_i.last || wrap || page_end || split_beat_q == LAST_BEAT;
  assign offset_next = wrap ? '0 : split_offset_q + AXI_ADDR_W'(WORD_BYTES);
  assign entry_words = head ? src_ring_word_i.words : split_words_q;

  // The restart address and room to the ring end are formed from the
  // configuration in two register stages, low half then high half, and
  // loaded two cycles after the restart, because a 32-bit add straight from
  // the registers of cm_regs does not fit one cycle with margin. No word is
  // placed then, as the space check settles for SPACE_LATENCY cycles after a
  // restart.
  localparam int unsigned HALF_W = AXI_ADDR_W / 2;

  logic [    HALF_W:0] addr_low_q;
  logic [    HALF_W:0] to_end_low_q;
  logic [HALF_W-1:0] base_high_q;
  logic [HALF_W-1:0] size_high_q;
  logic [HALF_W-1:0] read_high_q;
  logic [AXI_ADDR_W-1:0] restart_addr_q;
  logic [AXI_ADDR_W-1:0] restart_to_end_q;
  logic [           1:0] restart_load_q;

  always_ff @(posedge clk_i) begin
    addr_low_q   <= {1'b0, base[HALF_W-1:0]} + {1'b0, read_ptr[HALF_W-1:0]};
    to_end_low_q <= {1'b0, size[HALF_W-1:0]} - {1'b0, read_ptr[HALF_W-1:0]};
    base_high_q  <= base[AXI_ADDR_W-1:HALF_W];
    size_high_q  <= size[AXI_ADDR_W-1:HALF_W];
    read_high_q  <= read_ptr[AXI_ADDR_W-1:HALF_W];
    restart_addr_q <= {base_high_q + read_high_q + HALF_W'(addr_low_q[HALF_W]),
                       addr_low_q[HALF_W-1:0]};
    restart_to_end_q <= {size_high_q - read_high_q - HALF_W'(to_end_low_q[HALF_W]),
                         to_end_low_q[HALF_W-1:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_load_q <= '0;
    end else begin
      restart_load_q <= {restart_load_q[0], restart};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_offset_q     <= '0;
      split_addr_q       <= '0;
      split_to_end_q     <= '0;
      split_beat_q       <= '0;
      split_burst_addr_q <= '0;
      split_words_q      <= '0;
    end else if (restart) begin
      split_offset_q     <= read_ptr;
      split_beat_q       <= '0;
      split_burst_addr_q <= '0;
      split_words_q      <= '0;
    end else if (restart_load_q[1]) begin
      split_addr_q   <= restart_addr_q;
      split_to_end_q <= WORD_ADDR_W'(restart_to_end_q >> WORD_SHIFT);
    end else if (word_write) begin
      split_offset_q <= offset_next;
      split_addr_q   <= wrap ? base : split_addr_q + AXI_ADDR_W'(WORD_BYTES);
      split_to_end_q <= wrap ? WORD_ADDR_W'(size >> WORD_SHIFT) : split_to_end_q - WORD_ADDR_W'(1);
      split_beat_q   <= burst_end ? '0 : split_beat_q + BEAT_W'(1);
      if (split_beat_q == '0) begin
        split_burst_addr_q <= split_addr_q;
      end
      if (head) begin
        split_words_q <= src_ring_word_i.words;
      end
    end
  end

  assign burst_in_valid              = word_write && burst_end;
  assign burst_in.addr               = (split_beat_q == '0) ? split_addr_q : split_burst_addr_q;
  assign burst_in.len                = split_beat_q;
  assign burst_in.pending.entry_last = src_ring_word_i.last;
  assign burst_in.pending.end_offset = offset_next;
  assign burst_in.pending.words      = entry_words;

  // ==========================================================================
  // Data and burst queues
  // ==========================================================================
  // A burst is requested only once its last word is queued, so its W beats
  // can follow back to back. A stopped ring with no beat owed to the AXI port
  // flushes both queues, because nothing in them was issued.
  logic flush;

  assign flush     = stopped_q && owed_q == '0;
  assign data_pop  = axi_ring_w_take_i || (flush && data_out_valid);
  assign burst_pop = axi_ring_aw_take_i || (flush && burst_out_valid);

  cm_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (word_write),
      .in_ready_o (data_in_ready),
      .in_data_i  (src_ring_word_i.data),
      .out_valid_o(data_out_valid),
      .out_ready_i(data_pop),
      .out_data_o (ring_axi_w_data_o),
      .count_o    (data_count)
  );

  cm_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURST_DEPTH)
  ) u_burst_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_in_valid),
      .in_ready_o (burst_in_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_out_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_out_bits),
      .count_o    (burst_count)
  );

  assign burst_out           = burst_out_bits;
  assign ring_axi_w_valid_o  = data_out_valid;
  assign ring_axi_aw_valid_o = burst_out_valid && !stopped_q && pending_in_ready;
  assign ring_axi_aw_addr_o  = burst_out.addr;
  assign ring_axi_aw_len_o   = burst_out.len;

  // Entry in delivery
  // Set while a running or disabled ring has an accepted entry still to
  // request or a first word waiting, so that the AXI port can pace the other
  // ring against it. A stopped ring sends nothing and never reports it.
  logic deliver_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deliver_q <= 1'b0;
    end else begin
      deliver_q <= !stopped_q && (burst_out_valid || split_state_q == SPLIT_WRITE
          || (head_waiting && open));
    end
  end

  assign ring_axi_deliver_o = deliver_q;

  // ==========================================================================
  // Response tracking
  // ==========================================================================
  // A burst handed to the AXI port is always accepted there, so it is
  // tracked from the hand-over. AXI returns responses of one ID in order.
  cm_fifo #(
      .WIDTH(PENDING_W),
      .DEPTH(OUTSTANDING)
  ) u_pending_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_ring_aw_take_i),
      .in_ready_o (pending_in_ready),
      .in_data_i  (burst_out.pending),
      .out_valid_o(pending_out_valid),
      .out_ready_i(pending_pop),
      .out_data_o (pending_out_bits),
      .count_o    (pending_count)
  );

  assign pending_out = pending_out_bits;
  assign pending_pop = axi_ring_b_valid_i && pending_out_valid;
  assign b_okay      = !axi_ring_b_resp_i[1];
  assign commit      = pending_pop && !stopped_q && b_okay && pending_out.entry_last;
  assign error       = pending_pop && !stopped_q && !b_okay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (axi_ring_aw_take_i || axi_ring_w_take_i) begin
      owed_q <= owed_q + (axi_ring_aw_take_i ? OWED_W'(burst_out.len) + OWED_W'(1) : '0)
          - OWED_W'(axi_ring_w_take_i);
    end
  end

  // ==========================================================================
  // Ring state
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q      <= 1'b0;
      was_disabled_q <= 1'b1;
      settle_q       <= '0;
      write_ptr_q    <= '0;
    end else begin
      if (restart) begin
        stopped_q <= 1'b0;
      end else if (error) begin
        stopped_q <= 1'b1;
      end

      if (restart) begin
        was_disabled_q <= 1'b0;
      end else if (!enable) begin
        was_disabled_q <= 1'b1;
      end

      if (restart) begin
        settle_q <= SETTLE_W'(SPACE_LATENCY);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end

      if (restart) begin
        write_ptr_q <= read_ptr;
      end else if (commit) begin
        write_ptr_q <= pending_out.end_offset;
      end
    end
  end

  // ==========================================================================
  // Free space
  // ==========================================================================
  // The committed used space is staged over three cycles. Bytes of accepted
  // entries are counted in inflight_q, and a commit leaves inflight_q only
  // when the staged free space has caught up with the new write pointer, so
  // the sum of the two never undercounts. A read pointer write is seen a few
  // cycles late, which is the old pointer and allowed.
  logic [AXI_ADDR_W:0] free_diff;

  assign free_diff = {1'b0, space_limit_q} - {1'b0, space_used_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_diff_q  <= '0;
      space_used_q  <= '0;
      space_limit_q <= '0;
      space_free_q  <= '0;
      watermark_q   <= 1'b0;
    end else begin
      space_diff_q <= {1'b0, write_ptr_q} - {1'b0, read_ptr};
      space_used_q  <= space_diff_q[AXI_ADDR_W] ? space_diff_q[AXI_ADDR_W-1:0] + size
                                                : space_diff_q[AXI_ADDR_W-1:0];
      space_limit_q <= size - AXI_ADDR_W'(WORD_BYTES);
      space_free_q <= free_diff[AXI_ADDR_W] ? '0 : free_diff[AXI_ADDR_W-1:0];
      watermark_q   <= (regs_ring_cfg_i.watermark != '0)
          && (space_used_q >= regs_ring_cfg_i.watermark);
    end
  end

  logic [INFLIGHT_W-1:0] inflight_keep;
  logic [INFLIGHT_W-1:0] inflight_grow;

  assign inflight_keep = inflight_q - INFLIGHT_W'(commit_bytes_q[SPACE_LATENCY-1]);
  assign inflight_grow = inflight_keep + INFLIGHT_W'(need_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      for (int stage = 0; stage < SPACE_LATENCY; stage++) begin
        commit_bytes_q[stage] <= '0;
      end
    end else if (restart || error) begin
      inflight_q <= '0;
      for (int stage = 0; stage < SPACE_LATENCY; stage++) begin
        commit_bytes_q[stage] <= '0;
      end
    end else begin
      inflight_q        <= entry_accept ? inflight_grow : inflight_keep;
      commit_bytes_q[0] <= commit ? {pending_out.words, WORD_SHIFT'(0)} : '0;
      for (int stage = 1; stage < SPACE_LATENCY; stage++) begin
        commit_bytes_q[stage] <= commit_bytes_q[stage-1];
      end
    end
  end

  // ==========================================================================
  // Entry counting and drops
  // ==========================================================================
  // On a stop every accepted entry that is not committed is dropped, the
  // failing one included. Drops leave as one pulse a cycle.
  logic [ENTRY_COUNT_W-1:0] entries_next;
  logic [ENTRY_COUNT_W-1:0] drops_new;
  logic                     drop_emit;

  assign entries_next = entries_q + ENTRY_COUNT_W'(entry_accept) - ENTRY_COUNT_W'(commit);
  assign drops_new    = (error ? entries_next : '0) + ENTRY_COUNT_W'(entry_drop);
  assign drop_emit    = drop_pending_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q      <= '0;
      drop_pending_q <= '0;
      error_q        <= 1'b0;
      error_resp_q   <= '0;
    end else begin
      entries_q      <= (error || restart) ? '0 : entries_next;
      drop_pending_q <= drop_pending_q + drops_new - ENTRY_COUNT_W'(drop_emit);
      error_q        <= error;
      if (error) begin
        error_resp_q <= axi_ring_b_resp_i;
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  logic in_flight;

  assign in_flight = data_out_valid || burst_out_valid || pending_out_valid || owed_q != '0;

  assign ring_regs_status_o.write_ptr = write_ptr_q;
  assign ring_regs_status_o.stopped = stopped_q;
  assign ring_regs_status_o.draining  = stopped_q ? in_flight
      : !enable && (in_flight || split_state_q == SPLIT_WRITE);
  assign ring_regs_status_o.busy      = ring_regs_status_o.draining || (enable && !stopped_q
      && (in_flight || !head || src_ring_word_i.valid || drop_emit));

  assign ring_regs_event_o.drop = drop_emit;
  assign ring_regs_event_o.error = error_q;
  assign ring_regs_event_o.error_resp = error_resp_q;
  assign ring_regs_event_o.watermark = watermark_q;

  logic unused_counts;
  assign unused_counts = ^{data_count, burst_count, pending_count};

endmodule
