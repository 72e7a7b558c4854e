// ============================================================================
// pg_dump.c : writes generated samples and pulse labels to files
// ============================================================================

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cm_pulsegen.h"

static void usage(void) {
  fprintf(stderr,
          "usage: pg_dump --seed N --samples N --out PREFIX [key=value ...]\n"
          "writes PREFIX.bin (16-bit little-endian codes of channel 0) and\n"
          "PREFIX.labels (start amplitude neutron, one pulse a line)\n");
  exit(2);
}

int main(int argc, char **argv) {
  unsigned long seed = 1;
  long samples = 0, index;
  const char *prefix = NULL;
  char path[4096];
  FILE *data, *labels;
  double start, amplitude;
  int arg, neutron;

  for (arg = 1; arg < argc; arg++) {
    if (!strcmp(argv[arg], "--seed") && arg + 1 < argc) {
      seed = strtoul(argv[++arg], NULL, 0);
    } else if (!strcmp(argv[arg], "--samples") && arg + 1 < argc) {
      samples = strtol(argv[++arg], NULL, 0);
    } else if (!strcmp(argv[arg], "--out") && arg + 1 < argc) {
      prefix = argv[++arg];
    }
  }
  if (!prefix || samples <= 0) {
    usage();
  }

  pg_reset((unsigned)seed);
  for (arg = 1; arg < argc; arg++) {
    char *equals = strchr(argv[arg], '=');
    if (equals && argv[arg][0] != '-') {
      *equals = '\0';
      pg_set(0, argv[arg], atof(equals + 1));
    }
  }

  snprintf(path, sizeof(path), "%s.bin", prefix);
  data = fopen(path, "wb");
  snprintf(path, sizeof(path), "%s.labels", prefix);
  labels = fopen(path, "w");
  if (!data || !labels) {
    fprintf(stderr, "pg_dump: cannot open output files\n");
    return 1;
  }

  for (index = 0; index < samples; index++) {
    int code = pg_next(0);
    unsigned char bytes[2];
    bytes[0] = (unsigned char)(code & 0xFF);
    bytes[1] = (unsigned char)(code >> 8);
    fwrite(bytes, 1, 2, data);
  }

  for (index = 0; (neutron = pg_truth(0, (int)index, &start, &amplitude)) >= 0; index++) {
    fprintf(labels, "%.6f %.3f %d\n", start, amplitude, neutron);
  }
  fclose(data);
  fclose(labels);
  fprintf(stderr, "pg_dump: %ld samples, %ld pulses\n", samples, index);
  return 0;
}
