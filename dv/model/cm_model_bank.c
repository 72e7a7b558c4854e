// ============================================================================
// cm_model_bank.c : model banks, swap edge and drain
// ============================================================================

#include <string.h>

#include "cm_model.h"
#include "cm_model_core.h"

// ============================================================================
// Swap edge and bank states
// ============================================================================
#define TS_HALF    (((uint64_t)1) << 47)
#define SWAP_DELAY 3

// First edge in [from, to] at which (TS(e) - S) mod 2^48 < 2^47, or CMM_NEVER.
// Between sync loads TS counts up by one an edge, so each stretch is solved
// directly.
int64_t swap_search(int64_t from, int64_t to) {
  int64_t start = from;

  while (start <= to) {
    int64_t  end = to;
    uint64_t distance;
    uint64_t ahead;
    int      index;
    for (index = 0; index < cmm_front.sync_count; index++) {
      int64_t load = cmm_front.sync[index].edge;
      if (load > start && load - 1 < end) {
        end = load - 1;
      }
    }
    distance = (cmm_timestamp(start) - model.swap_time) & CMM_TS_MASK;
    if (distance < TS_HALF) {
      return start;
    }
    ahead = CMM_TS_MASK + 1 - distance;
    if ((int64_t)ahead <= end - start) {
      return start + (int64_t)ahead;
    }
    start = end + 1;
  }
  return CMM_NEVER;
}

static int bank_before(int index) {
  return index > 0 ? model.swaps[index - 1].bank : (model.swap_count ? !model.swaps[0].bank : 0);
}

static void swap_fire(int64_t edge) {
  swap_t *swap;
  int     old_bank = model.swap_count ? model.swaps[model.swap_count - 1].bank : 0;

  if (model.swap_count == SWAP_HISTORY) {
    memmove(&model.swaps[0], &model.swaps[1], sizeof(swap_t) * (SWAP_HISTORY - 1));
    model.swap_count--;
    model.swaps_dropped++;
  }
  swap          = &model.swaps[model.swap_count++];
  swap->edge    = edge;
  swap->bank    = !old_bank;
  swap->latency = model.latency;
  model.armed     = 0;
  model.arm_until = edge + SWAP_DELAY - 1;
}

// The compare has been evaluated for every edge up to `edge`
void swap_resolve(int64_t edge) {
  int64_t found;

  if (!model.armed || edge <= model.arm_checked) {
    return;
  }
  found = swap_search(model.arm_checked + 1, edge);
  model.arm_checked = edge;
  if (found != CMM_NEVER) {
    swap_fire(found);
  }
}

// Bank of a pulse whose trigger sample's port edge is `port_edge`
int bank_of(int64_t port_edge) {
  int index;

  swap_resolve(port_edge);
  for (index = model.swap_count - 1; index >= 0; index--) {
    if (model.swaps[index].edge <= port_edge) {
      return model.swaps[index].bank;
    }
  }
  return bank_before(0);
}

int arm_reads(int64_t edge) {
  swap_resolve(edge);
  return model.arm_from != CMM_NEVER && edge >= model.arm_from && edge <= model.arm_until;
}

// The old bank is STANDBY from an edge in [*first, *last]. It is DRAINING
// from e_s + 3 for L edges, and ends early at the edge after the first edge
// of the drain at which STATUS.IDLE is set. The model does not compute IDLE,
// so it narrows the range from idle seen by the testbench and from edges at
// which RUN or pulses in flight keep IDLE clear.
static void drain_bounds(const swap_t *swap, int64_t *first, int64_t *last) {
  int64_t start = swap->edge + SWAP_DELAY;
  int64_t stop  = swap->edge + swap->latency + SWAP_DELAY - 1;
  int64_t busy  = start - 1;
  int     index;

  *last = stop + 1;
  if (idle_known_at(start)) {
    *first = start + 1;
    *last  = start + 1;
    return;
  }
  for (index = 0; index < model.idle_seen_count; index++) {
    int64_t seen = model.idle_seen[index];
    if (seen > start && seen <= stop && seen + 1 < *last) {
      *last = seen + 1;
    }
  }

  // RUN set at the start of the drain keeps IDLE clear until it is cleared
  for (index = 0; index < model.run_count; index++) {
    int64_t run_end = model.run_off[index] == CMM_NEVER ? model.edge + 1 : model.run_off[index];
    if (model.run_on[index] + 1 <= start && run_end >= start && run_end > busy) {
      busy = run_end;
    }
  }
  *first = busy + 2 > start + 1 ? busy + 2 : start + 1;
  if (*first > *last) {
    *first = *last;
  }
}

// States as seen by an access at `edge`. Returns 0 when they depend on an
// IDLE edge the model cannot place, and the old bank is then given as
// DRAINING up to the latest edge the drain can end at.
int bank_states(int64_t edge, int *active, int state[2]) {
  int     index;
  int64_t first, last;

  swap_resolve(edge);
  for (index = model.swap_count - 1; index >= 0; index--) {
    if (model.swaps[index].edge + SWAP_DELAY <= edge) {
      break;
    }
  }
  if (index < 0) {
    *active  = bank_before(0);
    state[*active]  = BANK_ACTIVE;
    state[!*active] = BANK_STANDBY;
    return 1;
  }
  *active = model.swaps[index].bank;
  state[*active] = BANK_ACTIVE;
  drain_bounds(&model.swaps[index], &first, &last);
  state[!*active] = edge >= last ? BANK_STANDBY : BANK_DRAINING;
  return edge < first || edge >= last;
}

// BANK_DRAINED as seen at `edge`: 1 set, 0 clear, -1 unknown
static int drained_cause(int64_t edge) {
  int result = 0;
  int index;

  swap_resolve(edge);
  for (index = 0; index < model.swap_count; index++) {
    int64_t first, last;
    drain_bounds(&model.swaps[index], &first, &last);
    if (last <= edge && first >= model.drained_clear) {
      return 1;
    }
    if (first <= edge && last >= model.drained_clear) {
      result = -1;
    }
  }
  return result;
}

// ============================================================================
// Idle
// ============================================================================
void idle_push(int64_t *list, int *count, int64_t edge) {
  if (*count && list[*count - 1] >= edge) {
    return;
  }
  if (*count == IDLE_HISTORY) {
    memmove(&list[0], &list[1], sizeof(int64_t) * (IDLE_HISTORY - 1));
    (*count)--;
  }
  list[(*count)++] = edge;
}

// IDLE is known set at `edge` when it was seen set at an edge y <= edge and
// no write since y could have cleared it
int idle_known_at(int64_t edge) {
  int64_t seen = CMM_NEVER;
  int     index;

  for (index = model.idle_seen_count - 1; index >= 0; index--) {
    if (model.idle_seen[index] <= edge) {
      seen = model.idle_seen[index];
      break;
    }
  }
  if (seen == CMM_NEVER) {
    return 0;
  }
  for (index = 0; index < model.idle_break_count; index++) {
    if (model.idle_breaks[index] >= seen && model.idle_breaks[index] < edge) {
      return 0;
    }
  }
  return 1;
}

// RUN reads 1 at `edge`, from the edge after an accepted RUN = 1 write to the
// completion edge of the RUN = 0 write, so IDLE is clear there
int run_holds(int64_t edge) {
  int index;

  for (index = 0; index < model.run_count; index++) {
    if (edge > model.run_on[index] && edge <= model.run_off[index]) {
      return 1;
    }
  }
  return 0;
}

// ============================================================================
// Model banks
// ============================================================================
int cm_model_active_bank(void) {
  return bank_of(model.edge + 1);
}

int cm_model_pulse_bank(int64_t port_edge) {
  return bank_of(port_edge);
}

int cm_model_swap_count(void) {
  swap_resolve(model.edge + 1);
  return model.swaps_dropped + model.swap_count;
}

int64_t cm_model_swap_edge(int index) {
  int kept = index - model.swaps_dropped;

  swap_resolve(model.edge + 1);
  return kept >= 0 && kept < model.swap_count ? model.swaps[kept].edge : -1;
}

// Registers that change with the swap pipeline, as seen at `edge`
static uint32_t swap_register(int offset, int64_t edge, int *known) {
  int      active;
  int      state[2];
  uint32_t value = 0;

  *known = 1;
  if (offset == REG_SWAP_CTRL) {
    return (uint32_t)arm_reads(edge);
  }
  *known = bank_states(edge, &active, state);
  value  = (uint32_t)active | ((uint32_t)state[0] << 4) | ((uint32_t)state[1] << 6);
  return value;
}

// The value is known when it is the same at every edge the transfer can
int cm_model_swap_read(int addr, int64_t first, int64_t last, uint32_t *data) {
  int64_t edge;
  int     known = 1;

  addr &= 0xFFFF;
  if (addr != REG_SWAP_CTRL && addr != REG_BANK_STATUS) {
    *data = 0;
    return 0;
  }
  *data = swap_register(addr, last, &known);
  for (edge = first; edge < last && known; edge++) {
    int      each;
    uint32_t value = swap_register(addr, edge, &each);
    known = each && value == *data;
  }
  return known;
}

int cm_model_drained(int64_t first, int64_t last) {
  int     result = drained_cause(last);
  int64_t edge;

  for (edge = first; edge < last && result >= 0; edge++) {
    if (drained_cause(edge) != result) {
      result = -1;
    }
  }
  return result;
}

int cm_model_drain_end(int index, int64_t *first, int64_t *last) {
  int kept = index - model.swaps_dropped;

  swap_resolve(model.edge + 1);
  if (kept < 0 || kept >= model.swap_count) {
    *first = -1;
    *last  = -1;
    return 0;
  }
  drain_bounds(&model.swaps[kept], first, last);
  if (*last < model.swaps[kept].edge + model.swaps[kept].latency + SWAP_DELAY) {
    return 2;
  }
  return *first == *last ? 1 : 0;
}

int cm_model_last_disarm(int64_t *edge) {
  *edge = model.disarm_edge;
  return model.disarm_meeting;
}

void cm_model_idle(int64_t edge) {
  idle_push(model.idle_seen, &model.idle_seen_count, edge);
}
