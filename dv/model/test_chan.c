#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "als_chan.h"

static int failures;

static void check(int ok, const char *what, double got, double want) {
  printf("%s %-44s got %12.6g want %12.6g\n", ok ? "pass" : "FAIL", what, got, want);
  if (!ok) failures++;
}

static double step(double pw50, double t) { return tanh(2.0 * acosh(sqrt(2.0)) * t / pw50); }

static double slope(double pw50, double t) {
  double a = 2.0 * acosh(sqrt(2.0)) / pw50;
  double s = 1.0 / cosh(a * t);
  return a * s * s;
}

/* one bit of width w centred at 0 */
static double pulse(double pw50, double w, double t) {
  return 0.5 * (step(pw50, t + 0.5 * w) - step(pw50, t - 0.5 * w));
}

static double direct_track(void *c, int track, double time) {
  double pw50 = als_chan_get(c, "pw50");
  double offset = als_chan_get(c, "t2_offset");
  double phase = als_chan_get(c, "t2_phase");
  double w = track == 2 ? 1.0 - offset : 1.0;
  int n = als_chan_bit_count(c, track);
  double sum = 0.0;
  int i;
  for (i = 0; i < n; i++) {
    double centre = track == 2 ? i * w + phase : i;
    sum += (als_chan_bit(c, track, i) ? 1.0 : -1.0) * pulse(pw50, w, time - centre);
  }
  return sum;
}

static void write_random(void *c, int track, int n, int seed) {
  als_chan_write_sector(c, track, 64, 0x1ACFFC1Du, n, seed);
}

/* noiseless samples against direct summation of bit pulses */
static void test_noiseless(void) {
  void *c = als_chan_create(11);
  double worst = 0.0;
  int mismatch = 0;
  long k;
  als_chan_set(c, "noiseless", 1);
  als_chan_set(c, "t2_offset", 4e-4);
  als_chan_set(c, "t2_phase", 0.37);
  write_random(c, 1, 3000, 5);
  write_random(c, 2, 3000, 6);
  for (k = -20; k < 3200; k++) {
    double x = als_chan_get(c, "xtalk");
    double gain = als_chan_get(c, "gain");
    double r1 = gain * (direct_track(c, 1, k) + x * direct_track(c, 2, k));
    double r2 = gain * (direct_track(c, 2, k) + x * direct_track(c, 1, k));
    double e1 = fabs(als_chan_clean(c, 1, k) - r1);
    double e2 = fabs(als_chan_clean(c, 2, k) - r2);
    double q1 = floor(r1 + 0.5);
    if (e1 > worst) worst = e1;
    if (e2 > worst) worst = e2;
    q1 = q1 > 63 ? 63 : q1 < -64 ? -64 : q1;
    if (als_chan_sample(c, 1, k) != (int)q1) mismatch++;
  }
  check(worst < 1e-6, "noiseless vs direct sum, max abs error", worst, 0.0);
  check(mismatch == 0, "noiseless 7-bit samples, mismatches", mismatch, 0);
  als_chan_free(c);
}

/* crosstalk of track 2 into reader 1 set apart from that of track 1 into reader 2 */
static void test_reader1_crosstalk(void) {
  void *c = als_chan_create(12);
  double worst = 0.0;
  long k;
  als_chan_set(c, "noiseless", 1);
  als_chan_set(c, "pw50", 1.05);
  als_chan_set(c, "t2_phase", 0.61);
  als_chan_set(c, "xtalk", 0.25);
  als_chan_set(c, "xtalk_reader1", 0.05);
  write_random(c, 1, 2000, 7);
  write_random(c, 2, 2000, 8);
  for (k = 0; k < 2100; k++) {
    double gain = als_chan_get(c, "gain");
    double r1 = gain * (direct_track(c, 1, k) + 0.05 * direct_track(c, 2, k));
    double r2 = gain * (direct_track(c, 2, k) + 0.25 * direct_track(c, 1, k));
    double e1 = fabs(als_chan_clean(c, 1, k) - r1);
    double e2 = fabs(als_chan_clean(c, 2, k) - r2);
    if (e1 > worst) worst = e1;
    if (e2 > worst) worst = e2;
  }
  check(worst < 1e-6, "reader-1 crosstalk apart, max abs error", worst, 0.0);
  als_chan_free(c);
}

/* white electronic noise at the set snr */
static void test_electronic(void) {
  void *c = als_chan_create(21);
  const long n = 200000;
  double gain, want, sum = 0, sum2 = 0, lag = 0, prev = 0;
  long k;
  als_chan_set(c, "jitter", 0);
  als_chan_set(c, "snr_db", 20);
  write_random(c, 1, n + 200, 1);
  write_random(c, 2, n + 200, 2);
  gain = als_chan_get(c, "gain");
  for (k = 0; k < n; k++) {
    double e = als_chan_analog(c, 1, k) - als_chan_clean(c, 1, k);
    sum += e;
    sum2 += e * e;
    if (k) lag += e * prev;
    prev = e;
  }
  want = gain * 0.1;
  check(fabs(sum / n) < 4.0 * want / sqrt((double)n), "electronic noise mean", sum / n, 0.0);
  check(fabs(sqrt(sum2 / n) / want - 1.0) < 0.01, "electronic noise rms", sqrt(sum2 / n), want);
  check(fabs(lag / sum2) < 0.01, "electronic noise lag-1 correlation", lag / sum2, 0.0);
  als_chan_free(c);
}

/* first-order prediction of the jitter noise power of a track-1 sample */
static double jitter_power(void *c, long k, double jitter, double weight) {
  double pw50 = als_chan_get(c, "pw50");
  int n = als_chan_bit_count(c, 1);
  double sum = 0.0;
  long i;
  for (i = k - 40; i <= k + 40; i++) {
    int here, before, after;
    double sigma2;
    if (i < 1 || i >= n) continue;
    here = als_chan_bit(c, 1, (int)i) != als_chan_bit(c, 1, (int)i - 1);
    if (!here) continue;
    before = i >= 2 && als_chan_bit(c, 1, (int)i - 1) != als_chan_bit(c, 1, (int)i - 2);
    after = i + 1 < n && als_chan_bit(c, 1, (int)i + 1) != als_chan_bit(c, 1, (int)i);
    sigma2 = jitter * jitter * (1.0 + weight * (before + after));
    sum += sigma2 * pow(slope(pw50, k - (i - 0.5)), 2);
  }
  return sum;
}

static void jitter_case(const char *what, int pattern, int run) {
  void *c = als_chan_create(31);
  const double jitter = 0.02;
  const long n = 120000;
  double measured = 0, predicted = 0, gain;
  long k;
  int i;
  als_chan_set(c, "jitter", jitter);
  als_chan_set(c, "ar", 0);
  als_chan_set(c, "snr_db", 400);
  als_chan_set(c, "xtalk", 0);
  if (run)
    for (i = 0; i < n + 200; i++) als_chan_write_bit(c, 1, (i / run) & 1);
  else
    als_chan_write_sector(c, 1, 0, 0, n + 200, pattern);
  als_chan_write_sector(c, 2, 0, 0, n + 200, ALS_CHAN_ALL_ONES);
  gain = als_chan_get(c, "gain");
  for (k = 100; k < n; k++) {
    double e = (als_chan_analog(c, 1, k) - als_chan_clean(c, 1, k)) / gain;
    measured += e * e;
    predicted += jitter_power(c, k, jitter, 0.5);
  }
  check(fabs(measured / predicted - 1.0) < 0.03, what, measured / (n - 100), predicted / (n - 100));
  als_chan_free(c);
}

/* media noise colouring against the measured autocovariance of the uncoloured jitter noise */
static void test_ar(void) {
  const double ar = 0.6;
  const long n = 100000;
  const int lags = 60;
  void *white = als_chan_create(41);
  void *coloured = als_chan_create(41);
  double *rj = calloc((size_t)(2 * lags + 2), sizeof(double));
  double *j = malloc((size_t)n * sizeof(double));
  double m0 = 0, m1 = 0, p0 = 0, p1 = 0;
  long k;
  int a, b, l;
  als_chan_set(white, "ar", 0);
  als_chan_set(coloured, "ar", ar);
  als_chan_set(white, "snr_db", 400);
  als_chan_set(coloured, "snr_db", 400);
  als_chan_set(white, "xtalk", 0);
  als_chan_set(coloured, "xtalk", 0);
  als_chan_write_sector(white, 1, 0, 0, n + 200, 9);
  als_chan_write_sector(coloured, 1, 0, 0, n + 200, 9);
  als_chan_write_sector(white, 2, 0, 0, n + 200, ALS_CHAN_ALL_ONES);
  als_chan_write_sector(coloured, 2, 0, 0, n + 200, ALS_CHAN_ALL_ONES);
  for (k = 0; k < n; k++) j[k] = als_chan_analog(white, 1, k) - als_chan_clean(white, 1, k);
  for (l = 0; l <= 2 * lags + 1; l++) {
    double s = 0;
    for (k = 0; k + l < n; k++) s += j[k] * j[k + l];
    rj[l] = s / (double)(n - l);
  }
  for (a = 0; a < lags; a++)
    for (b = 0; b < lags; b++) {
      double w = (1.0 - ar * ar) * pow(ar, a + b);
      p0 += w * rj[abs(a - b)];
      p1 += w * rj[abs(1 + a - b)];
    }
  {
    double prev = 0;
    for (k = 0; k < n; k++) {
      double m = als_chan_analog(coloured, 1, k) - als_chan_clean(coloured, 1, k);
      if (k >= 200) {
        m0 += m * m;
        m1 += m * prev;
      }
      prev = m;
    }
    m0 /= (double)(n - 200);
    m1 /= (double)(n - 200);
  }
  check(fabs(m0 / p0 - 1.0) < 0.03, "media noise power with ar 0.6", m0, p0);
  check(fabs(m1 / m0 - p1 / p0) < 0.02, "media noise lag-1 correlation with ar 0.6", m1 / m0, p1 / p0);
  free(j);
  free(rj);
  als_chan_free(white);
  als_chan_free(coloured);
}

static void test_misc(void) {
  void *a = als_chan_create(7);
  void *b = als_chan_create(7);
  void *d = als_chan_create(8);
  int same = 1, differ = 0, clipped = 0, in_range = 1, tau_ok = 1;
  long k;
  write_random(a, 1, 4000, ALS_CHAN_RANDOM);
  write_random(b, 1, 4000, ALS_CHAN_RANDOM);
  write_random(d, 1, 4000, ALS_CHAN_RANDOM);
  write_random(a, 2, 4000, 3);
  write_random(b, 2, 4000, 3);
  write_random(d, 2, 4000, 3);
  for (k = 0; k < 4000; k++) {
    if (als_chan_sample(a, 1, k) != als_chan_sample(b, 1, k)) same = 0;
    if (als_chan_sample(a, 2, k) != als_chan_sample(b, 2, k)) same = 0;
    if (als_chan_sample(a, 1, k) != als_chan_sample(d, 1, k)) differ = 1;
  }
  check(same, "same seed gives the same samples", same, 1);
  check(differ, "another seed gives other samples", differ, 1);

  als_chan_set(a, "gain", 200);
  for (k = 0; k < 4000; k++) {
    int s = als_chan_sample(a, 1, k);
    if (s < -64 || s > 63) in_range = 0;
    if (s == -64 || s == 63) clipped++;
  }
  check(in_range && clipped > 1000, "saturation to -64..63, clipped count", clipped, 1000);

  als_chan_set(a, "t2_offset", -5e-4);
  als_chan_set(a, "t2_phase", 0.8);
  for (k = 0; k < 100000; k += 37) {
    double tau = als_chan_true_tau(a, k);
    double j = (k - tau - 0.8) / (1.0 + 5e-4);
    if (tau < 0 || tau >= 1.0 + 5e-4 || fabs(j - floor(j + 0.5)) > 1e-9) tau_ok = 0;
  }
  check(tau_ok, "true tau within one period, at a bit centre", tau_ok, 1);
  als_chan_free(a);
  als_chan_free(b);
  als_chan_free(d);
}

int main(void) {
  test_noiseless();
  test_reader1_crosstalk();
  test_electronic();
  jitter_case("jitter noise power, random data", 13, 0);
  jitter_case("jitter noise power, all transitions", ALS_CHAN_ALL_TRANSITION, 0);
  jitter_case("jitter noise power, runs of 16", 0, 16);
  test_ar();
  test_misc();
  printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
