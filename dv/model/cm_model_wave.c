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
  int64_t  decide;
  int64_t  gate;
  uint64_t header[2];
} wave_request_t;

typedef struct {
  int      count;
  int64_t  decide;
  int64_t  gate;
  uint64_t words[WAVE_WORDS_MAX];
} wave_entry_t;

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

void wave_reset(void) {
  free(wave.requests.items);
  free(wave.entries.items);
  memset(&wave, 0, sizeof(wave));
  wave.requests.item_size = sizeof(wave_request_t);
  wave.entries.item_size  = sizeof(wave_entry_t);
  wave.run_start          = CMM_NEVER;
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
  request.decide    = record->decide;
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
    entry.decide   = request->decide;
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
