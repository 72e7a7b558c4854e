// ============================================================================
// cm_feature_vectors.c : feature vectors of generated pulses
// ============================================================================

#include <stdio.h>

#include "cm_model.h"
#include "../gen/cm_pulsegen.h"

#define VECTOR_SAMPLES_MAX 2000000000LL

static int32_t field21(uint64_t word, int lsb) {
  uint32_t raw = (uint32_t)(word >> lsb) & 0x1FFFFF;
  return (int32_t)(raw << 11) >> 11;
}

static int write_vectors(FILE *file, int wanted) {
  uint32_t words[10];
  int64_t  hold, issue;
  int      written = 0;

  while (written < wanted && cm_model_next_record(words, &hold, &issue)) {
    uint64_t word2 = ((uint64_t)words[5] << 32) | words[4];
    uint64_t word3 = ((uint64_t)words[7] << 32) | words[6];
    uint64_t word4 = ((uint64_t)words[9] << 32) | words[8];
    fprintf(file, "%d %d %d %d %d %d %d %d\n", field21(word2, 0), field21(word2, 21),
            field21(word2, 42), field21(word3, 0), field21(word3, 21), field21(word3, 42),
            field21(word4, 0), field21(word4, 21));
    written++;
  }
  return written;
}

int cm_feature_vectors(const char *path, int seed, int count, double rate_cps) {
  FILE   *file = fopen(path, "w");
  int     written = 0;
  int64_t m;

  if (!file) {
    fprintf(stderr, "cm_feature_vectors: cannot open %s\n", path);
    return -1;
  }
  pg_reset((unsigned)seed);
  pg_set(0, "rate_cps", rate_cps);

  // Channel 0 at its reset settings, sample m at edge 2m + 1
  cm_model_reset();
  if (cm_model_apb_write(0x400, 0x241, 0xF, 0, 1) || cm_model_apb_write(0x008, 1, 0xF, 0, 1)) {
    fclose(file);
    return -1;
  }
  for (m = 0; written < count && m < VECTOR_SAMPLES_MAX; m++) {
    int64_t edge = 2 * m + 1;
    cm_model_sample(0, edge, pg_next(0));
    cm_model_advance(edge + 1);
    if ((m & 4095) == 0) {
      written += write_vectors(file, count - written);
    }
  }
  fclose(file);

  // The model is left at reset for the caller's own setup
  cm_model_reset();
  return written;
}
