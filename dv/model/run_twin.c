#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "als_chan.h"
#include "als_model.h"
#include "als_model_int.h"
#include "als_twin.h"

#define EQ_DELAY 5
#define PREAMBLE 512
#define SYNC_MARK 0x1ACFFC1Du
#define LOCK_LIMIT 0.1
#define LOCK_TARGET 400
#define RMS_TARGET 0.04
#define SEEDS 20
#define FRESH_SEEDS 10

struct capture {
  void *chan;
  long n;
  double *x1, *x2;
};

static double phase_of(int seed) {
  unsigned long long z = (unsigned long long)seed * 0x9e3779b97f4a7c15ULL + 12345;
  z = (z ^ (z >> 29)) * 0xbf58476d1ce4e5b9ULL;
  z ^= z >> 32;
  return (double)(z % 1000000ULL) / 1e6;
}

static void capture_read(struct capture *cap, int seed, double offset, double snr_db, long data_bits) {
  long k;
  cap->chan = als_chan_create(seed);
  als_chan_set(cap->chan, "t2_offset", offset);
  als_chan_set(cap->chan, "t2_phase", phase_of(seed));
  if (snr_db > 0) als_chan_set(cap->chan, "snr_db", snr_db);
  als_chan_write_sector(cap->chan, 1, PREAMBLE, SYNC_MARK, (int)data_bits + 64, 1000 + seed);
  als_chan_write_sector(cap->chan, 2, PREAMBLE, SYNC_MARK, (int)data_bits + 64, 2000 + seed);
  cap->n = PREAMBLE + 32 + data_bits;
  cap->x1 = malloc((size_t)cap->n * sizeof(double));
  cap->x2 = malloc((size_t)cap->n * sizeof(double));
  for (k = 0; k < cap->n; k++) {
    cap->x1[k] = als_chan_sample(cap->chan, 1, k);
    cap->x2[k] = als_chan_sample(cap->chan, 2, k);
  }
}

static void release(struct capture *cap) {
  als_chan_free(cap->chan);
  free(cap->x1);
  free(cap->x2);
}

static double wrap(double v) { return v - floor(v + 0.5); }

struct loop_figures {
  long lock;
  double rms, mean;
};

static struct loop_figures measure(const struct als_twin_config *cfg, struct capture *cap) {
  struct als_twin_read *rd = als_twin_run(cfg, cap->x1, cap->x2, cap->n);
  struct loop_figures out = {0, 0, 0};
  long k, steady = PREAMBLE + 1000, count = 0;
  for (k = cap->n - 1; k >= 0; k--) {
    double e = wrap(rd->tau[k] - als_chan_true_tau(cap->chan, k));
    if (fabs(e) > LOCK_LIMIT) {
      out.lock = k + 1;
      break;
    }
  }
  for (k = steady; k < cap->n; k++) {
    double e = wrap(rd->tau[k] - als_chan_true_tau(cap->chan, k));
    out.rms += e * e;
    out.mean += e;
    count++;
  }
  out.rms = sqrt(out.rms / count);
  out.mean /= count;
  als_twin_free(rd);
  return out;
}

static const double offsets[3] = {5e-4, -5e-4, 2e-4};

/* returns the number of (offset, seed) runs that miss a target */
static int loop_table(const struct als_twin_config *cfg, struct capture caps[3][SEEDS], int seeds, int first_seed) {
  int o, s, misses = 0;
  for (o = 0; o < 3; o++) {
    double worst_rms = 0;
    long worst_lock = 0;
    for (s = 0; s < seeds; s++) {
      struct loop_figures f = measure(cfg, &caps[o][s]);
      int ok = f.lock <= LOCK_TARGET && f.rms <= RMS_TARGET;
      if (!ok) misses++;
      if (f.rms > worst_rms) worst_rms = f.rms;
      if (f.lock > worst_lock) worst_lock = f.lock;
      printf("  offset %+.0e seed %2d phase %.3f  lock %5ld bits  rms %.4f  mean %+.4f  %s\n", offsets[o],
             first_seed + s, phase_of(first_seed + s), f.lock, f.rms, f.mean, ok ? "ok" : "MISS");
    }
    printf("  offset %+.0e worst lock %ld bits, worst rms %.4f bit\n", offsets[o], worst_lock, worst_rms);
  }
  return misses;
}

struct gain_set {
  int acq_kp, acq_ki, trk_kp, trk_ki, acq_len;
};

static void apply(struct als_twin_config *cfg, const struct gain_set *g) {
  cfg->acq_kp = g->acq_kp;
  cfg->acq_ki = g->acq_ki;
  cfg->trk_kp = g->trk_kp;
  cfg->trk_ki = g->trk_ki;
  cfg->acq_len = g->acq_len;
}

/* worst figures over all runs, misses first */
static double score(const struct als_twin_config *cfg, struct capture caps[3][SEEDS], int *misses) {
  int o, s;
  long worst_lock = 0;
  double worst_rms = 0;
  *misses = 0;
  for (o = 0; o < 3; o++)
    for (s = 0; s < SEEDS; s++) {
      struct loop_figures f = measure(cfg, &caps[o][s]);
      if (f.lock > LOCK_TARGET || f.rms > RMS_TARGET) ++*misses;
      if (f.lock > worst_lock) worst_lock = f.lock;
      if (f.rms > worst_rms) worst_rms = f.rms;
    }
  return *misses * 1e6 + worst_lock + 1000.0 * worst_rms;
}

static void search(struct als_twin_config *cfg, struct capture caps[3][SEEDS], int full) {
  static const int lengths[5] = {50, 75, 100, 150, 200};
  int acq_low = full ? 10 : 11, acq_high = full ? 14 : 11;
  struct gain_set g, best = {0, 0, 0, 0, 0};
  double best_score = 1e30;
  int best_misses = 0, misses, l;
  for (l = full ? 0 : 4; l < (full ? 4 : 5); l++)
    for (g.acq_kp = acq_low; g.acq_kp <= acq_high; g.acq_kp++)
      for (g.acq_ki = acq_low - 6; g.acq_ki <= acq_high - 6; g.acq_ki++)
        for (g.trk_kp = 8; g.trk_kp <= 12; g.trk_kp++)
          for (g.trk_ki = 1; g.trk_ki <= 5; g.trk_ki++) {
            double v;
            g.acq_len = lengths[l];
            apply(cfg, &g);
            v = score(cfg, caps, &misses);
            if (v < best_score) {
              best_score = v;
              best = g;
              best_misses = misses;
            }
          }
  apply(cfg, &best);
  printf("best gain set: ACQ_KP %d ACQ_KI %d TRK_KP %d TRK_KI %d ACQ_LEN %d, %d of %d runs miss\n", best.acq_kp,
         best.acq_ki, best.trk_kp, best.trk_ki, best.acq_len, best_misses, 3 * SEEDS);
  fflush(stdout);
}

static int run_loop(struct als_twin_config *cfg) {
  static struct capture caps[3][SEEDS], fresh[3][SEEDS];
  const int all = 3 * SEEDS;
  struct als_twin_config base = *cfg;
  int o, s, ted, misses, result = 0;
  for (o = 0; o < 3; o++)
    for (s = 0; s < SEEDS; s++) capture_read(&caps[o][s], s + 1, offsets[o], 0, 5000);

  cfg->loop_only = 1;
  for (ted = 0; ted < 2; ted++) {
    *cfg = base;
    cfg->loop_only = 1;
    cfg->ted_target = ted;
    printf("tracking detector %s, register default gains\n",
           ted ? "with target-weighted decisions" : "as specified (decisions +-1)");
    misses = loop_table(cfg, caps, SEEDS, 1);
    printf("  %d of %d runs miss lock <= %d bits or rms <= %.2f bit\n", misses, all, LOCK_TARGET, RMS_TARGET);
    if (!misses) continue;

    search(cfg, caps, ted);
    misses = loop_table(cfg, caps, SEEDS, 1);
    printf("  %d of %d runs miss lock <= %d bits or rms <= %.2f bit\n", misses, all, LOCK_TARGET, RMS_TARGET);
    if (misses) {
      result = 1;
      continue;
    }

    /* the search saw its own seeds, so check the chosen set on fresh ones */
    for (o = 0; o < 3; o++)
      for (s = 0; s < FRESH_SEEDS; s++) capture_read(&fresh[o][s], SEEDS + s + 1, offsets[o], 0, 5000);
    printf("chosen set on seeds %d to %d\n", SEEDS + 1, SEEDS + FRESH_SEEDS);
    misses = loop_table(cfg, fresh, FRESH_SEEDS, SEEDS + 1);
    printf("  %d of %d runs miss lock <= %d bits or rms <= %.2f bit\n", misses, 3 * FRESH_SEEDS, LOCK_TARGET,
           RMS_TARGET);
    if (misses) result = 1;
    for (o = 0; o < 3; o++)
      for (s = 0; s < FRESH_SEEDS; s++) release(&fresh[o][s]);
  }

  *cfg = base;
  for (o = 0; o < 3; o++)
    for (s = 0; s < SEEDS; s++) release(&caps[o][s]);
  return result;
}

/* bit errors of one read in the data field, track 2 aligned by search */
static void count_errors(const struct als_twin_config *cfg, struct capture *cap, long errors[2], long bits[2]) {
  struct als_twin_read *rd = als_twin_run(cfg, cap->x1, cap->x2, cap->n);
  long first = PREAMBLE + 32 + 200, last = cap->n - 100, best_errors = -1, i;
  int shift, best = 0;
  for (shift = -12; shift <= 12; shift++) {
    long e = 0;
    for (i = 0; i < rd->step_count; i++) {
      const struct als_twin_step *st = &rd->steps[i];
      long index = st->j + cfg->step_lag - EQ_DELAY + shift;
      if (st->type == ALS_TWIN_SLIP1 || st->k < first || st->k >= last) continue;
      e += (st->llr2 > 0) != als_chan_bit(cap->chan, 2, (int)index);
    }
    if (best_errors < 0 || e < best_errors) {
      best_errors = e;
      best = shift;
    }
  }
  for (i = 0; i < rd->step_count; i++) {
    const struct als_twin_step *st = &rd->steps[i];
    if (st->k < first || st->k >= last) continue;
    if (st->type != ALS_TWIN_SLIP2) {
      errors[0] += (st->llr1 > 0) != als_chan_bit(cap->chan, 1, (int)(st->k + cfg->step_lag - EQ_DELAY));
      bits[0]++;
    }
    if (st->type != ALS_TWIN_SLIP1) {
      errors[1] += (st->llr2 > 0) != als_chan_bit(cap->chan, 2, (int)(st->j + cfg->step_lag - EQ_DELAY + best));
      bits[1]++;
    }
  }
  als_twin_free(rd);
}

static int run_ber(struct als_twin_config *cfg, int argc, char **argv) {
  int a, s, lag, result = 0;
  for (a = 0; a < argc; a++) {
    int noiseless = !strcmp(argv[a], "noiseless");
    double snr = noiseless ? 0 : atof(argv[a]);
    for (lag = 0; lag <= EQ_DELAY; lag += EQ_DELAY) {
      long errors[2] = {0, 0}, bits[2] = {0, 0};
      cfg->step_lag = lag;
      for (s = 0; s < 5; s++) {
        struct capture cap;
        capture_read(&cap, 100 + s, s & 1 ? -5e-4 : 5e-4, snr, 40000);
        if (noiseless) {
          long k;
          als_chan_set(cap.chan, "noiseless", 1);
          for (k = 0; k < cap.n; k++) {
            cap.x1[k] = als_chan_sample(cap.chan, 1, k);
            cap.x2[k] = als_chan_sample(cap.chan, 2, k);
          }
        }
        count_errors(cfg, &cap, errors, bits);
        release(&cap);
      }
      if (noiseless && (errors[0] || errors[1])) result = 1;
      printf("%s%s step lag %d: track 1 %ld errors in %ld bits (%.2e), track 2 %ld in %ld (%.2e)\n",
             noiseless ? "noiseless" : "snr ", noiseless ? "" : argv[a], lag, errors[0], bits[0],
             (double)errors[0] / bits[0], errors[1], bits[1], (double)errors[1] / bits[1]);
    }
  }
  cfg->step_lag = 0;
  return result;
}

/* media-noise reads: full sectors back to back, read from the first preamble into the next one */
#define SECTOR_BITS 36864
#define HEADER_BITS (PREAMBLE + 32)
#define READ_LEAD 8

/* sync marks are accepted with up to five wrong early decisions, because on this channel the early
   decisions miss a mark with one in some sectors; the preamble stays 11 bits away from the mark */
#define MEDIA_FRAME 0x52800040u

struct media_read {
  void *chan;
  int sectors;
  long start, stop;
};

static long media_sector_start(int sector) { return (long)sector * (HEADER_BITS + SECTOR_BITS); }

static void media_read_open(struct media_read *rd, int seed, double snr_db, int sectors) {
  int s, t;
  rd->chan = als_chan_create(seed);
  als_twin_media_channel(rd->chan, snr_db);
  for (s = 0; s <= sectors; s++)
    for (t = 1; t <= 2; t++) als_chan_write_sector(rd->chan, t, PREAMBLE, SYNC_MARK, SECTOR_BITS, ALS_CHAN_RANDOM);
  rd->sectors = sectors;
  rd->start = READ_LEAD;
  rd->stop = (media_sector_start(sectors) + 128) & ~1L;
}

/* WARM_PEN written into DET of the bit-exact model, the register's default when negative */
static int warm_pen = -1;

/* loop integrator of the bit-exact model after each intake cycle, when set, in 2^-32 bit per bit */
#define INTEGRATOR_UNIT 4294967296.0
static int64_t *integrator_trace;
static long integrator_cycles;

/* LOOP, GEAR and TONE words of the loop-freq and loop-lock reads, given as loop=<word>, gear=<word> and
   tone=<word>; the reset values otherwise */
static unsigned loop_word = ALS_LOOP_RESET;
static unsigned loop_gear = ALS_GEAR_RESET;
static unsigned loop_tone = ALS_TONE_RESET;

static int gear_argument(const char *arg) {
  if (!strncmp(arg, "loop=", 5)) {
    loop_word = (unsigned)strtoul(arg + 5, NULL, 0);
    return 1;
  }
  if (!strncmp(arg, "tone=", 5)) {
    loop_tone = (unsigned)strtoul(arg + 5, NULL, 0);
    return 1;
  }
  if (strncmp(arg, "gear=", 5)) return 0;
  loop_gear = (unsigned)strtoul(arg + 5, NULL, 0);
  return 1;
}

/* register pairs of a bank file written into bank 1, -1 when the file cannot be opened */
static int load_bank_file(void *m, const char *path) {
  char line[256];
  unsigned offset, value;
  FILE *f = fopen(path, "r");
  if (!f) return -1;
  while (fgets(line, sizeof line, f))
    if (line[0] != '#' && sscanf(line, "%x %x", &offset, &value) == 2) {
      als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
      als_mdl_apb_write(m, 0x2000 + (int)offset, value);
    }
  fclose(f);
  return 0;
}

/* GEAR, and LOOP and TONE where the run sets them, then eight idle cycles */
static void write_loop_registers(void *m) {
  long c;
  als_mdl_apb_write(m, 0x0034, loop_gear);
  if (loop_word != ALS_LOOP_RESET) {
    als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
    als_mdl_apb_write(m, 0x0024, loop_word);
  }
  if (loop_tone != ALS_TONE_RESET) {
    als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
    als_mdl_apb_write(m, 0x0038, loop_tone);
  }
  for (c = 0; c < 8; c++) als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
}

/* the bit-exact model over one read, bank file written into bank 1 and swapped in */
static void *model_read(struct media_read *rd, const char *bank_path, const char *nn_path, unsigned frame) {
  void *m = als_mdl_create();
  const char *paths[2] = {bank_path, nn_path};
  long c, cycles = rd->stop / 2 + 400;
  int p;
  for (p = 0; p < 2; p++)
    if (paths[p] && paths[p][0]) load_bank_file(m, paths[p]);
  als_mdl_apb_write(m, 0x0004, 4);
  als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
  if (frame) als_mdl_apb_write(m, 0x0014, frame);
  als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
  if (warm_pen >= 0) als_mdl_apb_write(m, 0x0020, 0x408u | (unsigned)warm_pen << ALS_DET_WARM_PEN_LSB);
  write_loop_registers(m);
  for (c = 0; c < cycles; c++) {
    long k = 2 * c;
    int gate = k >= rd->start && k < rd->stop;
    als_mdl_cycle(m, 1, als_chan_sample(rd->chan, 1, k), als_chan_sample(rd->chan, 1, k + 1),
                  als_chan_sample(rd->chan, 2, k), als_chan_sample(rd->chan, 2, k + 1), gate);
    if (integrator_trace && c < integrator_cycles) integrator_trace[c] = ((als_model_t *)m)->itr.loop.integ;
  }
  als_mdl_flush(m);
  return m;
}

/* per step of pass 1: type, first, last real, bank, y1, y2, llr1, llr2, the expected values times 32 of the
   written bits, whether each is known, and the written bits (-1 where not known) */
#define DUMP_FIELDS 14

static int rec_sample(unsigned lo, unsigned hi, int which) {
  int v = which == 1 ? (int)(((lo >> 31) | (hi << 1)) & 255u) : (int)((hi >> 7) & 255u);
  return v >= 128 ? v - 256 : v;
}

static long dump_read(FILE *out, struct media_read *rd, void *m, long *mismatches) {
  long cur[2] = {-1, -1}, pos[2] = {0, 0}, steps = 0;
  int sector[2] = {-1, -1};
  int lo, hi, llr1, llr2;
  while (als_mdl_step1_pop(m, &lo, &hi, &llr1, &llr2)) {
    unsigned ulo = (unsigned)lo, uhi = (unsigned)hi;
    int type = (int)(ulo & 3u), t;
    int adv[2] = {type == ALS_ST_NORMAL || type == ALS_ST_SLIP1, type == ALS_ST_NORMAL || type == ALS_ST_SLIP2};
    long next[2];
    int32_t rec[DUMP_FIELDS];
    memset(rec, 0, sizeof rec);
    if (ulo >> SR_SOR & 1) cur[0] = cur[1] = -1;

    /* written-bit index of each advanced track, from the data flags or by counting on */
    for (t = 0; t < 2; t++) {
      int flags = (int)(ulo >> (t ? SR_DAT2 : SR_DAT1)) & 7;
      next[t] = cur[t];
      if (!adv[t]) continue;
      if (flags & 1) {
        if (flags & 2) {
          sector[t]++;
          pos[t] = 0;
        }
        next[t] = media_sector_start(sector[t]) + HEADER_BITS + pos[t]++;
        if (cur[t] >= 0 && next[t] != cur[t] + 1) ++*mismatches;
      } else if (cur[t] >= 0) {
        next[t] = cur[t] + 1;
      }
    }
    rec[0] = type;
    rec[1] = (int)(ulo >> SR_SOR & 1);
    rec[2] = (int)(ulo >> SR_EOR & 1);
    rec[3] = (int)(ulo >> SR_BANK & 1);
    rec[4] = rec_sample(ulo, uhi, 1);
    rec[5] = rec_sample(ulo, uhi, 2);
    rec[6] = llr1;
    rec[7] = llr2;
    rec[12] = rec[13] = -1;
    if (type != ALS_ST_PAD && cur[0] >= 2 && cur[1] >= 2) {
      void *c = rd->chan;
      int state = als_chan_bit(c, 1, (int)cur[0]) << 3 | als_chan_bit(c, 1, (int)cur[0] - 1) << 2 |
                  als_chan_bit(c, 2, (int)cur[1]) << 1 | als_chan_bit(c, 2, (int)cur[1] - 1);
      int a = adv[0] ? als_chan_bit(c, 1, (int)next[0]) : 0, b = adv[1] ? als_chan_bit(c, 2, (int)next[1]) : 0;
      int bin = (int)(ulo >> 2 & 15u);
      int err, e1, e2;
      uint32_t own = als_mdl_apb_read(m, 0x1100 + 0x1000 * rec[3], &err);
      uint32_t cross = als_mdl_apb_read(m, 0x1104 + 0x1000 * rec[3], &err);
      als_det_expected_x32(own, cross, type, bin, state, a, b, &e1, &e2);
      rec[8] = e1;
      rec[9] = e2;
      rec[10] = adv[0];
      rec[11] = adv[1];
      if (adv[0]) rec[12] = a;
      if (adv[1]) rec[13] = b;
    }
    cur[0] = next[0];
    cur[1] = next[1];
    fwrite(rec, sizeof rec, 1, out);
    steps++;
  }
  return steps;
}

static void runs_read_open(struct media_read *rd, int seed, int runs_track, double offset);

static int run_dump(int argc, char **argv) {
  static const double snrs[3] = {26, 28, 30};
  FILE *out;
  int a, i;
  if (argc < 3) return 2;
  out = fopen(argv[1], "wb");
  if (!out) {
    fprintf(stderr, "cannot write %s\n", argv[1]);
    return 2;
  }
  for (a = 2; a < argc; a++) {
    int seed = 0, runs_track = 0, fields;
    double offset = 0;
    fields = sscanf(argv[a], "%d:%d:%lf", &seed, &runs_track, &offset);
    for (i = 0; i < (fields == 1 ? 3 : 1); i++) {
      struct media_read rd;
      long mismatches = 0, steps;
      void *m;

      /* seed alone: random data at each snr; seed:runs-track:offset: the zero-noise read of twin-alltrans
         from the seed's own track-2 phase */
      if (fields == 1) {
        media_read_open(&rd, seed, snrs[i], 2);
      } else if (fields == 3 && runs_track >= 0 && runs_track <= 2) {
        runs_read_open(&rd, seed, runs_track, offset);
        als_chan_set(rd.chan, "t2_phase", phase_of(seed));
      } else {
        return 2;
      }
      m = model_read(&rd, argv[0], NULL, fields == 1 ? MEDIA_FRAME : 0);
      steps = dump_read(out, &rd, m, &mismatches);
      if (fields == 1)
        printf("seed %d snr %.0f: %ld steps, %ld data-flag mismatches\n", seed, snrs[i], steps, mismatches);
      else
        printf("read %s: %ld steps, %ld data-flag mismatches\n", argv[a], steps, mismatches);
      fflush(stdout);
      als_mdl_free(m);
      als_chan_free(rd.chan);

      /* a 1010 track can lose its bit in pass 1, which the trainer finds from the decisions */
      if (mismatches && fields == 1) return 1;
    }
  }
  fclose(out);
  return 0;
}

/* decision errors of the bit-exact model's steps on the data bits, pass 1 or 2 */
static void model_errors(struct media_read *rd, void *m, int pass, long errors[2], long bits[2]) {
  int sector[2] = {-1, -1}, lo, hi, llr[2], t;
  long pos[2] = {0, 0};
  while (pass == 1 ? als_mdl_step1_pop(m, &lo, &hi, &llr[0], &llr[1]) : als_mdl_step_pop(m, &lo, &hi, &llr[0], &llr[1])) {
    unsigned ulo = (unsigned)lo;
    int type = (int)(ulo & 3u);
    for (t = 0; t < 2; t++) {
      int flags = (int)(ulo >> (t ? SR_DAT2 : SR_DAT1)) & 7;
      long index;
      if (type == ALS_ST_PAD || type == (t ? ALS_ST_SLIP1 : ALS_ST_SLIP2) || !(flags & 1)) continue;
      if (flags & 2) {
        sector[t]++;
        pos[t] = 0;
      }
      index = media_sector_start(sector[t]) + HEADER_BITS + pos[t]++;
      errors[t] += (llr[t] > 0) != als_chan_bit(rd->chan, t + 1, (int)index);
      bits[t]++;
    }
  }
}

/* pass-1 and pass-2 errors of the twin over the data fields of media-noise reads */
static int run_media_ber(int argc, char **argv, const char *nn_bank) {
  const char *bank = argv[0], *nn = argv[1];
  int sectors = atoi(argv[2]), i, s, t, pass;
  if (sectors < 1) return 2;
  for (i = 3; i < argc; i++) {
    int seed = 0;
    double snr = 0;
    long errors[2][2] = {{0, 0}, {0, 0}}, bits[2] = {0, 0};
    struct media_read rd;
    void *h;
    if (sscanf(argv[i], "%d:%lf", &seed, &snr) != 2) return 2;
    media_read_open(&rd, seed, snr, sectors);
    h = als_twin_chan_run(rd.chan, (int)rd.start, (int)rd.stop, bank, nn);
    if (!h) return 2;
    for (s = 0; s < sectors; s++)
      for (t = 0; t < 2; t++)
        for (pass = 0; pass < 2; pass++) {
          int e = 0;
          int n = als_twin_chan_errors(h, t + 1, pass + 1, (int)(media_sector_start(s) + HEADER_BITS), SECTOR_BITS, &e);
          if (n < 0) return 2;
          errors[t][pass] += e;
          if (pass == 0) bits[t] += n;
        }
    als_twin_chan_free(h);
    for (t = 0; t < 2; t++)
      printf("twin      seed %d snr %.0f track %d: %ld bits, pass 1 %ld errors (%.3e), pass 2 %ld errors (%.3e), "
             "ratio %.3f\n",
             seed, snr, t + 1, bits[t], errors[t][0], (double)errors[t][0] / bits[t], errors[t][1],
             (double)errors[t][1] / bits[t], errors[t][0] ? (double)errors[t][1] / errors[t][0] : 0.0);
    if (nn_bank) {
      long windowed[2][2] = {{0, 0}, {0, 0}};

      /* the twin in the manual's windows, with the warm-ups of the fixed-point pass */
      h = als_twin_chan_run_loop_windows(rd.chan, (int)rd.start, (int)rd.stop, bank, nn);
      if (!h) return 2;
      for (s = 0; s < sectors; s++)
        for (t = 0; t < 2; t++)
          for (pass = 0; pass < 2; pass++) {
            int e = 0, first = (int)(media_sector_start(s) + HEADER_BITS);
            if (als_twin_chan_errors(h, t + 1, pass + 1, first, SECTOR_BITS, &e) < 0) return 2;
            windowed[t][pass] += e;
          }
      als_twin_chan_free(h);
      for (t = 0; t < 2; t++)
        printf("twin in windows seed %d snr %.0f track %d: pass 1 %ld errors, pass 2 %ld errors\n", seed, snr, t + 1,
               windowed[t][0], windowed[t][1]);
    }
    if (nn_bank) {
      long model_errors_of[2][2] = {{0, 0}, {0, 0}}, model_bits[2][2] = {{0, 0}, {0, 0}};
      void *m = model_read(&rd, bank, nn_bank, MEDIA_FRAME);
      model_errors(&rd, m, 1, model_errors_of[0], model_bits[0]);
      model_errors(&rd, m, 2, model_errors_of[1], model_bits[1]);
      for (t = 0; t < 2; t++)
        printf("bit-exact seed %d snr %.0f track %d: %ld bits, pass 1 %ld errors (%.3e), pass 2 %ld errors (%.3e), "
               "ratio %.3f\n",
               seed, snr, t + 1, model_bits[1][t], model_errors_of[0][t],
               (double)model_errors_of[0][t] / model_bits[0][t], model_errors_of[1][t],
               (double)model_errors_of[1][t] / model_bits[1][t],
               model_errors_of[0][t] ? (double)model_errors_of[1][t] / model_errors_of[0][t] : 0.0);
      als_mdl_free(m);
    }
    fflush(stdout);
    als_chan_free(rd.chan);
  }
  return 0;
}

/* long runs against 1010, the reads of the top-level tests long_runs_t1 and long_runs_t2: two sectors of each
   pattern read back to back, then a sector of random data behind a long preamble for the next read; runs
   track 0 puts 1010 on both tracks, as all_transition does */
#define RUNS_SECTORS 2
#define NEXT_PREAMBLE (PREAMBLE + 1024)
#define PHASE_BINS 20
#define CASE_LIMIT 40

static void runs_read_open(struct media_read *rd, int seed, int runs_track, double offset) {
  int s, t;
  rd->chan = als_chan_create(seed);
  als_chan_set(rd->chan, "noiseless", 1.0);
  als_chan_set(rd->chan, "t2_offset", offset);
  for (s = 0; s < RUNS_SECTORS; s++)
    for (t = 1; t <= 2; t++)
      als_chan_write_sector(rd->chan, t, PREAMBLE, SYNC_MARK, SECTOR_BITS,
                            t == runs_track ? ALS_CHAN_LONG_RUNS : ALS_CHAN_ALL_TRANSITION);
  for (t = 1; t <= 2; t++) als_chan_write_sector(rd->chan, t, NEXT_PREAMBLE, SYNC_MARK, SECTOR_BITS, ALS_CHAN_RANDOM);
  rd->sectors = RUNS_SECTORS;
  rd->start = READ_LEAD;
  rd->stop = (media_sector_start(RUNS_SECTORS) + 128) & ~1L;
}

/* decisions of the bit-exact model on the data bits of each sector, pass 1 or 2 */
/* pass-1 or pass-2 steps of the bit-exact model as twin steps (padding left out), with their records */
struct step_list {
  long count, capacity;
  unsigned *record;
  struct als_twin_step *step;
};

static void model_steps(void *m, int pass, struct step_list *list) {
  int lo, hi, llr[2];
  memset(list, 0, sizeof(*list));
  while (pass == 1 ? als_mdl_step1_pop(m, &lo, &hi, &llr[0], &llr[1])
                   : als_mdl_step_pop(m, &lo, &hi, &llr[0], &llr[1])) {
    unsigned ulo = (unsigned)lo;
    struct als_twin_step *st;
    if ((ulo & 3u) == ALS_ST_PAD) continue;
    if (list->count == list->capacity) {
      list->capacity = list->capacity ? 2 * list->capacity : 1 << 16;
      list->record = realloc(list->record, (size_t)list->capacity * sizeof(unsigned));
      list->step = realloc(list->step, (size_t)list->capacity * sizeof(struct als_twin_step));
    }
    list->record[list->count] = ulo;
    st = &list->step[list->count++];
    memset(st, 0, sizeof(*st));
    st->type = (int)(ulo & 3u);
    st->tau = (2.0 * (double)((ulo >> 2) & 15u) + 1.0) / 32.0;
    st->y1 = rec_sample(ulo, (unsigned)hi, 1);
    st->y2 = rec_sample(ulo, (unsigned)hi, 2);
    st->early1 = (int)((unsigned)hi >> SR_HI_ED1 & 1u);
    st->early2 = (int)((unsigned)hi >> SR_HI_ED2 & 1u);
    st->llr1 = llr[0];
    st->llr2 = llr[1];
  }
}

/* decisions of a step list on the data bits of each sector */
static void step_decisions(const struct step_list *list, signed char *decision[2][RUNS_SECTORS]) {
  int sector[2] = {-1, -1}, t;
  long pos[2] = {0, 0}, i;
  for (i = 0; i < list->count; i++) {
    unsigned ulo = list->record[i];
    int type = (int)(ulo & 3u);
    for (t = 0; t < 2; t++) {
      int flags = (int)(ulo >> (t ? SR_DAT2 : SR_DAT1)) & 7;
      if (type == (t ? ALS_ST_SLIP1 : ALS_ST_SLIP2) || !(flags & 1)) continue;
      if (flags & 2) {
        sector[t]++;
        pos[t] = 0;
      }
      if (sector[t] >= 0 && sector[t] < RUNS_SECTORS && pos[t] < SECTOR_BITS)
        decision[t][sector[t]][pos[t]] = (t ? list->step[i].llr2 : list->step[i].llr1) > 0;
      pos[t]++;
    }
  }
}

static void free_steps(struct step_list *list) {
  free(list->record);
  free(list->step);
}

static double wrap_unit(double v) { return v - floor(v); }

/* The loop's phase against the channel's, both unwrapped over the read so that a whole-bit slip shows,
   and the integrator's frequency error, at the end of each track-2 preamble and every 4,096 bits */
#define TRACE_STEP 4096

static void loop_report(const struct media_read *rd, const int *taus, long count, double offset, double *errors) {
  double model_prev = 0, true_prev = 0, model_turns = 0, true_turns = 0, reference = 0;
  long k, next_end = 0, data0 = -1;
  int sector = 0;
  for (k = 0; k < count; k++) {
    long index = rd->start + k;
    double model = (double)taus[k] / 16777216.0, truth = als_chan_true_tau(rd->chan, index), error;
    long end_bit = media_sector_start(sector) + PREAMBLE - 1;
    if (k) {
      if (model - model_prev < -0.5) model_turns += 1;
      if (model - model_prev > 0.5) model_turns -= 1;
      if (truth - true_prev < -0.5) true_turns += 1;
      if (truth - true_prev > 0.5) true_turns -= 1;
    }
    model_prev = model;
    true_prev = truth;
    error = model + model_turns - truth - true_turns;
    if (data0 < 0 && index >= (long)ceil(als_chan_t2_instant(rd->chan, HEADER_BITS))) {
      data0 = k;
      reference = floor(error + 0.5);
    }
    if (data0 >= 0) errors[k] = error - reference;
    next_end = (long)ceil(als_chan_t2_instant(rd->chan, end_bit));
    if (index == next_end || (data0 >= 0 && (k - data0) % TRACE_STEP == 0)) {
      long cycle = index / 2;
      double frequency = cycle < integrator_cycles ? (double)integrator_trace[cycle] / INTEGRATOR_UNIT - offset : 0;
      printf("  bit %6ld%s phase error %+.3f bit, integrator error %+.2e bit per bit\n", index,
             index == next_end ? " (track-2 preamble end)" : "", error - reference, frequency);
    }
    if (index == next_end) sector++;
  }
}

static int run_alltrans(int argc, char **argv) {
  const char *bank = argv[0], *nn_bank = argv[1], *nn = argv[2];
  int a, result = 0;
  for (a = 3; a < argc; a++) {
    int seed = 0, runs_track = 0, s, t, pass, b;
    double offset = 2e-4;
    struct media_read rd;
    signed char *model[2][2][RUNS_SECTORS], *twin[2][2][RUNS_SECTORS], *redetected[2][2][RUNS_SECTORS];
    signed char *windowed[2][RUNS_SECTORS];
    struct step_list pass1, pass2;
    struct als_twin_config cfg;
    double *phase[2][RUNS_SECTORS];
    int *taus;
    double *loop_errors;
    long tau_count = 0, tau_cap = 1 << 17;
    void *m, *h;
    int tau_value;
    if (sscanf(argv[a], "%d:%d:%lf", &seed, &runs_track, &offset) < 2 || runs_track < 0 || runs_track > 2) return 2;
    runs_read_open(&rd, seed, runs_track, offset);
    for (pass = 0; pass < 2; pass++)
      for (t = 0; t < 2; t++)
        for (s = 0; s < RUNS_SECTORS; s++) {
          model[pass][t][s] = malloc(SECTOR_BITS);
          twin[pass][t][s] = malloc(SECTOR_BITS);
          redetected[pass][t][s] = malloc(SECTOR_BITS);
          memset(model[pass][t][s], -1, SECTOR_BITS);
          memset(redetected[pass][t][s], -1, SECTOR_BITS);
          if (!pass) phase[t][s] = calloc(SECTOR_BITS, sizeof(double));
          if (!pass) windowed[t][s] = malloc(SECTOR_BITS);
        }

    /* bit-exact model with the loop's phase of every track-1 bit */
    integrator_cycles = rd.stop / 2 + 400;
    integrator_trace = calloc((size_t)integrator_cycles, sizeof(int64_t));
    m = model_read(&rd, bank, nn_bank, 0);
    taus = malloc((size_t)tau_cap * sizeof(int));
    while (als_mdl_tau_pop(m, &tau_value)) {
      if (tau_count == tau_cap) taus = realloc(taus, (size_t)(tau_cap *= 2) * sizeof(int));
      taus[tau_count++] = tau_value;
    }
    model_steps(m, 1, &pass1);
    model_steps(m, 2, &pass2);
    step_decisions(&pass1, model[0]);
    step_decisions(&pass2, model[1]);
    als_mdl_free(m);
    loop_errors = calloc((size_t)tau_count + 1, sizeof(double));
    loop_report(&rd, taus, tau_count, offset, loop_errors);
    free(integrator_trace);
    integrator_trace = NULL;

    /* twin with the channel's true phase */
    h = als_twin_chan_run_true(rd.chan, (int)rd.start, (int)rd.stop, bank, nn);
    if (!h) return 2;
    for (pass = 0; pass < 2; pass++)
      for (t = 0; t < 2; t++)
        for (s = 0; s < RUNS_SECTORS; s++)
          for (b = 0; b < SECTOR_BITS; b++) {
            int index = (int)(media_sector_start(s) + HEADER_BITS) + b;
            twin[pass][t][s][b] = (signed char)als_twin_chan_bit(h, t + 1, pass + 1, index);
            if (!pass) phase[t][s][b] = als_twin_chan_bit_phase(h, t + 1, index);
          }
    als_twin_chan_free(h);

    /* where the errors arise: the model's own pass-1 samples through the double-precision detector, over
       the whole read and in the manual's windows, and the twin on the true phase in those windows */
    als_twin_default(&cfg);
    if (als_twin_load_bank(&cfg, bank)) return 2;
    h = als_twin_chan_run_windows(rd.chan, (int)rd.start, (int)rd.stop, bank, nn);
    if (!h) return 2;
    for (cfg.windows = 0; cfg.windows < 2; cfg.windows++) {
      als_twin_detect_steps(&cfg, pass1.step, pass1.count);
      step_decisions(&pass1, redetected[cfg.windows]);
    }
    for (t = 0; t < 2; t++)
      for (s = 0; s < RUNS_SECTORS; s++) {
        long wrong[4] = {0, 0, 0, 0};
        for (b = 0; b < SECTOR_BITS; b++) {
          int index = (int)(media_sector_start(s) + HEADER_BITS) + b;
          int written = als_chan_bit(rd.chan, t + 1, index);
          wrong[0] += model[0][t][s][b] != written;
          wrong[1] += redetected[0][t][s][b] != written;
          wrong[2] += redetected[1][t][s][b] != written;
          windowed[t][s][b] = (signed char)als_twin_chan_bit(h, t + 1, 1, index);
          wrong[3] += windowed[t][s][b] != written;
        }
        printf("seed %d runs on track %d pass 1 track %d sector %d: model %ld wrong; its samples through the double "
               "detector %ld over the whole read, %ld in windows; twin on the true phase in windows %ld\n",
               seed, runs_track, t + 1, s, wrong[0], wrong[1], wrong[2], wrong[3]);
      }
    als_twin_chan_free(h);
    free_steps(&pass1);
    free_steps(&pass2);

    for (pass = 0; pass < 2; pass++)
      for (t = 0; t < 2; t++)
        for (s = 0; s < RUNS_SECTORS; s++) {
          long bits = 0, model_wrong = 0, twin_wrong = 0, faults = 0, both = 0, missing = 0, stretch = 0;
          long hist_bits[PHASE_BINS] = {0}, hist_model[PHASE_BINS] = {0}, hist_twin[PHASE_BINS] = {0};
          long hist_windows[PHASE_BINS] = {0};
          long band_bits[4] = {0, 0, 0, 0}, band_wrong[4] = {0, 0, 0, 0};
          int cases = 0;
          for (b = 0; b <= SECTOR_BITS; b++) {
            long index = media_sector_start(s) + HEADER_BITS + b;
            int written = b < SECTOR_BITS ? als_chan_bit(rd.chan, t + 1, (int)index) : 0;
            int md = b < SECTOR_BITS ? model[pass][t][s][b] : -1, td = b < SECTOR_BITS ? twin[pass][t][s][b] : -1;
            double tau = b < SECTOR_BITS ? wrap_unit(phase[t][s][b]) : 0;
            int bin = (int)(tau * PHASE_BINS), fault = md >= 0 && td >= 0 && md != written && td == written;

            /* stretches of bits that the twin decides right and the model wrong */
            if (!fault && stretch) {
              long first = b - stretch;
              long k = (t ? (long)ceil(als_chan_t2_instant(rd.chan, index - stretch)) : index - stretch) - rd.start;
              if (cases++ < CASE_LIMIT)
                printf("case seed %d runs on track %d pass %d track %d sector %d bits %ld to %ld (%ld) phase %.3f to "
                       "%.3f, twin right, model wrong, loop phase error %+.3f bit\n",
                       seed, runs_track, pass + 1, t + 1, s, first, (long)b - 1, stretch,
                       wrap_unit(phase[t][s][first]), wrap_unit(phase[t][s][b - 1]),
                       k >= 0 && k < tau_count ? loop_errors[k] : 0.0);
              stretch = 0;
            }
            if (b == SECTOR_BITS) break;
            if (md < 0 || td < 0) {
              missing++;
              continue;
            }
            bits++;

            /* the loop's phase error at the bit, in bands of 1/8, 1/4 and 1/2 bit */
            {
              long k = (t ? (long)ceil(als_chan_t2_instant(rd.chan, index)) : index) - rd.start;
              double e = k >= 0 && k < tau_count ? fabs(loop_errors[k]) : 1.0;
              int band = e < 0.125 ? 0 : e < 0.25 ? 1 : e < 0.5 ? 2 : 3;
              band_bits[band]++;
              band_wrong[band] += md != written;
            }
            if (bin >= PHASE_BINS) bin = PHASE_BINS - 1;
            hist_bits[bin]++;
            if (md != written) {
              model_wrong++;
              hist_model[bin]++;
            }
            if (td != written) {
              twin_wrong++;
              hist_twin[bin]++;
            }
            hist_windows[bin] += !pass && windowed[t][s][b] != written;
            if (md != written && td != written) both++;
            if (fault) {
              faults++;
              stretch++;
            }
          }
          printf("seed %d runs on track %d offset %+.1e pass %d track %d (%s) sector %d: %ld bits, %ld missing, model "
                 "%ld wrong, twin %ld wrong, both %ld, twin right and model wrong %ld in %d stretches\n",
                 seed, runs_track, offset, pass + 1, t + 1, t + 1 == runs_track ? "runs" : "1010", s, bits, missing,
                 model_wrong, twin_wrong, both, faults, cases);
          printf("  model wrong by the loop's phase error: below 1/8 bit %ld of %ld, 1/8 to 1/4 %ld of %ld, 1/4 to 1/2 "
                 "%ld of %ld, above 1/2 %ld of %ld\n",
                 band_wrong[0], band_bits[0], band_wrong[1], band_bits[1], band_wrong[2], band_bits[2], band_wrong[3],
                 band_bits[3]);
          if (t + 1 != runs_track) {
            printf("  phase     bits  model wrong  twin wrong%s\n", pass ? "" : "  twin in windows wrong");
            for (b = 0; b < PHASE_BINS; b++) {
              printf("  %.2f-%.2f %5ld %12ld %11ld", (double)b / PHASE_BINS, (double)(b + 1) / PHASE_BINS, hist_bits[b],
                     hist_model[b], hist_twin[b]);
              if (!pass) printf(" %22ld", hist_windows[b]);
              printf("\n");
            }
          }
          if (faults || missing) result = 1;
        }
    fflush(stdout);
    for (pass = 0; pass < 2; pass++)
      for (t = 0; t < 2; t++)
        for (s = 0; s < RUNS_SECTORS; s++) {
          free(model[pass][t][s]);
          free(twin[pass][t][s]);
          free(redetected[pass][t][s]);
          if (!pass) free(phase[t][s]);
          if (!pass) free(windowed[t][s]);
        }
    free(taus);
    free(loop_errors);
    als_chan_free(rd.chan);
  }
  return result;
}

/* phase draw of the lock tests of make lock: the testbench's xorshift generator seeded with 7 seed + 1 */
static double lock_phase_of(int seed) {
  uint64_t state = (uint64_t)(7 * (int64_t)seed + 1) * 0x9E3779B97F4A7C15ULL + 0x2545F4914F6CDD1DULL;
  uint32_t value;
  if (!state) state = 1;
  state ^= state >> 12;
  state ^= state << 25;
  state ^= state >> 27;
  value = (uint32_t)((state * 0x2545F4914F6CDD1DULL) >> 32);
  return (double)(value % 100000u) / 100000.0;
}

/* The loop integrator's frequency error against the channel at the end of every track-2 preamble of a read of
   full sectors with the default noise, for each seed and offset given; a third field (seed:offset:runs track)
   reads the zero-noise 1010 and long-run sectors of twin-alltrans instead, and adds the error at the start of
   every data field and 64 bits into it, which fails above the 114 units that a 1010 data field needs to
   coast */
#define COAST_UNITS 114

/* the tracking errors of the sync mark are all applied by this data bit, so a 1010 field coasts from there */
#define COAST_FROM 64

static int run_loop_freq(int argc, char **argv) {
  int sectors = atoi(argv[1]), a, s, t, result = 0;
  double worst[2] = {0, 0}, square[2] = {0, 0}, worst_field = 0, worst_end = 0, square_end = 0;
  long count[2] = {0, 0}, fields = 0, count_end = 0;
  if (sectors < 2) return 2;
  for (a = 2; a < argc; a++) {
    int seed = 0, runs_track = -1, read_sectors = sectors;
    double offset = 0, phase = 0;
    struct media_read rd;
    void *m;
    int given;
    if (gear_argument(argv[a])) continue;
    given = sscanf(argv[a], "%d:%lf:%d", &seed, &offset, &runs_track);
    if (given < 2 || (given == 3 && (runs_track < 0 || runs_track > 2))) return 2;
    if (given == 3) {
      runs_read_open(&rd, seed, runs_track, offset);
      read_sectors = rd.sectors;
    } else {
      phase = lock_phase_of(seed);
      rd.chan = als_chan_create(seed);
      als_chan_set(rd.chan, "t2_offset", offset);
      als_chan_set(rd.chan, "t2_phase", phase);
      for (s = 0; s <= sectors; s++)
        for (t = 1; t <= 2; t++) als_chan_write_sector(rd.chan, t, PREAMBLE, SYNC_MARK, SECTOR_BITS, ALS_CHAN_RANDOM);
      rd.sectors = sectors;
      rd.start = READ_LEAD;
      rd.stop = (media_sector_start(sectors) + 128) & ~1L;
    }
    integrator_cycles = rd.stop / 2 + 400;
    integrator_trace = calloc((size_t)integrator_cycles, sizeof(int64_t));
    m = model_read(&rd, argv[0], NULL, 0);
    for (s = 0; s < read_sectors; s++) {
      long index = (long)ceil(als_chan_t2_instant(rd.chan, media_sector_start(s) + PREAMBLE - 1));
      double error = (double)integrator_trace[index / 2] / INTEGRATOR_UNIT - offset;
      int later = s > 0;
      if (given == 3) {
        long field = (long)ceil(als_chan_t2_instant(rd.chan, media_sector_start(s) + HEADER_BITS));
        long coast = (long)ceil(als_chan_t2_instant(rd.chan, media_sector_start(s) + HEADER_BITS + COAST_FROM));
        double field_error = (double)integrator_trace[field / 2] / INTEGRATOR_UNIT - offset;
        double coast_error = (double)integrator_trace[coast / 2] / INTEGRATOR_UNIT - offset;
        printf("seed %d runs on track %d offset %+.0e zero noise sector %d: preamble end at bit %ld, integrator error "
               "%+.0f units; data field start at bit %ld, %+.0f units; field bit %d, %+.0f units\n",
               seed, runs_track, offset, s, index, error * 16777216.0, field, field_error * 16777216.0, COAST_FROM,
               coast_error * 16777216.0);
        if (fabs(field_error) > fabs(worst_field)) worst_field = field_error;
        if (fabs(coast_error) > fabs(worst_field)) worst_field = coast_error;
        if (fabs(field_error) * 16777216.0 > COAST_UNITS || fabs(coast_error) * 16777216.0 > COAST_UNITS) result = 1;
        fields++;
        continue;
      }
      printf("seed %d offset %+.0e phase %.5f sector %d: preamble end at bit %ld, integrator error %+.3e bit per bit "
             "(%+.0f units)\n",
             seed, offset, phase, s, index, error, error * 16777216.0);
      if (fabs(error) > fabs(worst[later])) worst[later] = error;
      square[later] += error * error;
      count[later]++;

      /* and at the last bit of the sector's data field, where the slow gear has run */
      index = (long)ceil(als_chan_t2_instant(rd.chan, media_sector_start(s + 1) - 1));
      error = (double)integrator_trace[index / 2] / INTEGRATOR_UNIT - offset;
      printf("seed %d offset %+.0e phase %.5f sector %d: data field end at bit %ld, integrator error %+.3e bit per bit "
             "(%+.0f units)\n",
             seed, offset, phase, s, index, error, error * 16777216.0);
      if (fabs(error) > fabs(worst_end)) worst_end = error;
      square_end += error * error;
      count_end++;
    }
    fflush(stdout);
    free(integrator_trace);
    integrator_trace = NULL;
    als_mdl_free(m);
    als_chan_free(rd.chan);
  }
  for (t = 0; t < 2; t++)
    if (count[t])
      printf("%s sector preambles: %ld, worst integrator error %+.3e bit per bit, rms %.3e bit per bit\n",
             t ? "later" : "first", count[t], worst[t], sqrt(square[t] / count[t]));
  if (count_end)
    printf("data field ends: %ld, worst integrator error %+.3e bit per bit, rms %.3e bit per bit\n", count_end,
           worst_end, sqrt(square_end / count_end));
  if (fields)
    printf("1010 and long-run data fields: %ld, worst integrator error %+.0f units (limit %d)\n", fields,
           worst_field * 16777216.0, COAST_UNITS);
  return result;
}

/* A late read at zero noise: track 2 written 1010 from data bit 0, its preamble delay bits after track 1's, and a
   read of 7,000 cycles that starts start bits into track 1's preamble, without perceptron weights. Per read the
   integrator error at track 2's preamble end, mark, data bit 0 and data bit 64, the phase error at data bit 64 and
   the wrong and first wrong data bits of each track and pass; fails on any wrong bit. A gain:seed:offset read
   instead fits the tracking error against the phase error of its intake cycle over a read of one sector with the
   default noise. */
#define LATE_CYCLES 7000
#define LATE_DELIVERED 13000

static void late_run(void *m, struct media_read *rd, long cycles, int64_t *integ, double *phase, int *err, int *seen) {
  als_model_t *model = (als_model_t *)m;
  long c;
  for (c = 0; c < cycles; c++) {
    long k = 2 * c;
    int gate = k >= rd->start && k < rd->stop;
    als_mdl_cycle(m, 1, als_chan_sample(rd->chan, 1, k), als_chan_sample(rd->chan, 1, k + 1),
                  als_chan_sample(rd->chan, 2, k), als_chan_sample(rd->chan, 2, k + 1), gate);
    integ[c] = model->itr.loop.integ;
    phase[c] = wrap((double)model->itr.loop.tau / 16777216.0 - als_chan_true_tau(rd->chan, k));
    err[c] = model->itr.loop.trk_err;
    seen[c] = model->itr.loop.trk_seen && gate;
  }
  als_mdl_flush(m);
}

/* the model with a bank and the loop registers of the run, before the read */
static void *loop_model(const char *bank) {
  void *m = als_mdl_create();
  if (load_bank_file(m, bank)) {
    als_mdl_free(m);
    return NULL;
  }
  als_mdl_apb_write(m, 0x0004, 4);
  als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
  write_loop_registers(m);
  return m;
}

static void *late_channel(int seed, double offset, int delay, int t1_alt) {
  void *chan = als_chan_create(seed);
  int b;
  als_chan_set(chan, "noiseless", 1.0);
  als_chan_set(chan, "t2_offset", offset);
  als_chan_set(chan, "t2_phase", lock_phase_of(seed));
  for (b = 0; b < delay; b++) als_chan_write_bit(chan, 2, (int)((b * 2654435761u + (unsigned)seed) >> 31));
  for (b = 0; b < 2; b++) {
    als_chan_write_sector(chan, 1, PREAMBLE, SYNC_MARK, SECTOR_BITS, t1_alt ? ALS_CHAN_ALL_TRANSITION : ALS_CHAN_RANDOM);
    als_chan_write_sector(chan, 2, PREAMBLE, SYNC_MARK, SECTOR_BITS, ALS_CHAN_ALL_TRANSITION);
  }
  return chan;
}

static int run_loop_late(int argc, char **argv) {
  int a, result = 0;
  long worst_wrong = 0;
  double worst_field = 0;
  for (a = 1; a < argc; a++) {
    int seed = 0, start = 0, delay = 0, t1_alt = 0, fit, t, pass, b;
    double offset = 0, units[4];
    struct media_read rd;
    long cycles, c, i, where[4];
    int64_t *integ;
    double *phase;
    int *err, *seen;
    void *m;
    if (gear_argument(argv[a])) continue;
    rd.chan = NULL;
    fit = sscanf(argv[a], "gain:%d:%lf", &seed, &offset) == 2;
    if (fit) {
      rd.chan = als_chan_create(seed);
      als_chan_set(rd.chan, "t2_offset", offset);
      als_chan_set(rd.chan, "t2_phase", lock_phase_of(seed));
      for (t = 1; t <= 2; t++)
        for (b = 0; b < 3; b++) als_chan_write_sector(rd.chan, t, PREAMBLE, SYNC_MARK, SECTOR_BITS, ALS_CHAN_RANDOM);
      rd.start = READ_LEAD;
      rd.stop = (media_sector_start(1) + 128) & ~1L;
      cycles = rd.stop / 2 + 400;
    } else if (sscanf(argv[a], "%d:%lf:%d:%d:%d", &seed, &offset, &start, &delay, &t1_alt) == 5) {
      rd.chan = late_channel(seed, offset, delay, t1_alt);
      rd.start = start & ~1L;
      rd.stop = rd.start + 2 * LATE_CYCLES;
      cycles = rd.stop / 2 + 400;
    } else
      return 2;
    integ = calloc((size_t)cycles, sizeof(int64_t));
    phase = calloc((size_t)cycles, sizeof(double));
    err = calloc((size_t)cycles, sizeof(int));
    seen = calloc((size_t)cycles, sizeof(int));
    m = loop_model(argv[0]);
    if (!m) {
      fprintf(stderr, "cannot read bank %s\n", argv[0]);
      return 2;
    }
    late_run(m, &rd, cycles, integ, phase, err, seen);

    if (fit) {
      double sxy = 0, sxx = 0, sx = 0, sy = 0, n = 0, slope;
      for (c = rd.start / 2 + 400; c < rd.stop / 2; c++) {
        if (!seen[c]) continue;
        sx += phase[c - 16];
        sy += err[c];
        sxx += phase[c - 16] * phase[c - 16];
        sxy += phase[c - 16] * err[c];
        n++;
      }
      slope = (n * sxy - sx * sy) / (n * sxx - sx * sx);
      printf("gain seed %d offset %+.0e: %.0f tracking errors, phase error rms %.4f bit, slope %.1f per bit\n", seed,
             offset, n, sqrt(sxx / n), slope);
    } else {
      struct step_list steps;
      signed char *decision[2][2][RUNS_SECTORS];
      long wrong[2][2] = {{0, 0}, {0, 0}}, first[2][2] = {{-1, -1}, {-1, -1}}, delivered[2] = {0, 0};
      double unwrapped, drift = 0;
      long track2_bit[4] = {delay + PREAMBLE - 1, delay + PREAMBLE, delay + HEADER_BITS, delay + HEADER_BITS + 64};
      for (i = 0; i < 4; i++) {
        where[i] = (long)ceil(als_chan_t2_instant(rd.chan, track2_bit[i])) / 2;
        units[i] = ((double)integ[where[i]] / INTEGRATOR_UNIT - offset) * 16777216.0;
      }
      /* a slip of two bits leaves a 1010 field's decisions right, so the phase error is also followed unwrapped */
      for (c = where[2] + 1, unwrapped = phase[where[2]]; c < rd.stop / 2; c++) {
        double step = phase[c] - phase[c - 1];
        unwrapped += step - floor(step + 0.5);
        if (fabs(unwrapped) > drift) drift = fabs(unwrapped);
      }
      for (pass = 0; pass < 2; pass++) {
        for (t = 0; t < 2; t++)
          for (b = 0; b < RUNS_SECTORS; b++) {
            decision[pass][t][b] = malloc(SECTOR_BITS);
            memset(decision[pass][t][b], -1, SECTOR_BITS);
          }
        model_steps(m, pass + 1, &steps);
        step_decisions(&steps, decision[pass]);
        free_steps(&steps);
        for (t = 0; t < 2; t++)
          for (b = 0; b < SECTOR_BITS; b++) {
            int written = als_chan_bit(rd.chan, t + 1, (t ? delay : 0) + HEADER_BITS + b);
            if (decision[pass][t][0][b] < 0) continue;
            if (!pass) delivered[t]++;
            if (decision[pass][t][0][b] != written) {
              if (first[pass][t] < 0) first[pass][t] = b;
              wrong[pass][t]++;
            }
          }
      }
      printf("late seed %d offset %+.0e start %d delay %d track 1 %s: integrator error %+.0f at preamble end, %+.0f at "
             "mark, %+.0f at data bit 0, %+.0f at bit 64; phase error %+.3f bit at bit 64, %+.3f at the read end (modulo one bit), "
             "largest %.3f from data bit 0 on (unwrapped); track 2 %ld of %ld wrong (first %ld), pass 2 %ld (first %ld); track 1 %ld of %ld, pass 2 %ld\n",
             seed, offset, start, delay, t1_alt ? "1010" : "random", units[0], units[1], units[2], units[3],
             phase[where[3]], phase[rd.stop / 2 - 1], drift, wrong[0][1], delivered[1], first[0][1], wrong[1][1], first[1][1],
             wrong[0][0], delivered[0], wrong[1][0]);
      for (i = 2; i < 4; i++)
        if (fabs(units[i]) > fabs(worst_field)) worst_field = units[i];
      for (pass = 0; pass < 2; pass++)
        for (t = 0; t < 2; t++) {
          if (wrong[pass][t] > worst_wrong) worst_wrong = wrong[pass][t];
          for (b = 0; b < RUNS_SECTORS; b++) free(decision[pass][t][b]);
        }
      if (wrong[0][0] || wrong[0][1] || wrong[1][0] || wrong[1][1]) result = 1;
      if (drift >= 0.5) {
        printf("late seed %d: the track-2 phase error reached %.3f bit, so bits were lost or repeated\n", seed, drift);
        result = 1;
      }
      if (delivered[0] < LATE_DELIVERED || delivered[1] < LATE_DELIVERED) {
        printf("late seed %d: fewer than %d data bits delivered on a track\n", seed, LATE_DELIVERED);
        result = 1;
      }
    }
    fflush(stdout);
    free(integ);
    free(phase);
    free(err);
    free(seen);
    als_mdl_free(m);
    als_chan_free(rd.chan);
  }
  printf("late reads: most wrong bits of a track %ld, worst integrator error at data bit 0 or 64 %+.0f units\n",
         worst_wrong, worst_field);
  return result;
}

/* Track-2 offset estimated outside the model from the reader codes of a loop-late read, over the samples from
   the read start to track 2's preamble end and over track 2's whole preamble. The tone estimates demodulate
   q = 16 x2 - CROSS x1 at a quarter of the sample rate in blocks of 32 samples and fit a line to the unwrapped
   block phases. The channel's crosstalk of 0.25 is CROSS 4, so one setting stands for both. Genie 1 takes
   reader 2 less the channel's own track-1 signal. Genie 2 fits the channel, with every parameter known but track
   2's phase and offset, to the codes of both readers by least squares. The code cells give the offsets at which
   some phase reproduces every code, on the model linearized at the truth. Errors are in units of 2^-24 bit per
   bit. */
#define BOUND_UNIT 16777216.0
#define BOUND_BLOCK 32
#define BOUND_TRIM 8
#define BOUND_CROSS 4
#define BOUND_TWO_PI 6.283185307179586
#define BOUND_ESTIMATES 8
#define BOUND_SPAN 100000

static const char *const bound_names[BOUND_ESTIMATES] = {
    "tone", "tone CROSS 0", "tone unquantized", "tone trimmed", "unquantized trimmed", "genie 1", "genie 2", "codes"};

static double tone_to_offset(double frequency) { return 1.0 - 0.25 / frequency; }

static double block_tone(const double *q, long n) {
  long blocks = n / BOUND_BLOCK, skip = (n - blocks * BOUND_BLOCK) / 2, b, i;
  double last = 0, sx = 0, sy = 0, sxx = 0, sxy = 0, slope;
  for (b = 0; b < blocks; b++) {
    double re = 0, im = 0, angle, x;
    for (i = 0; i < BOUND_BLOCK; i++) {
      long k = skip + b * BOUND_BLOCK + i;
      if ((k & 3) == 0) re += q[k];
      if ((k & 3) == 1) im -= q[k];
      if ((k & 3) == 2) re -= q[k];
      if ((k & 3) == 3) im += q[k];
    }
    angle = atan2(im, re);
    if (b) angle += BOUND_TWO_PI * floor((last - angle) / BOUND_TWO_PI + 0.5);
    last = angle;
    x = (double)(skip + b * BOUND_BLOCK) + 0.5 * (BOUND_BLOCK - 1);
    sx += x;
    sy += angle;
    sxx += x * x;
    sxy += x * angle;
  }
  slope = (blocks * sxy - sx * sy) / (blocks * sxx - sx * sx);
  return tone_to_offset(0.25 + slope / BOUND_TWO_PI);
}

/* genie model of both readers: track 1 fixed, track 2 from a channel holding only its bits */
struct genie {
  void *track2;
  long first, n, centre_bit;
  double xtalk;
  const double *track1[2];
  const int *codes[2];
};

static void genie_model(const struct genie *g, double centre, double offset, double *model) {
  long k;
  als_chan_set(g->track2, "t2_offset", offset);
  als_chan_set(g->track2, "t2_phase", centre - (double)g->centre_bit * (1.0 - offset));
  for (k = 0; k < g->n; k++) {
    double own = als_chan_clean(g->track2, 2, g->first + k);
    model[k] = g->track1[0][k] + g->xtalk * own;
    model[g->n + k] = g->track1[1][k] + own;
  }
}

static double genie_residual(const struct genie *g, double centre, double offset, double *residual) {
  double cost = 0;
  long k;
  genie_model(g, centre, offset, residual);
  for (k = 0; k < 2 * g->n; k++) {
    residual[k] = g->codes[k / g->n][k % g->n] - residual[k];
    cost += residual[k] * residual[k];
  }
  return cost;
}

/* derivatives of the model in the centre phase and the offset, by central differences */
static void genie_jacobian(const struct genie *g, double centre, double offset, double *phase_column,
                           double *offset_column, double *scratch) {
  const double dp = 1e-5, df = 1e-8;
  long k;
  genie_model(g, centre + dp, offset, phase_column);
  genie_model(g, centre - dp, offset, scratch);
  for (k = 0; k < 2 * g->n; k++) phase_column[k] = (phase_column[k] - scratch[k]) / (2 * dp);
  genie_model(g, centre, offset + df, offset_column);
  genie_model(g, centre, offset - df, scratch);
  for (k = 0; k < 2 * g->n; k++) offset_column[k] = (offset_column[k] - scratch[k]) / (2 * df);
}

/* grid over the channel's phase range and plus or minus 6x10^-4, then damped Gauss-Newton */
static double genie_fit(const struct genie *g) {
  long m = 2 * g->n, k;
  double *r = malloc((size_t)m * sizeof(double)), *a = malloc((size_t)m * sizeof(double));
  double *b = malloc((size_t)m * sizeof(double)), *s = malloc((size_t)m * sizeof(double));
  double best = INFINITY, centre = 0, offset = 0, cost;
  int p, f, iteration;
  for (p = 0; p < 32; p++)
    for (f = -30; f <= 30; f++) {
      double o = 2e-5 * f;
      double c = (double)g->centre_bit * (1.0 - o) + p / 32.0;
      double value = genie_residual(g, c, o, r);
      if (value < best) {
        best = value;
        centre = c;
        offset = o;
      }
    }
  cost = genie_residual(g, centre, offset, r);
  for (iteration = 0; iteration < 40; iteration++) {
    double aa = 0, ab = 0, bb = 0, ar = 0, br = 0, det, dc, df, scale = 1.0, trial = INFINITY;
    genie_jacobian(g, centre, offset, a, b, s);
    for (k = 0; k < m; k++) {
      aa += a[k] * a[k];
      ab += a[k] * b[k];
      bb += b[k] * b[k];
      ar += a[k] * r[k];
      br += b[k] * r[k];
    }
    det = aa * bb - ab * ab;
    dc = (bb * ar - ab * br) / det;
    df = (aa * br - ab * ar) / det;
    while (scale > 1e-6) {
      trial = genie_residual(g, centre + scale * dc, offset + scale * df, s);
      if (trial <= cost) break;
      scale *= 0.5;
    }
    if (trial > cost) break;
    centre += scale * dc;
    offset += scale * df;
    cost = genie_residual(g, centre, offset, r);
    if (fabs(scale * df) < 1e-4 / BOUND_UNIT && fabs(scale * dc) < 1e-7) break;
  }
  free(r);
  free(a);
  free(b);
  free(s);
  return offset;
}

/* The offsets, in whole units from the true one, at which a phase exists that puts every model sample within
   the cell of its code, on the model linearized at the truth; a clipped code bounds one side only. Returns
   -1 when the truth itself misses a cell, which means the genie model is not the generator. */
static int code_interval(const struct genie *g, double centre, double offset, long *low, long *high) {
  long m = 2 * g->n, k, s;
  int side;
  double *r = malloc((size_t)m * sizeof(double)), *a = malloc((size_t)m * sizeof(double));
  double *b = malloc((size_t)m * sizeof(double)), *scratch = malloc((size_t)m * sizeof(double));
  int result = 0;
  genie_residual(g, centre, offset, r);
  genie_jacobian(g, centre, offset, a, b, scratch);
  for (k = 0; k < m; k++) {
    int code = g->codes[k / g->n][k % g->n];
    if ((code < 63 && r[k] < -0.5 - 1e-9) || (code > -64 && r[k] > 0.5 + 1e-9)) result = -1;
  }
  for (side = -1; side <= 1 && !result; side += 2) {
    for (s = 1; s <= BOUND_SPAN; s++) {
      double d = side * s / BOUND_UNIT, lo = -INFINITY, hi = INFINITY;
      for (k = 0; k < m && lo <= hi; k++) {
        int code = g->codes[k / g->n][k % g->n];
        double top = code == -64 ? INFINITY : 0.5, bottom = code == 63 ? -INFINITY : -0.5;
        double u = r[k] - b[k] * d - top, v = r[k] - b[k] * d - bottom;
        if (a[k] == 0.0) {
          if (u > 0 || v < 0) hi = -INFINITY;
          continue;
        }
        if (a[k] > 0) {
          lo = fmax(lo, u / a[k]);
          hi = fmin(hi, v / a[k]);
        } else {
          lo = fmax(lo, v / a[k]);
          hi = fmin(hi, u / a[k]);
        }
      }
      if (lo > hi) break;
    }
    if (side < 0)
      *low = -(s - 1);
    else
      *high = s - 1;
    if (s > BOUND_SPAN) result = 1;
  }
  free(r);
  free(a);
  free(b);
  free(scratch);
  return result;
}

static int bound_window(void *chan, void *track1, void *track2, double offset, long first, long last,
                        double *errors, long *code_low, long *code_high) {
  long n = last - first + 1, k, j;
  double *q = malloc((size_t)n * sizeof(double)), *t1[2];
  int *codes[2], r, result;
  struct genie g;
  for (r = 0; r < 2; r++) {
    t1[r] = malloc((size_t)n * sizeof(double));
    codes[r] = malloc((size_t)n * sizeof(int));
    for (k = 0; k < n; k++) {
      t1[r][k] = als_chan_clean(track1, r + 1, first + k);
      codes[r][k] = als_chan_sample(chan, r + 1, first + k);
    }
  }

  /* tone estimates */
  for (k = 0; k < n; k++) q[k] = 16.0 * codes[1][k] - BOUND_CROSS * codes[0][k];
  errors[0] = block_tone(q, n);
  errors[3] = block_tone(q + BOUND_TRIM, n - 2 * BOUND_TRIM);
  for (k = 0; k < n; k++) q[k] = 16.0 * codes[1][k];
  errors[1] = block_tone(q, n);
  for (k = 0; k < n; k++) q[k] = 16.0 * als_chan_clean(chan, 2, first + k) - BOUND_CROSS * als_chan_clean(chan, 1, first + k);
  errors[2] = block_tone(q, n);
  errors[4] = block_tone(q + BOUND_TRIM, n - 2 * BOUND_TRIM);
  for (k = 0; k < n; k++) q[k] = codes[1][k] - t1[1][k];
  errors[5] = block_tone(q, n);

  /* genie fit, and the cells of the codes around the truth */
  g.track2 = track2;
  g.first = first;
  g.n = n;
  g.xtalk = als_chan_get(chan, "xtalk");
  g.track1[0] = t1[0];
  g.track1[1] = t1[1];
  g.codes[0] = codes[0];
  g.codes[1] = codes[1];
  j = (long)floor(((double)(first + last) / 2 - als_chan_get(chan, "t2_phase")) / (1.0 - offset));
  g.centre_bit = j;
  errors[6] = genie_fit(&g);
  result = code_interval(&g, als_chan_t2_instant(chan, j), offset, code_low, code_high);
  errors[7] = 0.5 * (*code_low + *code_high) / BOUND_UNIT + offset;
  for (k = 0; k < BOUND_ESTIMATES; k++) errors[k] = (errors[k] - offset) * BOUND_UNIT;

  free(q);
  for (r = 0; r < 2; r++) {
    free(t1[r]);
    free(codes[r]);
  }
  return result;
}

static int run_freq_bound(int argc, char **argv) {
  double worst[2][BOUND_ESTIMATES] = {{0}}, square[2][BOUND_ESTIMATES] = {{0}};
  long within[2][BOUND_ESTIMATES][3] = {{{0}}}, reads = 0, widest[2] = {0, 0};
  /* a quarter bit and 0.45 bit over a 36,864-bit field, 0.45 bit over a loop-late read */
  const double limits[3] = {114, 205, 560};
  int a, w, e, i, result = 0;
  for (a = 0; a < argc; a++) {
    int seed, start, delay, t1_alt, t;
    double offset;
    void *chan, *track[2];
    long b;
    if (sscanf(argv[a], "%d:%lf:%d:%d:%d", &seed, &offset, &start, &delay, &t1_alt) != 5) return 2;
    chan = late_channel(seed, offset, delay, t1_alt);

    /* one channel per track holding only that track's bits */
    for (t = 0; t < 2; t++) {
      track[t] = als_chan_create(seed);
      als_chan_set(track[t], "noiseless", 1.0);
      als_chan_set(track[t], "t2_offset", offset);
      als_chan_set(track[t], "t2_phase", als_chan_get(chan, "t2_phase"));
      for (b = 0; b < als_chan_bit_count(chan, t + 1); b++) als_chan_write_bit(track[t], t + 1, als_chan_bit(chan, t + 1, b));
    }

    for (w = 0; w < 2; w++) {
      long first = w ? (long)ceil(als_chan_t2_instant(chan, delay)) : (long)(start & ~1);
      long last = (long)floor(als_chan_t2_instant(chan, delay + PREAMBLE - 1));
      double errors[BOUND_ESTIMATES];
      long low = 0, high = 0;
      int status = bound_window(chan, track[0], track[1], offset, first, last, errors, &low, &high);
      if (status < 0) {
        printf("seed %d: the genie model misses a code cell at the true phase\n", seed);
        result = 1;
      }
      if (status > 0) {
        printf("seed %d: the code cells leave the offset open beyond %d units\n", seed, BOUND_SPAN);
        result = 1;
      }
      printf("seed %2d offset %+.0e start %3d delay %3d track 1 %-6s %s samples %4ld to %4ld (%3ld), tau %.3f to %.3f:",
             seed, offset, start, delay, t1_alt ? "1010" : "random", w ? "preamble" : "read    ", first, last,
             last - first + 1, als_chan_true_tau(chan, first), als_chan_true_tau(chan, last));
      for (e = 0; e < BOUND_ESTIMATES; e++) printf(" %+7.1f", errors[e]);
      printf(" (codes %+ld to %+ld)\n", low, high);
      for (e = 0; e < BOUND_ESTIMATES; e++) {
        double m = e == BOUND_ESTIMATES - 1 ? fmax(-low, high) : fabs(errors[e]);
        if (isnan(m)) {
          printf("seed %d: %s gives no estimate\n", seed, bound_names[e]);
          result = 1;
          continue;
        }
        if (m > worst[w][e]) worst[w][e] = m;
        square[w][e] += m * m;
        for (i = 0; i < 3; i++) within[w][e][i] += m <= limits[i];
      }
      if (high - low > widest[w]) widest[w] = high - low;
    }
    reads++;
    fflush(stdout);
    for (t = 0; t < 2; t++) als_chan_free(track[t]);
    als_chan_free(chan);
  }
  if (!reads) return 2;
  for (w = 0; w < 2; w++)
    for (e = 0; e < BOUND_ESTIMATES; e++)
      printf("%s window, %-19s worst %7.1f, rms %7.1f, within 114/205/560: %2ld %2ld %2ld of %ld\n",
             w ? "preamble" : "read", bound_names[e], worst[w][e], sqrt(square[w][e] / reads), within[w][e][0],
             within[w][e][1], within[w][e][2], reads);
  printf("codes: the worst figure is the farthest offset from the truth that fits every code; the widest interval is "
         "%ld units on the read window and %ld on the preamble window\n", widest[0], widest[1]);
  return result;
}

/* The figures of make lock on the bit-exact model, for reads of full sectors with the default noise: the lock
   time of every sector, the rms phase error from bit 400 to the end of a lock_pos read, and the falls of
   T2_LOCK after its first rise; fails when any of them misses its limit */
static int run_loop_lock(int argc, char **argv) {
  int sectors = atoi(argv[1]), a, s, t;
  long worst_first = 0, worst_later = 0, worst_drops = 0;
  double worst_rms = 0;
  if (sectors < 1) return 2;
  for (a = 2; a < argc; a++) {
    int seed = 0, lock_prev = 0, lock_seen = 0;
    double offset = 0, phase, square = 0;
    long c, k, n = 0, count = 0, drops = 0, cycles, first_bits = 0, bits[16];
    struct media_read rd;
    void *m;
    als_model_t *model;
    double *error;
    if (gear_argument(argv[a])) continue;
    if (sscanf(argv[a], "%d:%lf", &seed, &offset) != 2) return 2;
    m = loop_model(argv[0]);
    if (!m) return 2;
    model = (als_model_t *)m;
    phase = lock_phase_of(seed);
    rd.chan = als_chan_create(seed);
    als_chan_set(rd.chan, "t2_offset", offset);
    als_chan_set(rd.chan, "t2_phase", phase);
    for (s = 0; s <= sectors; s++)
      for (t = 1; t <= 2; t++) als_chan_write_sector(rd.chan, t, PREAMBLE, SYNC_MARK, SECTOR_BITS, ALS_CHAN_RANDOM);
    rd.start = READ_LEAD;
    rd.stop = (media_sector_start(sectors) + 128) & ~1L;
    cycles = rd.stop / 2 + 400;
    error = calloc((size_t)cycles, sizeof(double));
    for (c = 0; c < cycles; c++) {
      int gate = 2 * c >= rd.start && 2 * c < rd.stop;
      als_mdl_cycle(m, 1, als_chan_sample(rd.chan, 1, 2 * c), als_chan_sample(rd.chan, 1, 2 * c + 1),
                    als_chan_sample(rd.chan, 2, 2 * c), als_chan_sample(rd.chan, 2, 2 * c + 1), gate);
      if (!model->itr.in_read || !gate) continue;
      k = rd.start + 2 * n;
      error[n] = wrap((double)model->itr.loop.tau / 16777216.0 - als_chan_true_tau(rd.chan, k));
      if (model->itr.loop.lock) lock_seen = 1;
      if (lock_seen && lock_prev && !model->itr.loop.lock) drops++;
      lock_prev = model->itr.loop.lock;
      n++;
    }
    for (s = 0; s < sectors && s < 16; s++) {
      double from = s ? als_chan_t2_instant(rd.chan, media_sector_start(s)) : rd.start;
      double to = als_chan_t2_instant(rd.chan, media_sector_start(s + 1));
      bits[s] = 0;
      for (k = 0; k < n; k++) {
        double index = rd.start + 2.0 * k;
        if (index >= from && index < to && fabs(error[k]) > LOCK_LIMIT) bits[s] = (long)ceil(index - from) + 2;
      }
      if (s == 0) first_bits = bits[0];
      else if (bits[s] > worst_later) worst_later = bits[s];
    }
    for (k = 200; k < (HEADER_BITS + 8000) / 2 && k < n; k++) {
      square += error[k] * error[k];
      count++;
    }
    if (first_bits > worst_first) worst_first = first_bits;
    if (count && sqrt(square / count) > worst_rms) worst_rms = sqrt(square / count);
    if (drops > worst_drops) worst_drops = drops;
    printf("seed %d offset %+.0e phase %.5f: rms %.4f drops %ld lock bits", seed, offset, phase,
           count ? sqrt(square / count) : 0.0, drops);
    for (s = 0; s < sectors && s < 16; s++) printf(" s%d=%ld", s, bits[s]);
    printf("\n");
    fflush(stdout);
    free(error);
    als_mdl_free(m);
    als_chan_free(rd.chan);
  }
  printf("worst first-sector lock %ld bits, later %ld bits (limit %d), rms %.4f bit (limit %.2f), T2_LOCK falls %ld "
         "(limit 0)\n",
         worst_first, worst_later, LOCK_TARGET, worst_rms, RMS_TARGET, worst_drops);
  return worst_first > LOCK_TARGET || worst_later > LOCK_TARGET || worst_rms > RMS_TARGET || worst_drops > 0;
}

/* Lock from a given phase error with the default noise, at a read start (start) or after a track-2 step at bit
   16 of the second preamble (reacq): per read the lock time from the preamble start, the first bit from which
   the phase error stays within 0.1 bit up to 8,000 bits past the mark, and the rms phase error from preamble
   bit 400 to there; then the worst, the 95th percentile and the count over 400 bits. Register writes after the
   bank are given as reg=<offset>:<value> */
#define HANGUP_WINDOW (HEADER_BITS + 8000)
#define HANGUP_REGS 8

static int compare_long(const void *a, const void *b) {
  long x = *(const long *)a, y = *(const long *)b;
  return x < y ? -1 : x > y;
}

static int run_loop_hangup(int argc, char **argv) {
  const char *bank_path = argv[0];
  int reacq = !strcmp(argv[1], "reacq"), first_seed = atoi(argv[2]), seeds = atoi(argv[3]);
  double offset = atof(argv[4]), start_error = atof(argv[5]), worst_rms = 0;
  unsigned reg_offset[HANGUP_REGS], reg_value[HANGUP_REGS];
  int regs = 0, a, i, over = 0;
  long *lock_bits;
  if (seeds < 1) return 2;
  for (a = 6; a < argc && regs < HANGUP_REGS; a++)
    if (sscanf(argv[a], "reg=%x:%x", &reg_offset[regs], &reg_value[regs]) == 2) regs++;
  lock_bits = calloc((size_t)seeds, sizeof(long));
  for (i = 0; i < seeds; i++) {
    int seed = first_seed + i, s, t;
    struct media_read rd;
    void *m = als_mdl_create();
    als_model_t *model = (als_model_t *)m;
    long sector = reacq ? 1 : 0, c, k, n = 0, cycles, bits = 0, count = 0, step_bit;
    double from, to, square = 0, phase, *error, initial = 0, block_error = 0;
    int have_initial = 0, block_estimate = 0, block_level = 0;
    int64_t block_at = -1;
    rd.chan = als_chan_create(seed);
    als_chan_set(rd.chan, "t2_offset", offset);
    if (reacq) {
      phase = lock_phase_of(seed);
      als_chan_set(rd.chan, "t2_phase", phase);
      step_bit = media_sector_start(1) + 16;
      als_chan_set(rd.chan, "t2_step", start_error);
      als_chan_set(rd.chan, "t2_step_bit", (double)step_bit);
    } else {
      /* the loop starts at tau = 1/2, so the channel is placed start_error below it */
      double target = 0.5 - start_error;
      als_chan_set(rd.chan, "t2_phase", 0.0);
      phase = als_chan_true_tau(rd.chan, READ_LEAD) - target;
      phase -= floor(phase);
      als_chan_set(rd.chan, "t2_phase", phase);
      step_bit = 0;
    }
    for (s = 0; s <= sector + 1; s++)
      for (t = 1; t <= 2; t++) als_chan_write_sector(rd.chan, t, PREAMBLE, SYNC_MARK, SECTOR_BITS, ALS_CHAN_RANDOM);
    rd.start = READ_LEAD;
    from = sector ? als_chan_t2_instant(rd.chan, media_sector_start(sector)) : rd.start;
    to = from + HANGUP_WINDOW;
    rd.stop = ((long)to + 256) & ~1L;
    cycles = rd.stop / 2 + 400;
    error = calloc((size_t)cycles, sizeof(double));
    if (load_bank_file(m, bank_path)) return 2;
    als_mdl_apb_write(m, 0x0004, 4);
    als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
    als_mdl_apb_write(m, 0x0034, loop_gear);
    for (a = 0; a < regs; a++) {
      als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
      als_mdl_apb_write(m, (int)reg_offset[a], reg_value[a]);
    }
    for (c = 0; c < 8; c++) als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
    for (c = 0; c < cycles; c++) {
      int gate = 2 * c >= rd.start && 2 * c < rd.stop;
      als_mdl_cycle(m, 1, als_chan_sample(rd.chan, 1, 2 * c), als_chan_sample(rd.chan, 1, 2 * c + 1),
                    als_chan_sample(rd.chan, 2, 2 * c), als_chan_sample(rd.chan, 2, 2 * c + 1), gate);
      if (!model->itr.in_read || !gate) continue;
      k = rd.start + 2 * n;
      error[n] = wrap((double)model->itr.loop.tau / 16777216.0 - als_chan_true_tau(rd.chan, k));
      if (block_at < 0 && model->itr.tone_at > 0 && rd.start + 2 * (model->itr.tone_at - model->itr.c0) >= (long)from) {
        block_at = model->itr.tone_at;
        block_error = error[n];
        block_estimate = model->itr.tone_estimate;
        block_level = model->itr.tone_level;
      }
      if (!have_initial && (double)k >= als_chan_t2_instant(rd.chan, step_bit)) {
        initial = error[n];
        have_initial = 1;
      }
      n++;
    }
    for (k = 0; k < n; k++) {
      double index = rd.start + 2.0 * k;
      if (index < from || index >= to) continue;
      if (fabs(error[k]) > LOCK_LIMIT) bits = (long)ceil(index - from) + 2;
      if (index >= from + 400) {
        square += error[k] * error[k];
        count++;
      }
    }
    lock_bits[i] = bits;
    if (bits > LOCK_TARGET) over++;
    if (count && sqrt(square / count) > worst_rms) worst_rms = sqrt(square / count);
    printf("seed %d offset %+.0e %s error %+.4f: initial %+.4f lock %ld rms %.4f", seed, offset,
           reacq ? "reacq" : "start", start_error, initial, bits, count ? sqrt(square / count) : 0.0);
    if (block_at >= 0)
      printf(" tone block at bit %ld error %+.4f estimate %+d level %d", rd.start + 2 * (long)(block_at - model->itr.c0) - (long)from, block_error,
             block_estimate, block_level);
    printf("\n");
    fflush(stdout);
    free(error);
    als_mdl_free(m);
    als_chan_free(rd.chan);
  }
  qsort(lock_bits, (size_t)seeds, sizeof(long), compare_long);
  printf("summary %s offset %+.0e error %+.4f: %d reads, worst lock %ld bits, 95th percentile %ld, over %d: %d, "
         "worst rms %.4f\n",
         reacq ? "reacq" : "start", offset, start_error, seeds, lock_bits[seeds - 1],
         lock_bits[(int)ceil(0.95 * seeds) - 1], LOCK_TARGET, over, worst_rms);
  free(lock_bits);
  return over > 0 || worst_rms > RMS_TARGET;
}

/* Known-data LMS over two full sectors at zero noise and +2e-4, as all_transition_lms runs it: updates and
   their nonzero tap deltas, counted as the model queues them; pattern 0 is 1010 on both tracks, 1 random */
static int run_lms(int argc, char **argv) {
  int a, s, t;
  for (a = 2; a < argc; a++) {
    int seed = 0, random = 0;
    long c, i, updates = 0, nonzero[4] = {0, 0, 0, 0};
    int64_t last_effect = -1;
    struct media_read rd;
    void *m = als_mdl_create();
    als_model_t *model = (als_model_t *)m;
    const char *paths[2] = {argv[0], argv[1]};
    if (sscanf(argv[a], "%d:%d", &seed, &random) != 2) return 2;
    rd.chan = als_chan_create(seed);
    als_chan_set(rd.chan, "noiseless", 1.0);
    als_chan_set(rd.chan, "t2_offset", 2e-4);
    for (s = 0; s <= 2; s++)
      for (t = 1; t <= 2; t++)
        als_chan_write_sector(rd.chan, t, PREAMBLE, SYNC_MARK, SECTOR_BITS,
                              random ? ALS_CHAN_RANDOM : ALS_CHAN_ALL_TRANSITION);
    rd.start = READ_LEAD;
    rd.stop = (media_sector_start(2) + 128) & ~1L;
    for (i = 0; i < 2; i++)
      if (load_bank_file(m, paths[i]) != 0) return 2;
    als_mdl_apb_write(m, 0x0004, 4);
    als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
    als_mdl_apb_write(m, 0x0004, 3);
    for (c = 0; c < 8; c++) als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
    for (c = 0; c < rd.stop / 2 + 400; c++) {
      long k = 2 * c;
      int gate = k >= rd.start && k < rd.stop;
      als_mdl_cycle(m, 1, als_chan_sample(rd.chan, 1, k), als_chan_sample(rd.chan, 1, k + 1),
                    als_chan_sample(rd.chan, 2, k), als_chan_sample(rd.chan, 2, k + 1), gate);
      /* every known bit of the read is offered at its start */
      if (k == rd.start + 2)
        for (s = 0; s < 2; s++)
          for (t = 1; t <= 2; t++)
            for (i = 0; i < SECTOR_BITS; i += 2) {
              long first = media_sector_start(s) + HEADER_BITS + i;
              int pair = als_chan_bit(rd.chan, t, (int)first) | als_chan_bit(rd.chan, t, (int)first + 1) << 1;
              als_mdl_kd_beat(m, t, pair, i == 0);
            }
      /* updates wait in the queue until their effect cycle, so each is seen once before it applies */
      for (i = 0; i < model->lms.count; i++) {
        const als_lms_update_t *u = (const als_lms_update_t *)als_queue_at(&model->lms, i);
        int tap;
        if (u->effect <= last_effect) continue;
        last_effect = u->effect;
        updates++;
        for (tap = 0; tap < ALS_COEF_NUM; tap++) nonzero[tap / ALS_TAPS] += u->delta[tap] != 0;
      }
    }
    printf("seed %d %s: %ld lms updates, nonzero tap deltas F11 %ld F21 %ld F12 %ld F22 %ld\n", seed,
           random ? "random data" : "1010 on both tracks", updates, nonzero[0], nonzero[1], nonzero[2], nonzero[3]);
    als_mdl_free(m);
    als_chan_free(rd.chan);
  }
  return 0;
}

/* The burst hold on the bit-exact model. A read is lock:seed:offset (full sectors with the default noise, as in
   loop-lock), ber:seed:snr (media-noise sectors, as in twin-ber) or wrap:seed:offset:sigma (the zero-noise read of
   wrap_noise_burst with reader noise of the given sigma on 320 samples at the track-2 wrap after data bit 8,000).
   Per read: the tracking errors and their largest magnitude outside and inside the burst, the holds and held
   cycles with the BURST word given as burst=<word>, and for a burst read the track-2 slips against the same read
   without the burst and the pass-1 errors outside the spared bits; fails on an extra slip or such an error */
#define BURST_AFTER 8000
#define BURST_LEAD 32
#define BURST_SAMPLES 320
#define BURST_TAIL 16
#define BURST_SUMS 6
#define LOSS_STEP_BIT 300
#define LOSS_SPAN 8000

static unsigned burst_word = ALS_BURST_RESET;
/* sums over the last 4 to 32 tracking errors, then leaky sums acc += |et| - acc / 8 and / 16 */
static const int burst_sum_len[BURST_SUMS] = {4, 8, 16, 32, -3, -4};

struct xorshift {
  uint64_t state;
};

static void xorshift_seed(struct xorshift *g, uint64_t seed) {
  g->state = seed * 0x9E3779B97F4A7C15ULL + 0x2545F4914F6CDD1DULL;
  if (!g->state) g->state = 1;
}

static uint32_t xorshift_next(struct xorshift *g) {
  g->state ^= g->state >> 12;
  g->state ^= g->state << 25;
  g->state ^= g->state >> 27;
  return (uint32_t)((g->state * 0x2545F4914F6CDD1DULL) >> 32);
}

/* the testbench's burst sample: gaussian noise by Box-Muller, rounded and clipped to the adc range */
static int burst_sample(struct xorshift *g, int sample, double sigma) {
  double u1 = ((double)xorshift_next(g) + 0.5) / 4294967296.0;
  double u2 = ((double)xorshift_next(g) + 0.5) / 4294967296.0;
  long noisy = sample + lround(sigma * sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2));
  return noisy > 63 ? 63 : (noisy < -64 ? -64 : (int)noisy);
}

struct burst_stats {
  long trk, holds, held, over[12], slips, step, fall, settle;
  int worst_out, worst_in, first_over_in;
  long sum_worst_out[BURST_SUMS], sum_worst_in[BURST_SUMS];
  long hist[1025];
};

static const int burst_levels[12] = {64, 96, 128, 160, 192, 224, 256, 320, 384, 512, 768, 1000};

static void burst_stats_print(const char *what, const struct burst_stats *st, int burst) {
  int i;
  long above = 0, q999 = -1, q9999 = -1;
  for (i = 1024; i >= 0; i--) {
    above += st->hist[i];
    if (q9999 < 0 && above * 10000 > st->trk) q9999 = i;
    if (q999 < 0 && above * 1000 > st->trk) q999 = i;
  }
  printf("%s: tracking errors %ld, |et| 99.9%% %ld, 99.99%% %ld, largest outside the burst %d", what, st->trk, q999,
         q9999, st->worst_out);
  if (burst) printf(", inside %d", st->worst_in);
  printf("; over");
  for (i = 0; i < 12; i++) printf(" %d:%ld", burst_levels[i], st->over[i]);
  printf("; largest sums of |et| (outside/inside the burst), over");
  for (i = 0; i < BURST_SUMS; i++) {
    if (burst_sum_len[i] < 0)
      printf(" decaying by 1/%d: %ld", 1 << -burst_sum_len[i], st->sum_worst_out[i]);
    else
      printf(" %d: %ld", burst_sum_len[i], st->sum_worst_out[i]);
    if (burst) printf("/%ld", st->sum_worst_in[i]);
  }
  printf("; holds %ld, held cycles %ld", st->holds, st->held);
  if (burst) printf(", slips %ld", st->slips);
  printf("\n");
}

/* one read with the BURST word; burst cycles from..to - 1 of intake are marked, the errors of intake cycles up to
   BURST_TAIL after them counted inside */
static void *burst_read(void *chan, long start, long stop, const char *bank, const char *nn, unsigned frame,
                        long burst_from, long burst_to, double sigma, uint64_t noise_seed, struct burst_stats *st) {
  void *m = als_mdl_create();
  als_model_t *model = (als_model_t *)m;
  const char *paths[2] = {bank, nn};
  long c, cycles = stop / 2 + 400, recent[32] = {0};
  int lock_prev = 0;
  long n = 0, leak[2] = {0, 0};
  struct xorshift g;
  int p, i, lane;
  xorshift_seed(&g, noise_seed);
  for (p = 0; p < 2; p++)
    if (paths[p] && paths[p][0]) load_bank_file(m, paths[p]);
  als_mdl_apb_write(m, 0x0004, 4);
  als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
  if (frame) als_mdl_apb_write(m, 0x0014, frame);
  als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
  als_mdl_apb_write(m, 0x003C, burst_word);
  for (c = 0; c < 8; c++) als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
  for (c = 0; c < cycles; c++) {
    long k = 2 * c;
    int gate = k >= start && k < stop, x[2][2];
    const als_loop_t *l = &model->itr.loop;
    for (lane = 0; lane < 2; lane++) {
      x[0][lane] = als_chan_sample(chan, 1, k + lane);
      x[1][lane] = als_chan_sample(chan, 2, k + lane);
      if (k >= burst_from && k < burst_to && sigma > 0) {
        x[0][lane] = burst_sample(&g, x[0][lane], sigma);
        x[1][lane] = burst_sample(&g, x[1][lane], sigma);
      }
    }
    als_mdl_cycle(m, 1, x[0][0], x[0][1], x[1][0], x[1][1], gate);
    if (!gate || !model->itr.in_read) continue;
    if (st->step >= 0 && st->fall < 0 && lock_prev && !l->lock && k >= st->step) st->fall = k - st->step;
    if (st->step >= 0 && k >= st->step && k < st->step + LOSS_SPAN &&
        fabs(wrap((double)l->tau / 16777216.0 - als_chan_true_tau(chan, k))) > LOCK_LIMIT)
      st->settle = k - st->step;
    lock_prev = l->lock;
    for (lane = 0; lane < 2; lane++)
      if (model->itr.slots[c & 63].kind[lane]) st->slips++;
    st->holds += l->burst_start;
    st->held += l->burst_held;
    if (l->trk_seen) {
      int e = l->trk_err < 0 ? -l->trk_err : l->trk_err;
      long intake = c - ALS_LOOP_DLY_TRK;
      int inside = burst_to > burst_from && 2 * intake >= burst_from - 2 && 2 * intake < burst_to + 2 * BURST_TAIL;
      st->trk++;
      st->hist[e > 1024 ? 1024 : e]++;
      recent[n++ & 31] = e;
      for (i = 0; i < BURST_SUMS; i++) {
        long sum = 0;
        int j;
        if (burst_sum_len[i] < 0) {
          long *acc = &leak[-burst_sum_len[i] - 3];
          *acc += e - (*acc >> -burst_sum_len[i]);
          sum = *acc;
        }
        for (j = 0; j < burst_sum_len[i]; j++) sum += recent[(n - 1 - j) & 31];
        if (inside && sum > st->sum_worst_in[i]) st->sum_worst_in[i] = sum;
        if (!inside && sum > st->sum_worst_out[i]) st->sum_worst_out[i] = sum;
      }
      for (i = 0; i < 12; i++) st->over[i] += e > burst_levels[i];
      if (inside && e > st->worst_in) st->worst_in = e;
      if (!inside && e > st->worst_out) st->worst_out = e;
      if (inside && st->first_over_in < 0 && e > 256) st->first_over_in = (int)(2 * intake - burst_from);
    }
  }
  als_mdl_flush(m);
  return m;
}

/* pass-1 errors of track t outside the data bits from..to - 1 of sector 0 */
static long burst_errors(void *chan, void *m, const long spare_from[2], const long spare_to[2], long bits[2],
                         long errors[2]) {
  int sector[2] = {-1, -1}, lo, hi, llr[2], t;
  long pos[2] = {0, 0};
  while (als_mdl_step1_pop(m, &lo, &hi, &llr[0], &llr[1])) {
    unsigned ulo = (unsigned)lo;
    int type = (int)(ulo & 3u);
    for (t = 0; t < 2; t++) {
      int flags = (int)(ulo >> (t ? SR_DAT2 : SR_DAT1)) & 7;
      long at;
      if (type == ALS_ST_PAD || type == (t ? ALS_ST_SLIP1 : ALS_ST_SLIP2) || !(flags & 1)) continue;
      if (flags & 2) {
        sector[t]++;
        pos[t] = 0;
      }
      at = pos[t]++;
      if (sector[t] == 0 && at >= spare_from[t] && at < spare_to[t]) continue;
      errors[t] += (llr[t] > 0) != als_chan_bit(chan, t + 1, (int)(media_sector_start(sector[t]) + HEADER_BITS + at));
      bits[t]++;
    }
  }
  return errors[0] + errors[1];
}

static int run_loop_burst(int argc, char **argv) {
  const char *bank = argv[0], *nn_bank = argv[1];
  struct burst_stats total[3];
  const char *kinds[4] = {"lock", "ber", "wrap", "loss"};
  int a, s, t, result = 0;
  memset(total, 0, sizeof(total));
  for (t = 0; t < 3; t++) total[t].first_over_in = -1;
  for (a = 2; a < argc; a++) {
    int seed = 0, kind;
    double offset = 0, value = 0, sigma = 0;
    char what[16];
    struct burst_stats st;
    void *chan, *m;
    long start = READ_LEAD, stop, from = -1, to = -1;
    int sectors;
    if (!strncmp(argv[a], "burst=", 6)) {
      burst_word = (unsigned)strtoul(argv[a] + 6, NULL, 0);
      continue;
    }
    if (sscanf(argv[a], "%15[a-z]:%d:%lf:%lf", what, &seed, &value, &sigma) < 3) return 2;
    for (kind = 0; kind < 4 && strcmp(what, kinds[kind]); kind++)
      ;
    if (kind == 4) return 2;
    memset(&st, 0, sizeof(st));
    st.first_over_in = -1;
    st.step = -1;
    st.fall = -1;
    chan = als_chan_create(seed);
    sectors = kind == 1 ? 6 : (kind == 0 ? 3 : 2);
    if (kind == 3) {
      /* a half-bit track-2 step at bit 300 of the second preamble, after its interval, as in lock_loss_pos */
      st.step = media_sector_start(1) + LOSS_STEP_BIT;
      als_chan_set(chan, "t2_step", -0.5);
      als_chan_set(chan, "t2_step_bit", (double)st.step);
      st.step = (long)ceil(als_chan_t2_instant(chan, st.step));
    }
    if (kind == 1) {
      als_twin_media_channel(chan, value);
    } else {
      offset = value;
      if (kind == 2) als_chan_set(chan, "noiseless", 1.0);
      als_chan_set(chan, "t2_offset", offset);
      als_chan_set(chan, "t2_phase", lock_phase_of(seed));
    }
    for (s = 0; s <= sectors; s++)
      for (t = 1; t <= 2; t++) als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, SECTOR_BITS, ALS_CHAN_RANDOM);
    stop = (media_sector_start(sectors) + 128) & ~1L;
    if (kind == 2) {
      long wrap = HEADER_BITS + BURST_AFTER;
      while (fabs(als_chan_true_tau(chan, wrap + 1) - als_chan_true_tau(chan, wrap)) < 0.5) wrap++;
      from = (wrap - BURST_LEAD) & ~1L;
      to = from + BURST_SAMPLES;
    }
    m = burst_read(chan, start, stop, bank, kind == 1 ? nn_bank : NULL, kind == 1 ? MEDIA_FRAME : 0, from, to, sigma,
                   (uint64_t)seed * 7 + 6, &st);
    if (kind == 2) {
      struct burst_stats clean;
      long spare_from[2] = {from - HEADER_BITS - 128, from - HEADER_BITS - 144};
      long spare_to[2] = {to - HEADER_BITS + 128, to - HEADER_BITS + 2048 + 16};
      long bits[2] = {0, 0}, errors[2] = {0, 0};
      void *m0;
      memset(&clean, 0, sizeof(clean));
      clean.first_over_in = -1;
      m0 = burst_read(chan, start, stop, bank, NULL, 0, -1, -1, 0, 0, &clean);
      burst_errors(chan, m, spare_from, spare_to, bits, errors);
      printf("wrap seed %d offset %+.0e sigma %.0f burst samples %ld to %ld: first |et| over 256 at sample %+d of the "
             "burst, track-2 slips %ld (%ld without the burst), pass-1 errors outside the spared bits %ld of %ld "
             "(track 1) and %ld of %ld (track 2)\n",
             seed, offset, sigma, from, to - 1, st.first_over_in, st.slips, clean.slips, errors[0], bits[0], errors[1],
             bits[1]);
      if (st.slips != clean.slips || errors[0] || errors[1]) result = 1;
      als_mdl_free(m0);
    }
    if (kind == 3) {
      printf("loss seed %d offset %+.0e: T2_LOCK fell %ld bits after the step (limit 256), phase error within %.1f bit "
             "from %ld bits after it, holds %ld, held cycles %ld\n",
             seed, offset, st.fall, LOCK_LIMIT, st.settle, st.holds, st.held);
      if (st.fall < 0 || st.fall > 256) result = 1;
    }
    {
      char label[96];
      snprintf(label, sizeof label, "%s seed %d %s %g", kinds[kind], seed, kind == 1 ? "snr" : "offset", value);
      burst_stats_print(label, &st, kind == 2);
    }
    if (kind == 3) {
      fflush(stdout);
      als_mdl_free(m);
      als_chan_free(chan);
      continue;
    }
    total[kind].trk += st.trk;
    total[kind].holds += st.holds;
    total[kind].held += st.held;
    for (t = 0; t < 12; t++) total[kind].over[t] += st.over[t];
    for (t = 0; t <= 1024; t++) total[kind].hist[t] += st.hist[t];
    if (st.worst_out > total[kind].worst_out) total[kind].worst_out = st.worst_out;
    for (t = 0; t < BURST_SUMS; t++)
      if (st.sum_worst_out[t] > total[kind].sum_worst_out[t]) total[kind].sum_worst_out[t] = st.sum_worst_out[t];
    fflush(stdout);
    als_mdl_free(m);
    als_chan_free(chan);
  }
  for (t = 0; t < 2; t++)
    if (total[t].trk) burst_stats_print(t ? "all ber reads" : "all lock reads", &total[t], 0);
  printf("BURST 0x%08X\n", burst_word);
  return result;
}

int main(int argc, char **argv) {
  struct als_twin_config cfg;

  /* -w sets WARM_PEN of the model and the twin for the runs that follow */
  if (argc > 2 && !strcmp(argv[1], "-w")) {
    warm_pen = atoi(argv[2]) & ALS_DET_WARM_PEN_MASK;
    als_twin_warm_default(warm_pen);
    argc -= 2;
    argv += 2;
  }
  als_twin_default(&cfg);
  if (argc < 3) {
    fprintf(stderr, "usage: run_twin [-w warm-pen] loop bank-file | run_twin ber bank-file noiseless|snr-db ... |\n"
                    "       run_twin dump bank-file out-file seed|seed:runs-track:offset ... |\n"
                    "       run_twin media-ber bank-file nn-file sectors seed:snr-db ... |\n"
                    "       run_twin media-ber-model nn-bank-file bank-file nn-file sectors seed:snr-db ... |\n"
                    "       run_twin alltrans bank-file nn-bank-file nn-file seed:runs-track[:offset] ... |\n"
                    "       run_twin loop-freq bank-file sectors seed:offset ... |\n"
                    "       run_twin loop-late bank-file seed:offset:start:delay:track-1-1010|gain:seed:offset ... |\n"
                    "       run_twin freq-bound seed:offset:start:delay:track-1-1010 ... |\n"
                    "       run_twin loop-lock bank-file sectors seed:offset ... |\n"
                    "       run_twin loop-hangup bank-file start|reacq first-seed seeds offset error [reg=a:v] |\n"
                    "       run_twin lms bank-file nn-bank-file seed:random ... |\n"
                    "       run_twin loop-burst bank-file nn-bank-file [burst=word] lock:seed:offset|ber:seed:snr|"
                    "wrap:seed:offset:sigma ...\n");
    return 2;
  }
  if (!strcmp(argv[1], "dump")) return run_dump(argc - 2, argv + 2);
  if (!strcmp(argv[1], "media-ber")) return argc < 6 ? 2 : run_media_ber(argc - 2, argv + 2, NULL);
  if (!strcmp(argv[1], "media-ber-model")) return argc < 7 ? 2 : run_media_ber(argc - 3, argv + 3, argv[2]);
  if (!strcmp(argv[1], "alltrans")) return argc < 6 ? 2 : run_alltrans(argc - 2, argv + 2);
  if (!strcmp(argv[1], "loop-freq")) return argc < 5 ? 2 : run_loop_freq(argc - 2, argv + 2);
  if (!strcmp(argv[1], "loop-late")) return argc < 4 ? 2 : run_loop_late(argc - 2, argv + 2);
  if (!strcmp(argv[1], "freq-bound")) return run_freq_bound(argc - 2, argv + 2);
  if (!strcmp(argv[1], "loop-lock")) return argc < 5 ? 2 : run_loop_lock(argc - 2, argv + 2);
  if (!strcmp(argv[1], "loop-hangup")) return argc < 8 ? 2 : run_loop_hangup(argc - 2, argv + 2);
  if (!strcmp(argv[1], "lms")) return argc < 5 ? 2 : run_lms(argc - 2, argv + 2);
  if (!strcmp(argv[1], "loop-burst")) return argc < 5 ? 2 : run_loop_burst(argc - 2, argv + 2);
  if (als_twin_load_bank(&cfg, argv[2])) {
    fprintf(stderr, "cannot read bank %s\n", argv[2]);
    return 2;
  }
  if (!strcmp(argv[1], "loop")) return run_loop(&cfg);
  if (!strcmp(argv[1], "ber")) {
    return run_ber(&cfg, argc - 3, argv + 3);
  }
  fprintf(stderr, "unknown mode %s\n", argv[1]);
  return 2;
}
