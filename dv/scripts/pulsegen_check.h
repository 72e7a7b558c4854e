// ============================================================================
// pulsegen_check.h : shared checks of the pulse generator's self-test
// ============================================================================

#ifndef PULSEGEN_CHECK_H
#define PULSEGEN_CHECK_H

#define CHANNELS    16
#define SAMPLE_RATE 266.6666666666667e6

extern int failures;

void check(const char *name, double seen, double expected, double bound);
void check_true(const char *name, int pass, const char *detail);

// Compton, gain factor and lock gain checks, in pulsegen_check_compton.c
void compton_checks(void);

#endif
