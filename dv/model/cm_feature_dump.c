// ============================================================================
// cm_feature_dump.c : features and decisions of recorded samples
// ============================================================================

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cm_model.h"

static void usage(void) {
  fprintf(stderr,
          "usage: cm_feature_dump SAMPLES.bin [--apb FILE]... [--ratio-log FILE]\n"
          "       cm_feature_dump --vectors COUNT --seed N --rate CPS --out FILE\n"
          "feeds the 16-bit codes to channel 0 of the reference model and prints\n"
          "one line per record:\n"
          "channel class score f0 .. f7 time_base fraction model_class\n"
          "or writes the features f0 .. f7 of COUNT records of generated pulses\n");
  exit(2);
}

static int32_t field21(uint64_t word, int lsb) {
  uint32_t raw = (uint32_t)(word >> lsb) & 0x1FFFFF;
  return (int32_t)(raw << 11) >> 11;
}

static void load_apb(const char *path) {
  FILE    *file = fopen(path, "r");
  char     line[512];
  uint32_t trees, latency;

  if (!file) {
    fprintf(stderr, "cm_feature_dump: cannot open %s\n", path);
    exit(1);
  }

  // Model files hold no TREE_MAX, and a MODEL write above it is refused
  cm_model_apb_write(0x064, 64, 0xF, 0, 1);
  while (fgets(line, sizeof(line), file)) {
    unsigned addr, data;
    char *hash = strchr(line, '#');
    if (hash) {
      *hash = '\0';
    }
    if (sscanf(line, "%x %x", &addr, &data) == 2) {
      if (cm_model_apb_write((int)addr, data, 0xF, 0, 1)) {
        fprintf(stderr, "cm_feature_dump: write %04x %08x refused\n", addr, data);
        exit(1);
      }
    }
  }
  fclose(file);

  // T_max back down to the model's T_b, and L raised to L_min when T_b needs it
  cm_model_apb_read(0x018, &trees);
  cm_model_apb_write(0x064, trees, 0xF, 0, 1);
  cm_model_apb_read(0x014, &latency);
  if (latency > 1024) {
    cm_model_apb_write(0x010, latency, 0xF, 0, 1);
  }
}

static void print_records(void) {
  uint32_t words[10];
  int64_t  hold, issue;

  while (cm_model_next_record(words, &hold, &issue)) {
    uint64_t word[5];
    int index;
    for (index = 0; index < 5; index++) {
      word[index] = ((uint64_t)words[2 * index + 1] << 32) | words[2 * index];
    }
    printf("%d %d %d %d %d %d %d %d %d %d %d %" PRIu64 " %d %d\n",
           (int)(word[0] & 0xF), (int)((word[0] >> 4) & 3),
           (int)((int32_t)((uint32_t)(word[0] >> 24) << 8) >> 8),
           field21(word[2], 0), field21(word[2], 21), field21(word[2], 42),
           field21(word[3], 0), field21(word[3], 21), field21(word[3], 42),
           field21(word[4], 0), field21(word[4], 21),
           word[1] >> 4, (int)(word[1] & 0xF), (int)((word[0] >> 61) & 3));
  }
}

static int vectors(int argc, char **argv) {
  const char *out   = NULL;
  long        count = 0;
  long        seed  = 1;
  double      rate  = 0.0;
  int         arg;

  for (arg = 1; arg + 1 < argc; arg += 2) {
    if (!strcmp(argv[arg], "--vectors")) {
      count = strtol(argv[arg + 1], NULL, 0);
    } else if (!strcmp(argv[arg], "--seed")) {
      seed = strtol(argv[arg + 1], NULL, 0);
    } else if (!strcmp(argv[arg], "--rate")) {
      rate = atof(argv[arg + 1]);
    } else if (!strcmp(argv[arg], "--out")) {
      out = argv[arg + 1];
    } else {
      usage();
    }
  }
  if (arg != argc || !out || count <= 0 || rate <= 0.0) {
    usage();
  }
  if (cm_feature_vectors(out, (int)seed, (int)count, rate) != count) {
    fprintf(stderr, "cm_feature_dump: %ld vectors not written\n", count);
    return 1;
  }
  return 0;
}

int main(int argc, char **argv) {
  const char *samples_path = NULL;
  FILE *samples;
  unsigned char bytes[2];
  int64_t m = 0, edge;
  int arg;

  if (argc > 1 && !strcmp(argv[1], "--vectors")) {
    return vectors(argc, argv);
  }

  // Channel 0 enabled with the other settings at reset, before the model
  // files, so that L_min counts its gates
  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  for (arg = 1; arg < argc; arg++) {
    if (!strcmp(argv[arg], "--apb") && arg + 1 < argc) {
      load_apb(argv[++arg]);
    } else if (!strcmp(argv[arg], "--ratio-log") && arg + 1 < argc) {
      cm_model_ratio_log(argv[++arg]);
    } else if (argv[arg][0] != '-' && !samples_path) {
      samples_path = argv[arg];
    } else {
      usage();
    }
  }
  if (!samples_path) {
    usage();
  }
  samples = fopen(samples_path, "rb");
  if (!samples) {
    fprintf(stderr, "cm_feature_dump: cannot open %s\n", samples_path);
    return 1;
  }

  // Run from edge 0
  if (cm_model_apb_write(0x008, 1, 0xF, 0, 1)) {
    fprintf(stderr, "cm_feature_dump: run start refused\n");
    return 1;
  }

  // Sample m arrives at edge 2m + 1
  while (fread(bytes, 1, 2, samples) == 2) {
    edge = 2 * m + 1;
    cm_model_sample(0, edge, bytes[0] | (bytes[1] << 8));
    cm_model_advance(edge + 1);
    if ((m & 4095) == 0) {
      print_records();
    }
    m++;
  }
  fclose(samples);
  for (edge = 2 * m + 2; edge < 2 * m + 10000; edge += 100) {
    cm_model_advance(edge);
  }
  print_records();
  cm_model_ratio_log(NULL);
  return 0;
}
