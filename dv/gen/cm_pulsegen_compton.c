// ============================================================================
// cm_pulsegen_compton.c : Compton gamma energies, gain drift and lock gain
// ============================================================================

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "cm_pulsegen.h"
#include "cm_pulsegen_internal.h"

#define PG_ELECTRON_KEV  510.99895
#define PG_FWHM_SIGMA    2.3548200450309493
#define PG_BOUND_POINTS  4096
#define PG_BOUND_MARGIN  1.01
#define PG_KN_BINS       2048
#define PG_TABLE_POINTS  2048
#define PG_TABLE_SIGMAS  10.0
#define PG_CUT_SIGMAS    8.5
#define PG_PHASES        16
#define PG_AMPLITUDE_MAX 1.0e6
#define PG_AMPLITUDE_CUTS 32
#define PG_SCAN_POINTS   16
#define PG_GAIN_CUTS     36
#define PG_CODE_MAX      16383
#define PG_FEATURE_MIN   (-1048576L)
#define PG_FEATURE_MAX   1048575L

// ============================================================================
// State
// ============================================================================
// f(t) is `first` before `start`, `last` from start + span on, and linear
// between, so a constant has first = last and a step has span 0
typedef struct {
  double first;
  double last;
  double start;
  double span;
} pg_gain_t;

typedef struct {
  int    on;
  double line;
  double resolution;
  double reference;
  double scale;
  double edge;
  double bound;

  uint64_t rng;
  int      have_spare;
  double   spare;
} pg_line_t;

// Smeared spectrum as a cumulative table, kept for the last line asked for
typedef struct {
  int    valid;
  double line;
  double resolution;
  double reference;
  double step;
  double cdf[PG_TABLE_POINTS + 1];
} pg_table_t;

typedef struct {
  int threshold;
  int pre;
  int long_gate;
  int sum_shift;
  int energy_shift;
  int energy_offset;
  int edge_energy;
  int half;
} pg_block_t;

typedef struct {
  pg_block_t block;
  long       baseline_code;
  double     baseline;
  double     codes_per_kev;
  int        count;
  double    *shape;
  double     amplitude_per_long[PG_PHASES];
} pg_lock_t;

static pg_gain_t  pg_gains[PG_CHANNELS];
static pg_line_t  pg_lines[PG_CHANNELS];
static pg_table_t pg_table;

// ============================================================================
// Klein-Nishina spectrum
// ============================================================================
// dsigma/dT of the recoil electron, without the factor
// pi r_e^2 / (m c^2 eps^2) that is constant for one line
static double kn_shape(double line, double deposit) {
  double eps   = line / PG_ELECTRON_KEV;
  double s     = deposit / line;
  double ratio = s / (1.0 - s);
  return 2.0 + ratio * ratio / (eps * eps) + ratio * (s - 2.0 / eps);
}

static double kn_edge(double line) {
  double eps = line / PG_ELECTRON_KEV;
  return line * 2.0 * eps / (1.0 + 2.0 * eps);
}

// FWHM = resolution x sqrt(reference x E), so the relative FWHM at the
// reference energy is `resolution`
static double smear_sigma(double resolution, double reference, double deposit) {
  return resolution / PG_FWHM_SIGMA * sqrt(reference * (deposit > 0.0 ? deposit : 0.0));
}

// ============================================================================
// Compton mode
// ============================================================================
static void compton_one(int ch, int on, double line, double resolution, double reference,
                        double scale) {
  pg_line_t *source = &pg_lines[ch];
  int        index;

  source->line       = line;
  source->resolution = resolution > 0.0 ? resolution : 0.0;
  source->reference  = reference;
  source->scale      = scale;
  source->on         = on && line > 0.0 && reference > 0.0;
  source->edge       = line > 0.0 ? kn_edge(line) : 0.0;

  // The grid holds both ends, where the largest values lie, and the margin
  // covers any excess between its points
  source->bound = 0.0;
  for (index = 0; line > 0.0 && index <= PG_BOUND_POINTS; index++) {
    double value = kn_shape(line, source->edge * index / PG_BOUND_POINTS);
    if (value > source->bound) {
      source->bound = value;
    }
  }
  source->bound *= PG_BOUND_MARGIN;
}

void pg_compton(int ch, int on, double line_kev, double resolution, double reference_kev,
                double codes_per_kev) {
  int index;

  pg_prepare();
  if (ch < 0) {
    for (index = 0; index < PG_CHANNELS; index++) {
      compton_one(index, on, line_kev, resolution, reference_kev, codes_per_kev);
    }
  } else if (ch < PG_CHANNELS) {
    compton_one(ch, on, line_kev, resolution, reference_kev, codes_per_kev);
  }
}

void pg_compton_reseed(int ch, uint64_t seed) {
  pg_lines[ch].rng        = seed ? seed : 1;
  pg_lines[ch].have_spare = 0;
}

int pg_compton_active(int ch) {
  return pg_lines[ch].on;
}

double pg_compton_draw(int ch, double *deposit, double *smeared) {
  pg_line_t *source = &pg_lines[ch];
  double     energy, sigma;

  // Rejection under the bound of dsigma/dT
  do {
    energy = source->edge * pg_uniform(&source->rng);
  } while (source->bound * pg_uniform(&source->rng) > kn_shape(source->line, energy));

  sigma    = smear_sigma(source->resolution, source->reference, energy);
  *deposit = energy;
  *smeared = energy + sigma * pg_gauss(&source->rng, &source->have_spare, &source->spare);
  return source->scale * (*smeared > 0.0 ? *smeared : 0.0);
}

double pg_compton_edge(double line_kev) {
  return line_kev > 0.0 ? kn_edge(line_kev) : 0.0;
}

// ============================================================================
// Gain factor
// ============================================================================
void pg_extra_reset(void) {
  int ch;

  memset(pg_lines, 0, sizeof(pg_lines));
  for (ch = 0; ch < PG_CHANNELS; ch++) {
    pg_gains[ch].first = 1.0;
    pg_gains[ch].last  = 1.0;
    pg_gains[ch].start = 0.0;
    pg_gains[ch].span  = 0.0;
  }
}

void pg_gain_ramp(int ch, double start_factor, double end_factor, double start_sample,
                  double span_samples) {
  int index;

  pg_prepare();
  for (index = 0; index < PG_CHANNELS; index++) {
    if (ch < 0 || ch == index) {
      pg_gains[index].first = start_factor;
      pg_gains[index].last  = end_factor;
      pg_gains[index].start = start_sample;
      pg_gains[index].span  = span_samples > 0.0 ? span_samples : 0.0;
    }
  }
}

void pg_gain_constant(int ch, double factor) {
  pg_gain_ramp(ch, factor, factor, 0.0, 0.0);
}

void pg_gain_step(int ch, double start_factor, double end_factor, double at_sample) {
  pg_gain_ramp(ch, start_factor, end_factor, at_sample, 0.0);
}

double pg_gain_at(int ch, double sample) {
  const pg_gain_t *gain;

  if (ch < 0 || ch >= PG_CHANNELS) {
    return 1.0;
  }
  pg_prepare();
  gain = &pg_gains[ch];
  if (sample < gain->start) {
    return gain->first;
  }
  if (sample >= gain->start + gain->span) {
    return gain->last;
  }
  return gain->first + (gain->last - gain->first) * (sample - gain->start) / gain->span;
}

// ============================================================================
// Smeared spectrum
// ============================================================================
static void table_build(const pg_line_t *source) {
  static double weight[PG_KN_BINS];
  double        bin = source->edge / PG_KN_BINS, total = 0.0, top;
  int           index, point;

  if (pg_table.valid && pg_table.line == source->line &&
      pg_table.resolution == source->resolution && pg_table.reference == source->reference) {
    return;
  }

  // Midpoint weights of the deposited-energy bins
  for (index = 0; index < PG_KN_BINS; index++) {
    weight[index] = kn_shape(source->line, (index + 0.5) * bin);
    total += weight[index];
  }

  top = source->edge +
        PG_TABLE_SIGMAS * smear_sigma(source->resolution, source->reference, source->edge) + bin;
  pg_table.step = top / PG_TABLE_POINTS;
  for (point = 0; point <= PG_TABLE_POINTS; point++) {
    double energy = point * pg_table.step, sum = 0.0;
    for (index = 0; index < PG_KN_BINS; index++) {
      double deposit = (index + 0.5) * bin;
      double sigma   = smear_sigma(source->resolution, source->reference, deposit);
      double z       = energy > deposit ? HUGE_VAL : -HUGE_VAL;
      if (sigma > 0.0) {
        z = (energy - deposit) / sigma;
      }
      if (z > PG_CUT_SIGMAS) {
        sum += weight[index];
      } else if (z > -PG_CUT_SIGMAS) {
        sum += weight[index] * 0.5 * erfc(-z / sqrt(2.0));
      }
    }
    pg_table.cdf[point] = sum / total;
  }
  pg_table.line       = source->line;
  pg_table.resolution = source->resolution;
  pg_table.reference  = source->reference;
  pg_table.valid      = 1;
}

// Probability that a smeared energy lies below `energy`
static double table_cdf(double energy) {
  double position = energy / pg_table.step;
  int    point;

  if (position <= 0.0) {
    return pg_table.cdf[0];
  }
  if (position >= PG_TABLE_POINTS) {
    return 1.0;
  }
  point = (int)position;
  return pg_table.cdf[point] + (position - point) * (pg_table.cdf[point + 1] - pg_table.cdf[point]);
}

// ============================================================================
// Noiseless gate sums
// ============================================================================
static long floor_shift(long value, int shift) {
  long divisor = 1L << shift;
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

static long clamp_feature(long value) {
  return value < PG_FEATURE_MIN ? PG_FEATURE_MIN : value > PG_FEATURE_MAX ? PG_FEATURE_MAX : value;
}

static long code_of(double value) {
  long code = lround(floor(value + 0.5));
  return code < 0 ? 0 : code > PG_CODE_MAX ? PG_CODE_MAX : code;
}

static long lock_sample(const pg_lock_t *lock, const double *shape, int index, double amplitude) {
  if (index < 0 || index >= lock->count) {
    return 0;
  }
  return code_of(lock->baseline + amplitude * shape[index]) - lock->baseline_code;
}

// Long sum of the pulse of peak `amplitude`, or 0 when it does not trigger
static int lock_long(const pg_lock_t *lock, int phase, double amplitude, long *result) {
  const pg_block_t *block = &lock->block;
  const double     *shape = lock->shape + (size_t)phase * lock->count;
  long              sum   = 0;
  int               trigger, index;

  for (trigger = 0; trigger < lock->count; trigger++) {
    if (lock_sample(lock, shape, trigger, amplitude) >= block->threshold) {
      break;
    }
  }
  if (trigger == lock->count) {
    return 0;
  }
  for (index = trigger - block->pre; index < trigger - block->pre + block->long_gate; index++) {
    sum += lock_sample(lock, shape, index, amplitude);
  }
  *result = clamp_feature(floor_shift(sum, block->sum_shift));
  return 1;
}

static int lock_setup(pg_lock_t *lock, int ch, const pg_block_t *block, double factor) {
  const pg_line_t *source;
  int              phase, index;

  if (ch < 0 || ch >= PG_CHANNELS || block->threshold < 1 || block->pre < 0 ||
      block->long_gate < 1 || block->sum_shift < 0 || block->sum_shift > 30 ||
      block->energy_shift < 0 || block->energy_shift > 30 || block->half < 1 || !(factor > 0.0)) {
    return 0;
  }
  pg_prepare();
  source = &pg_lines[ch];
  if (!(source->line > 0.0) || !(source->reference > 0.0) || !(source->scale > 0.0)) {
    return 0;
  }
  table_build(source);

  lock->block         = *block;
  lock->baseline      = pg_baseline(ch);
  lock->baseline_code = code_of(lock->baseline);
  lock->codes_per_kev = source->scale * factor;
  lock->count         = (int)ceil(pg_gamma_span(ch)) + 2;
  lock->shape         = (double *)malloc((size_t)PG_PHASES * lock->count * sizeof(double));
  if (!lock->shape) {
    return 0;
  }

  // Phase: the first sample falls (phase + 0.5) / PG_PHASES after the start
  for (phase = 0; phase < PG_PHASES; phase++) {
    double offset = (phase + 0.5) / PG_PHASES;
    for (index = 0; index < lock->count; index++) {
      lock->shape[phase * lock->count + index] = pg_gamma_shape(ch, index + offset);
    }
  }

  // Slope of each phase at a peak of a quarter of the code range
  for (phase = 0; phase < PG_PHASES; phase++) {
    long value = 0;
    lock->amplitude_per_long[phase] = 0.0;
    if (lock_long(lock, phase, PG_CODE_MAX / 4.0, &value) && value > 0) {
      lock->amplitude_per_long[phase] = PG_CODE_MAX / 4.0 / value;
    }
  }
  return 1;
}

static int lock_reaches(const pg_lock_t *lock, int phase, double amplitude, double target) {
  long value;
  return lock_long(lock, phase, amplitude, &value) && (double)value >= target;
}

// Smallest peak whose long sum reaches `target`, found by bisection from a
// bracket around the linear estimate
static double lock_amplitude(const pg_lock_t *lock, int phase, double target) {
  double low = 0.0, high = PG_AMPLITUDE_MAX, guess;
  int    cut;

  if (!lock_reaches(lock, phase, high, target)) {
    return HUGE_VAL;
  }
  guess = target * lock->amplitude_per_long[phase];
  if (guess > 0.0 && guess < PG_AMPLITUDE_MAX / 2.0) {
    if (lock_reaches(lock, phase, 1.05 * guess + 1.0, target)) {
      high = 1.05 * guess + 1.0;
    }
    if (!lock_reaches(lock, phase, 0.95 * guess, target)) {
      low = 0.95 * guess;
    }
  }
  for (cut = 0; cut < PG_AMPLITUDE_CUTS; cut++) {
    double middle = 0.5 * (low + high);
    if (lock_reaches(lock, phase, middle, target)) {
      high = middle;
    } else {
      low = middle;
    }
  }
  return high;
}

// E = floor(long x G / 2^ENERGY_SHIFT) + ENERGY_OFFSET lies in [lo, hi)
// exactly when long lies in [(lo - offset) 2^shift / G, (hi - offset) 2^shift / G)
static void lock_fractions(const pg_lock_t *lock, double gain, double *low, double *high) {
  const pg_block_t *block = &lock->block;
  double            scale = ldexp(1.0, block->energy_shift) / gain;
  double            bounds[3];
  int               phase, side;

  bounds[0] = ((double)block->edge_energy - block->half - block->energy_offset) * scale;
  bounds[1] = ((double)block->edge_energy - block->energy_offset) * scale;
  bounds[2] = ((double)block->edge_energy + block->half - block->energy_offset) * scale;
  *low  = 0.0;
  *high = 0.0;
  for (phase = 0; phase < PG_PHASES; phase++) {
    double below[3];
    for (side = 0; side < 3; side++) {
      double amplitude = lock_amplitude(lock, phase, bounds[side]);
      below[side] = isinf(amplitude) ? 1.0 : table_cdf(amplitude / lock->codes_per_kev);
    }
    *low += below[1] - below[0];
    *high += below[2] - below[1];
  }
  *low /= PG_PHASES;
  *high /= PG_PHASES;
}

// ============================================================================
// Lock gain
// ============================================================================
double pg_lock_fractions(int ch, int threshold, int pre, int long_gate, int sum_shift,
                         int energy_shift, int energy_offset, int edge_energy, int half,
                         double gain, double factor, double *low, double *high) {
  pg_block_t block = {threshold,    pre,           long_gate,   sum_shift,
                      energy_shift, energy_offset, edge_energy, half};
  pg_lock_t  lock;
  double     low_fraction, high_fraction;

  if (!(gain > 0.0) || !lock_setup(&lock, ch, &block, factor)) {
    return -1.0;
  }
  lock_fractions(&lock, gain, &low_fraction, &high_fraction);
  free(lock.shape);
  if (low) {
    *low = low_fraction;
  }
  if (high) {
    *high = high_fraction;
  }
  return low_fraction + high_fraction;
}

// b N_high - a N_low, which rises through 0 at the lock point
static double lock_balance(const pg_lock_t *lock, double gain, int low_weight, int high_weight) {
  double low, high;

  lock_fractions(lock, gain, &low, &high);
  return high_weight * high - low_weight * low;
}

double pg_lock_gain(int ch, int threshold, int pre, int long_gate, int sum_shift, int energy_shift,
                    int energy_offset, int edge_energy, int half, int low_weight, int high_weight,
                    double factor) {
  pg_block_t block = {threshold,    pre,           long_gate,   sum_shift,
                      energy_shift, energy_offset, edge_energy, half};
  pg_lock_t  lock;
  double     edge_long = 0.0, reference, gains[PG_SCAN_POINTS + 1], balance[PG_SCAN_POINTS + 1];
  double     low, high, best = HUGE_VAL, result = -1.0;
  int        phase, point, cut;

  if (low_weight < 1 || high_weight < 1 || !lock_setup(&lock, ch, &block, factor)) {
    return -1.0;
  }

  // Gain that puts the Compton edge at E_c, the centre of the scan
  for (phase = 0; phase < PG_PHASES; phase++) {
    long value = 0;
    lock_long(&lock, phase, lock.codes_per_kev * pg_lines[ch].edge, &value);
    edge_long += (double)value / PG_PHASES;
  }
  if (!(edge_long > 0.0) || edge_energy - energy_offset <= 0) {
    free(lock.shape);
    return -1.0;
  }
  reference = ((double)edge_energy - energy_offset) * ldexp(1.0, energy_shift) / edge_long;

  // Scan from half to twice the reference, then bisect the crossing nearest it
  for (point = 0; point <= PG_SCAN_POINTS; point++) {
    gains[point]   = reference * pow(2.0, 2.0 * point / PG_SCAN_POINTS - 1.0);
    balance[point] = lock_balance(&lock, gains[point], low_weight, high_weight);
  }
  low  = 0.0;
  high = 0.0;
  for (point = 0; point < PG_SCAN_POINTS; point++) {
    double distance = fabs(log(sqrt(gains[point] * gains[point + 1]) / reference));
    if (balance[point] < 0.0 && balance[point + 1] >= 0.0 && distance < best) {
      best = distance;
      low  = gains[point];
      high = gains[point + 1];
    }
  }
  if (high > 0.0) {
    for (cut = 0; cut < PG_GAIN_CUTS; cut++) {
      double middle = 0.5 * (low + high);
      if (lock_balance(&lock, middle, low_weight, high_weight) < 0.0) {
        low = middle;
      } else {
        high = middle;
      }
    }
    result = 0.5 * (low + high);
  }
  free(lock.shape);
  return result;
}
