// ============================================================================
// cm_model_regs.c : APB register writes and reads
// ============================================================================

#include <string.h>

#include "cm_model.h"
#include "cm_model_core.h"
#include "cm_model_gain.h"
#include "cm_model_msr.h"
#include "cm_model_tof.h"

// ============================================================================
// Transfers
// ============================================================================
// A transfer holds at most 64 wait states, so its setup edge is at most 65
// edges before its completion
#define APB_WAIT_MAX 64

void cm_model_apb_transfer(int64_t setup, int pslverr, uint32_t rdata) {
  model.transfer.told  = 1;
  model.transfer.setup = setup;
  model.transfer.error = pslverr != 0;
  model.transfer.data  = rdata;
}

// The transfer told for this access, which is then used up. One that was not
// told is taken as the shortest, set up at the edge before its completion.
static transfer_t transfer_take(int64_t done) {
  transfer_t taken = model.transfer;

  memset(&model.transfer, 0, sizeof(model.transfer));
  if (taken.told && (taken.setup >= done || taken.setup < done - 1 - APB_WAIT_MAX)) {
    fprintf(stderr, "cm_model: transfer set up at edge %lld cannot complete at edge %lld, "
            "taken as set up at edge %lld\n", (long long)taken.setup, (long long)done,
            (long long)(done - 1));
    taken.told = 0;
  }
  if (!taken.told) {
    taken.setup = done - 1;
  }
  return taken;
}

// The edge of the transfer at which a write is judged. A write whose outcome
// changes within its transfer may end either way, so it takes the outcome
// the block gave, and one the block could not give is judged at completion so
// that the caller sees the difference. Untold, it is judged at completion.
static int64_t judge_edge(int (*refuse_window)(int, uint32_t, int, int64_t, int64_t), int addr,
                          uint32_t data, int strb, int64_t done, const transfer_t *transfer) {
  int64_t edge;

  if (!transfer->told || refuse_window(addr, data, strb, transfer->setup, done) >= 0) {
    return done;
  }
  for (edge = transfer->setup; edge <= done; edge++) {
    if (refuse_window(addr, data, strb, edge, edge) == transfer->error) {
      return edge;
    }
  }
  return done;
}

// A status read. Told the value the block returned, the model gives it back
// when some edge of the transfer allows it and the value at completion when
// none does. Untold, the value is known only when every edge gives it.
static int status_read(int (*allowed)(int64_t, int64_t, uint32_t),
                       int (*window)(int64_t, int64_t, uint32_t *),
                       const transfer_t *transfer, int64_t done, uint32_t *data) {
  if (!transfer->told) {
    return window(transfer->setup, done, data);
  }
  if (allowed(transfer->setup, done, transfer->data)) {
    *data = transfer->data;
  } else {
    window(done, done, data);
  }
  return 1;
}

// ============================================================================
// Multiplicity analyzer
// ============================================================================
// MSR_DONE for every run whose edge u + 48 the testbench has given
void msr_irq_sync(void) {
  int done = cm_msr_done_count();

  if (done > model.msr_done_seen) {
    model.irq_status |= IRQ_MSR_DONE;
    model.msr_done_seen = done;
  }
}

// The cause sets its bit at u + 49, so a run whose bit sets at or after the
// clearing write's edge raises it again
static void msr_irq_cleared(int64_t edge) {
  int64_t n0, c0, u;
  int     runs;

  cm_msr_run(&n0, &c0, &u, &runs);
  if (u >= 0 && u + 49 >= edge && u + 48 <= cm_msr_last_edge()) {
    model.msr_done_seen--;
  }
}

static int msr_write(int addr, uint32_t data, int strb, int64_t edge, const transfer_t *transfer) {
  int64_t check = judge_edge(cm_msr_refuse_window, addr, data, strb, edge, transfer);
  int     error = cm_msr_write(addr, data, strb, edge, check);

  if (error && cm_msr_cfg_error()) {
    model.irq_status |= IRQ_CFG_ERROR;
  }
  return error;
}

// Reads complete at the edge after the last one the analyzer was given
static int msr_status_read(const transfer_t *transfer, uint32_t *data) {
  int64_t done = cm_msr_last_edge() + 1;

  if (done <= 0) {
    *data = cm_msr_status(0);
    return 0;
  }
  return status_read(cm_msr_status_allowed, cm_msr_status_window, transfer, done, data);
}

// A low word captures the whole result, which is known only while IDLE
static int msr_window_read(int addr, const transfer_t *transfer, uint32_t *data) {
  int64_t  done   = cm_msr_last_edge() + 1;
  int      result = (addr - MSR_WINDOW_FIRST) >> 3;
  uint64_t value;

  if (addr & 4) {
    *data = model.msr_snapshot_known ? (uint32_t)(model.msr_snapshot >> 32) : 0;
    return model.msr_snapshot_known;
  }
  model.msr_snapshot_known = done > 0 && cm_msr_busy_window(transfer->setup, done) == 0;
  value                    = model.msr_snapshot_known ? cm_msr_result(result) : 0;
  model.msr_snapshot       = value;
  *data                    = (uint32_t)value;
  return model.msr_snapshot_known;
}

static int msr_register_read(int addr, const transfer_t *transfer, uint32_t *data) {
  if (addr == MSR_REG_FIRST + 4) {
    return msr_status_read(transfer, data);
  }
  *data = cm_msr_register(addr);
  return 1;
}

// ============================================================================
// Time of flight
// ============================================================================
static int tof_write(int addr, uint32_t data, int strb, int64_t edge, const transfer_t *transfer) {
  int64_t check = judge_edge(cm_tof_refuse_window, addr, data, strb, edge, transfer);
  int     error = cm_tof_write(addr, data, strb, edge, check);

  if (error && cm_tof_cfg_error()) {
    model.irq_status |= IRQ_CFG_ERROR;
  }
  return error;
}

// Reads complete at the edge after the last one the unit was given
static int tof_register_read(int addr, const transfer_t *transfer, uint32_t *data) {
  int64_t done = cm_tof_last_edge() + 1;

  if (addr == TOF_REG_STATUS) {
    return status_read(cm_tof_status_allowed, cm_tof_status_window, transfer, done, data);
  }
  *data = cm_tof_register(addr);
  return 1;
}

// A bin is known while no edge the read can sample is PAIRING or DRAINING
// and no clear falls among them
static int tof_window_read(int addr, const transfer_t *transfer, uint32_t *data) {
  int     slot  = (addr - TOF_WINDOW_FIRST) >> 9;
  int     bin   = ((addr - TOF_WINDOW_FIRST) & 0x1FF) >> 2;
  int64_t first = transfer->setup;
  int64_t edge;

  *data = cm_tof_bin(slot, bin);
  for (edge = first; edge <= cm_tof_last_edge() + 1; edge++) {
    if (cm_tof_status(edge) & TOF_IN_PAIRS) {
      return 0;
    }
  }
  return cm_tof_bin_at(slot, bin, first > 0 ? first : 0) == *data;
}

static void tof_edges_to(int64_t last) {
  while (cm_tof_last_edge() < last) {
    cm_tof_edge(cm_tof_last_edge() + 1);
  }
}

// Every strobe up to `edge` is known once the engine has issued up to the
// horizon, so each edge is given with its strobes and then ended
void tof_feed(int64_t edge) {
  while (model.tof_strobes.count && model.tof_strobes.items[0].edge <= edge) {
    const strobe_t *top = &model.tof_strobes.items[0];
    tof_edges_to(top->edge - 1);
    cm_tof_strobe(top->edge, top->channel, top->class_id, top->fine);
    heap_pop(&model.tof_strobes);
  }
  tof_edges_to(edge);
}

// ============================================================================
// Gain tracking
// ============================================================================
// Refusals depend on IDLE and the register values alone, which do not change
// within a transfer, so a write is judged at its completion
static int gain_write(int addr, uint32_t data, int strb, int64_t edge, int idle) {
  int error = cmm_gain_write(addr, data, strb, edge, idle);

  if (error && cmm_gain_cfg_error()) {
    model.irq_status |= IRQ_CFG_ERROR;
  }
  return error;
}

// ============================================================================
// APB writes
// ============================================================================
static uint32_t merge(uint32_t old, uint32_t data, int strb) {
  uint32_t mask = 0;
  int      byte;

  for (byte = 0; byte < 4; byte++) {
    if (strb & (1 << byte)) {
      mask |= 0xFFu << (8 * byte);
    }
  }
  return (old & ~mask) | (data & mask);
}

static int refuse_busy(void) {
  model.irq_status |= IRQ_CFG_ERROR;
  return 1;
}

// ============================================================================
// Bank writes
// ============================================================================
// The rules below give the outcome of a model page, ARM = 1 or swap-time
// write checked at one edge: 1 accepted, 0 refused, -1 either, where the
// model cannot place the edge IDLE sets or the drain ends.

// STATUS.IDLE at an edge of the transfer: 1 set, 0 clear, -1 unknown
static int idle_at(int64_t edge, int idle) {
  if (idle == CMM_IDLE_SET) {
    return 1;
  }
  if (idle != CMM_IDLE_RISING) {
    return 0;
  }
  if (idle_known_at(edge)) {
    return 1;
  }
  return run_holds(edge) ? 0 : -1;
}

// Whether a bank is STANDBY at `edge`: 1, 0 or -1
static int bank_standby(int64_t edge, int bank) {
  int active;
  int state[2];
  int known = bank_states(edge, &active, state);

  if (!known && bank != active) {
    return -1;
  }
  return state[bank] == BANK_STANDBY;
}

// While not idle the model page reaches only a STANDBY bank with no swap armed
static int page_rule(int64_t edge, int idle) {
  int idle_now = idle_at(edge, idle);
  int standby  = arm_reads(edge) ? 0 : bank_standby(edge, model.bank_sel & 1);

  if (idle_now == 1 || standby == 1) {
    return 1;
  }
  return idle_now < 0 || standby < 0 ? -1 : 0;
}

// ARM = 1 is accepted while ARM reads 1, and arms while the other bank is
// STANDBY
static int arm_rule(int64_t edge, int idle) {
  int active;
  int state[2];

  (void)idle;
  if (arm_reads(edge)) {
    return 1;
  }
  bank_states(edge, &active, state);
  return bank_standby(edge, !active);
}

static int swap_time_rule(int64_t edge, int idle) {
  (void)idle;
  return !arm_reads(edge);
}

// Whether a bank write is accepted, and the edge it is checked at. A write
// whose transfer meets a change of state takes the block's outcome at the
// latest edge that allows it, so a transfer whose completion edge agrees is
// checked there. An outcome that no edge allows is not taken, so the caller
// sees the difference. Untold, or where another refusal of the write hides
// the outcome (not decisive), the write is checked at its completion.
static int bank_judge(int (*rule)(int64_t, int), int idle, int64_t done,
                      const transfer_t *transfer, int decisive, int64_t *check) {
  int64_t edge;

  *check = done;
  if (transfer->told && decisive) {
    for (edge = done; edge >= transfer->setup; edge--) {
      int outcome = rule(edge, idle);
      if (outcome < 0 || outcome == !transfer->error) {
        *check = edge;
        return !transfer->error;
      }
    }
  }
  return rule(done, idle) == 1;
}

static int page_writable(int64_t done, int idle, const transfer_t *transfer, int decisive) {
  int64_t check;

  return bank_judge(page_rule, idle, done, transfer, decisive, &check);
}

static int page_readable(int64_t edge, int idle) {
  int active;
  int state[2];

  if (idle) {
    return 1;
  }
  bank_states(edge, &active, state);
  return state[model.bank_sel & 1] == BANK_STANDBY;
}

static void busy_clear(int64_t edge) {
  int index;

  model.busy_from  = edge + 1;
  model.busy_edges = 0;
  for (index = 0; index < model.span_count; index++) {
    model.busy_edges += span_busy(&model.spans[index]);
  }
}

static int write_swap_ctrl(uint32_t data, int strb, int64_t edge, const transfer_t *transfer) {
  int64_t check;

  if (!(strb & 1) || (!(data & 1) && !arm_reads(edge))) {
    return 0;
  }

  // An ARM = 1 write over edges e_s + 2 to e_s + 4 of a swap made while idle
  // can be accepted as a write that changes nothing or as one that arms. The
  // block's PSLVERR does not tell them apart, so the later edge is taken.
  if (data & 1) {
    if (!bank_judge(arm_rule, CMM_IDLE_CLEAR, edge, transfer, 1, &check)) {
      return refuse_busy();
    }
    if (arm_reads(check)) {
      return 0;
    }
    model.armed       = 1;
    model.arm_from    = edge + 1;
    model.arm_until   = CMM_NEVER;
    model.arm_checked = edge;
    model.swap_time   = (((uint64_t)model.swap_hi << 32) | model.swap_lo) & CMM_TS_MASK;
    return 0;
  }

  // A disarm is too late once the swap edge is at or before the next edge
  swap_resolve(edge + 1);
  model.disarm_edge    = edge;
  model.disarm_meeting = 0;
  if (model.armed) {
    model.armed     = 0;
    model.arm_until = edge + 1;
    if (swap_search(edge + 2, edge + 2) == edge + 2) {
      model.disarm_meeting = 4;
    }
  } else if (model.swap_count && model.swaps[model.swap_count - 1].edge >= edge - 1) {
    model.disarm_meeting = (int)(model.swaps[model.swap_count - 1].edge - edge) + 2;
  }
  return 0;
}

static int write_global(int offset, uint32_t data, int strb, int64_t edge, int idle,
                        const transfer_t *transfer) {
  uint32_t value;
  int64_t  check;

  switch (offset) {
    case REG_CTRL:
      value = merge(model.ctrl, data, strb) & 1;
      if (value) {
        if (idle != CMM_IDLE_SET || model.latency < (uint32_t)latency_min() || !gates_ok()) {
          return 1;
        }
        if (!model.ctrl) {
          cmm_front_run_start(edge);
          cm_tof_run_start(edge);
          if (model.run_count == IDLE_HISTORY) {
            memmove(&model.run_on[0], &model.run_on[1], sizeof(int64_t) * (IDLE_HISTORY - 1));
            memmove(&model.run_off[0], &model.run_off[1], sizeof(int64_t) * (IDLE_HISTORY - 1));
            model.run_count--;
          }
          model.run_on[model.run_count]  = edge;
          model.run_off[model.run_count] = CMM_NEVER;
          model.run_count++;
        }
        idle_push(model.idle_breaks, &model.idle_break_count, edge);
      } else if (model.ctrl) {
        cmm_front_run_stop(edge);
        if (model.run_count) {
          model.run_off[model.run_count - 1] = edge;
        }
      }
      model.ctrl = value;
      return 0;

    case REG_LATENCY:
      if (idle != CMM_IDLE_SET) {
        return refuse_busy();
      }
      value = merge(model.latency, data, strb) & 0xFFF;
      if (value < (uint32_t)latency_min()) {
        return 1;
      }
      model.latency = value;
      update_dead_times();
      return 0;

    case REG_MODEL:
      value = merge(model.bank[model.bank_sel].trees, data, strb) & 0x7F;
      if (!page_writable(edge, idle, transfer, value >= 1 && value <= CMM_TREES)) {
        return refuse_busy();
      }
      if (value < 1 || value > CMM_TREES) {
        return 1;
      }
      if (value > model.tree_max) {
        return refuse_busy();
      }
      model.bank[model.bank_sel].trees = value;
      return 0;

    case REG_BASE_SCORE:
    case REG_CLASSES:
    case REG_BASE_SCORE_1:
    case REG_BASE_SCORE_2:
    case REG_BASE_SCORE_3:
      if (!page_writable(edge, idle, transfer, 1)) {
        return refuse_busy();
      }
      value = merge(cmm_class_read(model.bank_sel, offset), data, strb);
      if (cmm_class_write(model.bank_sel, offset, value)) {
        return refuse_busy();
      }
      return 0;

    case REG_TREE_MAX:
      if (idle != CMM_IDLE_SET) {
        return refuse_busy();
      }
      value = merge(model.tree_max, data, strb) & 0x7F;
      if (value < 1 || value > CMM_TREES) {
        return 1;
      }
      if (value < model.bank[0].trees || value < model.bank[1].trees) {
        return refuse_busy();
      }
      model.tree_max = value;
      update_dead_times();
      return 0;

    case REG_BANK_SEL:
      model.bank_sel = merge(model.bank_sel, data, strb) & 1;
      return 0;

    case REG_SWAP_CTRL:
      return write_swap_ctrl(data, strb, edge, transfer);

    case REG_SWAP_LO:
    case REG_SWAP_HI:
      if (!bank_judge(swap_time_rule, CMM_IDLE_CLEAR, edge, transfer, 1, &check)) {
        return refuse_busy();
      }
      if (offset == REG_SWAP_LO) {
        model.swap_lo = merge(model.swap_lo, data, strb);
      } else {
        model.swap_hi = merge(model.swap_hi, data, strb) & 0xFFFF;
      }
      return 0;

    case REG_BANK_STATUS:
      return 1;

    case REG_SYNC_LO:
    case REG_SYNC_HI:
      if (model.sync_write_edge != edge) {
        model.sync_before = ((uint64_t)model.sync_hi << 32) | model.sync_lo;
        model.sync_write_edge = edge;
      }
      if (offset == REG_SYNC_LO) {
        model.sync_lo = merge(model.sync_lo, data, strb);
      } else {
        model.sync_hi = merge(model.sync_hi, data, strb) & 0xFFFF;
      }
      return 0;

    case REG_IRQ_STATUS:
      model.irq_status &= ~merge(0, data, strb);
      if (merge(0, data, strb) & IRQ_BANK_DRAINED) {
        model.drained_clear = edge;
      }
      if (merge(0, data, strb) & IRQ_MSR_DONE) {
        msr_irq_cleared(edge);
      }
      if ((merge(0, data, strb) & IRQ_GAIN_LIMIT) && cmm_gain_irq_clear(edge, model.edge)) {
        model.irq_status |= IRQ_GAIN_LIMIT;
      }
      return 0;

    case REG_IRQ_ENABLE:
      model.irq_enable = merge(model.irq_enable, data, strb) & IRQ_CAUSES;
      return 0;

    case REG_ENGINE_BUSY:
    case REG_ENGINE_CYCLES:
      busy_clear(edge);
      return 0;

    case REG_WAIT_MAX:
    case REG_FAB_DROP_EVENT:
    case REG_FAB_DROP_HIST:
      return 0;

    case REG_LATE_COUNT:
      route(edge);
      model.late_count = 0;
      return 0;

    case REG_FAB_DROP_WAVE:
      route(edge);
      model.fab_drop_wave = 0;
      return 0;

    case REG_HIST_DROPS:
      route(edge);
      model.hist_drops = 0;
      return 0;

    case REG_HIST_CTRL:
      route(edge);
      value = merge(model.hist_bank << 4, data, strb);
      if (((value >> 4) & 1) != model.hist_bank) {
        filter_race(edge, (value >> 4) & 1);
      }
      model.hist_bank = (value >> 4) & 1;
      if (value & 1) {
        memset(model.hist, 0, sizeof(model.hist));
        memset(model.hist_minus, 0, sizeof(model.hist_minus));
        memset(model.hist_plus, 0, sizeof(model.hist_plus));
        model.clear_until = edge + 1 + CMM_CLEAR_CYCLES;
        idle_push(model.idle_breaks, &model.idle_break_count, edge);
      }
      return 0;

    case REG_HIST_SCORE:
      route(edge);
      model.hist_score = merge(model.hist_score, data, strb) & 0x1FFFFFFF;
      return 0;

    case REG_HIST_ENERGY:
      route(edge);
      model.hist_energy = merge(model.hist_energy, data, strb) & 0x1F1FFFFF;
      return 0;

    default:
      return 1;
  }
}

static int write_ring(int ring, int offset, uint32_t data, int strb) {
  uint32_t value;

  switch (offset) {
    case RING_CTRL:
      value = merge(model.ring_ctrl[ring], data, strb) & 1;
      if (value && !model.ring_ctrl[ring] &&
          (model.ring_size[ring] < 64 || model.ring_rptr[ring] >= model.ring_size[ring])) {
        return 1;
      }
      if (value && wave_draining(ring)) {
        return 1;
      }
      model.ring_ctrl[ring] = value;
      return 0;

    case RING_BASE:
      if (model.ring_ctrl[ring]) {
        return 1;
      }
      model.ring_base[ring] = merge(model.ring_base[ring], data, strb) & ~7u;
      return 0;

    case RING_SIZE:
      if (model.ring_ctrl[ring]) {
        return 1;
      }
      model.ring_size[ring] = merge(model.ring_size[ring], data, strb) & ~7u;
      return 0;

    case RING_RPTR:
      value = merge(model.ring_rptr[ring], data, strb) & ~7u;
      if (value >= model.ring_size[ring]) {
        return 1;
      }
      model.ring_rptr[ring] = value;
      return 0;

    case RING_WMARK:
      model.ring_wmark[ring] = merge(model.ring_wmark[ring], data, strb);
      return 0;

    case RING_DROPS:
      return 0;

    default:
      return 1;
  }
}

static int channel_value_ok(int offset, uint32_t value) {
  switch (offset) {
    case CH_CTRL: {
      uint32_t lag = (value >> 8) & 0xF;
      return lag >= 1 && lag <= 8;
    }
    case CH_TRIGGER: {
      uint32_t threshold = value & 0x3FFF;
      uint32_t rearm     = (value >> 16) & 0x3FFF;
      return rearm >= 1 && rearm <= threshold;
    }
    case CH_GATE0: {
      uint32_t pre    = value & 0x1F;
      uint32_t shortl = (value >> 8) & 0xFF;
      uint32_t longl  = (value >> 16) & 0xFF;
      uint32_t window = (value >> 24) & 0x1F;
      return pre <= 16 && shortl >= 1 && longl >= 1 && window >= 1 && window <= 16;
    }
    case CH_GATE1:
      return ((value >> 24) & 0xFF) >= 1;
    default:
      return 1;
  }
}

static int write_channel(int ch, int offset, uint32_t data, int strb, int64_t edge, int idle,
                         const transfer_t *transfer) {
  static const uint32_t masks[11] = {
    0x00000FF3, 0x3FFF3FFF, 0x3FFF3FFF, 0x00003FFF, 0x0FFF0FFF, 0,
    0x1FFFFF1F, 0xFF07FFFF, 0x001FFFFF, 0x0000FFFF, 0x00FFFFFF
  };
  uint32_t value;

  switch (offset) {
    case CH_DEAD_TIME_EFF:
      return 1;

    case CH_SINKS:
      route(edge);
      model.chan_sinks[ch] = merge(model.chan_sinks[ch], data, strb) & 0x00FF0FFF;
      return 0;

    case CH_TRIGGERS:
      cmm_front.chan[ch].triggers = 0;
      return 0;

    case CH_LOSSES:
      cmm_front.chan[ch].losses = 0;
      return 0;

    case CH_OVERRUNS:
      cmm_front.chan[ch].overruns = 0;
      return 0;

    case CH_UNDERRUNS:
      cmm_front.chan[ch].underruns = 0;
      return 0;

    case CH_SCORE_THRESHOLD:
      if (!page_writable(edge, idle, transfer, 1)) {
        return refuse_busy();
      }
      model.bank[model.bank_sel].threshold[ch] =
          merge(model.bank[model.bank_sel].threshold[ch], data, strb) & 0xFFFFFF;
      return 0;

    default:
      break;
  }

  if (idle != CMM_IDLE_SET) {
    return refuse_busy();
  }
  value = merge(model.chan_reg[ch][offset / 4], data, strb) & masks[offset / 4];
  if (!channel_value_ok(offset, value)) {
    return 1;
  }
  model.chan_reg[ch][offset / 4] = value;
  decode_channel(ch);
  update_dead_times();
  if (offset == CH_ENERGY) {
    cmm_gain_base(ch, (int)(value & 0xFFFF), edge);
  }
  return 0;
}

static int write_model_window(int offset, uint32_t data, int strb, int64_t edge, int idle,
                              const transfer_t *transfer) {
  bank_t *bank = &model.bank[model.bank_sel & 1];
  int     tree = offset >> 9;
  int     word = offset & 0x1FF;

  if (word >= 4 * CMM_NODES && (word < 0x100 || word >= 0x100 + 4 * CMM_LEAF_PAIRS)) {
    return 1;
  }
  if (!page_writable(edge, idle, transfer, (strb & 0xF) == 0xF)) {
    return refuse_busy();
  }
  if ((strb & 0xF) != 0xF) {
    return 1;
  }
  if (word < 0x100) {
    bank->node[tree][word >> 2]       = data & 0x1FFFFFF;
    bank->node_known[tree][word >> 2] = 1;
  } else {
    bank->leaf[tree][(word - 0x100) >> 2]       = data;
    bank->leaf_known[tree][(word - 0x100) >> 2] = 1;
  }
  return 0;
}

int cm_model_apb_write(int addr, uint32_t data, int strb, int64_t edge, int idle) {
  transfer_t transfer = transfer_take(edge);

  addr &= 0xFFFF;
  msr_irq_sync();
  if (idle == CMM_IDLE_SET) {
    idle_push(model.idle_seen, &model.idle_seen_count, edge);
  }
  if (addr & 3) {
    return 1;
  }
  if (addr >= 0x8000) {
    return write_model_window(addr - 0x8000, data, strb, edge, idle, &transfer);
  }
  if (addr >= 0x4000) {
    return 1;
  }
  if (addr >= 0x0400 && addr < 0x0800) {
    return write_channel((addr - 0x0400) >> 6, addr & 0x3F, data, strb, edge, idle,
                         &transfer);
  }
  if (addr >= 0x0100 && addr < 0x0180) {
    return write_ring((addr - 0x0100) >> 6, addr & 0x3F, data, strb);
  }
  if (addr >= GAIN_REG_FIRST && addr < GAIN_REG_END) {
    return gain_write(addr, data, strb, edge, idle == CMM_IDLE_SET);
  }
  if (addr >= MSR_REG_FIRST && addr < MSR_REG_END) {
    return msr_write(addr, data, strb, edge, &transfer);
  }
  if (addr >= TOF_REG_FIRST && addr < TOF_REG_END) {
    return tof_write(addr, data, strb, edge, &transfer);
  }
  if (addr < 0x0100) {
    return write_global(addr, data, strb, edge, idle, &transfer);
  }
  return 1;
}

// ============================================================================
// APB reads
// ============================================================================
static int mapped(int addr) {
  int offset;

  if (addr & 3) {
    return 0;
  }
  if (addr >= 0x8000) {
    offset = (addr - 0x8000) & 0x1FF;
    return offset < 4 * CMM_NODES || (offset >= 0x100 && offset < 0x100 + 4 * CMM_LEAF_PAIRS);
  }
  if (addr >= 0x4000) {
    return 1;
  }
  if (addr >= 0x0400 && addr < 0x0800) {
    return 1;
  }
  if (addr >= 0x0100 && addr < 0x0180) {
    return (addr & 0x3F) <= RING_DROPS;
  }
  if (addr >= MSR_WINDOW_FIRST && addr < MSR_WINDOW_END) {
    return 1;
  }
  if (addr >= GAIN_REG_FIRST && addr < GAIN_REG_END) {
    return cmm_gain_mapped(addr);
  }
  if (addr >= MSR_REG_FIRST && addr < MSR_REG_END) {
    return 1;
  }
  if (addr >= TOF_WINDOW_FIRST && addr < TOF_WINDOW_END) {
    return 1;
  }
  if (addr >= TOF_REG_FIRST && addr < TOF_REG_END) {
    return cm_tof_mapped(addr);
  }
  return addr <= REG_BASE_SCORE_3;
}

int cm_model_apb_read_error(int addr, int idle) {
  addr &= 0xFFFF;
  if (!mapped(addr)) {
    return 1;
  }
  return addr >= 0x8000 && !page_readable(model.edge + 1, idle);
}

// sample
static int swap_register_read(int offset, const transfer_t *transfer, uint32_t *data) {
  return cm_model_swap_read(offset, transfer->setup, model.edge + 1, data);
}

static int read_global(int offset, const transfer_t *transfer, uint32_t *data) {
  switch (offset) {
    case REG_ID:            *data = 0x43505344; return 1;
    case REG_VERSION:       *data = 0x00060000; return 1;
    case REG_CTRL:          *data = model.ctrl; return 1;
    case REG_LATENCY:       *data = model.latency; return 1;
    case REG_LATENCY_MIN:   *data = (uint32_t)latency_min(); return 1;
    case REG_MODEL:         *data = model.bank[model.bank_sel].trees; return 1;
    case REG_BASE_SCORE:
    case REG_CLASSES:
    case REG_BASE_SCORE_1:
    case REG_BASE_SCORE_2:
    case REG_BASE_SCORE_3:  *data = cmm_class_read(model.bank_sel, offset); return 1;
    case REG_TREE_MAX:      *data = model.tree_max; return 1;
    case REG_BANK_SEL:      *data = model.bank_sel; return 1;
    case REG_SWAP_LO:       *data = model.swap_lo; return 1;
    case REG_SWAP_HI:       *data = model.swap_hi; return 1;
    case REG_SWAP_CTRL:
    case REG_BANK_STATUS:   return swap_register_read(offset, transfer, data);
    case REG_SYNC_LO:       *data = model.sync_lo; return 1;
    case REG_SYNC_HI:       *data = model.sync_hi; return 1;
    case REG_IRQ_ENABLE:    *data = model.irq_enable; return 1;
    case REG_LATE_COUNT:    *data = model.late_count; return 1;
    case REG_HIST_SCORE:    *data = model.hist_score; return 1;
    case REG_HIST_ENERGY:   *data = model.hist_energy; return 1;
    default:                *data = 0; return 0;
  }
}

static int read_ring(int ring, int offset, uint32_t *data) {
  switch (offset) {
    case RING_CTRL:  *data = model.ring_ctrl[ring]; return 1;
    case RING_BASE:  *data = model.ring_base[ring]; return 1;
    case RING_SIZE:  *data = model.ring_size[ring]; return 1;
    case RING_RPTR:  *data = model.ring_rptr[ring]; return 1;
    case RING_WMARK: *data = model.ring_wmark[ring]; return 1;
    default:         *data = 0; return 0;
  }
}

static int read_channel(int ch, int offset, uint32_t *data) {
  const cmm_channel_t *chan = &cmm_front.chan[ch];

  switch (offset) {
    case CH_DEAD_TIME_EFF: *data = (uint32_t)cmm_front.cfg[ch].dead_time_eff; return 1;
    case CH_SINKS:         *data = model.chan_sinks[ch]; return 1;
    case CH_TRIGGERS:      *data = chan->triggers; return 1;
    case CH_LOSSES:        *data = chan->losses; return 1;
    case CH_OVERRUNS:      *data = chan->overruns; return 1;
    case CH_UNDERRUNS:     *data = chan->underruns; return 1;
    case CH_SCORE_THRESHOLD:
      *data = model.bank[model.bank_sel].threshold[ch];
      return 1;
    default:               *data = model.chan_reg[ch][offset / 4]; return 1;
  }
}

// Completion edge of a read given now: the edge after the last one that the
// unit behind the address was given
static int64_t read_done(int addr) {
  if ((addr >= TOF_WINDOW_FIRST && addr < TOF_WINDOW_END) ||
      (addr >= TOF_REG_FIRST && addr < TOF_REG_END)) {
    return cm_tof_last_edge() + 1;
  }
  if (((addr >= MSR_WINDOW_FIRST && addr < MSR_WINDOW_END) ||
       (addr >= MSR_REG_FIRST && addr < MSR_REG_END)) && cm_msr_last_edge() >= 0) {
    return cm_msr_last_edge() + 1;
  }
  return model.edge + 1;
}

int cm_model_apb_read(int addr, uint32_t *data) {
  transfer_t transfer;

  addr &= 0xFFFF;
  transfer = transfer_take(read_done(addr));
  *data    = 0;
  msr_irq_sync();
  if (!mapped(addr)) {
    return 0;
  }
  if (addr >= 0x8000) {
    const bank_t *bank = &model.bank[model.bank_sel & 1];
    int           tree = (addr - 0x8000) >> 9;
    int           word = (addr - 0x8000) & 0x1FF;
    if (word < 0x100) {
      *data = bank->node[tree][word >> 2];
      return bank->node_known[tree][word >> 2];
    }
    *data = bank->leaf[tree][(word - 0x100) >> 2];
    return bank->leaf_known[tree][(word - 0x100) >> 2];
  }
  if (addr >= 0x4000) {
    *data = model.hist[(addr - 0x4000) >> 2];
    return quiescent();
  }
  if (addr >= TOF_WINDOW_FIRST && addr < TOF_WINDOW_END) {
    return tof_window_read(addr, &transfer, data);
  }
  if (addr >= MSR_WINDOW_FIRST && addr < MSR_WINDOW_END) {
    return msr_window_read(addr, &transfer, data);
  }
  if (addr >= 0x0400 && addr < 0x0800) {
    return read_channel((addr - 0x0400) >> 6, addr & 0x3F, data);
  }
  if (addr >= TOF_REG_FIRST) {
    return tof_register_read(addr, &transfer, data);
  }
  if (addr >= MSR_REG_FIRST) {
    return msr_register_read(addr, &transfer, data);
  }
  if (addr >= GAIN_REG_FIRST) {
    return cmm_gain_read(addr, model.edge + 1, data);
  }
  if (addr >= 0x0100) {
    return read_ring((addr - 0x0100) >> 6, addr & 0x3F, data);
  }
  return read_global(addr, &transfer, data);
}
