// ============================================================================
// cm_pulsegen_internal.h : links between the pulse generator's sources
// ============================================================================

#ifndef CM_PULSEGEN_INTERNAL_H
#define CM_PULSEGEN_INTERNAL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PG_CHANNELS 16

// Random numbers
uint64_t pg_splitmix(uint64_t value);
double   pg_uniform(uint64_t *state);
double   pg_gauss(uint64_t *state, int *have_spare, double *spare);

// Channel state, in cm_pulsegen.c
void   pg_prepare(void);
double pg_gamma_shape(int ch, double t);
double pg_gamma_span(int ch);
double pg_baseline(int ch);

// Compton energies and gain factors, in cm_pulsegen_compton.c
void   pg_extra_reset(void);
void   pg_compton_reseed(int ch, uint64_t seed);
int    pg_compton_active(int ch);
double pg_compton_draw(int ch, double *deposit, double *smeared);

#ifdef __cplusplus
}
#endif

#endif
