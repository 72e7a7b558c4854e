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

#ifdef __cplusplus
}
#endif

#endif
