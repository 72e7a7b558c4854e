// ============================================================================
// cm_pulsegen.c : double-exponential pulses with noise and wander
// ============================================================================

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "cm_pulsegen.h"
#include "cm_pulsegen_internal.h"

#define PG_SAMPLE_RATE  266.6666666666667e6
#define PG_CODE_MAX     16383
#define PG_UNDER_FACTOR 4.0
#define PG_TWO_PI       6.283185307179586
#define PG_STEPS        64
#define PG_NU_MAX       8
#define PG_PAIRS        8
#define PG_FLIGHT_CUT   8.0

// ============================================================================
// State
// ============================================================================
typedef struct {
  double start;
  double amplitude;
  int    neutron;
  int    compton;
  double deposit;
  double smeared;
  double factor;
} pg_pulse_t;

typedef struct {
  pg_pulse_t *items;
  int         count;
  int         capacity;
} pg_list_t;

typedef struct {
  double rate;
  double neutron_fraction;
  double amp_min;
  double amp_max;
  double baseline;
  double noise_rms;
  double wander_amp;
  double wander_period;
  double undershoot;
  double tau_rise;
  double tau_fast;
  double tau_slow;
  double slow_fraction[2];
  int    polarity;
  double seed_offset;

  uint64_t rng;
  int      have_spare;
  double   spare;
  int64_t  index;
  double   next_arrival;

  int      shape_valid;
  double   peak_scale[2];
  double   integral[2];

  pg_list_t active;
  pg_list_t truth;

  // Burst pulses, kept sorted by start so that their sum does not depend on
  // which channel drew the burst
  pg_list_t burst;

  // DC steps, each a linear ramp that then stays
  int      step_count;
  double   step_start[PG_STEPS];
  double   step_height[PG_STEPS];
  double   step_rise[PG_STEPS];
} pg_channel_t;

static pg_channel_t pg_chan[PG_CHANNELS];
static unsigned     pg_seed;
static int          pg_ready;

// ============================================================================
// Correlated source
// ============================================================================
// Spontaneous-fission prompt neutron multiplicity of Cf-252, P(nu) for nu = 0
// to 8, from Holden and Zucker (1985) as tabulated in the Application Guide to
// Neutron Multiplicity Counting (LA-13422-M). Its moments are nu-bar = 3.757
// and <nu(nu-1)> = 11.96.
static const double pg_nu_table[PG_NU_MAX + 1] = {
    0.00209, 0.02621, 0.12620, 0.27520, 0.30180, 0.18460, 0.06680, 0.01500, 0.00210};

typedef struct {
  double start;
  int    emitted;
  int    detected;
} pg_burst_t;

typedef struct {
  double rate;
  double efficiency;
  double die_away;
  double amp_min;
  double amp_max;

  uint64_t rng;
  double   next_time;

  pg_burst_t *items;
  int         count;
  int         capacity;
} pg_source_t;

static pg_source_t pg_source;

// ============================================================================
// Flight pairs
// ============================================================================
typedef struct {
  int    start_channel;
  int    stop_channel;
  int    kind;
  double rate;
  double mean;
  double sigma;
  double amp_min;
  double amp_max;

  uint64_t rng;
  int      have_spare;
  double   spare;
  double   next_time;
} pg_pair_t;

typedef struct {
  double start;
  double flight;
  int    pair;
  int    start_channel;
  int    stop_channel;
  int    kind;
} pg_flight_t;

static pg_pair_t pg_pairs[PG_PAIRS];

static struct {
  pg_flight_t *items;
  int          count;
  int          capacity;
} pg_flights;

// ============================================================================
// Random numbers
// ============================================================================
uint64_t pg_splitmix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

double pg_uniform(uint64_t *state) {
  uint64_t x = *state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *state = x;
  return ((double)((x * 0x2545F4914F6CDD1Dull) >> 11) + 0.5) / 9007199254740992.0;
}

static double uniform(pg_channel_t *chan) {
  return pg_uniform(&chan->rng);
}

double pg_gauss(uint64_t *state, int *have_spare, double *spare) {
  double radius, angle;

  if (*have_spare) {
    *have_spare = 0;
    return *spare;
  }
  radius = sqrt(-2.0 * log(pg_uniform(state)));
  angle  = PG_TWO_PI * pg_uniform(state);
  *spare      = radius * sin(angle);
  *have_spare = 1;
  return radius * cos(angle);
}

static double gauss(pg_channel_t *chan) {
  return pg_gauss(&chan->rng, &chan->have_spare, &chan->spare);
}

static void reseed(int ch) {
  pg_channel_t *chan = &pg_chan[ch];
  uint64_t offset = (uint64_t)(int64_t)llround(chan->seed_offset);

  chan->rng = pg_splitmix(((uint64_t)pg_seed << 20) ^ ((uint64_t)ch << 8) ^ pg_splitmix(offset));
  if (!chan->rng) {
    chan->rng = 1;
  }
  chan->have_spare = 0;
  pg_compton_reseed(ch, pg_splitmix(chan->rng ^ 0x636F6D70746F6Eull));
}

static void draw_arrival(pg_channel_t *chan, double from) {
  if (chan->rate > 0.0) {
    chan->next_arrival = from - log(uniform(chan)) * PG_SAMPLE_RATE / chan->rate;
  } else {
    chan->next_arrival = HUGE_VAL;
  }
}

// ============================================================================
// Pulse shape
// ============================================================================
static double light(const pg_channel_t *chan, int neutron, double t) {
  double slow = chan->slow_fraction[neutron];
  double rise = 1.0 - exp(-t / chan->tau_rise);
  return rise * ((1.0 - slow) / chan->tau_fast * exp(-t / chan->tau_fast) +
                 slow / chan->tau_slow * exp(-t / chan->tau_slow));
}

static void update_shape(pg_channel_t *chan) {
  int neutron;

  if (chan->tau_rise < 0.01) {
    chan->tau_rise = 0.01;
  }
  if (chan->tau_fast < 0.01) {
    chan->tau_fast = 0.01;
  }
  if (chan->tau_slow < 0.01) {
    chan->tau_slow = 0.01;
  }

  // Peak found on a fine grid, so that amplitude is the peak height
  for (neutron = 0; neutron < 2; neutron++) {
    double peak = 0.0, t;
    double slow = chan->slow_fraction[neutron];
    double span = 10.0 * (chan->tau_rise + chan->tau_fast) + 2.0 * chan->tau_slow;
    for (t = 0.0; t < span; t += 0.005) {
      double value = light(chan, neutron, t);
      if (value > peak) {
        peak = value;
      }
    }
    chan->peak_scale[neutron] = peak > 0.0 ? 1.0 / peak : 0.0;
    chan->integral[neutron] =
        chan->peak_scale[neutron] *
        ((1.0 - slow) * chan->tau_fast / (chan->tau_fast + chan->tau_rise) +
         slow * chan->tau_slow / (chan->tau_slow + chan->tau_rise));
  }
  chan->shape_valid = 1;
}

static double pulse_value(const pg_channel_t *chan, const pg_pulse_t *pulse, double t) {
  double value = pulse->amplitude * chan->peak_scale[pulse->neutron] * light(chan, pulse->neutron, t);

  if (chan->undershoot > 0.0) {
    double tau_under = PG_UNDER_FACTOR * chan->tau_slow;
    double area = chan->undershoot * pulse->amplitude * chan->integral[pulse->neutron];
    value -= area * (exp(-t / tau_under) - exp(-t / chan->tau_slow)) / (tau_under - chan->tau_slow);
  }
  return value;
}

static double pulse_span(const pg_channel_t *chan) {
  double tau = chan->undershoot > 0.0 ? PG_UNDER_FACTOR * chan->tau_slow : chan->tau_slow;
  if (chan->tau_fast > tau) {
    tau = chan->tau_fast;
  }
  return 12.0 * tau + 10.0 * chan->tau_rise + 16.0;
}

// ============================================================================
// Lists
// ============================================================================
static void list_free(pg_list_t *list) {
  free(list->items);
  memset(list, 0, sizeof(*list));
}

static void list_grow(pg_list_t *list) {
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 64;
    list->items = (pg_pulse_t *)realloc(list->items, (size_t)list->capacity * sizeof(pg_pulse_t));
  }
}

static void insert_sorted(pg_list_t *list, const pg_pulse_t *pulse) {
  int index;

  list_grow(list);
  index = list->count;
  while (index > 0 && list->items[index - 1].start > pulse->start) {
    list->items[index] = list->items[index - 1];
    index--;
  }
  list->items[index] = *pulse;
  list->count++;
}

// The gain factor is exactly 1.0 unless set, so the product leaves the
// amplitude bit for bit unchanged
static pg_pulse_t new_pulse(int ch, double start, double amplitude, int neutron) {
  pg_pulse_t pulse;

  memset(&pulse, 0, sizeof(pulse));
  pulse.start     = start;
  pulse.factor    = pg_gain_at(ch, start);
  pulse.amplitude = amplitude * pulse.factor;
  pulse.neutron   = neutron;
  return pulse;
}

static void add_pulse(pg_channel_t *chan, const pg_pulse_t *pulse) {
  list_grow(&chan->active);
  chan->active.items[chan->active.count++] = *pulse;

  // Truth stays sorted by start time
  insert_sorted(&chan->truth, pulse);
}

// Sum of the pulses of one list at sample `now`, dropping those that have decayed
static double list_signal(const pg_channel_t *chan, pg_list_t *list, double now, double signal) {
  double span = pulse_span(chan);
  int    index, kept = 0;

  for (index = 0; index < list->count; index++) {
    pg_pulse_t *pulse = &list->items[index];
    double t = now - pulse->start;
    if (t > span) {
      continue;
    }
    if (t >= 0.0) {
      signal += pulse_value(chan, pulse, t);
    }
    list->items[kept++] = *pulse;
  }
  list->count = kept;
  return signal;
}

// ============================================================================
// Bursts
// ============================================================================
static void source_reseed(void) {
  pg_source.rng = pg_splitmix(pg_splitmix((uint64_t)pg_seed) ^ 0x6275727374ull);
  if (!pg_source.rng) {
    pg_source.rng = 1;
  }
}

static void source_draw(double from) {
  if (pg_source.rate > 0.0) {
    pg_source.next_time = from - log(pg_uniform(&pg_source.rng)) * PG_SAMPLE_RATE / pg_source.rate;
  } else {
    pg_source.next_time = HUGE_VAL;
  }
}

static int draw_multiplicity(void) {
  double u = pg_uniform(&pg_source.rng);
  int    nu;

  for (nu = 0; nu < PG_NU_MAX; nu++) {
    u -= pg_nu_table[nu];
    if (u < 0.0) {
      break;
    }
  }
  return nu;
}

// Draws in a fixed order from the source's own stream, so that the channel
// streams are untouched and the schedule depends on the seed alone
static void emit_burst(double time) {
  int order[PG_CHANNELS];
  int emitted, detected = 0, index;

  emitted = draw_multiplicity();
  for (index = 0; index < emitted; index++) {
    if (pg_uniform(&pg_source.rng) < pg_source.efficiency) {
      detected++;
    }
  }

  // Distinct channels by a partial shuffle
  for (index = 0; index < PG_CHANNELS; index++) {
    order[index] = index;
  }
  for (index = 0; index < detected; index++) {
    int pick = index + (int)(pg_uniform(&pg_source.rng) * (double)(PG_CHANNELS - index));
    int swap;
    if (pick >= PG_CHANNELS) {
      pick = PG_CHANNELS - 1;
    }
    swap         = order[index];
    order[index] = order[pick];
    order[pick]  = swap;
  }

  for (index = 0; index < detected; index++) {
    pg_channel_t *chan = &pg_chan[order[index]];
    double delay = -pg_source.die_away * log(pg_uniform(&pg_source.rng));
    double amplitude = pg_source.amp_min +
                       (pg_source.amp_max - pg_source.amp_min) * pg_uniform(&pg_source.rng);
    pg_pulse_t pulse = new_pulse(order[index], time + delay, amplitude, 1);
    insert_sorted(&chan->burst, &pulse);
    insert_sorted(&chan->truth, &pulse);
  }

  if (pg_source.count == pg_source.capacity) {
    pg_source.capacity = pg_source.capacity ? 2 * pg_source.capacity : 256;
    pg_source.items = (pg_burst_t *)realloc(pg_source.items,
                                            (size_t)pg_source.capacity * sizeof(pg_burst_t));
  }
  pg_source.items[pg_source.count].start    = time;
  pg_source.items[pg_source.count].emitted  = emitted;
  pg_source.items[pg_source.count].detected = detected;
  pg_source.count++;
}

// Every burst up to `now` is drawn before any channel computes sample `now`.
// A burst only places pulses at or after its own time, so no channel has
// passed them yet.
static void source_advance(double now) {
  while (pg_source.next_time <= now) {
    double time = pg_source.next_time;
    emit_burst(time);
    source_draw(time);
  }
}

static double source_clock(void) {
  double latest = 0.0;
  int    ch;

  for (ch = 0; ch < PG_CHANNELS; ch++) {
    if ((double)pg_chan[ch].index > latest) {
      latest = (double)pg_chan[ch].index;
    }
  }
  return latest;
}

static void source_reset(void) {
  free(pg_source.items);
  memset(&pg_source, 0, sizeof(pg_source));
  pg_source.efficiency = 0.3;
  pg_source.die_away   = 8.0;
  pg_source.amp_min    = 200.0;
  pg_source.amp_max    = 4000.0;
  source_reseed();
  source_draw(0.0);
}

// ============================================================================
// Flights
// ============================================================================
// Samples ahead of a pair's time at which it is drawn, so that a stop pulse
// at the shortest flight time still lies ahead of every channel
static double flight_lookahead(const pg_pair_t *pair) {
  double early = PG_FLIGHT_CUT * pair->sigma - pair->mean;
  return (early > 0.0 ? early : 0.0) + 1.0;
}

static void flight_draw(pg_pair_t *pair, double from) {
  if (pair->rate > 0.0) {
    pair->next_time = from - log(pg_uniform(&pair->rng)) * PG_SAMPLE_RATE / pair->rate;
  } else {
    pair->next_time = HUGE_VAL;
  }
}

// A new rate or flight time restarts the pair's arrivals one lookahead
// past the latest channel, so its first pair is not drawn late
static void flight_restart(pg_pair_t *pair) {
  flight_draw(pair, source_clock() + flight_lookahead(pair));
}

static void flight_emit(int index) {
  pg_pair_t   *pair  = &pg_pairs[index];
  double       start = pair->next_time;
  double       normal, first, second;
  pg_flight_t *flight;
  pg_pulse_t   pulse;

  do {
    normal = pg_gauss(&pair->rng, &pair->have_spare, &pair->spare);
  } while (fabs(normal) > PG_FLIGHT_CUT);
  first  = pair->amp_min + (pair->amp_max - pair->amp_min) * pg_uniform(&pair->rng);
  second = pair->amp_min + (pair->amp_max - pair->amp_min) * pg_uniform(&pair->rng);

  if (pg_flights.count == pg_flights.capacity) {
    pg_flights.capacity = pg_flights.capacity ? 2 * pg_flights.capacity : 256;
    pg_flights.items = (pg_flight_t *)realloc(pg_flights.items,
                                              (size_t)pg_flights.capacity * sizeof(pg_flight_t));
  }
  flight = &pg_flights.items[pg_flights.count++];
  flight->start         = start;
  flight->flight        = pair->mean + pair->sigma * normal;
  flight->pair          = index;
  flight->start_channel = pair->start_channel;
  flight->stop_channel  = pair->stop_channel;
  flight->kind          = pair->kind;

  pulse = new_pulse(pair->start_channel, start, first, pair->kind);
  insert_sorted(&pg_chan[pair->start_channel].burst, &pulse);
  insert_sorted(&pg_chan[pair->start_channel].truth, &pulse);
  pulse = new_pulse(pair->stop_channel, start + flight->flight, second, 1);
  insert_sorted(&pg_chan[pair->stop_channel].burst, &pulse);
  insert_sorted(&pg_chan[pair->stop_channel].truth, &pulse);
  flight_draw(pair, start);
}

// Like the bursts, every pair due by `now` is drawn before any channel
// computes sample `now`
static void flight_advance(double now) {
  int index;

  for (index = 0; index < PG_PAIRS; index++) {
    pg_pair_t *pair = &pg_pairs[index];
    while (pair->next_time - flight_lookahead(pair) <= now) {
      flight_emit(index);
    }
  }
}

static void flight_reset(void) {
  int index;

  free(pg_flights.items);
  memset(&pg_flights, 0, sizeof(pg_flights));
  for (index = 0; index < PG_PAIRS; index++) {
    pg_pair_t *pair = &pg_pairs[index];
    memset(pair, 0, sizeof(*pair));
    pair->start_channel = 2 * index;
    pair->stop_channel  = 2 * index + 1;
    pair->mean          = 10.0;
    pair->amp_min       = 200.0;
    pair->amp_max       = 4000.0;
    pair->rng = pg_splitmix(pg_splitmix((uint64_t)pg_seed) ^ 0x666C69676874ull ^
                         ((uint64_t)(index + 1) << 48));
    if (!pair->rng) {
      pair->rng = 1;
    }
    pair->next_time = HUGE_VAL;
  }
}

// ============================================================================
// Entry points
// ============================================================================
void pg_reset(unsigned seed) {
  int ch;

  pg_seed  = seed;
  pg_ready = 1;
  pg_extra_reset();
  for (ch = 0; ch < PG_CHANNELS; ch++) {
    pg_channel_t *chan = &pg_chan[ch];
    list_free(&chan->active);
    list_free(&chan->truth);
    list_free(&chan->burst);
    memset(chan, 0, sizeof(*chan));
    chan->neutron_fraction = 0.5;
    chan->amp_min          = 200.0;
    chan->amp_max          = 4000.0;
    chan->baseline         = 1000.0;
    chan->noise_rms        = 2.0;
    chan->wander_period    = 100000.0;
    chan->tau_rise         = 1.0;
    chan->tau_fast         = 2.0;
    chan->tau_slow         = 40.0;
    chan->slow_fraction[0] = 0.10;
    chan->slow_fraction[1] = 0.25;
    reseed(ch);
    draw_arrival(chan, 0.0);
  }
  source_reset();
  flight_reset();
}

static void set_one(int ch, const char *key, double value) {
  pg_channel_t *chan = &pg_chan[ch];

  if (!strcmp(key, "rate_cps")) {
    chan->rate = value;
    draw_arrival(chan, (double)chan->index);
  } else if (!strcmp(key, "neutron_fraction")) {
    chan->neutron_fraction = value;
  } else if (!strcmp(key, "amp_min")) {
    chan->amp_min = value;
  } else if (!strcmp(key, "amp_max")) {
    chan->amp_max = value;
  } else if (!strcmp(key, "baseline")) {
    chan->baseline = value;
  } else if (!strcmp(key, "noise_rms")) {
    chan->noise_rms = value;
  } else if (!strcmp(key, "wander_amp")) {
    chan->wander_amp = value;
  } else if (!strcmp(key, "wander_period")) {
    chan->wander_period = value;
  } else if (!strcmp(key, "undershoot")) {
    chan->undershoot = value;
  } else if (!strcmp(key, "tau_rise")) {
    chan->tau_rise = value;
    chan->shape_valid = 0;
  } else if (!strcmp(key, "tau_fast")) {
    chan->tau_fast = value;
    chan->shape_valid = 0;
  } else if (!strcmp(key, "tau_slow")) {
    chan->tau_slow = value;
    chan->shape_valid = 0;
  } else if (!strcmp(key, "slow_gamma")) {
    chan->slow_fraction[0] = value;
    chan->shape_valid = 0;
  } else if (!strcmp(key, "slow_neutron")) {
    chan->slow_fraction[1] = value;
    chan->shape_valid = 0;
  } else if (!strcmp(key, "polarity")) {
    chan->polarity = value != 0.0;
  } else if (!strcmp(key, "seed_offset")) {
    chan->seed_offset = value;
    reseed(ch);
    draw_arrival(chan, (double)chan->index);
  }
}

void pg_set(int ch, const char *key, double value) {
  int index;

  if (!key) {
    return;
  }
  if (!pg_ready) {
    pg_reset(1);
  }
  if (ch < 0) {
    for (index = 0; index < PG_CHANNELS; index++) {
      set_one(index, key, value);
    }
  } else if (ch < PG_CHANNELS) {
    set_one(ch, key, value);
  }
}

void pg_pulse(int ch, double delay_samples, double amplitude, int neutron) {
  pg_pulse_t pulse;

  if (ch < 0 || ch >= PG_CHANNELS) {
    return;
  }
  if (!pg_ready) {
    pg_reset(1);
  }
  pulse = new_pulse(ch, (double)pg_chan[ch].index + delay_samples, amplitude, neutron != 0);
  add_pulse(&pg_chan[ch], &pulse);
}

void pg_step(int ch, double delay_samples, double height, double rise_samples) {
  pg_channel_t *chan;

  if (ch < 0 || ch >= PG_CHANNELS) {
    return;
  }
  if (!pg_ready) {
    pg_reset(1);
  }
  chan = &pg_chan[ch];
  if (chan->step_count == PG_STEPS) {
    return;
  }
  chan->step_start[chan->step_count]  = (double)chan->index + delay_samples;
  chan->step_height[chan->step_count] = height;
  chan->step_rise[chan->step_count]   = rise_samples;
  chan->step_count++;
}

// Completed steps are folded into the baseline, so that only pending ones
// take a place in the list
static double step_level(pg_channel_t *chan, double now) {
  double level = 0.0;
  int    index, kept = 0;

  for (index = 0; index < chan->step_count; index++) {
    double t = now - chan->step_start[index];
    if (t >= 0.0 && t >= chan->step_rise[index]) {
      chan->baseline += chan->polarity ? -chan->step_height[index] : chan->step_height[index];
      continue;
    }
    if (t >= 0.0) {
      level += chan->step_height[index] * t / chan->step_rise[index];
    }
    chan->step_start[kept]  = chan->step_start[index];
    chan->step_height[kept] = chan->step_height[index];
    chan->step_rise[kept]   = chan->step_rise[index];
    kept++;
  }
  chan->step_count = kept;
  return level;
}

int pg_next(int ch) {
  pg_channel_t *chan;
  double now, value, signal = 0.0;
  long code;

  if (ch < 0 || ch >= PG_CHANNELS) {
    return 0;
  }
  if (!pg_ready) {
    pg_reset(1);
  }
  chan = &pg_chan[ch];
  if (!chan->shape_valid) {
    update_shape(chan);
  }
  now = (double)chan->index;

  // Random arrivals up to this sample
  while (chan->next_arrival <= now) {
    double     amplitude = chan->amp_min + (chan->amp_max - chan->amp_min) * uniform(chan);
    int        neutron   = uniform(chan) < chan->neutron_fraction;
    pg_pulse_t pulse     = new_pulse(ch, chan->next_arrival, amplitude, neutron);

    // Compton energies come from a stream of their own, so arrivals, kinds
    // and neutron amplitudes stay those of the mode turned off
    if (!neutron && pg_compton_active(ch)) {
      pulse.compton   = 1;
      pulse.amplitude = pulse.factor * pg_compton_draw(ch, &pulse.deposit, &pulse.smeared);
    }
    add_pulse(chan, &pulse);
    draw_arrival(chan, chan->next_arrival);
  }

  // Bursts and flight pairs up to this sample, on every channel
  source_advance(now);
  flight_advance(now);

  // Burst pulses go after the channel's own, to keep its sum unchanged
  // while the source is off
  signal = list_signal(chan, &chan->active, now, signal);
  if (chan->burst.count) {
    signal = list_signal(chan, &chan->burst, now, signal);
  }

  signal += step_level(chan, now);
  value = chan->baseline + (chan->polarity ? -signal : signal);
  if (chan->wander_amp != 0.0 && chan->wander_period > 0.0) {
    value += chan->wander_amp * sin(PG_TWO_PI * now / chan->wander_period);
  }
  if (chan->noise_rms > 0.0) {
    value += chan->noise_rms * gauss(chan);
  }
  chan->index++;

  code = lround(floor(value + 0.5));
  if (code < 0) {
    code = 0;
  }
  if (code > PG_CODE_MAX) {
    code = PG_CODE_MAX;
  }
  return (int)code;
}

int pg_truth(int ch, int index, double *start, double *amplitude) {
  const pg_pulse_t *pulse;

  if (ch < 0 || ch >= PG_CHANNELS || index < 0 || index >= pg_chan[ch].truth.count) {
    return -1;
  }
  pulse = &pg_chan[ch].truth.items[index];
  if (start) {
    *start = pulse->start;
  }
  if (amplitude) {
    *amplitude = pulse->amplitude;
  }
  return pulse->neutron;
}

int pg_count(int ch) {
  return ch >= 0 && ch < PG_CHANNELS ? pg_chan[ch].truth.count : 0;
}

int pg_truth_energy(int ch, int index, double *deposit, double *smeared, double *factor) {
  const pg_pulse_t *pulse;

  if (ch < 0 || ch >= PG_CHANNELS || index < 0 || index >= pg_chan[ch].truth.count) {
    return -1;
  }
  pulse = &pg_chan[ch].truth.items[index];
  if (deposit) {
    *deposit = pulse->deposit;
  }
  if (smeared) {
    *smeared = pulse->smeared;
  }
  if (factor) {
    *factor = pulse->factor;
  }
  return pulse->compton;
}

// ============================================================================
// Shape for the lock gain
// ============================================================================
void pg_prepare(void) {
  if (!pg_ready) {
    pg_reset(1);
  }
}

double pg_gamma_shape(int ch, double t) {
  pg_channel_t *chan = &pg_chan[ch];
  pg_pulse_t    unit;

  if (!chan->shape_valid) {
    update_shape(chan);
  }
  if (t < 0.0 || t > pulse_span(chan)) {
    return 0.0;
  }
  memset(&unit, 0, sizeof(unit));
  unit.amplitude = 1.0;
  return pulse_value(chan, &unit, t);
}

double pg_gamma_span(int ch) {
  pg_channel_t *chan = &pg_chan[ch];

  if (!chan->shape_valid) {
    update_shape(chan);
  }
  return pulse_span(chan);
}

double pg_baseline(int ch) {
  return pg_chan[ch].baseline;
}

void pg_burst_set(const char *key, double value) {
  if (!key) {
    return;
  }
  if (!pg_ready) {
    pg_reset(1);
  }
  if (!strcmp(key, "rate_cps")) {
    pg_source.rate = value;
    source_draw(source_clock());
  } else if (!strcmp(key, "efficiency")) {
    pg_source.efficiency = value;
  } else if (!strcmp(key, "die_away")) {
    pg_source.die_away = value;
  } else if (!strcmp(key, "amp_min")) {
    pg_source.amp_min = value;
  } else if (!strcmp(key, "amp_max")) {
    pg_source.amp_max = value;
  }
}

int pg_burst_count(void) {
  return pg_source.count;
}

int pg_burst_truth(int index, double *start, int *detected) {
  if (index < 0 || index >= pg_source.count) {
    return -1;
  }
  if (start) {
    *start = pg_source.items[index].start;
  }
  if (detected) {
    *detected = pg_source.items[index].detected;
  }
  return pg_source.items[index].emitted;
}

static void flight_set_one(int index, const char *key, double value) {
  pg_pair_t *pair    = &pg_pairs[index];
  long       channel = lround(value);

  if (!strcmp(key, "start_channel")) {
    if (channel >= 0 && channel < PG_CHANNELS) {
      pair->start_channel = (int)channel;
    }
  } else if (!strcmp(key, "stop_channel")) {
    if (channel >= 0 && channel < PG_CHANNELS) {
      pair->stop_channel = (int)channel;
    }
  } else if (!strcmp(key, "kind")) {
    pair->kind = value != 0.0;
  } else if (!strcmp(key, "rate_cps")) {
    pair->rate = value;
    flight_restart(pair);
  } else if (!strcmp(key, "flight_mean")) {
    pair->mean = value;
    flight_restart(pair);
  } else if (!strcmp(key, "flight_sigma")) {
    pair->sigma = value > 0.0 ? value : 0.0;
    flight_restart(pair);
  } else if (!strcmp(key, "amp_min")) {
    pair->amp_min = value;
  } else if (!strcmp(key, "amp_max")) {
    pair->amp_max = value;
  }
}

void pg_flight_set(int pair, const char *key, double value) {
  int index;

  if (!key) {
    return;
  }
  if (!pg_ready) {
    pg_reset(1);
  }
  if (pair < 0) {
    for (index = 0; index < PG_PAIRS; index++) {
      flight_set_one(index, key, value);
    }
  } else if (pair < PG_PAIRS) {
    flight_set_one(pair, key, value);
  }
}

int pg_flight_count(void) {
  return pg_flights.count;
}

int pg_flight_truth(int index, double *start, double *flight) {
  if (index < 0 || index >= pg_flights.count) {
    return -1;
  }
  if (start) {
    *start = pg_flights.items[index].start;
  }
  if (flight) {
    *flight = pg_flights.items[index].flight;
  }
  return pg_flights.items[index].pair;
}

int pg_flight_route(int index, int *start_channel, int *stop_channel) {
  if (index < 0 || index >= pg_flights.count) {
    return -1;
  }
  if (start_channel) {
    *start_channel = pg_flights.items[index].start_channel;
  }
  if (stop_channel) {
    *stop_channel = pg_flights.items[index].stop_channel;
  }
  return pg_flights.items[index].kind;
}
