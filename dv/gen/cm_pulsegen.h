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

// Number of pulses generated so far on channel ch (random and directed).
int  pg_count(int ch);

#ifdef __cplusplus
}
#endif

#endif
