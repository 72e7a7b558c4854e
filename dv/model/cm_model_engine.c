// ============================================================================
// cm_model_engine.c : tree engine, release and record sinks
// ============================================================================

#include <string.h>

#include "cm_model.h"
#include "cm_model_core.h"
#include "cm_model_gain.h"

// ============================================================================
// Tree evaluation
// ============================================================================
static int node_branch(uint32_t word, const int *features) {
  int i = (word >> 21) & 7;

  if (word & (1u << 24)) {
    int     j      = (word >> 18) & 7;
    int     shift  = (word >> 14) & 0xF;
    int     factor = (word >> 2) & 0xFFF;
    int64_t left   = (int64_t)features[i] * (((int64_t)1) << shift);
    int64_t right  = (int64_t)features[j] * factor;
    int     result = left >= right;
    if (ratio_log) {
      fprintf(ratio_log, "%d %d %d %d %d\n", features[i], shift, features[j], factor, result);
    }
    return result;
  }
  return features[i] >= ((int32_t)((word & 0x1FFFFF) << 11) >> 11);
}

int32_t cmm_tree_leaf(const int *features, int bank_index, int tree) {
  const bank_t *bank   = &model.bank[bank_index & 1];
  int           path   = 0;
  int           branch = 0;
  int           level;

  for (level = 0; level < 6; level++) {
    branch = node_branch(bank->node[tree][(1 << level) - 1 + path], features);
    if (level < 5) {
      path = 2 * path + branch;
    }
  }
  return (int16_t)((bank->leaf[tree][path] >> (branch ? 16 : 0)) & 0xFFFF);
}

int32_t cmm_bank_threshold(int bank_index, int ch) {
  uint32_t value = model.bank[bank_index & 1].threshold[ch] & 0xFFFFFF;
  return (int32_t)(value << 8) >> 8;
}

// ============================================================================
// Engine
// ============================================================================
static void pack_record(record_t *record, const cmm_pulse_t *pulse) {
  const uint64_t mask21 = (1u << 21) - 1;
  uint64_t word[5];
  int index;

  word[0] = (uint64_t)(pulse->channel & 0xF) | ((uint64_t)(record->class_id & 3) << 4) |
            ((uint64_t)(record->bank & 1) << 6) | ((uint64_t)pulse->seq << 8) | ((uint64_t)((uint32_t)record->score & 0xFFFFFF) << 24) |
            ((uint64_t)(pulse->stamp & 0x1FFF) << 48) | ((uint64_t)(record->model_class & 3) << 61);
  word[1] = (uint64_t)(pulse->fraction & 0xF) | ((pulse->time_base & CMM_TS_MASK) << 4);
  word[2] = ((uint64_t)pulse->features[0] & mask21) | (((uint64_t)pulse->features[1] & mask21) << 21) |
            (((uint64_t)pulse->features[2] & mask21) << 42);
  word[3] = ((uint64_t)pulse->features[3] & mask21) | (((uint64_t)pulse->features[4] & mask21) << 21) |
            (((uint64_t)pulse->features[5] & mask21) << 42);
  word[4] = ((uint64_t)pulse->features[6] & mask21) | (((uint64_t)pulse->features[7] & mask21) << 21) |
            ((uint64_t)(pulse->baseline & 0x3FFF) << 42);
  for (index = 0; index < 5; index++) {
    record->words[2 * index]     = (uint32_t)word[index];
    record->words[2 * index + 1] = (uint32_t)(word[index] >> 32);
  }
}

// Busy edges of one issued pulse from busy_from on
uint64_t span_busy(const issue_span_t *span) {
  int64_t first = span->edge > model.busy_from ? span->edge : model.busy_from;
  int64_t last  = span->edge + span->trees - 1;
  return last >= first ? (uint64_t)(last - first + 1) : 0;
}

// Returns the pulse's tree count, the edges it occupies the engine
static int issue(const cmm_pulse_t *held, int64_t edge) {
  record_t       record;
  cmm_decision_t decision;
  cmm_pulse_t    issued = *held;
  cmm_pulse_t   *pulse  = &issued;
  int            features[CMM_FEATURES];
  int64_t        distance;
  int            index;
  int            trees;

  // Every decision that the gain load at t_h - G_2 sees has issued before
  pulse->features[6] = cmm_energy(pulse->features[1],
                                  cmm_gain_at(pulse->channel, pulse->hold_edge - CMM_GAIN_LOAD),
                                  pulse->energy_shift, pulse->energy_offset);
  for (index = 0; index < CMM_FEATURES; index++) {
    features[index] = pulse->features[index];
  }
  memset(&record, 0, sizeof(record));
  record.bank        = bank_of(pulse->port_edge);
  trees              = cmm_bank_trees(record.bank);
  record.channel     = pulse->channel;
  record.slot        = pulse->slot_edge;
  record.hold        = pulse->hold_edge;
  record.issue       = edge;
  record.decide      = edge + trees - 1 + CMM_ENGINE_DEPTH;
  cmm_decide(features, pulse->channel, record.bank, &decision);
  record.score       = decision.margin;
  record.class_id    = decision.class_id;
  record.model_class = decision.model_class;
  record.fine        = 16 * pulse->offset + pulse->fraction;
  record.energy      = pulse->features[6];
  record.gain_limit  = cmm_gain_decision(pulse->channel, record.class_id, record.energy,
                                         record.decide);

  // Release on the 13-bit counter, so a late decision is judged modulo 8192
  distance = (pulse->port_edge + (int64_t)model.latency - record.decide) % CMM_STAMP_MOD;
  if (distance < 0) {
    distance += CMM_STAMP_MOD;
  }
  record.late    = distance < CMM_RELEASE_SETUP || distance > 4095;
  record.release = record.late ? -1 : record.decide + distance;
  pack_record(&record, pulse);

  queue_push(&model.records, &record);
  queue_push(&model.routing, &record);
  if (!record.late) {
    strobe_t      strobe;
    fine_entry_t *entry;
    strobe.edge     = record.release;
    strobe.channel  = record.channel;
    strobe.class_id = record.class_id;
    strobe.fine     = record.fine;
    heap_push(&model.strobes, &strobe);
    heap_push(&model.tof_strobes, &strobe);
    if (record.release > model.last_release) {
      model.last_release = record.release;
    }
    entry = &model.fines[record.channel][model.fine_count[record.channel]++ % FINE_HISTORY];
    entry->edge        = record.release;
    entry->fine        = record.fine;
    entry->close_edges = pulse->close_edges;
  }
  model.last_decide = record.decide;

  // Engine occupancy
  if (model.span_count == ISSUE_HISTORY) {
    memmove(&model.spans[0], &model.spans[1], sizeof(issue_span_t) * (ISSUE_HISTORY - 1));
    model.span_count--;
  }
  model.spans[model.span_count].edge  = edge;
  model.spans[model.span_count].trees = trees;
  model.busy_edges += span_busy(&model.spans[model.span_count]);
  model.span_count++;
  return trees;
}

void cmm_engine_hold(const cmm_pulse_t *pulse) {
  cmm_channel_t *chan = &cmm_front.chan[pulse->channel];

  if (chan->held_count == CMM_HELD_DEPTH) {
    fprintf(stderr, "cm_model: holding slot overflow on channel %d\n", pulse->channel);
    return;
  }
  chan->held[(chan->held_head + chan->held_count) % CMM_HELD_DEPTH] = *pulse;
  chan->held_count++;
}

void schedule(int64_t horizon) {
  for (;;) {
    int64_t eligible = CMM_NEVER;
    int64_t edge;
    int     ch, step, chosen = -1;

    for (ch = 0; ch < CMM_CHANNELS; ch++) {
      const cmm_channel_t *chan = &cmm_front.chan[ch];
      if (chan->held_count) {
        int64_t edge_ok = chan->held[chan->held_head].hold_edge + CMM_ELIGIBLE;
        if (edge_ok < eligible) {
          eligible = edge_ok;
        }
      }
    }
    if (eligible == CMM_NEVER) {
      return;
    }
    edge = eligible > model.engine_free ? eligible : model.engine_free;
    if (edge > horizon) {
      return;
    }

    for (step = 1; step <= CMM_CHANNELS; step++) {
      const cmm_channel_t *chan;
      ch   = (model.last_channel + step) % CMM_CHANNELS;
      chan = &cmm_front.chan[ch];
      if (chan->held_count && chan->held[chan->held_head].hold_edge + CMM_ELIGIBLE <= edge) {
        chosen = ch;
        break;
      }
    }

    {
      cmm_channel_t *chan = &cmm_front.chan[chosen];
      cmm_pulse_t    pulse = chan->held[chan->held_head];
      chan->held_head = (chan->held_head + 1) % CMM_HELD_DEPTH;
      chan->held_count--;
      model.engine_free = edge + issue(&pulse, edge);
    }
    model.last_channel = chosen;
  }
}

uint32_t cm_model_engine_busy(void) {
  return (uint32_t)model.busy_edges;
}

// ============================================================================
// Record sinks
// ============================================================================
static int32_t sign_extend(uint32_t value, int width) {
  return (int32_t)(value << (32 - width)) >> (32 - width);
}

static int hist_index(int32_t score, int32_t energy) {
  int64_t score_offset  = sign_extend(model.hist_score & 0xFFFFFF, 24);
  int     score_shift   = (model.hist_score >> 24) & 0x1F;
  int64_t energy_offset = sign_extend(model.hist_energy & 0x1FFFFF, 21);
  int     energy_shift  = (model.hist_energy >> 24) & 0x1F;
  int64_t score_bin     = cmm_floor_shift((int64_t)score - score_offset, score_shift);
  int64_t energy_bin    = cmm_floor_shift((int64_t)energy - energy_offset, energy_shift);

  score_bin  = score_bin < 0 ? 0 : (score_bin > 63 ? 63 : score_bin);
  energy_bin = energy_bin < 0 ? 0 : (energy_bin > 63 ? 63 : energy_bin);
  return (int)(64 * score_bin + energy_bin);
}

void route(int64_t edge) {
  const record_t *record;

  while ((record = queue_front(&model.routing)) != NULL && record->decide <= edge) {
    int sinks = (model.chan_sinks[record->channel] >> (3 * record->class_id)) & 7;

    if (record->late) {
      model.late_count++;
      model.irq_status |= IRQ_LATE;
    }
    if (record->gain_limit) {
      model.irq_status |= IRQ_GAIN_LIMIT;
    }
    if (sinks & 1) {
      queue_push(&model.events, record);
    }
    if (sinks & 2) {
      wave_request(record, (int)((model.chan_sinks[record->channel] >> 16) & 0xFF) + 1);
    }
    if ((sinks & 4) && record->bank == (int)model.hist_bank) {
      if (record->decide < model.clear_until) {
        model.hist_drops++;
      } else {
        int bin = hist_index(record->score, record->energy);
        if (model.hist[bin] < 0xFFFFFFu) {
          model.hist[bin]++;
        }
      }
    }
    queue_push(&model.records_seen, record);
    while (model.records_seen.count > 64) {
      queue_pop(&model.records_seen);
    }
    queue_pop(&model.routing);
  }
}

// Records decided at the edge of a filter write are binned with the old or
// the new filter, so their hits are noted as possible either way
void filter_race(int64_t edge, uint32_t bank) {
  size_t index;

  memset(model.hist_minus, 0, sizeof(model.hist_minus));
  memset(model.hist_plus, 0, sizeof(model.hist_plus));
  model.filter_edge = edge;
  for (index = 0; index < model.records_seen.count; index++) {
    const record_t *record =
        &model.records_seen.items[(model.records_seen.head + index) % model.records_seen.capacity];
    int sinks = (model.chan_sinks[record->channel] >> (3 * record->class_id)) & 7;
    int bin;
    if (record->decide != edge || !(sinks & 4) || record->decide < model.clear_until) {
      continue;
    }
    bin = hist_index(record->score, record->energy);
    if (record->bank == (int)model.hist_bank && model.hist_minus[bin] < 255) {
      model.hist_minus[bin]++;
    } else if (record->bank == (int)bank && model.hist_plus[bin] < 255) {
      model.hist_plus[bin]++;
    }
  }
}

int quiescent(void) {
  return !cmm_front_busy() && model.routing.count == 0 && model.last_decide + 16 <= model.edge;
}
