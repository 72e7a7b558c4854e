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

// Number of pulses generated so far on channel ch (random, directed and
// burst).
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

#ifdef __cplusplus
}
#endif

#endif
