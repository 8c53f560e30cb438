#include "als_chan.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CHAN_TRACKS 2

struct chan_track {
  signed char *bits;
  int count;
  int capacity;
  uint64_t data_state;
  double *media;
  long media_count;
  long media_capacity;
};

struct chan {
  uint64_t seed;
  double snr_db;
  double jitter;
  double ar;
  double pw50;
  double xtalk;
  double xtalk_reader1;
  double t2_offset;
  double t2_phase;
  double t2_step;
  double t2_step_bit;
  double gain;
  double noiseless;
  double neighbour_weight;
  struct chan_track track[CHAN_TRACKS];
};

/* counter-based random numbers, so any sample can be drawn in any order */
static uint64_t mix64(uint64_t z) {
  z += 0x9e3779b97f4a7c15ULL;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static double unit_open(uint64_t z) { return ((double)(z >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

static double gauss_at(const struct chan *c, int stream, long index) {
  uint64_t key = mix64(c->seed ^ mix64(((uint64_t)(unsigned)stream << 40) ^ (uint64_t)index));
  double u1 = unit_open(key);
  double u2 = unit_open(mix64(key));
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

static int next_data_bit(uint64_t *state) {
  *state = mix64(*state);
  return (int)(*state >> 63);
}

void *als_chan_create(int seed) {
  struct chan *c = calloc(1, sizeof(*c));
  int t;
  if (!c) return NULL;
  c->seed = mix64((uint64_t)(unsigned)seed * 0x2545f4914f6cdd1dULL + 1);
  c->snr_db = 26.0;
  c->jitter = 0.04;
  c->ar = 0.5;
  c->pw50 = 2.0;
  c->xtalk = 0.25;
  c->xtalk_reader1 = -1.0;
  c->t2_offset = 2e-4;
  c->t2_phase = 0.3;
  c->gain = 40.0;
  c->noiseless = 0.0;
  c->neighbour_weight = 0.5;
  for (t = 0; t < CHAN_TRACKS; t++) c->track[t].data_state = mix64(c->seed + 0x100 + (uint64_t)t);
  return c;
}

void als_chan_free(void *chan) {
  struct chan *c = chan;
  int t;
  if (!c) return;
  for (t = 0; t < CHAN_TRACKS; t++) {
    free(c->track[t].bits);
    free(c->track[t].media);
  }
  free(c);
}

static void drop_media(struct chan *c) {
  int t;
  for (t = 0; t < CHAN_TRACKS; t++) c->track[t].media_count = 0;
}

static double *field(struct chan *c, const char *name) {
  if (!strcmp(name, "snr_db")) return &c->snr_db;
  if (!strcmp(name, "jitter")) return &c->jitter;
  if (!strcmp(name, "ar")) return &c->ar;
  if (!strcmp(name, "pw50")) return &c->pw50;
  if (!strcmp(name, "xtalk")) return &c->xtalk;
  if (!strcmp(name, "xtalk_reader1")) return &c->xtalk_reader1;
  if (!strcmp(name, "t2_offset")) return &c->t2_offset;
  if (!strcmp(name, "t2_phase")) return &c->t2_phase;
  if (!strcmp(name, "t2_step")) return &c->t2_step;
  if (!strcmp(name, "t2_step_bit")) return &c->t2_step_bit;
  if (!strcmp(name, "gain")) return &c->gain;
  if (!strcmp(name, "noiseless")) return &c->noiseless;
  if (!strcmp(name, "neighbour_weight")) return &c->neighbour_weight;
  return NULL;
}

void als_chan_set(void *chan, const char *name, double value) {
  struct chan *c = chan;
  double *p = field(c, name);
  if (!p) {
    fprintf(stderr, "als_chan_set: unknown setting %s\n", name);
    return;
  }
  *p = value;
  drop_media(c);
}

double als_chan_get(void *chan, const char *name) {
  double *p = field(chan, name);
  return p ? *p : NAN;
}

/* written bits */
void als_chan_write_bit(void *chan, int track, int bit) {
  struct chan *c = chan;
  struct chan_track *tr;
  if (track < 1 || track > CHAN_TRACKS) return;
  tr = &c->track[track - 1];
  if (tr->count == tr->capacity) {
    int capacity = tr->capacity ? 2 * tr->capacity : 65536;
    signed char *bits = realloc(tr->bits, (size_t)capacity);
    if (!bits) return;
    tr->bits = bits;
    tr->capacity = capacity;
  }
  tr->bits[tr->count++] = (signed char)(bit & 1);
}

static int next_below(uint64_t *state, int limit) {
  *state = mix64(*state);
  return (int)((*state >> 33) % (uint64_t)limit);
}

/* a run at the field's end is cut short */
static void write_long_runs(struct chan *c, int track, int data_bits) {
  uint64_t *state = &c->track[track - 1].data_state;
  int written = 0;
  while (written < data_bits) {
    int burst = 4 + next_below(state, 13);
    int run = 200 + next_below(state, 201);
    int value = next_data_bit(state);
    for (; burst > 0 && written < data_bits; burst--, written++) als_chan_write_bit(c, track, next_data_bit(state));
    for (; run > 0 && written < data_bits; run--, written++) als_chan_write_bit(c, track, value);
  }
}

void als_chan_write_sector(void *chan, int track, int preamble_bits, unsigned sync_mark, int data_bits,
                           int data_seed_or_pattern) {
  struct chan *c = chan;
  uint64_t state;
  uint64_t *source;
  int i;
  if (track < 1 || track > CHAN_TRACKS) return;

  for (i = 0; i < preamble_bits; i++) als_chan_write_bit(c, track, (i & 2) ? 0 : 1);
  for (i = 31; i >= 0; i--) als_chan_write_bit(c, track, (int)((sync_mark >> i) & 1u));

  state = mix64(((uint64_t)(unsigned)data_seed_or_pattern << 8) ^ (uint64_t)track ^ 0x5eed0000ULL);
  source = data_seed_or_pattern == ALS_CHAN_RANDOM ? &c->track[track - 1].data_state : &state;
  if (data_seed_or_pattern == ALS_CHAN_LONG_RUNS) {
    write_long_runs(c, track, data_bits);
    return;
  }
  for (i = 0; i < data_bits; i++) {
    int bit;
    if (data_seed_or_pattern == ALS_CHAN_ALL_TRANSITION)
      bit = (i & 1) ? 0 : 1;
    else if (data_seed_or_pattern == ALS_CHAN_ALL_ONES)
      bit = 1;
    else
      bit = next_data_bit(source);
    als_chan_write_bit(c, track, bit);
  }
}

int als_chan_bit(void *chan, int track, int index) {
  struct chan *c = chan;
  if (track < 1 || track > CHAN_TRACKS) return 0;
  if (index < 0 || index >= c->track[track - 1].count) return 0;
  return c->track[track - 1].bits[index];
}

int als_chan_bit_count(void *chan, int track) {
  struct chan *c = chan;
  if (track < 1 || track > CHAN_TRACKS) return 0;
  return c->track[track - 1].count;
}

/* geometry */
static double amplitude(const struct chan *c, int t, long i) {
  const struct chan_track *tr = &c->track[t];
  if (i < 0 || i >= tr->count) return 0.0;
  return tr->bits[i] ? 1.0 : -1.0;
}

static double bit_period(const struct chan *c, int t) { return t ? 1.0 - c->t2_offset : 1.0; }

/* a track-2 phase step delays every bit from t2_step_bit on by t2_step bits */
static double bit_centre(const struct chan *c, int t, long i) {
  double step = (double)i >= c->t2_step_bit ? c->t2_step : 0.0;
  return t ? (double)i * (1.0 - c->t2_offset) + c->t2_phase + step : (double)i;
}

double als_chan_t2_instant(void *chan, long j) { return bit_centre(chan, 1, j); }

double als_chan_true_tau(void *chan, long k) {
  struct chan *c = chan;
  long j = (long)floor(((double)k - c->t2_phase) / (1.0 - c->t2_offset)) + 2;
  while (bit_centre(c, 1, j) > (double)k) j--;
  return (double)k - bit_centre(c, 1, j);
}

/* transition response tanh(2 acosh(sqrt 2) t / pw50), whose derivative is pw50 wide at half height */
static double step_response(const struct chan *c, double t) { return tanh(1.7627471740390861 * t / c->pw50); }

static int is_transition(const struct chan *c, int t, long i) {
  const struct chan_track *tr = &c->track[t];
  if (i < 1 || i >= tr->count) return 0;
  return tr->bits[i] != tr->bits[i - 1];
}

/* isolated transitions have jitter standard deviation `jitter`; each neighbouring transition one bit
   away adds neighbour_weight times that variance */
static double position_error(const struct chan *c, int t, long i) {
  double neighbours = (double)(is_transition(c, t, i - 1) + is_transition(c, t, i + 1));
  double sigma = c->jitter * sqrt(1.0 + c->neighbour_weight * neighbours);
  return sigma * gauss_at(c, 1 + t, i);
}

/* transition i lies between bits i-1 and i; bits outside the written range have amplitude 0 */
static double track_signal(const struct chan *c, int t, double time, int jittered) {
  double period = bit_period(c, t);
  double phase = t ? c->t2_phase : 0.0;
  double reach = 8.0 * c->pw50 + 3.0 + (t ? fabs(c->t2_step) : 0.0);
  double centre = (time - phase) / period;
  long lo = (long)floor(centre - reach / period);
  long hi = (long)ceil(centre + reach / period);
  double sum = 0.5 * (amplitude(c, t, lo - 1) + amplitude(c, t, hi));
  long i;
  for (i = lo; i <= hi; i++) {
    double weight = 0.5 * (amplitude(c, t, i) - amplitude(c, t, i - 1));
    double position;
    if (weight == 0.0) continue;
    position = bit_centre(c, t, i) - 0.5 * period;
    if (jittered && is_transition(c, t, i)) position += position_error(c, t, i);
    sum += weight * step_response(c, time - position);
  }
  return sum;
}

static double jitter_noise(const struct chan *c, int t, long k) {
  if (c->jitter == 0.0) return 0.0;
  return track_signal(c, t, (double)k, 1) - track_signal(c, t, (double)k, 0);
}

/* samples whose transitions are all final can be cached */
static long last_final_sample(const struct chan *c, int t) {
  double reach = 8.0 * c->pw50 + 5.0;
  double end = bit_centre(c, t, c->track[t].count - 1);
  return (long)floor(end - reach);
}

static void grow_media(struct chan_track *tr, long count) {
  if (count <= tr->media_capacity) return;
  {
    long capacity = tr->media_capacity ? tr->media_capacity : 65536;
    double *media;
    while (capacity < count) capacity *= 2;
    media = realloc(tr->media, (size_t)capacity * sizeof(double));
    if (!media) return;
    tr->media = media;
    tr->media_capacity = capacity;
  }
}

/* media noise m[k] = ar m[k-1] + sqrt(1 - ar^2) j[k], starting from m[0] = j[0] */
static double media_noise(struct chan *c, int t, long k) {
  struct chan_track *tr = &c->track[t];
  double scale = sqrt(1.0 - c->ar * c->ar);
  long final = last_final_sample(c, t);
  double m;
  long i;
  if (k < 0) return jitter_noise(c, t, k);
  if (k < tr->media_count) return tr->media[k];

  while (tr->media_count <= k && tr->media_count <= final) {
    long n = tr->media_count;
    double j = jitter_noise(c, t, n);
    grow_media(tr, n + 1);
    if (n + 1 > tr->media_capacity) break;
    tr->media[n] = n ? c->ar * tr->media[n - 1] + scale * j : j;
    tr->media_count = n + 1;
  }
  if (k < tr->media_count) return tr->media[k];

  m = tr->media_count ? tr->media[tr->media_count - 1] : 0.0;
  for (i = tr->media_count; i <= k; i++) {
    double j = jitter_noise(c, t, i);
    m = i ? c->ar * m + scale * j : j;
  }
  return m;
}

/* reader outputs */
static double crosstalk(const struct chan *c, int own) {
  return own == 0 && c->xtalk_reader1 >= 0.0 ? c->xtalk_reader1 : c->xtalk;
}

double als_chan_clean(void *chan, int reader, long index) {
  struct chan *c = chan;
  int own = reader == 2 ? 1 : 0;
  double time = (double)index;
  return c->gain * (track_signal(c, own, time, 0) + crosstalk(c, own) * track_signal(c, 1 - own, time, 0));
}

/* electronic noise has standard deviation 10^(-snr_db/20) of the noiseless peak, which is 1 before gain */
double als_chan_analog(void *chan, int reader, long index) {
  struct chan *c = chan;
  int own = reader == 2 ? 1 : 0;
  double sigma;
  double v;
  if (c->noiseless != 0.0) return als_chan_clean(chan, reader, index);
  sigma = pow(10.0, -c->snr_db / 20.0);
  v = track_signal(c, own, (double)index, 0) + media_noise(c, own, index);
  v += crosstalk(c, own) * (track_signal(c, 1 - own, (double)index, 0) + media_noise(c, 1 - own, index));
  v += sigma * gauss_at(c, 10 + own, index);
  return c->gain * v;
}

int als_chan_sample(void *chan, int reader, long index) {
  double v = floor(als_chan_analog(chan, reader, index) + 0.5);
  if (v > 63.0) return 63;
  if (v < -64.0) return -64;
  return (int)v;
}
