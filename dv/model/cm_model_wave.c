// ============================================================================
// cm_model_wave.c : waveform capture requests and entries
// ============================================================================

#include <stdlib.h>
#include <string.h>

#include "cm_model.h"
#include "cm_model_core.h"

// ============================================================================
// Waveform sink
// ============================================================================
#define WAVE_LOG       8192
#define WAVE_WORDS_MAX 66

typedef struct {
  int      channel;
  int64_t  start;
  int      length;
  int      pre;
  int64_t  decide;
  int64_t  trigger;
  int64_t  gate;
  uint64_t header[2];
} wave_request_t;

typedef struct {
  int      count;
  int      channel;
  int      length;
  int      pre;
  int64_t  decide;
  int64_t  trigger;
  int64_t  gate;
  uint64_t words[WAVE_WORDS_MAX];
} wave_entry_t;

// One capture request as the fate judgement sees it: the model's edges, what
// the testbench observed of it, and the bounds derived from both
typedef struct {
  int      channel;
  int      seq;
  int      length;
  int      pre;
  int64_t  decide;
  int64_t  trigger;
  int64_t  gate;

  int      written;
  uint32_t offset;
  int      issued;
  int      failed;
  int64_t  first_beat;
  int64_t  last_beat;
  int64_t  last_response;

  int      entered_possible;
  int      entered_certain;
  int      staged_possible;
  int64_t  ready_low;
  int64_t  ready_high;
  int64_t  leave_low;
  int64_t  leave_high;
  int64_t  ring_low;
  int64_t  ring_high;
  uint32_t fate;
} wave_fate_t;

// Waveform ring state as the accepted register writes and the error
// responses set it
enum { PHASE_RUNNING, PHASE_STOPPED, PHASE_DISABLED };

typedef struct {
  int64_t  edge;
  int      state;
  uint32_t start;
  uint32_t size;
} ring_phase_t;

typedef struct {
  int64_t  edge;
  uint32_t value;
} rptr_write_t;

typedef struct {
  void  *items;
  size_t item_size;
  size_t head;
  size_t count;
  size_t capacity;
} wave_fifo_t;

typedef struct {
  // Slot samples of the current run, per channel, as taken
  int64_t  run_start;
  int      seeded[CMM_CHANNELS];
  int64_t  seed_slot[CMM_CHANNELS];
  int64_t  copied[CMM_CHANNELS];
  uint16_t log[CMM_CHANNELS][WAVE_LOG];

  wave_fifo_t requests;
  wave_fifo_t entries;
  int         draining[2];
  int64_t     last_decide;
  int64_t     last_gate;

  uint32_t requested;
  uint32_t unfinished;
  uint32_t built;

  // Requests given since the last judgement
  wave_fate_t *fates;
  int          fate_count;
  int          fate_capacity;
  int          fate_cursor;
  int          judged;

  // Waveform ring history
  ring_phase_t *phases;
  int           phase_count;
  rptr_write_t *rptrs;
  int           rptr_count;
  uint32_t      ring_size;
  uint32_t      ring_rptr;
} wave_t;

static wave_t wave;

static void *wave_fifo_at(wave_fifo_t *fifo, size_t index) {
  return (char *)fifo->items + ((fifo->head + index) % fifo->capacity) * fifo->item_size;
}

static void wave_fifo_push(wave_fifo_t *fifo, const void *item) {
  if (fifo->count == fifo->capacity) {
    size_t capacity = fifo->capacity ? 2 * fifo->capacity : 64;
    char  *items    = (char *)malloc(capacity * fifo->item_size);
    size_t index;
    for (index = 0; index < fifo->count; index++) {
      memcpy(items + index * fifo->item_size, wave_fifo_at(fifo, index), fifo->item_size);
    }
    free(fifo->items);
    fifo->items    = items;
    fifo->capacity = capacity;
    fifo->head     = 0;
  }
  fifo->count++;
  memcpy(wave_fifo_at(fifo, fifo->count - 1), item, fifo->item_size);
}

static void wave_fifo_pop(wave_fifo_t *fifo) {
  if (fifo->count) {
    fifo->head = (fifo->head + 1) % fifo->capacity;
    fifo->count--;
  }
}

static void phase_push(int64_t edge, int state, uint32_t start);

void wave_reset(void) {
  free(wave.requests.items);
  free(wave.entries.items);
  free(wave.fates);
  free(wave.phases);
  free(wave.rptrs);
  memset(&wave, 0, sizeof(wave));
  wave.requests.item_size = sizeof(wave_request_t);
  wave.entries.item_size  = sizeof(wave_entry_t);
  wave.run_start          = CMM_NEVER;
  phase_push(-CMM_NEVER / 4, PHASE_DISABLED, 0);
}

// The header reuses the event record's fields, with N in place of the stamp
// and the model class kept in bits 62:61
void wave_request(const record_t *record, int length) {
  wave_request_t   request;
  const cmm_cfg_t *cfg = &cmm_front.cfg[record->channel];
  int              ch  = record->channel;
  uint64_t         word0 = ((uint64_t)record->words[1] << 32) | record->words[0];
  uint64_t         word1 = ((uint64_t)record->words[3] << 32) | record->words[2];
  uint64_t         word4 = ((uint64_t)record->words[9] << 32) | record->words[8];
  uint64_t         flags = (word4 >> 21) & 0x1FF;

  memset(&request, 0, sizeof(request));
  request.channel   = ch;
  request.length    = length;
  request.pre       = cfg->pre;
  request.decide    = record->decide;
  request.trigger   = record->slot;
  request.start     = (record->slot - wave.seed_slot[ch]) / 2 - cfg->pre;
  request.header[0] = (word0 & 0x6000FFFFFFFFFFFFull) | ((uint64_t)length << 48);
  request.header[1] = (word1 & 0x000FFFFFFFFFFFFFull) | (flags << 52);
  request.gate      = wave.seed_slot[ch] + 2 * request.start;
  if (!wave.seeded[ch]) {
    fprintf(stderr, "cm_model: capture request on channel %d before its first sample\n", ch);
    return;
  }
  wave.requested++;
  if (wave.seed_slot[ch] + 2 * (request.start + length - 1) > record->decide) {
    wave.unfinished++;
  }
  wave_fifo_push(&wave.requests, &request);
}

// Copies the samples the front end took since the last call, then builds
// every entry whose window is complete, in request order
void wave_advance(void) {
  int ch;

  if (cmm_front.run_start != wave.run_start) {
    wave.run_start = cmm_front.run_start;
    memset(wave.seeded, 0, sizeof(wave.seeded));
    memset(wave.copied, 0, sizeof(wave.copied));
  }

  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    const cmm_channel_t *chan     = &cmm_front.chan[ch];
    int                  polarity = cmm_front.cfg[ch].polarity;
    if (!chan->active) {
      continue;
    }
    if (!wave.seeded[ch]) {
      wave.seeded[ch]    = 1;
      wave.seed_slot[ch] = chan->next_slot - 2 * chan->n;
    }
    if (chan->n - wave.copied[ch] > CMM_HISTORY) {
      fprintf(stderr, "cm_model: capture log of channel %d fell behind\n", ch);
      wave.copied[ch] = chan->n - CMM_HISTORY;
    }
    for (; wave.copied[ch] < chan->n; wave.copied[ch]++) {
      const cmm_sample_t *sample = &chan->history[wave.copied[ch] & (CMM_HISTORY - 1)];
      int                 code   = polarity ? 16383 - sample->s : sample->s;
      wave.log[ch][wave.copied[ch] & (WAVE_LOG - 1)] =
          (uint16_t)((code & 0x3FFF) | (sample->saturated << 14) | (sample->repeated << 15));
    }
  }

  while (wave.requests.count) {
    const wave_request_t *request = (const wave_request_t *)wave_fifo_at(&wave.requests, 0);
    wave_entry_t          entry;
    int                   index;
    if (wave.copied[request->channel] < request->start + request->length) {
      break;
    }
    memset(&entry, 0, sizeof(entry));
    entry.count    = 2 + (request->length + 3) / 4;
    entry.channel  = request->channel;
    entry.length   = request->length;
    entry.pre      = request->pre;
    entry.decide   = request->decide;
    entry.trigger  = request->trigger;
    entry.gate     = request->gate;
    entry.words[0] = request->header[0];
    entry.words[1] = request->header[1];
    for (index = 0; index < request->length; index++) {
      int64_t  m    = request->start + index;
      uint64_t lane = wave.log[request->channel][m & (WAVE_LOG - 1)];
      if (m < 0 || wave.copied[request->channel] - m > WAVE_LOG) {
        fprintf(stderr, "cm_model: capture sample %lld of channel %d not in the log\n",
                (long long)m, request->channel);
      }
      entry.words[2 + index / 4] |= lane << (16 * (index % 4));
    }
    wave_fifo_push(&wave.entries, &entry);
    wave.built++;
    wave_fifo_pop(&wave.requests);
  }
}

int wave_draining(int ring) {
  return ring >= 0 && ring < 2 && wave.draining[ring];
}

static void fate_push(const wave_entry_t *entry);

int cm_model_next_wave(uint32_t *words, int *count) {
  const wave_entry_t *entry;
  int                 index;

  if (!wave.entries.count) {
    *count = 0;
    return 0;
  }
  entry  = (const wave_entry_t *)wave_fifo_at(&wave.entries, 0);
  *count = entry->count;
  for (index = 0; index < WAVE_WORDS_MAX; index++) {
    words[2 * index]     = (uint32_t)entry->words[index];
    words[2 * index + 1] = (uint32_t)(entry->words[index] >> 32);
  }
  wave.last_decide = entry->decide;
  wave.last_gate   = entry->gate;
  fate_push(entry);
  wave_fifo_pop(&wave.entries);
  return 1;
}

uint32_t cm_model_wave_count(int which) {
  switch (which) {
    case 0:  return wave.requested;
    case 1:  return wave.unfinished;
    case 2:  return wave.built;
    case 3:  return (uint32_t)wave.requests.count;
    default: return 0;
  }
}

void cm_model_ring_draining(int ring, int draining) {
  if (ring >= 0 && ring < 2) {
    wave.draining[ring] = draining != 0;
  }
}

void cm_model_wave_times(int64_t *decide, int64_t *gate) {
  *decide = wave.last_decide;
  *gate   = wave.last_gate;
}

// ============================================================================
// Request fates
// ============================================================================
// A fate is allowed when some timing inside the bounds below gives it. The
// ports do not show when a read starts, when the staging buffer frees or when
// the ring decides on an entry, so each is kept as an interval of edges built
// from the AXI and APB edges that the testbench saw:
//
// - A read starts no earlier than FATE_START_MIN edges after its record, the
//   slot edge of its last sample, the leave of every request ahead of it and
//   one edge per buffer word after the read before it. These follow from
//   sections 11.1 and 11.3 and are exact as lower bounds.
// - A read starts within FATE_EVALUATION edges of the last of these: its
//   window complete (the 14 edges past the last sample of the wait table) or
//   its record, the head of the queue, the read before it done (FATE_READ_MAX)
//   and room in the staging buffer. The buffer holds two entries of the
//   largest size, so it has room once every earlier staged entry but the last
//   has left it, which is by the entry's last W beat or by the first W beat of
//   any later entry (entries leave in order). It also starts before its own
//   first W beat. Two things here are taken and not given: a word leaves the
//   staging buffer by its W beat, and a start follows a freed slot no later
//   than it follows a completed window.
// - A request waiting at the head is dropped no earlier than the slot edge of
//   sample g + 976 and no later than FATE_DROP_LAG edges after that of sample
//   g + 982, a margin for the pipeline.
// - The ring decides on an entry after its read starts and after every
//   earlier staged entry, and before the first W beat of the entry or of any
//   later entry. The free space is the least over every read pointer in
//   effect from FATE_RPTR_LAG edges before that interval to its end. The
//   specification gives no lag from a RING_RPTR write to the space check, so
//   this is a margin that can only allow more space drops. Ring phases are
//   widened by FATE_RING_LAG edges for the same reason.
//
// Nothing bounds how long an entry that the ring drops stays in the staging
// buffer, so the requests behind it keep a fabric drop open until a later
// entry is issued. Occupancy at an arrival counts a request whose own fate is
// open as waiting for the upper count only.
#define FATE_START_MIN  10
#define FATE_EVALUATION 14
#define FATE_READ_MAX   89
#define FATE_QUEUE      8
#define FATE_SERVED     976
#define FATE_DROPPED    982
#define FATE_DROP_LAG   4
#define FATE_RPTR_LAG   16
#define FATE_RING_LAG   4
#define FATE_FAR        (CMM_NEVER / 4)

#define FATE_FABRIC (CM_WAVE_QUEUE | CM_WAVE_HEAD)
#define FATE_RING   (CM_WAVE_SPACE | CM_WAVE_STOPPED | CM_WAVE_DISABLED)

static int64_t later(int64_t a, int64_t b) {
  return a > b ? a : b;
}

static int64_t earlier(int64_t a, int64_t b) {
  return a < b ? a : b;
}

static uint32_t entry_bytes(int length) {
  return 16u + 8u * (uint32_t)((length + 3) / 4);
}

static void phase_push(int64_t edge, int state, uint32_t start) {
  ring_phase_t *phase;

  wave.phases = (ring_phase_t *)realloc(wave.phases, (wave.phase_count + 1) * sizeof(*phase));
  phase        = &wave.phases[wave.phase_count++];
  phase->edge  = edge;
  phase->state = state;
  phase->start = start;
  phase->size  = wave.ring_size;
}

static int ring_state(void) {
  return wave.phases[wave.phase_count - 1].state;
}

// The requests of one judgement are those given after the previous one
static void fate_fresh(void) {
  if (wave.judged) {
    wave.fate_count  = 0;
    wave.fate_cursor = 0;
    wave.judged      = 0;
  }
}

static void fate_push(const wave_entry_t *entry) {
  wave_fate_t *fate;

  fate_fresh();
  if (wave.fate_count == wave.fate_capacity) {
    wave.fate_capacity = wave.fate_capacity ? 2 * wave.fate_capacity : 64;
    wave.fates = (wave_fate_t *)realloc(wave.fates, wave.fate_capacity * sizeof(*fate));
  }
  fate = &wave.fates[wave.fate_count++];
  memset(fate, 0, sizeof(*fate));
  fate->channel       = entry->channel;
  fate->seq           = (int)((entry->words[0] >> 8) & 0xFFFF);
  fate->length        = entry->length;
  fate->pre           = entry->pre;
  fate->decide        = entry->decide;
  fate->trigger       = entry->trigger;
  fate->gate          = entry->gate;
  fate->first_beat    = FATE_FAR;
  fate->last_beat     = FATE_FAR;
  fate->last_response = FATE_FAR;
}

// ============================================================================
// Observations
// ============================================================================
void cm_model_wave_ring_write(int offset, uint32_t data, int strb, int64_t edge) {
  uint32_t mask = 0;
  int      lane;

  for (lane = 0; lane < 4; lane++) {
    mask |= (strb >> lane & 1) ? 0xFFu << (8 * lane) : 0;
  }
  switch (offset) {
    case RING_CTRL:
      if (!(mask & 1)) {
        break;
      }
      if ((data & 1) && ring_state() != PHASE_RUNNING) {
        phase_push(edge, PHASE_RUNNING, wave.ring_rptr);
      } else if (!(data & 1) && ring_state() != PHASE_DISABLED) {
        phase_push(edge, PHASE_DISABLED, 0);
      }
      break;

    case RING_SIZE:
      wave.ring_size = ((wave.ring_size & ~mask) | (data & mask)) & ~7u;
      break;

    case RING_RPTR:
      wave.ring_rptr = ((wave.ring_rptr & ~mask) | (data & mask)) & ~7u;
      wave.rptrs = (rptr_write_t *)realloc(wave.rptrs, (wave.rptr_count + 1) * sizeof(rptr_write_t));
      wave.rptrs[wave.rptr_count].edge  = edge;
      wave.rptrs[wave.rptr_count].value = wave.ring_rptr;
      wave.rptr_count++;
      break;

    default:
      break;
  }
}

void cm_model_wave_ring_error(int64_t edge) {
  if (ring_state() == PHASE_RUNNING) {
    phase_push(edge, PHASE_STOPPED, 0);
  }
}

int cm_model_wave_seen(int channel, int seq, int64_t first_beat, int64_t last_beat,
                       int64_t last_response, int failed) {
  int index;

  fate_fresh();
  for (index = wave.fate_cursor; index < wave.fate_count; index++) {
    wave_fate_t *fate = &wave.fates[index];
    if (fate->channel == channel && fate->seq == seq && fate->decide <= first_beat) {
      fate->issued        = 1;
      fate->failed        = failed != 0;
      fate->first_beat    = first_beat;
      fate->last_beat     = last_beat < 0 ? FATE_FAR : last_beat;
      fate->last_response = last_response < 0 ? FATE_FAR : last_response;
      wave.fate_cursor    = index + 1;
      return 1;
    }
  }
  return 0;
}

void cm_model_wave_written(int index, uint32_t offset) {
  fate_fresh();
  if (index >= 0 && index < wave.fate_count) {
    wave.fates[index].written = 1;
    wave.fates[index].offset  = offset;
  }
}

// ============================================================================
// Judgement
// ============================================================================
// Least and greatest free space for an entry placed at position, over the
// read pointers in effect at some edge from low to high
static void free_range(uint32_t position, uint32_t size, int64_t low, int64_t high,
                       int64_t *least, int64_t *most) {
  uint32_t rptr = 0;
  int      index;
  int64_t  room;

  for (index = 0; index < wave.rptr_count && wave.rptrs[index].edge <= low; index++) {
    rptr = wave.rptrs[index].value;
  }
  room   = (int64_t)size - 8 - (int64_t)((position + size - rptr) % size);
  *least = room;
  *most  = room;
  for (; index < wave.rptr_count && wave.rptrs[index].edge <= high; index++) {
    rptr   = wave.rptrs[index].value;
    room   = (int64_t)size - 8 - (int64_t)((position + size - rptr) % size);
    *least = earlier(*least, room);
    *most  = later(*most, room);
  }
}

// Free space of entry index in running phase `phase`, over the part of the
// decision window from low to high that the phase holds
static void phase_room(int index, int phase, int64_t low, int64_t high, int64_t *least,
                       int64_t *most) {
  const ring_phase_t *this_phase = &wave.phases[phase];
  int64_t  end      = phase + 1 < wave.phase_count ? wave.phases[phase + 1].edge : FATE_FAR;
  uint32_t position = this_phase->start;
  int      before;

  // The entry goes after the last entry written in the same phase
  for (before = index - 1; before >= 0; before--) {
    const wave_fate_t *ahead = &wave.fates[before];
    if (ahead->written && ahead->first_beat >= this_phase->edge) {
      position = (ahead->offset + entry_bytes(ahead->length)) % this_phase->size;
      break;
    }
  }
  low  = earlier(later(low, this_phase->edge), end);
  high = later(earlier(high, end), low);
  free_range(position, this_phase->size, low - FATE_RPTR_LAG, high, least, most);
}

// Ring fates of entry index, whose space decision falls at some edge from
// low to high
static uint32_t ring_fate(int index, int64_t low, int64_t high) {
  const wave_fate_t *fate      = &wave.fates[index];
  int64_t            bytes     = (int64_t)entry_bytes(fate->length);
  uint32_t           result    = 0;
  int                written   = !fate->failed;
  int                room_seen = 0;
  int                phase;

  for (phase = 0; phase < wave.phase_count; phase++) {
    const ring_phase_t *this_phase = &wave.phases[phase];
    int64_t end = phase + 1 < wave.phase_count ? wave.phases[phase + 1].edge : FATE_FAR;

    // Phases that the widened window meets
    if (end > low - FATE_RING_LAG && this_phase->edge <= high + FATE_RING_LAG) {
      if (this_phase->state != PHASE_RUNNING) {
        result |= this_phase->state == PHASE_STOPPED ? CM_WAVE_STOPPED : CM_WAVE_DISABLED;
        if (low >= this_phase->edge + FATE_RING_LAG && high <= end - FATE_RING_LAG) {
          written = 0;
        }
      } else if (this_phase->size < 64) {
        result |= CM_WAVE_SPACE;
        room_seen = 1;
      } else {
        int64_t least;
        int64_t most;
        phase_room(index, phase, low, high, &least, &most);
        if (least < bytes) {
          result |= CM_WAVE_SPACE;
        }
        if (most >= bytes) {
          room_seen = 1;
        }
      }
    }

    // An entry accepted before a stop and not committed by then is
    // discarded, and one with a response after the stop was not committed
    if (this_phase->state == PHASE_STOPPED && phase > 0 &&
        wave.phases[phase - 1].state == PHASE_RUNNING) {
      int64_t start     = wave.phases[phase - 1].edge;
      int64_t stop      = this_phase->edge;
      int     committed = fate->last_response < stop - FATE_RING_LAG && !fate->failed;
      if (high >= start - FATE_RING_LAG && low <= stop + FATE_RING_LAG && !committed) {
        result |= CM_WAVE_STOPPED;
      }
      if (fate->last_response >= stop + FATE_RING_LAG && fate->last_response < end) {
        written = 0;
      }
    }
  }
  return result | (written && room_seen ? CM_WAVE_WRITTEN : 0);
}

void cm_model_wave_judge(int64_t edge) {
  int64_t *later_beat;
  int      index;

  fate_fresh();
  later_beat = (int64_t *)malloc((wave.fate_count + 1) * sizeof(int64_t));
  later_beat[wave.fate_count] = FATE_FAR;
  for (index = wave.fate_count - 1; index >= 0; index--) {
    later_beat[index] = earlier(later_beat[index + 1],
                                index + 1 < wave.fate_count && wave.fates[index + 1].issued
                                    ? wave.fates[index + 1].first_beat
                                    : FATE_FAR);
  }

  for (index = 0; index < wave.fate_count; index++) {
    wave_fate_t *fate = &wave.fates[index];
    int          seen = fate->written || fate->issued;
    int          waiting_low  = 0;
    int          waiting_high = 0;
    int64_t      head_low     = fate->decide;
    int64_t      head_high    = fate->decide;
    int64_t      read_low     = -FATE_FAR;
    int64_t      read_high    = -FATE_FAR;
    int64_t      staging_high = -FATE_FAR;
    int64_t      ring_low     = -FATE_FAR;
    int64_t      window       = fate->trigger + 2 * (int64_t)(fate->length - 1 - fate->pre);
    int64_t      served       = fate->gate + 2 * (int64_t)FATE_SERVED;
    int64_t      dropped      = fate->gate + 2 * (int64_t)FATE_DROPPED + FATE_DROP_LAG;
    int          newest_found = 0;
    int          before;
    uint32_t     result;

    // Fabric queue at the copy's arrival
    for (before = 0; before < index; before++) {
      const wave_fate_t *ahead = &wave.fates[before];
      if (ahead->entered_possible && ahead->leave_high >= fate->decide) {
        waiting_high++;
      }
      if (ahead->entered_certain && ahead->leave_low > fate->decide) {
        waiting_low++;
      }
    }
    fate->entered_possible = waiting_low < FATE_QUEUE || seen;
    fate->entered_certain  = waiting_high < FATE_QUEUE || seen;
    result                 = waiting_high >= FATE_QUEUE && !seen ? CM_WAVE_QUEUE : 0;

    // Conditions of the start of its read
    for (before = index - 1; before >= 0; before--) {
      const wave_fate_t *ahead = &wave.fates[before];
      if (ahead->entered_certain) {
        head_low = later(head_low, ahead->leave_low);
      }
      if (ahead->entered_possible) {
        head_high = later(head_high, ahead->leave_high);
      }
      if (ahead->written || ahead->issued) {
        read_low = later(read_low, ahead->ready_low + (ahead->length + 3) / 4 - 1);
        ring_low = later(ring_low, ahead->ring_low);
      }
      if (ahead->staged_possible) {
        read_high = later(read_high, ahead->ready_high + FATE_READ_MAX);
        if (newest_found) {
          int64_t gone = earlier(ahead->last_beat, later_beat[before]);
          staging_high = later(staging_high, gone);
        }
        newest_found = 1;
      }
    }
    fate->ready_low  = later(later(fate->decide + FATE_START_MIN, window), later(head_low, read_low));
    fate->ready_high = later(later(window, fate->decide), later(head_high, read_high));
    fate->ready_high = later(fate->ready_high, staging_high) + FATE_EVALUATION;
    if (fate->issued) {
      fate->ready_high = earlier(fate->ready_high, fate->first_beat);
    }

    // Drop at the head of the queue
    if (fate->entered_possible && !seen && fate->ready_high >= served) {
      result |= CM_WAVE_HEAD;
    }
    fate->staged_possible = fate->entered_possible && fate->ready_low < dropped;
    fate->leave_low       = later(head_low, seen ? fate->ready_low : earlier(fate->ready_low, served));
    fate->leave_high      = earlier(fate->ready_high, later(head_high + 1, dropped));

    // Ring decision, in entry order and before any later entry is issued
    fate->ring_low  = later(fate->ready_low, ring_low);
    fate->ring_high = earlier(fate->issued ? fate->first_beat : FATE_FAR, earlier(later_beat[index], edge));
    if (fate->ring_high < fate->ring_low) {
      fate->staged_possible = 0;
    }
    if (fate->staged_possible) {
      result |= ring_fate(index, fate->ring_low, fate->ring_high);
    }

    // A copy that found eight requests waiting is never written
    if (waiting_low >= FATE_QUEUE) {
      result &= ~(uint32_t)CM_WAVE_WRITTEN;
    }
    fate->fate = result;
  }
  free(later_beat);
  wave.judged = 1;
}

uint32_t cm_model_wave_fate(int index) {
  return index >= 0 && index < wave.fate_count ? wave.fates[index].fate : 0;
}

void cm_model_wave_drops(uint32_t *fabric_low, uint32_t *fabric_high, uint32_t *ring_low,
                         uint32_t *ring_high) {
  int index;

  *fabric_low  = 0;
  *fabric_high = 0;
  *ring_low    = 0;
  *ring_high   = 0;
  for (index = 0; index < wave.fate_count; index++) {
    const wave_fate_t *fate = &wave.fates[index];
    if (fate->written) {
      continue;
    }
    if (fate->fate & FATE_FABRIC) {
      *fabric_high += 1;
      *fabric_low += !(fate->fate & FATE_RING);
    }
    if (fate->fate & FATE_RING) {
      *ring_high += 1;
      *ring_low += !(fate->fate & FATE_FABRIC);
    }
  }
}
