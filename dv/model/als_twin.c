#include "als_twin.h"

#include "als_chan.h"

#include <float.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define TAU_UNIT (1.0 / 16777216.0)
#define INTEGRATOR_UNIT (1.0 / 4294967296.0)
#define INTEGRATOR_LIMIT (8388352.0 * INTEGRATOR_UNIT)
#define SLIP_GAP 64
#define TAU_LO (-3.0 / 8.0)
#define TAU_HI (11.0 / 8.0 - TAU_UNIT)
#define ACQ_DELAY 10
#define TRK_DELAY 16
#define STATES 16

static int warm_default = 63;
static int bm_shift_default = 4;

void als_twin_warm_default(int warm_pen) { warm_default = warm_pen; }

void als_twin_bm_shift_default(int bm_shift) { bm_shift_default = bm_shift; }

void als_twin_default(struct als_twin_config *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->warm_pen = warm_default;
  cfg->acq_kp = 13;
  cfg->acq_ki = 4;
  cfg->trk_kp = 9;
  cfg->trk_ki = 2;
  cfg->trk_ki2 = 10;
  cfg->gear_len = 1023;
  cfg->acq_len = 75;
  cfg->ted_target = 1;
  cfg->preeq[1] = 64;
  cfg->bm_shift = bm_shift_default;
}

static double signed_field(unsigned word, int lsb, int bits) {
  int v = (int)((word >> lsb) & ((1u << bits) - 1u));
  if (v >= 1 << (bits - 1)) v -= 1 << bits;
  return v;
}

int als_twin_load_bank(struct als_twin_config *cfg, const char *path) {
  FILE *f = fopen(path, "r");
  char line[256];
  int seen = 0;
  if (!f) return -1;
  while (fgets(line, sizeof line, f)) {
    unsigned offset, value;
    if (line[0] == '#' || sscanf(line, "%x %x", &offset, &value) != 2) continue;
    if (offset < 4 * 4 * ALS_TWIN_TAPS && offset % 4 == 0) {
      cfg->coef[offset / 4 / ALS_TWIN_TAPS][offset / 4 % ALS_TWIN_TAPS] = signed_field(value, 0, 10);
      seen++;
    } else if (offset == 0x100) {
      cfg->g0 = signed_field(value, 0, 8);
      cfg->g1 = signed_field(value, 8, 8);
      cfg->f0 = signed_field(value, 16, 8);
      cfg->f1 = signed_field(value, 24, 8);
      seen++;
    } else if (offset == 0x104) {
      cfg->c0 = signed_field(value, 0, 8);
      cfg->c1 = signed_field(value, 8, 8);
      cfg->d0 = signed_field(value, 16, 8);
      cfg->d1 = signed_field(value, 24, 8);
      seen++;
    }
  }
  fclose(f);
  return seen == 4 * ALS_TWIN_TAPS + 2 ? 0 : -1;
}

/* numbers in file order: llr shift, layer 1 weights by neuron then input, biases, the three hidden
   layers likewise, output weights and biases */
int als_twin_load_nn(struct als_twin_config *cfg, const char *path) {
  struct als_twin_nn *nn = &cfg->nn;
  double *slots[1 + 8 * 20 + 8 + 3 * (64 + 8) + 16 + 2];
  double shift = 0.0;
  FILE *f = fopen(path, "r");
  char line[4096];
  int count = 0, total = 0, l, j, i;
  if (!f) return -1;
  slots[total++] = &shift;
  for (j = 0; j < 8; j++)
    for (i = 0; i < 20; i++) slots[total++] = &nn->w1[j][i];
  for (j = 0; j < 8; j++) slots[total++] = &nn->b1[j];
  for (l = 0; l < 3; l++) {
    for (j = 0; j < 8; j++)
      for (i = 0; i < 8; i++) slots[total++] = &nn->wh[l][j][i];
    for (j = 0; j < 8; j++) slots[total++] = &nn->bh[l][j];
  }
  for (j = 0; j < 2; j++)
    for (i = 0; i < 8; i++) slots[total++] = &nn->wo[j][i];
  for (j = 0; j < 2; j++) slots[total++] = &nn->bo[j];
  while (fgets(line, sizeof line, f)) {
    char *p = line, *end;
    if (line[0] == '#') continue;
    for (;;) {
      double v = strtod(p, &end);
      if (end == p) break;
      if (count < total) *slots[count] = v;
      count++;
      p = end;
    }
  }
  fclose(f);
  nn->llr_shift = (int)shift;
  nn->loaded = count == total;
  return count == total ? 0 : -1;
}

void als_twin_nn_eval(const struct als_twin_nn *nn, const double x[ALS_TWIN_NN_INPUTS], double est[2]) {
  double h[8], g[8];
  int l, j, i;
  for (j = 0; j < 8; j++) {
    double z = nn->b1[j];
    for (i = 0; i < 20; i++) z += nn->w1[j][i] * x[i];
    h[j] = tanh(z);
  }
  for (l = 0; l < 3; l++) {
    for (j = 0; j < 8; j++) {
      double z = nn->bh[l][j];
      for (i = 0; i < 8; i++) z += nn->wh[l][j][i] * h[i];
      g[j] = tanh(z);
    }
    memcpy(h, g, sizeof h);
  }
  for (j = 0; j < 2; j++) {
    double z = nn->bo[j];
    for (i = 0; i < 8; i++) z += nn->wo[j][i] * h[i];
    est[j] = z;
  }
}

void als_twin_media_channel(void *chan, double snr_db) {
  als_chan_set(chan, "jitter", 0.10);
  als_chan_set(chan, "ar", 0.5);
  als_chan_set(chan, "t2_offset", 2e-4);
  als_chan_set(chan, "snr_db", snr_db);
}

static double at(const double *x, long n, long i) { return i >= 0 && i < n ? x[i] : 0.0; }

/* cubic Lagrange at p, times two so the value carries one fraction bit as r' does */
static double interpolate(const double *x, long n, double p) {
  long m = (long)floor(p);
  double mu = p - (double)m;
  double xm1 = at(x, n, m - 1), x0 = at(x, n, m), x1 = at(x, n, m + 1), x2 = at(x, n, m + 2);
  double l = -mu * (mu - 1) * (mu - 2) / 6 * xm1 + (mu + 1) * (mu - 1) * (mu - 2) / 2 * x0 -
             (mu + 1) * mu * (mu - 2) / 2 * x1 + (mu + 1) * mu * (mu - 1) / 6 * x2;
  return 2.0 * l;
}

static double sign_of(double v) { return v >= 0.0 ? 1.0 : -1.0; }

struct vector {
  double *data;
  long count, capacity;
};

static void push(struct vector *g, double v) {
  if (g->count == g->capacity) {
    g->capacity = g->capacity ? 2 * g->capacity : 4096;
    g->data = realloc(g->data, (size_t)g->capacity * sizeof(double));
  }
  g->data[g->count++] = v;
}

struct emission {
  int type;
  long k;
  long j;
  double tau;
};

struct front {
  const struct als_twin_config *cfg;
  const double *x1, *x2;
  long n;
  struct vector r1, r2, y2, dec2;
  struct emission *list;
  long count;
  double acq_r[3], acq_z, acq_d;
  double trk_z, trk_d, trk_bit;
  double acq_error, trk_error;
  double *dec1;
  long *place_bit;
  double *place_weight;
  long places;
};

/* a place that track-1 bit k offers to the track-2 samples, weighted by the newer bit's share */
static void place_add(struct front *fe, long k, double weight) {
  fe->place_bit[fe->places] = k;
  fe->place_weight[fe->places] = weight;
  fe->places++;
}

/* early decision of y1[n] as seen by a sample of the cycle whose last track-1 sample is y1[last] */
static double dec1_seen(const struct front *fe, long n, long last) {
  if (n < 0) return -1.0;
  return n <= last && n < fe->n ? fe->dec1[n] : 0.0;
}

static void emit(struct front *fe, int type, long k, double tau) {
  const struct als_twin_config *cfg = fe->cfg;
  double p = (double)k - tau;
  double y = 0.0, z, d, bit, w, cross;
  long i, place, bit_k, last = 2 * (k / 2) + 1;

  push(&fe->r1, interpolate(fe->x1, fe->n, p));
  push(&fe->r2, interpolate(fe->x2, fe->n, p));
  for (i = 0; i < ALS_TWIN_TAPS && i < fe->r1.count; i++) {
    long idx = fe->r1.count - 1 - i;
    y += cfg->coef[2][i] * fe->r1.data[idx] + cfg->coef[3][i] * fe->r2.data[idx];
  }
  y /= 256.0;
  push(&fe->y2, y);
  fe->list[fe->count].type = type;
  fe->list[fe->count].k = k;
  fe->list[fe->count].j = fe->r1.count - 1;
  fe->list[fe->count].tau = tau;
  fe->count++;

  /* acquisition detector on the pre-equalized reader-2 samples */
  fe->acq_r[2] = fe->acq_r[1];
  fe->acq_r[1] = fe->acq_r[0];
  fe->acq_r[0] = fe->r2.data[fe->r2.count - 1];
  z = (cfg->preeq[0] * fe->acq_r[0] + cfg->preeq[1] * fe->acq_r[1] + cfg->preeq[2] * fe->acq_r[2]) / 128.0;
  d = sign_of(z);
  fe->acq_error += fe->acq_z * d - z * fe->acq_d;
  fe->acq_z = z;
  fe->acq_d = d;

  /* tracking detector on y2 and the early decisions; the weighted form is not in the manual and
     removes the bias of f1 per sample that plain decisions give on a two-tap target */
  place = fe->y2.count - 1;
  bit_k = fe->place_bit[place];
  w = fe->place_weight[place];
  cross = (1.0 - w) * cfg->d0 * dec1_seen(fe, bit_k + 5, last) +
          (w * cfg->d0 + (1.0 - w) * cfg->d1) * dec1_seen(fe, bit_k + 4, last) + w * cfg->d1 * dec1_seen(fe, bit_k + 3, last);
  z = y - cross;
  bit = sign_of(z - cfg->f1 * fe->trk_bit);
  push(&fe->dec2, bit);
  d = cfg->ted_target ? (cfg->f0 * bit + cfg->f1 * fe->trk_bit) / 32.0 : bit;
  fe->trk_error += fe->trk_z * d - z * fe->trk_d;
  fe->trk_z = z;
  fe->trk_d = d;
  fe->trk_bit = bit;
}

/* timing loop, interpolation and equalization over one read */
static void front_end(const struct als_twin_config *cfg, const double *x1, const double *x2, long n,
                      struct als_twin_read *rd, struct front *fe) {
  long cycles = (n + 1) / 2;
  double *error = calloc((size_t)cycles + 1, sizeof(double));
  double tau = cfg->true_phase ? cfg->tau0 : 0.5, integrator = 0.0;
  double slip2_at = cfg->true_phase ? 1.0 : 9.0 / 8.0, slip1_at = cfg->true_phase ? 0.0 : -1.0 / 8.0;
  int guard = 0, guard_len = cfg->true_phase ? 0 : SLIP_GAP - 1;
  long c, k, i;

  memset(fe, 0, sizeof(*fe));
  fe->cfg = cfg;
  fe->x1 = x1;
  fe->x2 = x2;
  fe->n = n;
  fe->list = malloc((size_t)(2 * n + 8) * sizeof(*fe->list));
  fe->acq_d = -1.0;
  fe->trk_d = cfg->ted_target ? -(cfg->f0 + cfg->f1) / 32.0 : -1.0;
  fe->trk_bit = -1.0;

  rd->samples = n;
  rd->tau = malloc((size_t)n * sizeof(double));
  rd->y1 = malloc((size_t)n * sizeof(double));
  fe->dec1 = malloc((size_t)n * sizeof(double));
  fe->place_bit = malloc((size_t)(2 * n + 8) * sizeof(long));
  fe->place_weight = malloc((size_t)(2 * n + 8) * sizeof(double));
  for (k = 0; k < n; k++) {
    double s = 0.0;
    for (i = 0; i < ALS_TWIN_TAPS; i++) s += cfg->coef[0][i] * at(x1, n, k - i) + cfg->coef[1][i] * at(x2, n, k - i);
    rd->y1[k] = s / 128.0;
    fe->dec1[k] = sign_of(rd->y1[k] - cfg->g1 * (k > 0 ? fe->dec1[k - 1] : -1.0));
  }
  for (k = -5; k < 0; k++) place_add(fe, k, 0.5);

  for (c = 0; c < cycles; c++) {
    double ea = 0.0, et = 0.0, word;
    int lane, kt = cfg->trk_ki + 8;

    /* loop filter, the fast gear for the first gear_len tracking errors */
    if (c >= ACQ_DELAY && c - ACQ_DELAY < cfg->acq_len) ea = error[c - ACQ_DELAY];
    if (c >= TRK_DELAY && c - TRK_DELAY >= cfg->acq_len) {
      et = error[c - TRK_DELAY];
      if (c - TRK_DELAY - cfg->acq_len >= cfg->gear_len) kt = cfg->trk_ki2;
    }
    word = integrator + (ldexp(ea, cfg->acq_kp) + ldexp(et, cfg->trk_kp)) * TAU_UNIT;
    integrator += ldexp(ea, cfg->acq_ki) * TAU_UNIT + ldexp(et, kt) * INTEGRATOR_UNIT;
    if (integrator > INTEGRATOR_LIMIT) integrator = INTEGRATOR_LIMIT;
    if (integrator < -INTEGRATOR_LIMIT) integrator = -INTEGRATOR_LIMIT;
    if (cfg->true_phase) word = cfg->word;

    fe->acq_error = 0.0;
    fe->trk_error = 0.0;
    for (lane = 0; lane < 2; lane++) {
      k = 2 * c + lane;
      if (k >= n) break;
      rd->tau[k] = tau;

      /* slip guard, tau clamped instead of wrapping */
      if (guard > 0) {
        place_add(fe, k, fmin(fmax(tau, 0.0), 1.0));
        emit(fe, ALS_TWIN_NORMAL, k, tau);
        tau = fmin(fmax(tau + word, TAU_LO), TAU_HI);
        guard--;
        continue;
      }

      if (tau >= slip2_at) {
        place_add(fe, k, 1.0);
        place_add(fe, k, fmin(fmax(tau - 1.0 + word, 0.0), 1.0));
        emit(fe, ALS_TWIN_SLIP2, k, tau);
        tau = tau - 1.0 + word;
        guard = guard_len;
      } else if (tau >= slip1_at) {
        place_add(fe, k, fmin(fmax(tau, 0.0), 1.0));
      }
      if (tau < slip1_at) {
        fe->list[fe->count].type = ALS_TWIN_SLIP1;
        fe->list[fe->count].k = k;
        fe->list[fe->count].j = fe->r1.count;
        fe->list[fe->count].tau = tau;
        fe->count++;
        tau += 1.0;
        guard = guard_len;
      } else {
        emit(fe, ALS_TWIN_NORMAL, k, tau);
        tau += word;
      }
    }
    error[c] = c < cfg->acq_len ? fe->acq_error : fe->trk_error;
  }

  rd->t2_count = fe->r1.count;
  rd->y2 = fe->y2.data;
  rd->dec1 = fe->dec1;
  rd->dec2 = fe->dec2.data;
  free(fe->r1.data);
  free(fe->r2.data);
  free(fe->place_bit);
  free(fe->place_weight);
  rd->error = error;
  rd->cycles = cycles;
}

/* expected values of one branch, the cross taps interpolated at the real phase */
static void expect(const struct als_twin_config *cfg, int type, double tau, int s, int a, int b, double *e1,
                   double *e2) {
  double s3 = (s & 8) ? 1 : -1, s2 = (s & 4) ? 1 : -1, s1 = (s & 2) ? 1 : -1, s0 = (s & 1) ? 1 : -1;
  double A = a ? 1 : -1, B = b ? 1 : -1;
  double t = tau < 0.0 ? 0.0 : tau > 1.0 ? 1.0 : tau;
  if (type == ALS_TWIN_NORMAL) {
    *e1 = cfg->g0 * s3 + cfg->g1 * s2 + t * cfg->c0 * B + ((1 - t) * cfg->c0 + t * cfg->c1) * s1 +
          (1 - t) * cfg->c1 * s0;
    *e2 = cfg->f0 * B + cfg->f1 * s1 + (1 - t) * cfg->d0 * A + (t * cfg->d0 + (1 - t) * cfg->d1) * s3 +
          t * cfg->d1 * s2;
  } else if (type == ALS_TWIN_SLIP2) {
    *e1 = 0.0;
    *e2 = cfg->f0 * B + cfg->f1 * s1 + cfg->d0 * s3 + cfg->d1 * s2;
  } else {
    *e1 = cfg->g0 * s3 + cfg->g1 * s2 + cfg->c0 * s1 + cfg->c1 * s0;
    *e2 = 0.0;
  }
}

static int next_state(int type, int s, int a, int b) {
  if (type == ALS_TWIN_NORMAL) return a << 3 | ((s >> 3) & 1) << 2 | b << 1 | ((s >> 1) & 1);
  if (type == ALS_TWIN_SLIP2) return (s & 12) | b << 1 | ((s >> 1) & 1);
  return a << 3 | ((s >> 3) & 1) << 2 | (s & 3);
}

static double branch_metric(const struct als_twin_config *cfg, const struct als_twin_step *st, int s, int a, int b) {
  double e1, e2, d1, d2;
  expect(cfg, st->type, st->tau, s, a, b, &e1, &e2);
  d1 = st->y1 - e1;
  d2 = st->y2 - e2;
  if (st->type == ALS_TWIN_SLIP2) return d2 * d2;
  if (st->type == ALS_TWIN_SLIP1) return d1 * d1;
  return d1 * d1 + d2 * d2;
}

/* branches of a step: new bits (a, b); a slip holds the other track's bit at 0 */
static int branches(int type, int index, int *a, int *b) {
  if (type == ALS_TWIN_NORMAL) {
    *a = index >> 1;
    *b = index & 1;
    return index < 4;
  }
  if (index >= 2) return 0;
  *a = type == ALS_TWIN_SLIP1 ? index : 0;
  *b = type == ALS_TWIN_SLIP2 ? index : 0;
  return 1;
}

static void detect_read(const struct als_twin_config *cfg, struct als_twin_read *rd) {
  long steps = rd->step_count;
  double *alpha = malloc((size_t)(steps + 1) * STATES * sizeof(double));
  double *beta = malloc((size_t)(steps + 1) * STATES * sizeof(double));
  double scale = ldexp(1.0, -cfg->bm_shift);
  long n;
  int s, index, a, b;

  for (s = 0; s < STATES; s++) alpha[s] = 0.0;
  for (n = 0; n < steps; n++) {
    const struct als_twin_step *st = &rd->steps[n];
    double *now = alpha + n * STATES, *next = now + STATES, low = DBL_MAX;
    for (s = 0; s < STATES; s++) next[s] = DBL_MAX;
    for (s = 0; s < STATES; s++)
      for (index = 0; branches(st->type, index, &a, &b); index++) {
        int to = next_state(st->type, s, a, b);
        double m = now[s] + branch_metric(cfg, st, s, a, b);
        if (m < next[to]) next[to] = m;
      }
    for (s = 0; s < STATES; s++)
      if (next[s] < low) low = next[s];
    for (s = 0; s < STATES; s++) next[s] = next[s] < DBL_MAX ? next[s] - low : DBL_MAX;
  }

  for (s = 0; s < STATES; s++) beta[steps * STATES + s] = 0.0;
  for (n = steps - 1; n >= 0; n--) {
    struct als_twin_step *st = &rd->steps[n];
    double *after = beta + (n + 1) * STATES, *now = beta + n * STATES, *before = alpha + n * STATES;
    double low = DBL_MAX, best1[2] = {DBL_MAX, DBL_MAX}, best2[2] = {DBL_MAX, DBL_MAX};
    for (s = 0; s < STATES; s++) now[s] = DBL_MAX;
    for (s = 0; s < STATES; s++)
      for (index = 0; branches(st->type, index, &a, &b); index++) {
        int to = next_state(st->type, s, a, b);
        double bm = branch_metric(cfg, st, s, a, b);
        double sum = before[s] + bm + after[to];
        if (after[to] + bm < now[s]) now[s] = after[to] + bm;
        if (sum < best1[a]) best1[a] = sum;
        if (sum < best2[b]) best2[b] = sum;
      }
    for (s = 0; s < STATES; s++)
      if (now[s] < low) low = now[s];
    for (s = 0; s < STATES; s++) now[s] = now[s] < DBL_MAX ? now[s] - low : DBL_MAX;
    st->llr1 = st->type == ALS_TWIN_SLIP2 ? 0.0 : (best1[0] - best1[1]) * scale;
    st->llr2 = st->type == ALS_TWIN_SLIP1 ? 0.0 : (best2[0] - best2[1]) * scale;
  }
  free(alpha);
  free(beta);
}

#define WINDOW 64
#define WARM 32

static int popcount4(int x) { return (x & 1) + (x >> 1 & 1) + (x >> 2 & 1) + (x >> 3 & 1); }

/* The windows of the architecture manual: forward warm-up over the 32 steps before a window and backward
   warm-up over the 32 steps after it, each started from the early-decision state. The fixed-point metric is
   the squared error shifted right by BM_SHIFT, so a penalty of WARM_PEN there is WARM_PEN x 2^BM_SHIFT
   here, in squared sample units. A backward warm-up cut short by the read's end starts from zero, as the
   fixed-point pass does behind its padding. */
static void detect_windows(const struct als_twin_config *cfg, struct als_twin_read *rd) {
  long steps = rd->step_count, w, n;
  double scale = ldexp(1.0, -cfg->bm_shift), penalty = ldexp(cfg->warm_pen, cfg->bm_shift);
  double alpha[WINDOW + WARM + 1][STATES], beta[WINDOW + WARM + 1][STATES];
  int *early = malloc((size_t)(steps + 1) * sizeof(int));
  int s, index, a, b;
  early[0] = 0;
  for (n = 0; n < steps; n++)
    early[n + 1] = next_state(rd->steps[n].type, early[n], rd->steps[n].early1, rd->steps[n].early2);
  for (w = 0; WINDOW * w < steps; w++) {
    long lo = WINDOW * w, hi = lo + WINDOW > steps ? steps : lo + WINDOW;
    long from = w ? lo - WARM : 0, to = hi + WARM > steps ? steps : hi + WARM;
    for (s = 0; s < STATES; s++) alpha[0][s] = w ? penalty * popcount4(s ^ early[from]) : 0.0;
    for (n = from; n < hi; n++) {
      const struct als_twin_step *st = &rd->steps[n];
      double *now = alpha[n - from], *next = alpha[n - from + 1], low = DBL_MAX;
      for (s = 0; s < STATES; s++) next[s] = DBL_MAX;
      for (s = 0; s < STATES; s++)
        for (index = 0; branches(st->type, index, &a, &b); index++) {
          int to_state = next_state(st->type, s, a, b);
          double m = now[s] + branch_metric(cfg, st, s, a, b);
          if (m < next[to_state]) next[to_state] = m;
        }
      for (s = 0; s < STATES; s++)
        if (next[s] < low) low = next[s];
      for (s = 0; s < STATES; s++) next[s] = next[s] < DBL_MAX ? next[s] - low : DBL_MAX;
    }
    for (s = 0; s < STATES; s++) beta[to - lo][s] = to == hi + WARM ? penalty * popcount4(s ^ early[to]) : 0.0;
    for (n = to - 1; n >= lo; n--) {
      struct als_twin_step *st = &rd->steps[n];
      double *after = beta[n - lo + 1], *now = beta[n - lo], low = DBL_MAX;
      double best1[2] = {DBL_MAX, DBL_MAX}, best2[2] = {DBL_MAX, DBL_MAX};
      for (s = 0; s < STATES; s++) now[s] = DBL_MAX;
      for (s = 0; s < STATES; s++)
        for (index = 0; branches(st->type, index, &a, &b); index++) {
          int to_state = next_state(st->type, s, a, b);
          double bm = branch_metric(cfg, st, s, a, b);
          if (after[to_state] + bm < now[s]) now[s] = after[to_state] + bm;
          if (n < hi) {
            double sum = alpha[n - from][s] + bm + after[to_state];
            if (sum < best1[a]) best1[a] = sum;
            if (sum < best2[b]) best2[b] = sum;
          }
        }
      for (s = 0; s < STATES; s++)
        if (now[s] < low) low = now[s];
      for (s = 0; s < STATES; s++) now[s] = now[s] < DBL_MAX ? now[s] - low : DBL_MAX;
      if (n < hi) {
        st->llr1 = st->type == ALS_TWIN_SLIP2 ? 0.0 : (best1[0] - best1[1]) * scale;
        st->llr2 = st->type == ALS_TWIN_SLIP1 ? 0.0 : (best2[0] - best2[1]) * scale;
      }
    }
  }
  free(early);
}

static void detect(const struct als_twin_config *cfg, struct als_twin_read *rd) {
  if (cfg->windows) detect_windows(cfg, rd);
  else detect_read(cfg, rd);
}

void als_twin_detect_steps(const struct als_twin_config *cfg, struct als_twin_step *steps, long count) {
  struct als_twin_read rd;
  memset(&rd, 0, sizeof(rd));
  rd.steps = steps;
  rd.step_count = count;
  detect(cfg, &rd);
}

static double clamp_llr(double llr, int shift) {
  double v = ldexp(llr, -shift);
  return v > 127.0 ? 127.0 : v < -128.0 ? -128.0 : v;
}

/* noise estimates from five neighbouring steps, then pass 2 on the cleaned samples */
static void second_pass(const struct als_twin_config *cfg, struct als_twin_read *rd) {
  struct als_twin_read copy = *rd;
  long n = rd->step_count, i;
  int d;
  copy.steps = malloc((size_t)(n + 1) * sizeof(*copy.steps));
  for (i = 0; i < n; i++) {
    struct als_twin_step *st = &rd->steps[i];
    double x[ALS_TWIN_NN_INPUTS], est[2];
    memset(x, 0, sizeof x);
    for (d = -2; d <= 2; d++) {
      const struct als_twin_step *nb;
      if (i + d < 0 || i + d >= n) continue;
      nb = &rd->steps[i + d];
      if (nb->type != ALS_TWIN_SLIP2) {
        x[2 + d] = nb->y1;
        x[12 + d] = clamp_llr(nb->llr1, cfg->nn.llr_shift);
      }
      if (nb->type != ALS_TWIN_SLIP1) {
        x[7 + d] = nb->y2;
        x[17 + d] = clamp_llr(nb->llr2, cfg->nn.llr_shift);
      }
    }
    als_twin_nn_eval(&cfg->nn, x, est);
    st->clean1 = st->type == ALS_TWIN_SLIP2 || i == 0 ? 0.0 : st->y1 - est[0];
    st->clean2 = st->type == ALS_TWIN_SLIP1 ? 0.0 : st->y2 - est[1];
    copy.steps[i] = *st;
    copy.steps[i].y1 = st->clean1;
    copy.steps[i].y2 = st->clean2;
  }
  detect(cfg, &copy);
  for (i = 0; i < n; i++) {
    rd->steps[i].pass2_llr1 = copy.steps[i].llr1;
    rd->steps[i].pass2_llr2 = copy.steps[i].llr2;
  }
  free(copy.steps);
}

struct als_twin_read *als_twin_run(const struct als_twin_config *cfg, const double *x1, const double *x2, long n) {
  struct als_twin_read *rd = calloc(1, sizeof(*rd));
  struct front fe;
  long i;

  front_end(cfg, x1, x2, n, rd, &fe);

  /* steps pair y1[k-1] with y2[j] */
  rd->steps = malloc((size_t)(fe.count + 1) * sizeof(*rd->steps));
  rd->step_count = fe.count;
  for (i = 0; i < fe.count; i++) {
    const struct emission *e = &fe.list[i];
    struct als_twin_step *st = &rd->steps[i];
    st->type = e->type;
    st->k = e->k;
    st->j = e->type == ALS_TWIN_SLIP1 ? -1 : e->j;
    st->tau = e->tau;
    st->y1 = e->k + cfg->step_lag >= 1 && e->k + cfg->step_lag <= n ? rd->y1[e->k - 1 + cfg->step_lag] : 0.0;
    st->y2 = e->type == ALS_TWIN_SLIP1 || e->j + cfg->step_lag >= rd->t2_count ? 0.0 : rd->y2[e->j + cfg->step_lag];
    st->early1 = e->type != ALS_TWIN_SLIP2 && e->k + cfg->step_lag < n && rd->dec1[e->k + cfg->step_lag] > 0.0;
    st->early2 =
        e->type != ALS_TWIN_SLIP1 && e->j + cfg->step_lag < rd->t2_count && rd->dec2[e->j + cfg->step_lag] > 0.0;
    if (e->type == ALS_TWIN_SLIP1) rd->slips1++;
    if (e->type == ALS_TWIN_SLIP2) rd->slips2++;
  }
  free(fe.list);

  if (!cfg->loop_only) detect(cfg, rd);
  if (!cfg->loop_only && cfg->nn.loaded) second_pass(cfg, rd);
  return rd;
}

void als_twin_free(struct als_twin_read *rd) {
  if (!rd) return;
  free(rd->tau);
  free(rd->error);
  free(rd->y1);
  free(rd->y2);
  free(rd->dec1);
  free(rd->dec2);
  free(rd->steps);
  free(rd);
}

/* reads of the test channel */
#define EQ_DELAY 5
#define SHIFT_SEARCH 16

struct chan_read {
  struct als_twin_config cfg;
  struct als_twin_read *rd;
  void *chan;
  long start;
  long shift2;
  long map_first[2], map_bits[2];
  signed char *map[2][2];
  double *map_phase[2];
};

static long index1(const struct chan_read *r, const struct als_twin_step *st) {
  return r->start + st->k + r->cfg.step_lag - EQ_DELAY;
}

static long index2(const struct chan_read *r, const struct als_twin_step *st, long shift) {
  return st->j + r->cfg.step_lag - EQ_DELAY + shift;
}

/* track 2 has no sample-locked numbering, so its first bit is found by the fewest pass-1 errors */
static void align_track2(struct chan_read *r) {
  double phase = als_chan_get(r->chan, "t2_phase"), period = 1.0 - als_chan_get(r->chan, "t2_offset");
  long guess = (long)ceil(((double)r->start - phase) / period), best_errors = -1, shift, i;
  for (shift = guess - SHIFT_SEARCH; shift <= guess + SHIFT_SEARCH; shift++) {
    long e = 0;
    for (i = 0; i < r->rd->step_count && i < 20000; i++) {
      const struct als_twin_step *st = &r->rd->steps[i];
      if (st->type == ALS_TWIN_SLIP1 || st->k < 1000) continue;
      e += (st->llr2 > 0) != als_chan_bit(r->chan, 2, (int)index2(r, st, shift));
    }
    if (best_errors < 0 || e < best_errors) {
      best_errors = e;
      r->shift2 = shift;
    }
  }
}

static void *chan_run(void *chan, int start, int stop, const char *bank_path, const char *nn_path, int true_phase,
                      int windows) {
  struct chan_read *r = calloc(1, sizeof(*r));
  long n = stop - start, k;
  double *x1 = malloc((size_t)n * sizeof(double)), *x2 = malloc((size_t)n * sizeof(double));
  als_twin_default(&r->cfg);
  if (als_twin_load_bank(&r->cfg, bank_path) || (nn_path && nn_path[0] && als_twin_load_nn(&r->cfg, nn_path))) {
    fprintf(stderr, "als twin: cannot read %s or %s\n", bank_path, nn_path ? nn_path : "");
    free(x1);
    free(x2);
    free(r);
    return NULL;
  }
  r->cfg.step_lag = EQ_DELAY;
  r->cfg.windows = windows;
  r->chan = chan;
  r->start = start;
  if (true_phase) {
    r->cfg.true_phase = 1;
    r->cfg.tau0 = als_chan_true_tau(chan, start);
    r->cfg.word = als_chan_get(chan, "t2_offset");
  }
  for (k = 0; k < n; k++) {
    x1[k] = als_chan_sample(chan, 1, start + k);
    x2[k] = als_chan_sample(chan, 2, start + k);
  }
  r->rd = als_twin_run(&r->cfg, x1, x2, n);
  free(x1);
  free(x2);
  if (true_phase) {
    double phase = als_chan_get(chan, "t2_phase"), period = 1.0 - als_chan_get(chan, "t2_offset");
    r->shift2 = lround(((double)start - r->cfg.tau0 - phase) / period);
  } else {
    align_track2(r);
  }
  return r;
}

void *als_twin_chan_run(void *chan, int start, int stop, const char *bank_path, const char *nn_path) {
  return chan_run(chan, start, stop, bank_path, nn_path, 0, 0);
}

void *als_twin_chan_run_true(void *chan, int start, int stop, const char *bank_path, const char *nn_path) {
  return chan_run(chan, start, stop, bank_path, nn_path, 1, 0);
}

void *als_twin_chan_run_loop_windows(void *chan, int start, int stop, const char *bank_path, const char *nn_path) {
  return chan_run(chan, start, stop, bank_path, nn_path, 0, 1);
}

void *als_twin_chan_run_windows(void *chan, int start, int stop, const char *bank_path, const char *nn_path) {
  return chan_run(chan, start, stop, bank_path, nn_path, 1, 1);
}

int als_twin_chan_errors(void *handle, int track, int pass, int first_bit, int bits, int *errors) {
  const struct chan_read *r = handle;
  long i;
  int count = 0;
  *errors = 0;
  if (!r || (pass == 2 && !r->cfg.nn.loaded)) return -1;
  for (i = 0; i < r->rd->step_count; i++) {
    const struct als_twin_step *st = &r->rd->steps[i];
    long index;
    double llr;
    if (track == 1 && st->type == ALS_TWIN_SLIP2) continue;
    if (track == 2 && st->type == ALS_TWIN_SLIP1) continue;
    index = track == 1 ? index1(r, st) : index2(r, st, r->shift2);
    if (index < first_bit || index >= (long)first_bit + bits) continue;
    if (track == 1) llr = pass == 2 ? st->pass2_llr1 : st->llr1;
    else llr = pass == 2 ? st->pass2_llr2 : st->llr2;
    *errors += (llr > 0) != als_chan_bit(r->chan, track, (int)index);
    count++;
  }
  return count;
}

/* decisions of both passes and the phase of every written bit of a track that the read decides */
static void build_map(struct chan_read *r, int track) {
  long i, lo = -1, hi = -1;
  int t = track - 1;
  for (i = 0; i < r->rd->step_count; i++) {
    const struct als_twin_step *st = &r->rd->steps[i];
    long index;
    if (st->type == (track == 1 ? ALS_TWIN_SLIP2 : ALS_TWIN_SLIP1)) continue;
    index = track == 1 ? index1(r, st) : index2(r, st, r->shift2);
    if (lo < 0 || index < lo) lo = index;
    if (index > hi) hi = index;
  }
  r->map_first[t] = lo;
  r->map_bits[t] = lo < 0 ? 0 : hi - lo + 1;
  r->map[t][0] = malloc((size_t)r->map_bits[t] + 1);
  r->map[t][1] = malloc((size_t)r->map_bits[t] + 1);
  r->map_phase[t] = calloc((size_t)r->map_bits[t] + 1, sizeof(double));
  memset(r->map[t][0], -1, (size_t)r->map_bits[t] + 1);
  memset(r->map[t][1], -1, (size_t)r->map_bits[t] + 1);
  for (i = 0; i < r->rd->step_count; i++) {
    const struct als_twin_step *st = &r->rd->steps[i];
    long index;
    if (st->type == (track == 1 ? ALS_TWIN_SLIP2 : ALS_TWIN_SLIP1)) continue;
    index = (track == 1 ? index1(r, st) : index2(r, st, r->shift2)) - lo;
    r->map[t][0][index] = (track == 1 ? st->llr1 : st->llr2) > 0;
    r->map[t][1][index] = r->cfg.nn.loaded ? (track == 1 ? st->pass2_llr1 : st->pass2_llr2) > 0 : -1;
    r->map_phase[t][index] = st->tau - floor(st->tau);
  }
}

int als_twin_chan_bit(void *handle, int track, int pass, int index) {
  struct chan_read *r = handle;
  int t = track - 1;
  if (!r || track < 1 || track > 2 || pass < 1 || pass > 2) return -1;
  if (!r->map[t][0]) build_map(r, track);
  if (index < r->map_first[t] || index >= r->map_first[t] + r->map_bits[t]) return -1;
  return r->map[t][pass - 1][index - r->map_first[t]];
}

double als_twin_chan_bit_phase(void *handle, int track, int index) {
  struct chan_read *r = handle;
  int t = track - 1;
  if (als_twin_chan_bit(handle, track, 1, index) < 0) return -1.0;
  return r->map_phase[t][index - r->map_first[t]];
}

void als_twin_chan_free(void *handle) {
  struct chan_read *r = handle;
  int t;
  if (!r) return;
  for (t = 0; t < 2; t++) {
    free(r->map[t][0]);
    free(r->map[t][1]);
    free(r->map_phase[t]);
  }
  als_twin_free(r->rd);
  free(r);
}
