// ============================================================================
// cm_model_selftest_wave.c : waveform request fate cases
// ============================================================================

#include <stddef.h>

#include "cm_model.h"
#include "cm_model_selftest.h"

#define RING_CTRL 0x00
#define RING_SIZE 0x0C
#define RING_RPTR 0x14

// Captures of 64 samples take 16 + 8 x 16 bytes
#define ENTRY_BYTES 144

// ============================================================================
// Stimulus
// ============================================================================
typedef struct {
  int     count;
  int64_t decide[16];
  int64_t gate[16];
} requests_t;

// One pulse at sample PULSE_AT on every channel of the mask, and one more at
// sample `second` when it is not 0, each captured with N = 64 at T = 1
static void capture_run(uint32_t channels, int64_t second, requests_t *requests) {
  static const int delay[16] = {0};
  const int64_t    pulses[1] = {second};
  uint32_t         words[132];
  int              count;
  int              ch;

  waveform(-1, 0, second > 0 ? 1 : 0, pulses);
  cm_model_reset();
  for (ch = 0; ch < 16; ch++) {
    if ((channels >> ch) & 1) {
      cm_model_apb_write(0x400 + 0x40 * ch, 0x241, 0xF, 0, 1);
      cm_model_apb_write(0x42C + 0x40 * ch, 0x003F0FFF, 0xF, 0, 1);
    }
  }
  load_root_tree(0x00400064);
  cm_model_apb_write(0x008, 1, 0xF, 0, 1);
  run_samples(delay, channels, 3000);
  waveform(-1, 0, 0, NULL);

  requests->count = 0;
  while (requests->count < 16 && cm_model_next_wave(words, &count)) {
    cm_model_wave_times(&requests->decide[requests->count], &requests->gate[requests->count]);
    requests->count++;
  }
}

// RING_SIZE, RING_RPTR = 0 and RING_CTRL.ENABLE = 1 at edges 0 to 2
static void ring_configure(uint32_t size) {
  cm_model_wave_ring_write(RING_SIZE, size, 0xF, 0);
  cm_model_wave_ring_write(RING_RPTR, 0, 0xF, 1);
  cm_model_wave_ring_write(RING_CTRL, 1, 0xF, 2);
}

// Entry `index` issued at `first` and written at `offset`, its last beat ten
// edges later and its response five after that
static void issued(int ch, int index, int64_t first, uint32_t offset) {
  CHECK_EQ("issued entry matches its request",
           cm_model_wave_seen(ch, 0, first, first + 10, first + 15, 0), 1);
  cm_model_wave_written(index, offset);
}

// ============================================================================
// Cases
// ============================================================================
void case_wave_fates(void) {
  requests_t requests;
  uint32_t   fabric_low, fabric_high, ring_low, ring_high;
  int64_t    first;
  int64_t    edge;

  // Written with room, and an entry issued before its read can start
  capture_run(1, 0, &requests);
  CHECK_EQ("one request", requests.count, 1);
  ring_configure(0x1000);
  first = requests.decide[0] + 20;
  issued(0, 0, first, 0);
  cm_model_wave_judge(3000);
  CHECK_EQ("running ring with room: written only", cm_model_wave_fate(0), CM_WAVE_WRITTEN);
  cm_model_wave_drops(&fabric_low, &fabric_high, &ring_low, &ring_high);
  CHECK_EQ("written: no drop counted", fabric_high + ring_high, 0);

  capture_run(1, 0, &requests);
  ring_configure(0x1000);
  issued(0, 0, requests.decide[0] + 9, 0);
  cm_model_wave_judge(3000);
  CHECK_EQ("first beat 9 edges after the record: no fate", cm_model_wave_fate(0), 0);

  // Ring never enabled, too small, and stopped before the record
  capture_run(1, 0, &requests);
  cm_model_wave_judge(3000);
  CHECK_EQ("disabled ring: dropped by it only", cm_model_wave_fate(0), CM_WAVE_DISABLED);
  cm_model_wave_drops(&fabric_low, &fabric_high, &ring_low, &ring_high);
  CHECK_EQ("disabled ring: RING_DROPS at least 1", ring_low, 1);
  CHECK_EQ("disabled ring: RING_DROPS at most 1", ring_high, 1);
  CHECK_EQ("disabled ring: no FAB_DROP_WAVE", fabric_high, 0);

  capture_run(1, 0, &requests);
  ring_configure(ENTRY_BYTES);
  cm_model_wave_judge(3000);
  CHECK_EQ("ring of 144 bytes: space only", cm_model_wave_fate(0), CM_WAVE_SPACE);

  capture_run(1, 0, &requests);
  ring_configure(0x1000);
  cm_model_wave_ring_error(100);
  cm_model_wave_judge(3000);
  CHECK_EQ("ring stopped at edge 100: stopped only", cm_model_wave_fate(0), CM_WAVE_STOPPED);

  // A ring of 256 bytes holds one entry, so the second fits only once the
  // host has read the first. Its read starts at least 10 edges after its
  // record, and the read pointer counts from 16 edges before that.
  capture_run(1, 600, &requests);
  CHECK_EQ("two requests", requests.count, 2);
  edge = requests.decide[1] + 10 - 16;
  ring_configure(256);
  issued(0, 0, requests.decide[0] + 20, 0);
  cm_model_wave_judge(3000);
  CHECK_EQ("first read not handed back: second space only", cm_model_wave_fate(1), CM_WAVE_SPACE);

  capture_run(1, 600, &requests);
  ring_configure(256);
  issued(0, 0, requests.decide[0] + 20, 0);
  cm_model_wave_ring_write(RING_RPTR, ENTRY_BYTES, 0xF, edge);
  cm_model_wave_judge(3000);
  CHECK_EQ("RPTR written 16 edges before the earliest read: written only", cm_model_wave_fate(1),
           CM_WAVE_WRITTEN);

  capture_run(1, 600, &requests);
  ring_configure(256);
  issued(0, 0, requests.decide[0] + 20, 0);
  cm_model_wave_ring_write(RING_RPTR, ENTRY_BYTES, 0xF, edge + 1);
  cm_model_wave_judge(3000);
  CHECK_EQ("RPTR written 15 edges before the earliest read: either", cm_model_wave_fate(1),
           CM_WAVE_WRITTEN | CM_WAVE_SPACE);

  // Three requests at once: the third starts within 14 edges of the first
  // entry's last beat, which frees the staging buffer for it. It may be
  // dropped at the head from the slot edge of sample g + 976 on.
  capture_run(0x7, 0, &requests);
  CHECK_EQ("three requests", requests.count, 3);
  edge = requests.gate[2] + 2 * 976 - 14;
  ring_configure(0x1000);
  CHECK_EQ("first entry issued", cm_model_wave_seen(0, 0, requests.decide[0] + 20, edge, edge + 5, 0),
           1);
  cm_model_wave_written(0, 0);
  CHECK_EQ("second entry issued", cm_model_wave_seen(1, 0, edge + 1, edge + 80, edge + 85, 0), 1);
  cm_model_wave_written(1, ENTRY_BYTES);
  cm_model_wave_judge(3000);
  CHECK_EQ("staging freed 14 edges before g + 976: written or at the head", cm_model_wave_fate(2),
           CM_WAVE_WRITTEN | CM_WAVE_HEAD);
  cm_model_wave_drops(&fabric_low, &fabric_high, &ring_low, &ring_high);
  CHECK_EQ("head drop allowed: FAB_DROP_WAVE at most 1", fabric_high, 1);
  CHECK_EQ("head drop allowed: FAB_DROP_WAVE at least 1", fabric_low, 1);

  capture_run(0x7, 0, &requests);
  edge = requests.gate[2] + 2 * 976 - 15;
  ring_configure(0x1000);
  cm_model_wave_seen(0, 0, requests.decide[0] + 20, edge, edge + 5, 0);
  cm_model_wave_written(0, 0);
  cm_model_wave_seen(1, 0, edge + 1, edge + 80, edge + 85, 0);
  cm_model_wave_written(1, ENTRY_BYTES);
  cm_model_wave_judge(3000);
  CHECK_EQ("staging freed 15 edges before g + 976: written only", cm_model_wave_fate(2),
           CM_WAVE_WRITTEN);

  // Nine requests at once, the first of them not started before the ninth
  // arrives, so the ninth finds eight waiting. With nothing issued the
  // staging buffer may never free, so from the third on a request may wait
  // until it is dropped at the head.
  capture_run(0x1FF, 0, &requests);
  CHECK_EQ("nine requests", requests.count, 9);
  CHECK_EQ("ninth record before the first read can start",
           requests.decide[8] < requests.decide[0] + 10, 1);
  ring_configure(0x10000);
  cm_model_wave_judge(3000);
  CHECK_EQ("ninth request: queue full only", cm_model_wave_fate(8), CM_WAVE_QUEUE);
  CHECK_EQ("second request: written only", cm_model_wave_fate(1), CM_WAVE_WRITTEN);
  CHECK_EQ("third request: written or at the head", cm_model_wave_fate(2),
           CM_WAVE_WRITTEN | CM_WAVE_HEAD);
}
