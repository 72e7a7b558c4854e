// ============================================================================
// pulsegen_check_compton.c : Compton energies, gain factors and lock gain
// ============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cm_pulsegen.h"
#include "pulsegen_check.h"

#define ELECTRON_KEV 510.99895
#define FWHM_SIGMA   2.3548200450309493
#define CS137_KEV    661.657
#define CO60_KEV     1332.492
#define KN_BINS      48
#define BASELINE     1000
#define RING         8192
#define FEATURE_MIN  (-1048576L)
#define FEATURE_MAX  1048575L

// ============================================================================
// Klein-Nishina reference
// ============================================================================
// Written in the photon's scattering angle, mu = cos(theta), so that it
// shares no formula with the generator's dsigma/dT.
static double edge_of(double line) {
  double eps = line / ELECTRON_KEV;
  return line - line / (1.0 + 2.0 * eps);
}

// dsigma/dmu up to a constant, with E'/E = 1 / (1 + eps (1 - mu))
static double kn_angle(double line, double mu) {
  double eps   = line / ELECTRON_KEV;
  double ratio = 1.0 / (1.0 + eps * (1.0 - mu));
  return ratio * ratio * (ratio + 1.0 / ratio - (1.0 - mu * mu));
}

static double mu_of(double line, double deposit) {
  double eps = line / ELECTRON_KEV;
  return 1.0 - deposit / (eps * (line - deposit));
}

static double kn_integral(double line, double from, double to) {
  const int steps = 400;
  double    width = (to - from) / steps, sum = 0.0;
  int       index;

  for (index = 0; index <= steps; index++) {
    double weight = index == 0 || index == steps ? 1.0 : index % 2 ? 4.0 : 2.0;
    sum += weight * kn_angle(line, from + index * width);
  }
  return sum * width / 3.0;
}

// Probability that T falls in [from, to), T decreasing in mu
static double kn_probability(double line, double from, double to) {
  double top = to >= edge_of(line) ? -1.0 : mu_of(line, to);
  return kn_integral(line, top, mu_of(line, from)) / kn_integral(line, -1.0, 1.0);
}

static double sigma_of(double resolution, double reference, double deposit) {
  return resolution * sqrt(reference * deposit) / FWHM_SIGMA;
}

// ============================================================================
// Pulse shape
// ============================================================================
// Double exponential with a rising edge, scaled to a peak of 1, for fits of
// the noiseless samples
typedef struct {
  double rise;
  double fast;
  double slow_tau;
  double slow;
  double peak;
} shape_t;

static double shape_raw(const shape_t *shape, double t) {
  double fast = (1.0 - shape->slow) / shape->fast * exp(-t / shape->fast);
  double slow = shape->slow / shape->slow_tau * exp(-t / shape->slow_tau);
  return (1.0 - exp(-t / shape->rise)) * (fast + slow);
}

static void shape_init(shape_t *shape, double rise, double fast, double slow_tau, double slow) {
  double t, span = 10.0 * (rise + fast) + 2.0 * slow_tau;

  shape->rise     = rise;
  shape->fast     = fast;
  shape->slow_tau = slow_tau;
  shape->slow     = slow;
  shape->peak     = 0.0;
  for (t = 0.0; t < span; t += 1.0e-4) {
    double value = shape_raw(shape, t);
    if (value > shape->peak) {
      shape->peak = value;
    }
  }
}

static double shape_at(const shape_t *shape, double t) {
  return t > 0.0 ? shape_raw(shape, t) / shape->peak : 0.0;
}

// Least-squares peak height of a pulse starting at `start` from the codes
// of samples first .. first + width - 1, and the most that rounding of the
// codes can move it
static double fit_peak(const shape_t *shape, const int *codes, double start, int width,
                       double *bound) {
  long   first = (long)ceil(start), index;
  double cross = 0.0, square = 0.0, absolute = 0.0;

  for (index = first; index < first + width; index++) {
    double p = shape_at(shape, (double)index - start);
    cross += (codes[index] - BASELINE) * p;
    square += p * p;
    absolute += fabs(p);
  }
  *bound = 0.5 * absolute / square;
  return cross / square;
}

// No other pulse of the channel's truth reaches samples before..after of
// pulse `index`
static int isolated(int ch, int index, double span, double before, double after) {
  double start, other;

  pg_truth(ch, index, &start, NULL);
  if (index > 0) {
    pg_truth(ch, index - 1, &other, NULL);
    if (other + span + 1.0 >= start - before) {
      return 0;
    }
  }
  if (index + 1 < pg_count(ch)) {
    pg_truth(ch, index + 1, &other, NULL);
    if (other <= start + after + 1.0) {
      return 0;
    }
  }
  return 1;
}

static double span_of(double rise, double fast, double slow_tau) {
  double tau = fast > slow_tau ? fast : slow_tau;
  return 12.0 * tau + 10.0 * rise + 16.0;
}

// ============================================================================
// Deposited energies and smearing
// ============================================================================
// Two channels with different lines at a high rate and a short shape, so
// that many pulses are drawn quickly.
static void spectrum_check(unsigned seed, long samples) {
  static const double lines[2] = {CS137_KEV, CO60_KEV};
  static const double scales[2] = {4.0, 2.0};
  const double resolution = 0.12, reference = 477.0;
  char   name[96], detail[160];
  long   index;
  int    ch;

  pg_reset(seed);
  pg_set(-1, "rate_cps", 0.0);
  for (ch = 0; ch < 2; ch++) {
    pg_set(ch, "rate_cps", 5.0e7);
    pg_set(ch, "neutron_fraction", 0.2);
    pg_set(ch, "noise_rms", 0.0);
    pg_set(ch, "tau_rise", 0.5);
    pg_set(ch, "tau_fast", 1.0);
    pg_set(ch, "tau_slow", 2.0);
    pg_compton(ch, 1, lines[ch], resolution, reference, scales[ch]);
  }
  for (index = 0; index < samples; index++) {
    pg_next(0);
    pg_next(1);
  }

  for (ch = 0; ch < 2; ch++) {
    double edge = edge_of(lines[ch]), width = edge / KN_BINS, top = 0.0, chi = 0.0, worst = 0.0;
    double counts[KN_BINS] = {0}, sum = 0.0, square = 0.0, band_sum[3] = {0}, band_square[3] = {0};
    double band_count[3] = {0}, gammas = 0.0;
    static const double bands[3][2] = {{50.0, 150.0}, {200.0, 300.0}, {400.0, 477.0}};
    int    wrong_kind = 0, wrong_amplitude = 0, above = 0, pulse, bin, band;

    for (pulse = 0; pulse < pg_count(ch); pulse++) {
      double start, amplitude, deposit, smeared, factor, z;
      int    neutron = pg_truth(ch, pulse, &start, &amplitude);
      int    compton = pg_truth_energy(ch, pulse, &deposit, &smeared, &factor);
      if (neutron) {
        wrong_kind += compton != 0 || amplitude < 200.0 || amplitude > 4000.0;
        continue;
      }
      if (compton != 1) {
        wrong_kind++;
        continue;
      }
      wrong_amplitude += fabs(amplitude - scales[ch] * (smeared > 0.0 ? smeared : 0.0)) >
                         1.0e-9 * (1.0 + amplitude);
      gammas += 1.0;
      above += deposit < 0.0 || deposit > edge;
      if (deposit > top) {
        top = deposit;
      }
      bin = (int)(deposit / width);
      if (bin >= 0 && bin < KN_BINS) {
        counts[bin] += 1.0;
      }
      z = (smeared - deposit) / sigma_of(resolution, reference, deposit);
      sum += z;
      square += z * z;
      for (band = 0; band < 3; band++) {
        if (deposit >= bands[band][0] && deposit < bands[band][1]) {
          double scaled = (smeared - deposit) / sqrt(deposit);
          band_sum[band] += scaled;
          band_square[band] += scaled * scaled;
          band_count[band] += 1.0;
        }
      }
    }

    printf("line %.3f keV: %.0f Compton gammas\n", lines[ch], gammas);
    snprintf(detail, sizeof(detail), "%d pulses of the wrong kind or energy flag", wrong_kind);
    check_true("gammas Compton, neutrons uniform", wrong_kind == 0, detail);
    snprintf(detail, sizeof(detail), "%d amplitudes off scale x smeared", wrong_amplitude);
    check_true("truth amplitude = scale x smeared", wrong_amplitude == 0, detail);

    // Spectrum, bin by bin and as a whole
    for (bin = 0; bin < KN_BINS; bin++) {
      double p        = kn_probability(lines[ch], bin * width, (bin + 1) * width);
      double expected = p * gammas;
      double z        = (counts[bin] - expected) / sqrt(expected * (1.0 - p));
      chi += (counts[bin] - expected) * (counts[bin] - expected) / expected;
      if (fabs(z) > fabs(worst)) {
        worst = z;
      }
    }
    snprintf(name, sizeof(name), "KN bins, worst z (%.0f keV)", lines[ch]);
    check(name, worst, 0.0, 4.5);
    snprintf(name, sizeof(name), "KN chi-square, %d bins (%.0f keV)", KN_BINS, lines[ch]);
    check(name, chi, KN_BINS - 1.0, 5.0 * sqrt(2.0 * (KN_BINS - 1.0)));

    // Edge from the 180-degree scatter, and the drawn energies against it
    snprintf(detail, sizeof(detail), "%d deposits outside [0, %.4f] keV", above, edge);
    check_true("deposits inside the edge", above == 0, detail);
    snprintf(name, sizeof(name), "largest deposit, keV (%.0f keV)", lines[ch]);
    check(name, top, edge - 0.025, 0.025);
    snprintf(name, sizeof(name), "generator's edge, keV (%.0f keV)", lines[ch]);
    check(name, pg_compton_edge(lines[ch]), edge, 1.0e-9);

    // Smearing: residuals in units of sigma(T), and the sqrt(T) law by band
    {
      double mean = sum / gammas, sd = sqrt(square / gammas - mean * mean);
      snprintf(name, sizeof(name), "smearing residual mean, sigma (%.0f keV)", lines[ch]);
      check(name, mean, 0.0, 5.0 / sqrt(gammas));
      snprintf(name, sizeof(name), "smearing residual sd, sigma (%.0f keV)", lines[ch]);
      check(name, sd, 1.0, 5.0 / sqrt(2.0 * gammas));
    }
    for (band = 0; band < 3; band++) {
      double n = band_count[band], mean = band_sum[band] / n;
      double sd       = sqrt(band_square[band] / n - mean * mean);
      double expected = resolution * sqrt(reference) / FWHM_SIGMA;
      if (bands[band][1] > edge) {
        continue;
      }
      snprintf(name, sizeof(name), "sigma / sqrt(T), %.0f-%.0f keV (%.0f keV)", bands[band][0],
               bands[band][1], lines[ch]);
      check(name, sd, expected, 5.0 * expected / sqrt(2.0 * n));
    }
  }
  check("Cs-137 edge, keV", edge_of(CS137_KEV), 477.3, 0.05);
}

// ============================================================================
// Truth of a run
// ============================================================================
typedef struct {
  int     count;
  double *start;
  double *amplitude;
  int    *neutron;
} truth_t;

static void truth_take(truth_t *truth, int ch) {
  int pulse;

  truth->count     = pg_count(ch);
  truth->start     = (double *)malloc((size_t)(truth->count + 1) * sizeof(double));
  truth->amplitude = (double *)malloc((size_t)(truth->count + 1) * sizeof(double));
  truth->neutron   = (int *)malloc((size_t)(truth->count + 1) * sizeof(int));
  for (pulse = 0; pulse < truth->count; pulse++) {
    truth->neutron[pulse] = pg_truth(ch, pulse, &truth->start[pulse], &truth->amplitude[pulse]);
  }
}

static void truth_free(truth_t *truth) {
  free(truth->start);
  free(truth->amplitude);
  free(truth->neutron);
}

// ============================================================================
// Amplitude scale
// ============================================================================
// The same seed with both modes off, then with the Compton mode and a gain
// factor of 0.9: arrivals, kinds, neutron and directed amplitudes must match
// up to the factor, and the noiseless samples of each isolated Compton gamma
// must fit a peak of 0.9 x scale x smeared.
static void amplitude_check(unsigned seed, long samples) {
  const double scale = 3.0, factor = 0.9, span = span_of(1.0, 2.0, 10.0);
  shape_t      shape;
  truth_t      off;
  int         *codes = (int *)malloc((size_t)samples * sizeof(int));
  double       worst = 0.0, ratio_sum = 0.0;
  int          mismatched = 0, fitted = 0, outside = 0, wrong_factor = 0, run, pulse;
  long         index;
  char         detail[160];

  shape_init(&shape, 1.0, 2.0, 10.0, 0.10);
  for (run = 0; run < 2; run++) {
    pg_reset(seed);
    pg_set(-1, "rate_cps", 0.0);
    pg_set(0, "rate_cps", 4.0e5);
    pg_set(0, "neutron_fraction", 0.3);
    pg_set(0, "noise_rms", 0.0);
    pg_set(0, "tau_slow", 10.0);
    if (run) {
      pg_compton(0, 1, CS137_KEV, 0.12, 477.0, scale);
      pg_gain_constant(0, factor);
    }
    pg_pulse(0, 5000.0, 1500.0, 0);
    for (index = 0; index < samples; index++) {
      codes[index] = pg_next(0);
    }
    if (!run) {
      truth_take(&off, 0);
    }
  }

  mismatched += pg_count(0) != off.count;
  for (pulse = 0; pulse < off.count && pulse < pg_count(0); pulse++) {
    double start, amplitude, deposit, smeared, gain, bound, fit, expected;
    int    neutron = pg_truth(0, pulse, &start, &amplitude);
    int    compton = pg_truth_energy(0, pulse, &deposit, &smeared, &gain);

    // Against the run with both modes off
    mismatched += start != off.start[pulse] || neutron != off.neutron[pulse];
    if (!compton) {
      mismatched += fabs(amplitude - factor * off.amplitude[pulse]) > 1.0e-12 * amplitude;
    }
    wrong_factor += gain != factor;

    // Peak of the noiseless samples
    expected = factor * scale * (smeared > 0.0 ? smeared : 0.0);
    if (!compton || expected < 20.0 || start + 2.0 * span >= (double)samples ||
        !isolated(0, pulse, span, 0.0, span)) {
      continue;
    }
    fit = fit_peak(&shape, codes, start, (int)span, &bound);
    outside += fabs(fit - expected) > bound + 2.0e-4 * expected;
    if (fabs(fit / expected - 1.0) > fabs(worst)) {
      worst = fit / expected - 1.0;
    }
    ratio_sum += fit / expected;
    fitted++;
  }

  printf("amplitude scale: %d pulses, %d isolated Compton gammas fitted\n", off.count, fitted);
  snprintf(detail, sizeof(detail), "%d pulses differ", mismatched);
  check_true("arrivals, kinds, other amplitudes kept", mismatched == 0 && off.count > 1000,
             detail);
  snprintf(detail, sizeof(detail), "%d pulses without the factor 0.9", wrong_factor);
  check_true("factor of every pulse", wrong_factor == 0, detail);
  snprintf(detail, sizeof(detail), "%d of %d fits outside the rounding bound, worst %.2e", outside,
           fitted, worst);
  check_true("fitted peak = 0.9 x scale x smeared", outside == 0 && fitted > 500, detail);
  check("mean fitted peak / expected", fitted ? ratio_sum / fitted : 0.0, 1.0, 1.0e-4);

  truth_free(&off);
  free(codes);
}

// ============================================================================
// Gain factor
// ============================================================================
// Channel 0 constant, channel 1 a ramp of +8% over the middle half, channel
// 2 a step of -6% at the middle, against a run with every factor at 1.0.
// Bursts and a flight pair add pulses of other sources to the channels.
#define GAIN_CHANNELS 3
#define GAIN_BINS     8

static double factor_of(int ch, double sample, long samples) {
  double from = samples / 4.0, span = samples / 2.0;
  if (ch == 1) {
    return sample < from ? 1.0 : sample >= from + span ? 1.08 : 1.0 + 0.08 * (sample - from) / span;
  }
  if (ch == 2) {
    return sample < samples / 2.0 ? 1.0 : 0.94;
  }
  return 1.0;
}

static void gain_check(unsigned seed, long samples) {
  const double span = span_of(1.0, 2.0, 10.0);
  shape_t      shapes[2];
  truth_t      off[GAIN_CHANNELS];
  int         *codes[2][GAIN_CHANNELS];
  char         name[96], detail[160];
  int          run, ch, pulse;
  long         index;

  shape_init(&shapes[0], 1.0, 2.0, 10.0, 0.10);
  shape_init(&shapes[1], 1.0, 2.0, 10.0, 0.25);
  for (run = 0; run < 2; run++) {
    pg_reset(seed);
    pg_set(-1, "rate_cps", 0.0);
    pg_set(-1, "noise_rms", 0.0);
    pg_set(-1, "tau_slow", 10.0);
    for (ch = 0; ch < GAIN_CHANNELS; ch++) {
      pg_set(ch, "rate_cps", 5.0e5);
      codes[run][ch] = (int *)malloc((size_t)samples * sizeof(int));
    }
    pg_burst_set("rate_cps", 2.0e4);
    pg_flight_set(0, "rate_cps", 2.0e4);
    if (run) {
      pg_gain_constant(0, 1.0);
      pg_gain_ramp(1, 1.0, 1.08, samples / 4.0, samples / 2.0);
      pg_gain_step(2, 1.0, 0.94, samples / 2.0);
    }
    pg_pulse(2, samples * 0.75, 2500.0, 1);
    for (index = 0; index < samples; index++) {
      for (ch = 0; ch < GAIN_CHANNELS; ch++) {
        codes[run][ch][index] = pg_next(ch);
      }
    }
    for (ch = 0; !run && ch < GAIN_CHANNELS; ch++) {
      truth_take(&off[ch], ch);
    }
  }

  for (ch = 0; ch < GAIN_CHANNELS; ch++) {
    double sum[GAIN_BINS] = {0}, expected_sum[GAIN_BINS] = {0}, square[GAIN_BINS] = {0};
    double count[GAIN_BINS] = {0};
    int    mismatched = pg_count(ch) != off[ch].count, outside = 0, fitted = 0, bin;

    for (pulse = 0; pulse < off[ch].count && pulse < pg_count(ch); pulse++) {
      double start, amplitude, gain, expected, bound_on, bound_off, on, off_peak, ratio;
      int    neutron = pg_truth(ch, pulse, &start, &amplitude);
      pg_truth_energy(ch, pulse, NULL, NULL, &gain);
      expected = factor_of(ch, start, samples);
      mismatched += start != off[ch].start[pulse] || neutron != off[ch].neutron[pulse] ||
                    fabs(gain - expected) > 1.0e-12 ||
                    fabs(amplitude - expected * off[ch].amplitude[pulse]) > 1.0e-12 * amplitude;
      if (off[ch].amplitude[pulse] < 200.0 || start + 2.0 * span >= (double)samples ||
          !isolated(ch, pulse, span, 0.0, span)) {
        continue;
      }

      // Peaks fitted in both runs, their ratio against f_c(start)
      on    = fit_peak(&shapes[neutron], codes[1][ch], start, (int)span, &bound_on);
      off_peak = fit_peak(&shapes[neutron], codes[0][ch], start, (int)span, &bound_off);
      ratio = on / off_peak;
      outside += fabs(on - expected * off_peak) > bound_on + expected * bound_off;
      bin = (int)(start * GAIN_BINS / samples);
      sum[bin] += ratio;
      square[bin] += (ratio - expected) * (ratio - expected);
      expected_sum[bin] += expected;
      count[bin] += 1.0;
      fitted++;
    }

    snprintf(detail, sizeof(detail), "%d pulses differ from f_c(start) x amplitude", mismatched);
    snprintf(name, sizeof(name), "truth amplitudes and factors, channel %d", ch);
    check_true(name, mismatched == 0 && off[ch].count > 1000, detail);
    snprintf(detail, sizeof(detail), "%d of %d fitted ratios outside the rounding bound", outside,
             fitted);
    snprintf(name, sizeof(name), "fitted peak ratios, channel %d", ch);
    check_true(name, outside == 0 && fitted > 800, detail);
    for (bin = 0; bin < GAIN_BINS; bin++) {
      double n = count[bin], error = n > 1.0 ? sqrt(square[bin] / (n * (n - 1.0))) : 1.0;
      snprintf(name, sizeof(name), "mean peak ratio, channel %d, bin %d", ch, bin);
      check(name, n > 0.0 ? sum[bin] / n : 0.0, n > 0.0 ? expected_sum[bin] / n : 1.0,
            5.0 * error + 1.0e-6);
    }
  }

  for (ch = 0; ch < GAIN_CHANNELS; ch++) {
    truth_free(&off[ch]);
    free(codes[0][ch]);
    free(codes[1][ch]);
  }
}

// ============================================================================
// Lock gain
// ============================================================================
// Noiseless isolated Compton gammas from pg_next, each triggered, gated and
// summed here as the Interface Specification, sections 5 and 6, defines it,
// then counted in the windows at G* and at 3% either side of it.
typedef struct {
  int    threshold;
  int    pre;
  int    long_gate;
  int    sum_shift;
  int    energy_shift;
  int    energy_offset;
  int    edge;
  int    half;
  int    low_weight;
  int    high_weight;
  double factor;
  double tau_slow;
  double rate;
  long   samples;
} lock_case_t;

#define LOCK_GAINS 3
#define LOCK_RISE  16

static const double lock_offsets[LOCK_GAINS] = {1.0, 0.97, 1.03};

static long shift_floor(long value, int shift) {
  long divisor = 1L << shift;
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

static long sat21(long value) {
  return value < FEATURE_MIN ? FEATURE_MIN : value > FEATURE_MAX ? FEATURE_MAX : value;
}

// Long sum of the pulse starting at `start`, or 0 when no sample reaches
// THR. The shape peaks within 3 samples of the start and falls after it, so
// the trigger is looked for over LOCK_RISE samples.
static int gate_long(const lock_case_t *setup, const int *codes, double start, long *result) {
  long first = (long)ceil(start), trigger, index, sum = 0;

  for (trigger = first; trigger < first + LOCK_RISE; trigger++) {
    if (codes[trigger & (RING - 1)] - BASELINE >= setup->threshold) {
      break;
    }
  }
  if (trigger == first + LOCK_RISE) {
    return 0;
  }
  for (index = trigger - setup->pre; index < trigger - setup->pre + setup->long_gate; index++) {
    sum += codes[index & (RING - 1)] - BASELINE;
  }
  *result = sat21(shift_floor(sum, setup->sum_shift));
  return 1;
}

static void lock_check(unsigned seed, const lock_case_t *setup) {
  const double span = span_of(1.0, 2.0, setup->tau_slow);
  const double target = (double)setup->low_weight / setup->high_weight;
  static int   codes[RING];
  double       gain, low_expected, high_expected, gammas = 0.0;
  double       low[LOCK_GAINS] = {0}, high[LOCK_GAINS] = {0};
  int          next = 0, step;
  long         index;
  char         name[96];

  pg_reset(seed);
  pg_set(-1, "rate_cps", 0.0);
  pg_set(0, "rate_cps", setup->rate);
  pg_set(0, "neutron_fraction", 0.0);
  pg_set(0, "noise_rms", 0.0);
  pg_set(0, "tau_slow", setup->tau_slow);
  pg_compton(0, 1, CS137_KEV, 0.12, 477.0, 4.0);
  pg_gain_constant(0, setup->factor);

  gain = pg_lock_gain(0, setup->threshold, setup->pre, setup->long_gate, setup->sum_shift,
                      setup->energy_shift, setup->energy_offset, setup->edge, setup->half,
                      setup->low_weight, setup->high_weight, pg_gain_at(0, 0.0));
  pg_lock_fractions(0, setup->threshold, setup->pre, setup->long_gate, setup->sum_shift,
                    setup->energy_shift, setup->energy_offset, setup->edge, setup->half, gain,
                    pg_gain_at(0, 0.0), &low_expected, &high_expected);
  printf("lock case THR %d PRE %d LONG %d SUM_SHIFT %d ENERGY_SHIFT %d OFFSET %d E_c %d H %d "
         "a/b %d/%d f %.2f: G* %.3f, windows %.4f %.4f\n",
         setup->threshold, setup->pre, setup->long_gate, setup->sum_shift, setup->energy_shift,
         setup->energy_offset, setup->edge, setup->half, setup->low_weight, setup->high_weight,
         setup->factor, gain, low_expected, high_expected);
  if (!(gain > 0.0)) {
    check_true("lock gain found", 0, "no crossing");
    return;
  }

  // Each pulse is taken once every sample that its gate can reach is drawn
  for (index = 0; index < setup->samples; index++) {
    codes[index & (RING - 1)] = pg_next(0);
    while (next < pg_count(0)) {
      double start;
      long   sum;
      pg_truth(0, next, &start, NULL);
      if (start + setup->long_gate + LOCK_RISE + 4.0 >= (double)index) {
        break;
      }
      if (start > setup->pre + 4.0 &&
          isolated(0, next, span, setup->pre + 2.0, setup->long_gate + LOCK_RISE + 2.0)) {
        gammas += 1.0;
        if (gate_long(setup, codes, start, &sum)) {
          for (step = 0; step < LOCK_GAINS; step++) {
            double scaled = (double)sum * gain * lock_offsets[step];
            long   energy = sat21((long)floor(ldexp(scaled, -setup->energy_shift)) +
                                  setup->energy_offset);
            low[step] += energy >= setup->edge - setup->half && energy < setup->edge;
            high[step] += energy >= setup->edge && energy < setup->edge + setup->half;
          }
        }
      }
      next++;
    }
  }

  printf("  %.0f isolated gammas, %.0f low and %.0f high at G*\n", gammas, low[0], high[0]);
  for (step = 0; step < LOCK_GAINS; step++) {
    double ratio = high[step] / low[step];
    double error = ratio * sqrt(1.0 / high[step] + 1.0 / low[step]);
    if (step == 0) {
      check("  N_high / N_low at G*", ratio, target, 4.0 * error);
    } else {
      // The check must resolve the top-level test's 3%
      snprintf(name, sizeof(name), "  N_high / N_low at %.2f G*, off a / b", lock_offsets[step]);
      check_true(name, fabs(ratio - target) > 4.0 * error, "");
      printf("    ratio %.4f, a / b %.4f, 4 errors %.4f\n", ratio, target, 4.0 * error);
    }
  }
  check("  low window fraction", low[0] / gammas, low_expected,
        4.0 * sqrt(low_expected * (1.0 - low_expected) / gammas));
  check("  high window fraction", high[0] / gammas, high_expected,
        4.0 * sqrt(high_expected * (1.0 - high_expected) / gammas));
}

// ============================================================================
// All
// ============================================================================
void compton_checks(void) {
  static const lock_case_t cases[2] = {
      {100, 8, 64, 0, 8, 0, 6000, 900, 7, 10, 1.0, 10.0, 1.1e6, 60000000L},
      {60, 4, 48, 1, 10, -200, 11000, 1500, 1, 2, 0.92, 40.0, 4.6e5, 70000000L},
  };

  spectrum_check(21, 2700000L);
  amplitude_check(22, 3000000L);
  gain_check(23, 3000000L);
  lock_check(24, &cases[0]);
  lock_check(25, &cases[1]);
}
