// ============================================================================
// cm_pulsegen.h : scintillator pulse generator for the ADC models
// ============================================================================

#ifndef CM_PULSEGEN_H
#define CM_PULSEGEN_H

#ifdef __cplusplus
extern "C" {
#endif

// ============================================================================
// Settings
// ============================================================================
// Keys of pg_set, with their reset values:
//
//   rate_cps          0       Poisson rate in pulses per second, 0 = none
//   neutron_fraction  0.5     probability that a random pulse is a neutron
//   amp_min, amp_max  200, 4000  peak height in codes above the baseline,
//                             drawn uniformly
//   baseline          1000    baseline code
//   noise_rms         2.0     Gaussian noise in codes
//   wander_amp        0       baseline wander amplitude in codes (sine)
//   wander_period     100000  wander period in samples
//   undershoot        0       fraction of the pulse integral returned as a
//                             negative lobe with time constant 4 tau_slow
//   tau_rise          1.0     rise time constant in samples
//   tau_fast          2.0     fast decay time constant in samples
//   tau_slow          40.0    slow decay time constant in samples
//   slow_gamma        0.10    fraction of a gamma pulse's light in the slow
//                             component
//   slow_neutron      0.25    the same for a neutron pulse
//   polarity          0       0 positive-going, 1 negative-going
//   seed_offset       0       changes the channel's random stream
//
// One sample is 3.75 ns (266.67 MSPS). Codes are rounded and clamped to
// 0 .. 16383, so large pulses saturate.

// ============================================================================
// Entry points
// ============================================================================
void pg_reset(unsigned seed);
void pg_set(int ch, const char *key, double value);
int  pg_next(int ch);
void pg_pulse(int ch, double delay_samples, double amplitude, int neutron);
int  pg_truth(int ch, int index, double *start, double *amplitude);

// DC level change of `height` codes from delay_samples on, reached linearly
// over rise_samples, and kept. Steps are not pulses and are not counted.
void pg_step(int ch, double delay_samples, double height, double rise_samples);

// Number of pulses generated so far on channel ch (random, directed, burst
// and flight).
int  pg_count(int ch);

// ============================================================================
// Correlated source
// ============================================================================
// Bursts arrive as a Poisson process shared by all channels. Each emits nu
// neutrons drawn from the spontaneous-fission multiplicity of Cf-252, and
// each neutron gives a pulse with probability `efficiency`. The pulses of one
// burst land on distinct channels chosen at random, each at the burst time
// plus its own exponential delay, with the channel's neutron shape. Keys of
// pg_burst_set, with their reset values:
//
//   rate_cps          0       bursts per second, 0 = none
//   efficiency        0.3     probability that an emitted neutron gives a pulse
//   die_away          8.0     time constant of the delays in samples
//   amp_min, amp_max  200, 4000  peak height in codes, drawn uniformly
//
// The schedule comes from pg_reset's seed alone, whatever the order in which
// channels are asked for samples. A burst is drawn when the first channel
// reaches its time, and its pulses then enter the truth of their channels,
// ahead of those channels' samples. A channel that is never asked for
// samples keeps its burst pulses in memory.
void pg_burst_set(const char *key, double value);

// Number of bursts drawn so far.
int  pg_burst_count(void);

// Burst `index`: its time in samples and the number of pulses it gave.
// Returns the number of neutrons emitted, or -1 past the last burst.
int  pg_burst_truth(int index, double *start, int *detected);

// ============================================================================
// Flight pairs
// ============================================================================
// Each of eight flight pairs emits correlated pairs as a Poisson process of
// its own. A pair puts a pulse of the first kind on the start channel at the
// pair's time, which falls at a uniformly random phase within a sample, and
// a pulse of the second kind on the stop channel one flight time later. The
// flight time is Gaussian, cut at 8 sigma from the mean, so a negative time
// puts the stop pulse first. The pulses add to the channels' own pulses,
// which do not change. Keys of pg_flight_set, with their reset values for
// flight pair k:
//
//   start_channel     2k      channel of the first pulse, 0 to 15
//   stop_channel      2k + 1  channel of the second pulse, 0 to 15
//   kind              0       0 a gamma then a neutron, 1 a neutron then a
//                             neutron
//   rate_cps          0       pairs per second, 0 = none
//   flight_mean       10.0    mean flight time in samples
//   flight_sigma      0.0     Gaussian sigma of the flight time in samples
//   amp_min, amp_max  200, 4000  peak height of each pulse in codes, drawn
//                             uniformly
//
// One sample is 3.75 ns, which is 16 units of 1/8 cycle of the
// time-of-flight unit. Pair -1 sets the key of all eight. The schedule comes
// from pg_reset's seed alone, whatever the order in which channels are asked
// for samples, and the keys of one flight pair leave the others' pairs
// unchanged. A pair is drawn, and enters the truth of both channels, once
// the first channel comes within max(0, 8 sigma - mean) + 1 samples of its
// time, so no channel has passed either pulse. Setting rate_cps,
// flight_mean or flight_sigma restarts that flight pair's arrivals from that
// many samples past the latest sample asked for.
void pg_flight_set(int pair, const char *key, double value);

// Number of flight pairs drawn so far, over all eight, numbered in the
// order drawn.
int  pg_flight_count(void);

// Drawn pair `index`: the start pulse's time and the flight time, both in
// samples, so the stop pulse starts at *start + *flight. Returns the flight
// pair k that drew it, or -1 past the last.
int  pg_flight_truth(int index, double *start, double *flight);

// Channels of drawn pair `index`, as set when it was drawn. Returns its kind,
// or -1 past the last.
int  pg_flight_route(int index, int *start_channel, int *stop_channel);

// ============================================================================
// Compton gammas
// ============================================================================
// With the mode on, every random gamma pulse of the channel deposits an
// energy T drawn from the Klein-Nishina spectrum of the recoil electron for
// a line of line_kev, by rejection under dsigma/dT on [0, T_max], with
// T_max = E 2 eps / (1 + 2 eps) and eps = E / 510.99895 keV (477.33 keV for
// the 661.657 keV line of Cs-137). T is smeared by a Gaussian whose FWHM is
//
//   FWHM(T) = resolution x sqrt(reference_kev x T)
//
// so `resolution` is the relative FWHM at reference_kev (0.12 at 477 keV
// for stilbene or PSD plastic), and the peak height is
//
//   amplitude = f_c(start) x codes_per_kev x max(smeared, 0)
//
// The draws come from a stream of the channel's own, seeded by pg_reset and
// seed_offset, so arrival times, kinds, neutron amplitudes and noise are
// those of the mode turned off. Neutrons keep amp_min and amp_max, and
// directed, burst and flight pulses keep their own amplitudes. Channel -1
// sets all sixteen. The mode is off after pg_reset.
void pg_compton(int ch, int on, double line_kev, double resolution, double reference_kev,
                double codes_per_kev);

// T_max of a line, in keV
double pg_compton_edge(double line_kev);

// Pulse `index` of the channel's truth: its deposited and smeared energies
// in keV and its gain factor. Returns 1 for a Compton gamma, 0 for any other
// pulse (energies 0), or -1 past the last.
int pg_truth_energy(int ch, int index, double *deposit, double *smeared, double *factor);

// ============================================================================
// Gain factor
// ============================================================================
// Every pulse amplitude of channel c is multiplied by f_c(t), with t the
// pulse's start in samples of the channel as pg_truth gives it (one sample
// is two clock edges). A ramp holds start_factor up to start_sample, moves
// linearly to end_factor over span_samples, and then holds end_factor. A
// step changes from start_factor to end_factor at at_sample. pg_truth
// returns the amplitude with the factor applied. The factor is a constant
// 1.0 after pg_reset, which leaves every stream unchanged. Channel -1 sets
// all sixteen.
void   pg_gain_constant(int ch, double factor);
void   pg_gain_ramp(int ch, double start_factor, double end_factor, double start_sample,
                    double span_samples);
void   pg_gain_step(int ch, double start_factor, double end_factor, double at_sample);
double pg_gain_at(int ch, double sample);

// ============================================================================
// Lock gain
// ============================================================================
// The ideal lock point of the gain tracking loop for a channel, from the
// generator alone. Arguments are the channel's THR, PRE, LONG, SUM_SHIFT,
// ENERGY_SHIFT and ENERGY_OFFSET, the loop's E_c, H, a and b, and the gain
// factor f in effect. The channel's Compton settings, shape and baseline
// are those set in the generator (the mode itself may be off).
//
// A noiseless gamma pulse of smeared energy x has the peak
// f x codes_per_kev x x on a constant baseline (polarity 0, no wander). Its
// samples are rounded as the generator rounds them, the trigger sample is
// the first at or above THR, and its long sum is
// sat21(floor(sum / 2^SUM_SHIFT)) over LONG samples from PRE before the
// trigger, with E = floor(long x G / 2^ENERGY_SHIFT) + ENERGY_OFFSET. The
// sums are averaged over 16 phases of the pulse start within a sample. The
// smeared spectrum is tabulated from dsigma/dT in 2,048 bins of T.
//
// pg_lock_fractions returns the fraction of the channel's Compton gammas
// with E in [E_c - H, E_c) (*low), in [E_c, E_c + H) (*high), and their sum,
// at gain G. Pulses below THR count in the total and in neither window.
//
// pg_lock_gain returns G* with N_high / N_low = a / b, found by bisection
// on b N_high - a N_low after a scan from half to twice the gain that puts
// the long sum of T_max at E_c, or -1 when no crossing lies in that range.
// Pile-up, the trained model's classification and noise are left out, so
// the lock point of a run is near G*, not at it. Both return -1 for
// settings out of range.
double pg_lock_fractions(int ch, int threshold, int pre, int long_gate, int sum_shift,
                         int energy_shift, int energy_offset, int edge_energy, int half,
                         double gain, double factor, double *low, double *high);
double pg_lock_gain(int ch, int threshold, int pre, int long_gate, int sum_shift, int energy_shift,
                    int energy_offset, int edge_energy, int half, int low_weight, int high_weight,
                    double factor);

#ifdef __cplusplus
}
#endif

#endif
