// ============================================================================
// pulsegen_check.c : pulse generator streams, burst and flight statistics
// ============================================================================

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cm_pulsegen.h"
#include "pulsegen_check.h"

#if defined(PG_BASELINE) && !defined(PG_NO_COMPTON)
#define PG_NO_COMPTON
#endif

// ============================================================================
// Streams
// ============================================================================
// A mix of the settings the testbenches use, with a change of rate and a
// directed pulse and step half-way, written out for a byte-for-byte compare.
static void configure_streams(void) {
  pg_set(-1, "rate_cps", 1.0e6);
  pg_set(3, "undershoot", 0.2);
  pg_set(5, "polarity", 1.0);
  pg_set(7, "wander_amp", 20.0);
  pg_set(7, "wander_period", 5000.0);
  pg_set(9, "seed_offset", 3.0);
  pg_set(11, "tau_slow", 60.0);
  pg_set(13, "noise_rms", 0.0);
  pg_pulse(2, 100.0, 3000.0, 1);
  pg_step(4, 3000.0, 80.0, 2.5);
}

static int streams(unsigned seed, long samples, const char *path, const char *mode) {
  FILE  *out = fopen(path, "wb");
  long   index;
  int    ch, pulse;
  double start, amplitude;

  if (!out) {
    fprintf(stderr, "pulsegen_check: cannot open %s\n", path);
    return 1;
  }
  pg_reset(seed);
#ifndef PG_BASELINE
  if (!strcmp(mode, "zero")) {
    pg_burst_set("efficiency", 0.9);
    pg_burst_set("die_away", 4.0);
    pg_burst_set("rate_cps", 1.0e6);
    pg_burst_set("rate_cps", 0.0);
  } else if (!strcmp(mode, "on")) {
    pg_burst_set("rate_cps", 1.0e6);
  } else if (!strcmp(mode, "flight_zero")) {
    pg_flight_set(-1, "flight_sigma", 2.0);
    pg_flight_set(3, "kind", 1.0);
    pg_flight_set(0, "rate_cps", 1.0e6);
    pg_flight_set(0, "rate_cps", 0.0);
  } else if (!strcmp(mode, "flight_on")) {
    pg_flight_set(0, "rate_cps", 1.0e6);
    pg_flight_set(3, "flight_mean", -5.0);
    pg_flight_set(3, "rate_cps", 5.0e5);
  }
#ifndef PG_NO_COMPTON
  // Modes set and then cleared, or set to the identity, must leave the
  // streams as they were
  if (!strcmp(mode, "compton_zero")) {
    pg_compton(-1, 1, 661.657, 0.12, 477.0, 4.0);
    pg_compton(-1, 0, 661.657, 0.12, 477.0, 4.0);
  } else if (!strcmp(mode, "gain_zero")) {
    pg_gain_ramp(-1, 0.9, 1.1, 100.0, 1000.0);
    pg_gain_ramp(-1, 1.0, 1.0, 100.0, 1000.0);
    pg_gain_step(3, 1.0, 1.0, 200.0);
  } else if (!strcmp(mode, "compton_on")) {
    pg_compton(-1, 1, 661.657, 0.12, 477.0, 4.0);
  } else if (!strcmp(mode, "gain_on")) {
    pg_gain_ramp(-1, 1.0, 1.05, 0.0, (double)samples);
  }
#endif
#else
  (void)mode;
#endif
  configure_streams();

  for (index = 0; index < samples; index++) {
    if (index == samples / 2) {
      pg_set(-1, "rate_cps", 2.0e5);
      pg_set(6, "neutron_fraction", 0.9);
      pg_pulse(1, 7.25, 1500.0, 0);
      pg_step(8, 20.0, -40.0, 0.0);
    }
    for (ch = 0; ch < CHANNELS; ch++) {
      int code = pg_next(ch);
      fputc(code & 0xFF, out);
      fputc(code >> 8, out);
    }
  }
  for (ch = 0; ch < CHANNELS; ch++) {
    fprintf(out, "channel %d count %d\n", ch, pg_count(ch));
    for (pulse = 0; pulse < pg_count(ch); pulse++) {
      int neutron = pg_truth(ch, pulse, &start, &amplitude);
      fprintf(out, "%.17g %.17g %d\n", start, amplitude, neutron);
    }
  }
  fclose(out);
  return 0;
}

#ifndef PG_BASELINE

// ============================================================================
// Checks
// ============================================================================
int failures;

void check(const char *name, double seen, double expected, double bound) {
  int pass = fabs(seen - expected) <= bound;
  printf("%-40s seen %12.6f expected %12.6f bound %10.6f  %s\n", name, seen, expected, bound,
         pass ? "ok" : "FAIL");
  if (!pass) {
    failures++;
  }
}

void check_true(const char *name, int pass, const char *detail) {
  printf("%-40s %s  %s\n", name, detail, pass ? "ok" : "FAIL");
  if (!pass) {
    failures++;
  }
}

// ============================================================================
// Burst statistics
// ============================================================================
// Only channel 0 is stepped, one sample at a time, with no other pulses. A
// burst's pulses enter the truth of their channels when it is drawn, so the
// entries that a step adds are exactly the pulses of the bursts drawn in it.
// A step that draws two bursts is left out, because its pulses cannot be
// told apart.
typedef struct {
  double *starts;
  int     count;
  int     capacity;
} starts_t;

static const double nu_table[9] = {0.00209, 0.02621, 0.12620, 0.27520, 0.30180,
                                   0.18460, 0.06680, 0.01500, 0.00210};

// Entries of the channel's truth that are not in `known`, which is then
// brought up to date. Both lists are sorted and entries are only inserted,
// at or after `from`, so the entries before it are not compared.
static int new_entries(int ch, starts_t *known, double from, double *added, int room) {
  int total = pg_count(ch), first = known->count, old, index, found = 0;

  if (known->capacity < total) {
    known->capacity = 2 * total + 64;
    known->starts = (double *)realloc(known->starts, (size_t)known->capacity * sizeof(double));
  }
  while (first > 0 && known->starts[first - 1] >= from) {
    first--;
  }
  for (index = first, old = first; index < total; index++) {
    double start;
    pg_truth(ch, index, &start, NULL);
    if (old < known->count && known->starts[old] == start) {
      old++;
    } else {
      if (found < room) {
        added[found] = start;
      }
      found++;
    }
  }
  for (index = first; index < total; index++) {
    pg_truth(ch, index, &known->starts[index], NULL);
  }
  known->count = total;
  return found;
}

static void burst_statistics(unsigned seed, double efficiency, long samples) {
  const double rate = 2.0e5, die_away = 8.0;
  starts_t known[CHANNELS];
  double   nu_mean = 0.0, nu_square = 0.0;
  double   bursts = 0.0, emitted_sum = 0.0, detected_sum = 0.0, detected_square = 0.0;
  double   delay_sum = 0.0, delay_count = 0.0, delay_over = 0.0;
  double   pair_sum = 0.0, pair_count = 0.0, pair_sq = 0.0, pair_cross = 0.0, pair_nsq = 0.0;
  int      skipped = 0, collisions = 0, mismatched = 0, undetected = 0, nu;
  long     index;
  int      ch;
  char     name[96], detail[160];

  for (nu = 0; nu <= 8; nu++) {
    nu_mean += nu * nu_table[nu];
    nu_square += (double)nu * nu * nu_table[nu];
  }
  memset(known, 0, sizeof(known));
  pg_reset(seed);
  pg_set(-1, "rate_cps", 0.0);
  pg_burst_set("rate_cps", rate);
  pg_burst_set("efficiency", efficiency);
  pg_burst_set("die_away", die_away);

  for (index = 0; index < samples; index++) {
    int    before = pg_burst_count(), after, detected, emitted, found = 0, m, n;
    double time, delays[CHANNELS * 2], burst_pairs = 0.0, burst_pair_sum = 0.0;

    pg_next(0);
    after = pg_burst_count();
    if (after == before) {
      continue;
    }
    pg_burst_truth(before, &time, NULL);
    if (after - before > 1) {
      skipped += after - before;
      for (ch = 0; ch < CHANNELS; ch++) {
        new_entries(ch, &known[ch], time, delays, CHANNELS * 2);
      }
      continue;
    }

    emitted = pg_burst_truth(before, &time, &detected);
    for (ch = 0; ch < CHANNELS; ch++) {
      double added[CHANNELS];
      int    count = new_entries(ch, &known[ch], time, added, CHANNELS), k;
      if (count > 1) {
        collisions++;
      }
      for (k = 0; k < count && k < CHANNELS; k++) {
        if (found < CHANNELS * 2) {
          delays[found] = added[k] - time;
        }
        found++;
      }
    }
    if (found != detected) {
      mismatched++;
      continue;
    }
    if (efficiency >= 1.0 && detected != emitted) {
      undetected++;
    }

    for (m = 0; m < found; m++) {
      delay_sum += delays[m];
      delay_count += 1.0;
      delay_over += delays[m] > die_away;
      for (n = m + 1; n < found; n++) {
        burst_pair_sum += fabs(delays[m] - delays[n]);
        burst_pairs += 1.0;
      }
    }
    pair_sum += burst_pair_sum;
    pair_count += burst_pairs;
    pair_sq += burst_pair_sum * burst_pair_sum;
    pair_cross += burst_pair_sum * burst_pairs;
    pair_nsq += burst_pairs * burst_pairs;

    bursts += 1.0;
    emitted_sum += emitted;
    detected_sum += detected;
    detected_square += (double)detected * detected;
  }

  printf("seed %u, efficiency %.2f: %d bursts, %.0f used, %d in shared steps left out\n", seed,
         efficiency, pg_burst_count(), bursts, skipped);

  // Burst rate, Poisson count
  {
    double expected = rate * (double)samples / SAMPLE_RATE;
    snprintf(name, sizeof(name), "bursts drawn (eff %.2f)", efficiency);
    check(name, pg_burst_count(), expected, 5.0 * sqrt(expected));
  }

  snprintf(name, sizeof(name), "one pulse per channel per burst (eff %.2f)", efficiency);
  snprintf(detail, sizeof(detail), "%d bursts with two pulses on a channel", collisions);
  check_true(name, collisions == 0, detail);
  snprintf(name, sizeof(name), "pulses found = detected (eff %.2f)", efficiency);
  snprintf(detail, sizeof(detail), "%d bursts differ", mismatched);
  check_true(name, mismatched == 0, detail);
  if (efficiency >= 1.0) {
    snprintf(detail, sizeof(detail), "%d bursts with a neutron lost", undetected);
    check_true("every neutron detected (eff 1.00)", undetected == 0, detail);
  }

  // Multiplicities against the table
  {
    double nu_sd = sqrt(nu_square - nu_mean * nu_mean);
    double mean = detected_sum / bursts;
    double sd = sqrt(detected_square / bursts - mean * mean);
    snprintf(name, sizeof(name), "mean emitted nu (eff %.2f)", efficiency);
    check(name, emitted_sum / bursts, nu_mean, 4.0 * nu_sd / sqrt(bursts));
    snprintf(name, sizeof(name), "mean detected (eff %.2f)", efficiency);
    check(name, mean, efficiency * nu_mean, 4.0 * sd / sqrt(bursts));
  }

  // Die-away of the delays and of the spacing within a burst
  {
    double p = exp(-1.0);
    snprintf(name, sizeof(name), "mean delay, samples (eff %.2f)", efficiency);
    check(name, delay_sum / delay_count, die_away, 4.0 * die_away / sqrt(delay_count));
    snprintf(name, sizeof(name), "delays over die_away (eff %.2f)", efficiency);
    check(name, delay_over / delay_count, p, 4.0 * sqrt(p * (1.0 - p) / delay_count));
  }
  if (pair_count > 0.0) {
    // The pairs of one burst share its delays, so the error of their mean is
    // that of a ratio estimate over bursts
    double mean = pair_sum / pair_count;
    double variance = (pair_sq - 2.0 * mean * pair_cross + mean * mean * pair_nsq) /
                      (pair_count * pair_count);
    snprintf(name, sizeof(name), "mean pulse spacing, samples (eff %.2f)", efficiency);
    check(name, mean, die_away, 4.0 * sqrt(variance));
  }

  for (ch = 0; ch < CHANNELS; ch++) {
    free(known[ch].starts);
  }
}

// ============================================================================
// Order of the channels
// ============================================================================
// The same seed stepped in three channel orders must give the same codes,
// truth and bursts.
static uint64_t hash_add(uint64_t hash, const void *data, size_t size) {
  const unsigned char *bytes = (const unsigned char *)data;
  size_t index;
  for (index = 0; index < size; index++) {
    hash = (hash ^ bytes[index]) * 0x100000001B3ull;
  }
  return hash;
}

static uint64_t ordered_run(unsigned seed, long samples, int order, int flights) {
  uint64_t hash = 0xCBF29CE484222325ull;
  int     *codes = (int *)malloc((size_t)samples * CHANNELS * sizeof(int));
  long     index;
  int      ch, pulse;

  pg_reset(seed);
  pg_set(-1, "rate_cps", 1.0e6);
  pg_burst_set("rate_cps", 2.0e6);
  pg_burst_set("efficiency", 0.8);
  if (flights) {
    pg_flight_set(0, "flight_sigma", 4.0);
    pg_flight_set(0, "rate_cps", 2.0e6);
    pg_flight_set(5, "flight_mean", -20.0);
    pg_flight_set(5, "flight_sigma", 5.0);
    pg_flight_set(5, "kind", 1.0);
    pg_flight_set(5, "rate_cps", 1.0e6);
  }

  if (order == 0 || order == 1) {
    for (index = 0; index < samples; index++) {
      for (ch = 0; ch < CHANNELS; ch++) {
        int channel = order ? CHANNELS - 1 - ch : ch;
        codes[index * CHANNELS + channel] = pg_next(channel);
      }
    }
  } else {
    // Whole channels in turn, so the first one draws every burst
    for (ch = 0; ch < CHANNELS; ch++) {
      int channel = (ch * 7) % CHANNELS;
      for (index = 0; index < samples; index++) {
        codes[index * CHANNELS + channel] = pg_next(channel);
      }
    }
  }

  hash = hash_add(hash, codes, (size_t)samples * CHANNELS * sizeof(int));
  for (ch = 0; ch < CHANNELS; ch++) {
    for (pulse = 0; pulse < pg_count(ch); pulse++) {
      double start, amplitude;
      int    neutron = pg_truth(ch, pulse, &start, &amplitude);
      hash = hash_add(hash, &start, sizeof(start));
      hash = hash_add(hash, &amplitude, sizeof(amplitude));
      hash = hash_add(hash, &neutron, sizeof(neutron));
    }
  }
  for (pulse = 0; pulse < pg_burst_count(); pulse++) {
    double start;
    int    detected, emitted = pg_burst_truth(pulse, &start, &detected);
    hash = hash_add(hash, &start, sizeof(start));
    hash = hash_add(hash, &detected, sizeof(detected));
    hash = hash_add(hash, &emitted, sizeof(emitted));
  }
  for (pulse = 0; pulse < pg_flight_count(); pulse++) {
    double start, flight;
    int    pair = pg_flight_truth(pulse, &start, &flight);
    hash = hash_add(hash, &start, sizeof(start));
    hash = hash_add(hash, &flight, sizeof(flight));
    hash = hash_add(hash, &pair, sizeof(pair));
  }
  free(codes);
  return hash;
}

static void order_independence(unsigned seed, long samples, int flights) {
  uint64_t forward = ordered_run(seed, samples, 0, flights);
  uint64_t reverse = ordered_run(seed, samples, 1, flights);
  uint64_t blocks  = ordered_run(seed, samples, 2, flights);
  char     name[80], detail[160];
  snprintf(name, sizeof(name), "channel order (seed %u%s)", seed, flights ? ", flights" : "");
  snprintf(detail, sizeof(detail), "%016llx %016llx %016llx", (unsigned long long)forward,
           (unsigned long long)reverse, (unsigned long long)blocks);
  check_true(name, forward == reverse && forward == blocks, detail);
}

// ============================================================================
// Flight pairs
// ============================================================================
// Four flight pairs, one of them off, beside Poisson pulses on every
// channel. All sixteen channels are stepped in order, so a pair drawn while
// sample i is computed must have both pulses after sample i - 1.
typedef struct {
  int    start_channel;
  int    stop_channel;
  int    kind;
  double rate;
  double mean;
  double sigma;
} flight_setup_t;

static const flight_setup_t flight_setups[4] = {
    {0, 1, 0, 1.0e6, 20.0, 3.0},
    {5, 2, 1, 4.0e5, 40.0, 0.0},
    {7, 6, 0, 2.0e5, -12.0, 6.0},
    {9, 12, 1, 0.0, 10.0, 1.0},
};

typedef struct {
  double   *start;
  double   *amplitude;
  int      *neutron;
  int       count;
} truth_t;

static void truth_take(truth_t *truth, int ch) {
  int index;

  truth->count     = pg_count(ch);
  truth->start     = (double *)malloc((size_t)(truth->count + 1) * sizeof(double));
  truth->amplitude = (double *)malloc((size_t)(truth->count + 1) * sizeof(double));
  truth->neutron   = (int *)malloc((size_t)(truth->count + 1) * sizeof(int));
  for (index = 0; index < truth->count; index++) {
    truth->neutron[index] = pg_truth(ch, index, &truth->start[index], &truth->amplitude[index]);
  }
}

static void truth_free(truth_t *truth) {
  free(truth->start);
  free(truth->amplitude);
  free(truth->neutron);
}

// Index of the entry starting exactly at `start`, or -1
static int truth_find(const truth_t *truth, double start) {
  int low = 0, high = truth->count - 1;

  while (low <= high) {
    int middle = (low + high) / 2;
    if (truth->start[middle] < start) {
      low = middle + 1;
    } else if (truth->start[middle] > start) {
      high = middle - 1;
    } else {
      return middle;
    }
  }
  return -1;
}

static void flight_configure(double own_rate, int flights) {
  int pair;

  pg_set(-1, "rate_cps", own_rate);
  if (!flights) {
    return;
  }
  for (pair = 0; pair < 4; pair++) {
    const flight_setup_t *setup = &flight_setups[pair];
    pg_flight_set(pair, "start_channel", setup->start_channel);
    pg_flight_set(pair, "stop_channel", setup->stop_channel);
    pg_flight_set(pair, "kind", setup->kind);
    pg_flight_set(pair, "flight_mean", setup->mean);
    pg_flight_set(pair, "flight_sigma", setup->sigma);
    pg_flight_set(pair, "rate_cps", setup->rate);
  }
}

static void flight_statistics(unsigned seed, long samples) {
  const double own_rate = 2.0e5;
  truth_t  with[CHANNELS], without[CHANNELS];
  double   sum[4] = {0}, square[4] = {0}, phase_sum = 0.0, deviation[4] = {0};
  int      count[4] = {0}, late = 0, wrong_route = 0, missing = 0, wrong_kind = 0, extra = 0;
  int      flight_pulses[CHANNELS] = {0};
  long     index;
  int      ch, pair, drawn = 0, total;
  char     name[96], detail[160];

  // Flights on, stepped channel by channel
  pg_reset(seed);
  flight_configure(own_rate, 1);
  for (index = 0; index < samples; index++) {
    for (ch = 0; ch < CHANNELS; ch++) {
      pg_next(ch);
      for (; drawn < pg_flight_count(); drawn++) {
        double start, flight;
        pg_flight_truth(drawn, &start, &flight);
        if (start <= (double)index - 1.0 || start + flight <= (double)index - 1.0) {
          late++;
        }
      }
    }
  }
  for (ch = 0; ch < CHANNELS; ch++) {
    truth_take(&with[ch], ch);
  }
  total = pg_flight_count();

  // Every drawn pair: route and kinds as set, both pulses in the truth
  for (index = 0; index < total; index++) {
    double start, flight;
    int    start_channel, stop_channel, at, kind;
    const flight_setup_t *setup;
    pair  = pg_flight_truth((int)index, &start, &flight);
    kind  = pg_flight_route((int)index, &start_channel, &stop_channel);
    setup = &flight_setups[pair];
    if (start_channel != setup->start_channel || stop_channel != setup->stop_channel ||
        kind != setup->kind) {
      wrong_route++;
    }
    at = truth_find(&with[start_channel], start);
    if (at < 0) {
      missing++;
    } else {
      wrong_kind += with[start_channel].neutron[at] != setup->kind;
      with[start_channel].neutron[at] = -1;
    }
    at = truth_find(&with[stop_channel], start + flight);
    if (at < 0) {
      missing++;
    } else {
      wrong_kind += with[stop_channel].neutron[at] != 1;
      with[stop_channel].neutron[at] = -1;
    }
    flight_pulses[start_channel]++;
    flight_pulses[stop_channel]++;
    count[pair]++;
    sum[pair] += flight;
    square[pair] += flight * flight;
    if (fabs(flight - setup->mean) > deviation[pair]) {
      deviation[pair] = fabs(flight - setup->mean);
    }
    phase_sum += start - floor(start);
  }

  // The same run with the flights off, for the channels' own pulses
  pg_reset(seed);
  flight_configure(own_rate, 0);
  for (index = 0; index < samples; index++) {
    for (ch = 0; ch < CHANNELS; ch++) {
      pg_next(ch);
    }
  }
  for (ch = 0; ch < CHANNELS; ch++) {
    int kept = 0, at;
    truth_take(&without[ch], ch);
    for (at = 0; at < with[ch].count; at++) {
      if (with[ch].neutron[at] < 0) {
        continue;
      }
      if (kept >= without[ch].count || with[ch].start[at] != without[ch].start[kept] ||
          with[ch].amplitude[at] != without[ch].amplitude[kept] ||
          with[ch].neutron[at] != without[ch].neutron[kept]) {
        extra++;
      }
      kept++;
    }
    if (kept != without[ch].count || with[ch].count - flight_pulses[ch] != without[ch].count) {
      extra++;
    }
  }

  printf("seed %u, %ld samples: %d flight pairs\n", seed, samples, total);
  snprintf(detail, sizeof(detail), "%d pairs drawn behind a channel", late);
  check_true("pairs drawn ahead of every channel", late == 0, detail);
  snprintf(detail, sizeof(detail), "%d pairs with other channels or kind", wrong_route);
  check_true("channels and kind as set", wrong_route == 0, detail);
  snprintf(detail, sizeof(detail), "%d pulses not in their channel's truth", missing);
  check_true("both pulses of every pair", missing == 0, detail);
  snprintf(detail, sizeof(detail), "%d pulses of the wrong kind", wrong_kind);
  check_true("start and stop kinds as set", wrong_kind == 0, detail);
  snprintf(detail, sizeof(detail), "%d own pulses differ or are missing", extra);
  check_true("own pulses unchanged by the flights", extra == 0, detail);

  for (pair = 0; pair < 4; pair++) {
    const flight_setup_t *setup = &flight_setups[pair];
    double expected = setup->rate * (double)samples / SAMPLE_RATE;
    snprintf(name, sizeof(name), "pairs of flight pair %d", pair);
    check(name, count[pair], expected, expected > 0.0 ? 5.0 * sqrt(expected) : 0.0);
    if (!count[pair]) {
      continue;
    }
    if (setup->sigma > 0.0) {
      double n    = count[pair];
      double mean = sum[pair] / n;
      double sd   = sqrt((square[pair] - n * mean * mean) / (n - 1.0));
      snprintf(name, sizeof(name), "mean flight of pair %d, samples", pair);
      check(name, mean, setup->mean, 4.0 * setup->sigma / sqrt(n));
      snprintf(name, sizeof(name), "flight sigma of pair %d, samples", pair);
      check(name, sd, setup->sigma, 4.0 * setup->sigma / sqrt(2.0 * (n - 1.0)));
    } else {
      snprintf(name, sizeof(name), "largest flight offset of pair %d", pair);
      check(name, deviation[pair], 0.0, 0.0);
    }
  }
  check("mean sub-sample phase of the starts", phase_sum / total, 0.5,
        4.0 * sqrt(1.0 / 12.0) / sqrt((double)total));

  for (ch = 0; ch < CHANNELS; ch++) {
    truth_free(&with[ch]);
    truth_free(&without[ch]);
  }
}

#endif

// ============================================================================
// Main
// ============================================================================
int main(int argc, char **argv) {
  if (argc == 6 && !strcmp(argv[1], "streams")) {
    return streams((unsigned)strtoul(argv[2], NULL, 0), strtol(argv[3], NULL, 0), argv[4],
                   argv[5]);
  }
#ifndef PG_BASELINE
  if (argc == 2 && !strcmp(argv[1], "bursts")) {
    static const unsigned seeds[3]      = {1, 2, 3};
    static const double   efficiency[3] = {0.3, 0.7, 1.0};
    int run;
    for (run = 0; run < 3; run++) {
      burst_statistics(seeds[run], efficiency[run], 80000000L);
    }
    order_independence(5, 40000, 0);
    order_independence(6, 40000, 0);
    printf("burst checks: %d failures\n", failures);
    return failures != 0;
  }
  if (argc == 2 && !strcmp(argv[1], "flights")) {
    flight_statistics(11, 1000000L);
    flight_statistics(12, 1000000L);
    order_independence(7, 40000, 1);
    printf("flight checks: %d failures\n", failures);
    return failures != 0;
  }
#ifndef PG_NO_COMPTON
  if (argc == 2 && !strcmp(argv[1], "compton")) {
    compton_checks();
    printf("compton checks: %d failures\n", failures);
    return failures != 0;
  }
#endif
#endif
  fprintf(stderr,
          "usage: pulsegen_check streams SEED SAMPLES FILE MODE\n"
          "       MODE off, zero, on, flight_zero, flight_on, compton_zero, gain_zero,\n"
          "       compton_on or gain_on\n");
#ifndef PG_BASELINE
  fprintf(stderr, "       pulsegen_check bursts\n");
  fprintf(stderr, "       pulsegen_check flights\n");
#endif
#ifndef PG_NO_COMPTON
  fprintf(stderr, "       pulsegen_check compton\n");
#endif
  return 2;
}
