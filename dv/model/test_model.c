#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "als_chan.h"
#include "als_model.h"
#include "als_model_int.h"

#define PREAMBLE 512
#define SYNC_MARK 0x1ACFFC1Du
#define SECTOR 36864
#define SECTOR_LEN (PREAMBLE + 32 + SECTOR)
#define TAPS 12
#define MAIN_TAP 5
#define LATENCY 590

static int failures;
static int checks;

static void check(int ok, const char *what)
{
    checks++;
    if (!ok) {
        failures++;
        printf("FAIL %s\n", what);
    }
}

/* bank words by offset within a bank window */
typedef struct {
    int coef[4][TAPS];
    unsigned own;
    unsigned cross;
    char source[256];
    char tag[16];
} bank_t;

static int load_bank(bank_t *b, const char *path)
{
    FILE *f = fopen(path, "r");
    char line[256];
    int seen = 0;

    if (!f)
        return -1;
    while (fgets(line, sizeof(line), f)) {
        unsigned offset;
        unsigned value;
        if (line[0] == '#' || sscanf(line, "%x %x", &offset, &value) != 2)
            continue;
        if (offset < 4 * 4 * TAPS && offset % 4 == 0) {
            int v = (int)(value & 1023);
            b->coef[offset / 4 / TAPS][offset / 4 % TAPS] = v >= 512 ? v - 1024 : v;
            seen++;
        } else if (offset == 0x100) {
            b->own = value;
            seen++;
        } else if (offset == 0x104) {
            b->cross = value;
            seen++;
        }
    }
    fclose(f);
    if (seen != 4 * TAPS + 2)
        return -1;
    snprintf(b->source, sizeof(b->source), "%s", path);
    snprintf(b->tag, sizeof(b->tag), "fitted");
    return 0;
}

/* least squares with gaussian elimination, n unknowns */
static int solve(double *a, double *rhs, int n)
{
    int i;
    int j;
    int k;

    for (i = 0; i < n; i++) {
        int pivot = i;
        for (j = i + 1; j < n; j++)
            if (fabs(a[j * n + i]) > fabs(a[pivot * n + i]))
                pivot = j;
        if (fabs(a[pivot * n + i]) < 1e-12)
            return -1;
        for (k = 0; k < n; k++) {
            double t = a[i * n + k];
            a[i * n + k] = a[pivot * n + k];
            a[pivot * n + k] = t;
        }
        {
            double t = rhs[i];
            rhs[i] = rhs[pivot];
            rhs[pivot] = t;
        }
        for (j = i + 1; j < n; j++) {
            double f = a[j * n + i] / a[i * n + i];
            for (k = i; k < n; k++)
                a[j * n + k] -= f * a[i * n + k];
            rhs[j] -= f * rhs[i];
        }
    }
    for (i = n - 1; i >= 0; i--) {
        for (k = i + 1; k < n; k++)
            rhs[i] -= a[i * n + k] * rhs[k];
        rhs[i] /= a[i * n + i];
    }
    return 0;
}

/* fallback bank: own targets (35, 21) on both tracks with no cross taps, F11 and F21 fitted by least
   squares on the noiseless channel at delay MAIN_TAP, F22 and F12 equal to them because the channel is
   symmetric in its readers. The tracking timing error scales with f0^2 + f1^2 and the default tracking
   gains assume about 1,700, so the target has that energy (1,666). A sharper shape such as (41, 5) would
   need main taps near 770, past the 10-bit coefficient range. */
static void fit_bank(bank_t *b)
{
    enum { N = 2 * TAPS, BITS = 20000 };
    const int g0 = 35;
    const int g1 = 21;
    void *chan = als_chan_create(7);
    double a[N * N];
    double rhs[N];
    double row[N];
    int i;
    int j;
    long k;

    als_chan_set(chan, "noiseless", 1);
    als_chan_set(chan, "t2_offset", 0);
    als_chan_write_sector(chan, 1, 0, 0, BITS, ALS_CHAN_RANDOM);
    als_chan_write_sector(chan, 2, 0, 0, BITS, ALS_CHAN_RANDOM);
    memset(a, 0, sizeof(a));
    memset(rhs, 0, sizeof(rhs));
    for (k = 40; k < BITS - 40; k++) {
        double want = g0 * (als_chan_bit(chan, 1, (int)(k - MAIN_TAP)) ? 1.0 : -1.0) +
                      g1 * (als_chan_bit(chan, 1, (int)(k - MAIN_TAP - 1)) ? 1.0 : -1.0);
        for (i = 0; i < TAPS; i++) {
            row[i] = als_chan_sample(chan, 1, k - i) / 128.0;
            row[TAPS + i] = als_chan_sample(chan, 2, k - i) / 128.0;
        }
        for (i = 0; i < N; i++) {
            rhs[i] += row[i] * want;
            for (j = 0; j < N; j++)
                a[i * N + j] += row[i] * row[j];
        }
    }
    solve(a, rhs, N);
    {
        double mse = 0;
        long count = 0;
        for (k = 40; k < BITS - 40; k++) {
            double y = 0;
            for (i = 0; i < TAPS; i++)
                y += rhs[i] * als_chan_sample(chan, 1, k - i) / 128.0 + rhs[TAPS + i] * als_chan_sample(chan, 2, k - i) / 128.0;
            y -= g0 * (als_chan_bit(chan, 1, (int)(k - MAIN_TAP)) ? 1.0 : -1.0) +
                 g1 * (als_chan_bit(chan, 1, (int)(k - MAIN_TAP - 1)) ? 1.0 : -1.0);
            mse += y * y;
            count++;
        }
        printf("fallback fit mse %.3f against the target (%d, %d)\n", mse / count, g0, g1);
    }
    for (i = 0; i < TAPS; i++) {
        double c11 = floor(rhs[i] + 0.5);
        double c21 = floor(rhs[TAPS + i] + 0.5);
        c11 = c11 > 511 ? 511 : (c11 < -512 ? -512 : c11);
        c21 = c21 > 511 ? 511 : (c21 < -512 ? -512 : c21);
        b->coef[0][i] = (int)c11;
        b->coef[1][i] = (int)c21;
        b->coef[2][i] = (int)c21;
        b->coef[3][i] = (int)c11;
    }
    b->own = (unsigned)g0 | (unsigned)g1 << 8 | (unsigned)g0 << 16 | (unsigned)g1 << 24;
    b->cross = 0;
    snprintf(b->source, sizeof(b->source), "least-squares fallback, own targets (%d, %d)", g0, g1);
    snprintf(b->tag, sizeof(b->tag), "fallback");
    als_chan_free(chan);
}

static void idle(void *m, int cycles)
{
    while (cycles-- > 0)
        als_mdl_cycle(m, 0, 0, 0, 0, 0, 0);
}

/* the bank goes into bank 1, which is free after reset, and a swap between reads activates it */
static void install_bank(void *m, const bank_t *b)
{
    int f;
    int i;
    int err;

    for (f = 0; f < 4; f++)
        for (i = 0; i < TAPS; i++) {
            idle(m, 1);
            check(als_mdl_apb_write_err(m, 0x2000 + 4 * (TAPS * f + i)) == 0, "bank 1 write allowed");
            als_mdl_apb_write(m, 0x2000 + 4 * (TAPS * f + i), (unsigned)b->coef[f][i] & 1023u);
        }
    idle(m, 1);
    als_mdl_apb_write(m, 0x2100, b->own);
    idle(m, 1);
    als_mdl_apb_write(m, 0x2104, b->cross);
    idle(m, 1);
    check(als_mdl_apb_write_err(m, 0x1000) == 1, "active bank write refused");
    als_mdl_apb_write(m, 0x0004, 4);
    idle(m, 1);
    check((als_mdl_apb_read(m, 0x0008, &err) & 8u) != 0, "swap pending");
    idle(m, 2);
    check(als_mdl_active_bank(m) == 1, "swap applied between reads");
    check(als_mdl_apb_read(m, 0x2014, &err) == (unsigned)b->coef[0][5] && err == 0, "coefficient read back");
}

/* sectors of both tracks read as one long read in noiseless mode */
static void sector_test(const bank_t *b, double offset, int sectors)
{
    void *chan = als_chan_create(11);
    void *m = als_mdl_create();
    long samples = (long)sectors * SECTOR_LEN + 300;
    long cycles = samples / 2;
    long c;
    long start;
    int t;
    char what[200];

    als_chan_set(chan, "noiseless", 1);
    als_chan_set(chan, "t2_offset", offset);
    for (t = 1; t <= 2; t++)
        for (c = 0; c <= sectors; c++)
            als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);

    install_bank(m, b);
    idle(m, 10);
    start = als_mdl_cycle_count(m);
    for (c = 0; c < cycles; c++)
        als_mdl_cycle(m, 1, als_chan_sample(chan, 1, 2 * c), als_chan_sample(chan, 1, 2 * c + 1),
                      als_chan_sample(chan, 2, 2 * c), als_chan_sample(chan, 2, 2 * c + 1), 1);
    idle(m, 40);
    als_mdl_flush(m);

    for (t = 1; t <= 2; t++) {
        long bits = 0;
        long errors = 0;
        long beats = 0;
        long bad_last = 0;
        long late = 0;
        long max_late = 0;
        long offset_min = 1L << 40;
        long offset_max = -(1L << 40);
        int tdata;
        int tkeep;
        int tlast;
        int due;
        int depart;
        int prev_depart = -1;
        long order_errors = 0;
        int stamp0;
        int stamp1;
        long latency_max = 0;
        long due_errors = 0;

        while (als_mdl_beat_pop_stamped(m, t, &tdata, &tkeep, &tlast, &due, &depart, &stamp0, &stamp1)) {
            int lane;
            beats++;
            if (depart - stamp0 > latency_max)
                latency_max = depart - stamp0;
            if (depart - stamp1 > latency_max)
                latency_max = depart - stamp1;
            if (due - stamp0 != LATENCY)
                due_errors++;
            for (lane = 0; lane < 2; lane++) {
                int v;
                long sector;
                long index;
                if (!(tkeep >> lane & 1))
                    continue;
                v = (tdata >> (8 * lane)) & 63;
                v = v >= 32 ? v - 64 : v;
                sector = bits / SECTOR;
                index = sector * SECTOR_LEN + PREAMBLE + 32 + bits % SECTOR;
                if (sector >= sectors || (v > 0) != als_chan_bit(chan, t, (int)index))
                    errors++;
                if (v == 0)
                    errors++;
                bits++;
            }
            if (tlast != (bits % SECTOR == 0) || tkeep != 3)
                bad_last++;
            if (depart <= prev_depart)
                order_errors++;
            prev_depart = depart;
            if (depart - due > max_late)
                max_late = depart - due;
            if (depart > due)
                late++;
            if (t == 1) {
                long first = bits - (tkeep == 3 ? 2 : 1);
                long earlier = first / SECTOR * SECTOR_LEN + PREAMBLE + 32 + first % SECTOR;
                long delta = (due - LATENCY - start) - earlier / 2;
                if (delta < offset_min)
                    offset_min = delta;
                if (delta > offset_max)
                    offset_max = delta;
            }
        }
        printf("%s bank, offset %+.0e, track %d: %ld bits, %ld beats, %ld bit errors, %ld tlast/tkeep errors, "
               "max lateness %ld, max llr latency %ld\n",
               b->tag, offset, t, bits, beats, errors, bad_last, max_late, latency_max);
        snprintf(what, sizeof(what), "%s bank, offset %+.0e track %d delivers every data bit once", b->tag, offset, t);
        check(bits == (long)sectors * SECTOR, what);
        snprintf(what, sizeof(what), "%s bank, offset %+.0e track %d hard decisions equal written bits", b->tag, offset, t);
        check(errors == 0, what);
        snprintf(what, sizeof(what), "%s bank, offset %+.0e track %d tlast at every sector end", b->tag, offset, t);
        check(bad_last == 0, what);
        snprintf(what, sizeof(what), "%s bank, offset %+.0e track %d beats leave in order", b->tag, offset, t);
        check(order_errors == 0, what);
        if (t == 1) {
            snprintf(what, sizeof(what), "%s bank, offset %+.0e track 1 due times at a fixed delay", b->tag, offset);
            check(offset_min == offset_max && late == 0, what);
        } else {
            snprintf(what, sizeof(what), "%s bank, offset %+.0e track 2 at most 10 cycles late", b->tag, offset);
            check(max_late <= 10, what);
        }
        snprintf(what, sizeof(what), "%s bank, offset %+.0e track %d beats due at their earlier llr", b->tag, offset,
                 t);
        check(due_errors == 0, what);
        snprintf(what, sizeof(what), "%s bank, offset %+.0e track %d every llr within %d cycles of its stamp", b->tag,
                 offset, t, LATENCY + 10);
        check(latency_max <= LATENCY + 10, what);
    }
    {
        int spread = als_mdl_spread_max(m);
        printf("%s bank, offset %+.0e, metric spread %d\n", b->tag, offset, spread);
        snprintf(what, sizeof(what), "%s bank, offset %+.0e metric spread within 1533", b->tag, offset);
        check(spread >= 0 && spread <= 1533, what);
    }
    als_mdl_free(m);
    als_chan_free(chan);
}

/* noisy read, for the spread bound under wrong decisions */
static void noisy_spread_test(const bank_t *b)
{
    void *chan = als_chan_create(23);
    void *m = als_mdl_create();
    long c;
    int spread;

    als_chan_set(chan, "snr_db", 8);
    als_chan_set(chan, "t2_offset", 5e-4);
    als_chan_write_sector(chan, 1, PREAMBLE, SYNC_MARK, 8000, ALS_CHAN_RANDOM);
    als_chan_write_sector(chan, 2, PREAMBLE, SYNC_MARK, 8000, ALS_CHAN_RANDOM);
    install_bank(m, b);
    for (c = 0; c < 4000; c++)
        als_mdl_cycle(m, 1, als_chan_sample(chan, 1, 2 * c), als_chan_sample(chan, 1, 2 * c + 1),
                      als_chan_sample(chan, 2, 2 * c), als_chan_sample(chan, 2, 2 * c + 1), 1);
    idle(m, 40);
    als_mdl_flush(m);
    spread = als_mdl_spread_max(m);
    printf("noisy read metric spread %d\n", spread);
    check(spread >= 0 && spread <= 1533, "noisy read metric spread within 1533");
    als_mdl_free(m);
    als_chan_free(chan);
}

/* random step records with the largest branch metrics, slips 64 steps apart */
static void random_spread_test(void)
{
    enum { N = 64 * 40 + 32 };
    static int lo[N];
    static int hi[N];
    static int l1[N];
    static int l2[N];
    void *d = als_mdl_det_create();
    unsigned seed = 12345;
    int n;
    int spread;

    for (n = 0; n < N; n++) {
        int type = n % 64 == 17 ? 1 + (n / 64) % 2 : 0;
        int y1;
        int y2;
        seed = seed * 1103515245u + 12345u;
        y1 = (int)(seed >> 24) - 128;
        seed = seed * 1103515245u + 12345u;
        y2 = (int)(seed >> 24) - 128;
        if (n >= N - 32)
            type = 3;
        lo[n] = (int)((unsigned)type | ((seed >> 8) & 15u) << 2 | ((unsigned)y1 & 1u) << 31);
        hi[n] = (int)((((unsigned)y1 & 255u) >> 1) | ((unsigned)y2 & 255u) << 7);
        if (type == 3)
            lo[n] = 3, hi[n] = 0;
    }
    for (n = 0; n < N; n++)
        als_mdl_det_push(d, lo[n], hi[n]);
    als_mdl_det_finish(d, 0, 0x7f817f81u, 0x40c040c0u, 0, 0);
    spread = als_mdl_det_spread(d);
    printf("random records metric spread %d\n", spread);
    check(spread >= 0 && spread <= 1533, "random records metric spread within 1533");
    als_mdl_det_free(d);

    /* the array entry point agrees with the handle entry point */
    als_mdl_det_run(lo, hi, N, 0, 0x7f817f81u, 0x40c040c0u, l1, l2);
    d = als_mdl_det_create();
    for (n = 0; n < N; n++)
        als_mdl_det_push(d, lo[n], hi[n]);
    als_mdl_det_finish(d, 0, 0x7f817f81u, 0x40c040c0u, 0x7f817f81u, 0x40c040c0u);
    for (n = 0; n < N; n++) {
        int a;
        int b;
        als_mdl_det_get(d, n, &a, &b);
        if (a != l1[n] || b != l2[n])
            break;
    }
    check(n == N, "det_run agrees with det_push");
    als_mdl_det_free(d);
}

/* farrow against cubic lagrange in double */
static void farrow_test(void)
{
    unsigned seed = 99;
    long worst_violation = 0;
    double worst = 0;
    int n;

    for (n = 0; n < 200000; n++) {
        int x[4];
        int i;
        int mu;
        double u;
        double exact;
        double h1;
        double bound;
        int fixed;
        for (i = 0; i < 4; i++) {
            seed = seed * 1103515245u + 12345u;
            x[i] = (int)(seed >> 25) - 64;
        }
        seed = seed * 1103515245u + 12345u;
        mu = (int)(seed >> 26);
        u = mu / 64.0;
        exact = 2.0 * (-u * (u - 1) * (u - 2) / 6 * x[0] + (u + 1) * (u - 1) * (u - 2) / 2 * x[1] -
                       (u + 1) * u * (u - 2) / 2 * x[2] + (u + 1) * u * (u - 1) / 6 * x[3]);
        h1 = 3.0 * (exact - 2.0 * x[1]);
        /* three floors lose under 3 in h1, 171/512 exceeds 1/3 by 1/1536, the final rounding 1/2 */
        bound = 1.0 + fabs(h1) / 1536.0 + 0.5 + 1e-9;
        if (exact > 127)
            exact = 127;
        if (exact < -128)
            exact = -128;
        fixed = als_mdl_farrow(x[0], x[1], x[2], x[3], mu);
        if (fabs(fixed - exact) > worst)
            worst = fabs(fixed - exact);
        if (fabs(fixed - exact) > bound)
            worst_violation++;
        if (mu == 0 && fixed != 2 * x[1])
            worst_violation++;
    }
    printf("farrow: worst deviation %.3f half-samples, %ld outside the rounding bound\n", worst, worst_violation);
    check(worst_violation == 0, "farrow within its rounding bound");
}

#define TAU_UNIT 16777216
#define TAU_LO (-3 * TAU_UNIT / 8)
#define TAU_HI (11 * TAU_UNIT / 8 - 1)

static unsigned rand24(unsigned *seed)
{
    *seed = *seed * 1103515245u + 12345u;
    return *seed >> 8;
}

typedef struct {
    long slips;
    long close;
    long doubles;
    long outside;
    long clamped;
    long gap_min;
    long last;
} slip_tally_t;

static void tally_tau(slip_tally_t *t, int64_t tau)
{
    if (tau < TAU_LO || tau > TAU_HI)
        t->outside++;
    if (tau == TAU_LO || tau == TAU_HI)
        t->clamped++;
}

static void tally_slip(slip_tally_t *t, long k, int kind)
{
    if (!kind)
        return;
    t->slips++;
    if (t->last >= 0 && k - t->last < ALS_SLIP_GAP)
        t->close++;
    if (t->last >= 0 && (t->gap_min < 0 || k - t->last < t->gap_min))
        t->gap_min = k - t->last;
    t->last = k;
}

/* error of a drive segment: random, held at either end of the 11-bit range, or alternating */
static int drive_error(unsigned *seed, int mode, long c)
{
    switch (mode) {
    case 0:
        return (int)(rand24(seed) & 2047u) - 1024;
    case 1:
        return 1023;
    case 2:
        return -1024;
    default:
        return c & 1 ? 1023 : -1024;
    }
}

/* the loop alone with every gain at 15 and free errors of both kinds, reads and acquisition starts */
static void slip_guard_words_test(void)
{
    als_loop_cfg_t cfg;
    als_loop_t loop;
    als_loop_slots_t slots;
    slip_tally_t t = {0, 0, 0, 0, 0, -1, -1};
    unsigned seed = 2024;
    long c = 0;
    long counts = 0;
    int read;
    char what[256];

    memset(&cfg, 0, sizeof(cfg));
    cfg.acq_kp = 15;
    cfg.acq_ki = 15;
    cfg.trk_kp = 15;
    cfg.trk_ki = 15;
    cfg.trk_ki2 = 15;
    cfg.gear_len = 1023;
    cfg.lock_thr = 48;
    cfg.lock_down = 3;
    cfg.lock_on = 40;
    cfg.lock_off = 12;
    for (read = 0; read < 200; read++) {
        long cycles = 1 + (long)(rand24(&seed) % 12000u);
        long c0 = c;
        long segment = 0;
        int mode = 0;

        cfg.acq_len = (int)(rand24(&seed) % 1024u);
        als_loop_start(&loop, c);
        t.last = -1;
        for (; c < c0 + cycles; c++) {
            int lane;
            if (--segment <= 0) {
                segment = 1 + (long)(rand24(&seed) % 400u);
                mode = (int)(rand24(&seed) & 3u);
            }
            if (rand24(&seed) % 1500u == 0)
                als_loop_acq_start(&loop, c + ALS_LOOP_ACQ_START);
            als_loop_post(&loop, &cfg, c + ALS_LOOP_DLY_ACQ, drive_error(&seed, mode, c), 1);
            als_loop_post(&loop, &cfg, c + ALS_LOOP_DLY_TRK, drive_error(&seed, mode, c), 0);
            als_loop_cycle(&loop, &cfg, c, &slots);
            for (lane = 0; lane < 2; lane++) {
                tally_slip(&t, 2 * (c - c0) + lane, slots.kind[lane]);
                tally_tau(&t, slots.tau_bit[lane]);
            }
            tally_tau(&t, loop.tau);
            if (slots.kind[0] && slots.kind[1])
                t.doubles++;
            if (slots.n != 2 + (slots.kind[0] == 1) + (slots.kind[1] == 1) - (slots.kind[0] == 2) -
                              (slots.kind[1] == 2))
                counts++;
        }
    }
    snprintf(what, sizeof(what),
             "free loop words: %ld cycles, %ld slips, %ld closer than %d bits, least gap %ld, %ld cycles with two, "
             "%ld phases outside, %ld at a clamp, %ld sample counts wrong",
             c, t.slips, t.close, ALS_SLIP_GAP, t.gap_min, t.doubles, t.outside, t.clamped, counts);
    printf("%s\n", what);
    check(t.slips > 10000 && t.clamped > 0 && t.close == 0 && t.doubles == 0 && t.outside == 0 && counts == 0 &&
              t.gap_min == ALS_SLIP_GAP,
          what);
}

/* the loop unit at the largest gains on a near-full-scale tone, with free tracking errors and framing starts */
static void slip_guard_tone_test(void)
{
    void *h = als_mdl_itr_create();
    slip_tally_t t = {0, 0, 0, 0, 0, -1, -1};
    unsigned seed = 77;
    long c;
    long c0 = 0;
    long bits = 0;
    int prev_rd = 0;
    int rd = 0;
    long left = 0;
    char what[256];

    als_mdl_itr_config(h, 15, 15, 15, 15, 1023, 0x00004000u, 0x0C280330u);
    als_mdl_itr_gear(h, 0x03FF001Fu);
    for (c = 0; c < 1500000; c++) {
        int kind;
        int bin;
        int n;
        int r1[3];
        int r2[3];
        int lock;
        int x[2];
        int lane;
        int64_t tau;

        if (--left <= 0) {
            rd = !rd;
            left = rd ? 2000 + (long)(rand24(&seed) % 60000u) : 1 + (long)(rand24(&seed) % 40u);
        }
        for (lane = 0; lane < 2; lane++) {
            double v = 70.0 * sin(M_PI / 2 * (2 * c + lane) + 0.3);
            x[lane] = v > 63 ? 63 : (v < -64 ? -64 : (int)lrint(v));
        }
        als_mdl_itr_cycle(h, rd, x[0] & 127, x[1] & 127, x[0] & 127, x[1] & 127,
                          (int)(rand24(&seed) & 2047u), (int)(rand24(&seed) & 1u), &kind, &bin, &n, r1, r2, &lock);
        if (rd && rand24(&seed) % 3000u == 0)
            als_mdl_itr_pre2(h);
        tau = als_mdl_itr_tau(h);
        if (rd)
            tally_tau(&t, tau);

        /* outputs of the previous cycle */
        if (prev_rd) {
            if (c - 1 == c0)
                t.last = -1;
            for (lane = 0; lane < 2; lane++)
                tally_slip(&t, 2 * (c - 1 - c0) + lane, (kind >> (2 * lane)) & 3);
            if ((kind & 3) && (kind >> 2))
                t.doubles++;
            bits += 2;
        }
        if (rd && !prev_rd)
            c0 = c;
        prev_rd = rd;
    }
    snprintf(what, sizeof(what),
             "tone at the largest gains: %ld bits, %ld slips, %ld closer than %d bits, least gap %ld, %ld cycles "
             "with two, %ld phases outside, %ld at a clamp",
             bits, t.slips, t.close, ALS_SLIP_GAP, t.gap_min, t.doubles, t.outside, t.clamped);
    printf("%s\n", what);
    check(t.slips > 1000 && t.close == 0 && t.doubles == 0 && t.outside == 0 && t.gap_min == ALS_SLIP_GAP, what);
    als_mdl_itr_free(h);
}

/* loop filter against a separate reading of the rule: errors applied 10 and 16 cycles late by the mode of
   their own cycle, none in e + 10 to e + 15 after an interval ending at e, the integrator in 2^-32 units,
   the gear count cleared by every acquisition error, and with FHOLD an interval that starts while T2_LOCK
   is set applies its acquisition errors without the integral term and keeps the gear count */
static int64_t floor_shift(int64_t x, int n)
{
    return x >= 0 ? x / ((int64_t)1 << n) : -((-x + ((int64_t)1 << n) - 1) / ((int64_t)1 << n));
}

static int64_t clamp64(int64_t x, int64_t limit) { return x > limit ? limit : (x < -limit ? -limit : x); }

static int acquiring(const long *starts, int count, int length, long c)
{
    int i;

    for (i = count - 1; i >= 0; i--)
        if (starts[i] <= c)
            return c < starts[i] + length;
    return 0;
}

static int latest_start(const long *starts, int count, long c)
{
    int i;

    for (i = count - 1; i >= 0; i--)
        if (starts[i] <= c)
            return i;
    return -1;
}

static void gear_random_test(void)
{
    enum { CYCLES = 6000, STARTS = 24 };
    static int err_acq[CYCLES];
    static int err_trk[CYCLES];
    static int lock_after[CYCLES];
    const int64_t integ_max = ((int64_t)1 << 23) - 256;
    als_loop_cfg_t cfg;
    als_loop_t loop;
    als_loop_slots_t slots;
    unsigned seed = 4242;
    long mismatches = 0;
    long slow = 0;
    long fast = 0;
    long clamped = 0;
    long dropped = 0;
    long held = 0;
    int read;
    char what[384];

    memset(&cfg, 0, sizeof(cfg));
    cfg.lock_thr = 48;
    cfg.lock_down = 3;
    cfg.lock_on = 40;
    cfg.lock_off = 12;
    for (read = 0; read < 120; read++) {
        long starts[STARTS];
        int nstarts = 1;
        int64_t integ = 0;
        int count = 0;
        long c;

        cfg.acq_kp = (int)(rand24(&seed) % 16u);
        cfg.acq_ki = (int)(rand24(&seed) % 16u);
        cfg.trk_kp = (int)(rand24(&seed) % 16u);
        cfg.trk_ki = (int)(rand24(&seed) % 16u);
        cfg.trk_ki2 = (int)(rand24(&seed) % 32u);
        cfg.acq_len = (int)(rand24(&seed) % 4u == 0 ? rand24(&seed) % 20u : rand24(&seed) % 200u);
        cfg.gear_len = (int)(read % 5 == 0 ? 1023u : (read % 5 == 1 ? 0u : rand24(&seed) % 1024u));
        cfg.fhold = read % 2;
        als_loop_start(&loop, 0);
        starts[0] = 0;
        for (c = 0; c < CYCLES; c++) {
            int magnitude = read % 3 == 0 ? 1023 : 15;
            int64_t ea = 0;
            int64_t et = 0;
            int acq_applied;
            int trk_applied;
            int hold = 0;
            int64_t w;
            long x;
            int kt;

            err_acq[c] = (int)(rand24(&seed) % (2u * magnitude + 1)) - magnitude;
            err_trk[c] = (int)(rand24(&seed) % (2u * magnitude + 1)) - magnitude;
            if (nstarts < STARTS && rand24(&seed) % 400u == 0) {
                starts[nstarts++] = c + ALS_LOOP_ACQ_START;
                als_loop_acq_start(&loop, c + ALS_LOOP_ACQ_START);
            }
            als_loop_post(&loop, &cfg, c + ALS_LOOP_DLY_ACQ, err_acq[c], 1);
            als_loop_post(&loop, &cfg, c + ALS_LOOP_DLY_TRK, err_trk[c], 0);
            als_loop_cycle(&loop, &cfg, c, &slots);

            acq_applied = c >= ALS_LOOP_DLY_ACQ && acquiring(starts, nstarts, cfg.acq_len, c - ALS_LOOP_DLY_ACQ);
            trk_applied = c >= ALS_LOOP_DLY_TRK && !acq_applied &&
                          !acquiring(starts, nstarts, cfg.acq_len, c - ALS_LOOP_DLY_TRK);
            for (x = c - 15; x <= c - 10; x++)
                if (x > 0 && trk_applied && !acquiring(starts, nstarts, cfg.acq_len, x) &&
                    acquiring(starts, nstarts, cfg.acq_len, x - 1)) {
                    trk_applied = 0;
                    dropped++;
                }
            if (acq_applied) {
                long start = starts[latest_start(starts, nstarts, c - ALS_LOOP_DLY_ACQ)];
                ea = err_acq[c - ALS_LOOP_DLY_ACQ];
                hold = cfg.fhold && start > 0 && lock_after[start - 1];
                held += hold;
            }
            if (trk_applied)
                et = err_trk[c - ALS_LOOP_DLY_TRK];

            w = floor_shift(integ, 8) + ea * ((int64_t)1 << cfg.acq_kp) + et * ((int64_t)1 << cfg.trk_kp);
            w = clamp64(w, (1 << 22) - 1);
            if (acq_applied && !hold)
                count = 0;
            kt = count < cfg.gear_len ? cfg.trk_ki + 8 : cfg.trk_ki2;
            if (trk_applied && count < cfg.gear_len)
                fast++;
            else if (trk_applied)
                slow++;
            integ = clamp64(integ + (hold ? 0 : ea * ((int64_t)1 << (cfg.acq_ki + 8))) + et * ((int64_t)1 << kt),
                            integ_max);
            if (trk_applied && count < cfg.gear_len)
                count++;
            lock_after[c] = loop.lock;
            if (integ == integ_max || integ == -integ_max)
                clamped++;
            if (loop.word != w || loop.integ != integ)
                mismatches++;
        }
    }
    snprintf(what, sizeof(what),
             "loop filter with gear: %d reads, %ld fast and %ld slow tracking errors, %ld dropped after an interval, "
             "%ld acquisition errors with the frequency hold, %ld cycles at the integrator limit, %ld mismatches",
             read, fast, slow, dropped, held, clamped, mismatches);
    printf("%s\n", what);
    check(mismatches == 0 && fast > 10000 && slow > 10000 && held > 1000 && clamped > 0 && dropped > 0, what);
}

/* a constant tracking error of one: 2^(TRK_KI + 8) for GEAR_LEN errors after each interval, then 2^TRK_KI2 */
static void gear_directed_test(int gear_len)
{
    als_loop_cfg_t cfg;
    als_loop_t loop;
    als_loop_slots_t slots;
    int64_t prev = 0;
    long c;
    long bad = 0;
    long steps[3] = {0, 0, 0};
    char what[160];

    memset(&cfg, 0, sizeof(cfg));
    cfg.trk_ki = 2;
    cfg.trk_ki2 = 3;
    cfg.gear_len = gear_len;
    cfg.acq_len = 20;
    cfg.lock_on = 40;
    als_loop_start(&loop, 0);
    als_loop_acq_start(&loop, 2000);
    for (c = 0; c < 4000; c++) {
        int64_t want;
        int64_t step;
        als_loop_post(&loop, &cfg, c + ALS_LOOP_DLY_ACQ, 0, 1);
        als_loop_post(&loop, &cfg, c + ALS_LOOP_DLY_TRK, 1, 0);
        als_loop_cycle(&loop, &cfg, c, &slots);
        step = loop.integ - prev;
        prev = loop.integ;

        /* intervals 0..19 and 2000..2019; the tracking errors of 1984..1993 land before the second
           interval's first acquisition error */
        if (c < 36 || (c >= 2010 && c < 2036))
            want = 0;
        else if ((c < 2000 && c - 36 < gear_len) || (c >= 2036 && c - 2036 < gear_len))
            want = 1 << 10;
        else
            want = 1 << 3;
        if (step != want)
            bad++;
        steps[want == 0 ? 0 : (want == 8 ? 2 : 1)]++;
        if (loop.word != floor_shift(loop.integ - step, 8) + (c >= 36 && !(c >= 2010 && c < 2036)))
            bad++;
    }
    snprintf(what, sizeof(what), "gear of GEAR_LEN %d: %ld held, %ld fast, %ld slow cycles, %ld wrong", gear_len,
             steps[0], steps[1], steps[2], bad);
    printf("%s\n", what);
    check(bad == 0, what);
}

/* branch metric against the expected values in double */
static void bm_test(void)
{
    unsigned seed = 4242;
    long bad = 0;
    int n;

    for (n = 0; n < 200000; n++) {
        unsigned own;
        unsigned cross;
        int type;
        int bin;
        int y1;
        int y2;
        int state;
        int a;
        int b;
        int shift;
        int lo;
        int hi;
        int fixed;
        double g[8];
        double t;
        double s3, s2, s1, s0, A, B;
        double e1 = 0, e2 = 0, d1, d2, sq, ref;
        int i;

        seed = seed * 1103515245u + 12345u;
        own = seed;
        seed = seed * 1103515245u + 12345u;
        cross = seed;
        seed = seed * 1103515245u + 12345u;
        type = (int)(seed >> 30);
        bin = (int)(seed >> 26) & 15;
        state = (int)(seed >> 22) & 15;
        a = (int)(seed >> 21) & 1;
        b = (int)(seed >> 20) & 1;
        shift = (int)(seed >> 16) & 7;
        seed = seed * 1103515245u + 12345u;
        y1 = (int)(seed >> 24) - 128;
        y2 = (int)((seed >> 16) & 255) - 128;
        lo = (int)((unsigned)type | (unsigned)bin << 2 | ((unsigned)y1 & 1u) << 31);
        hi = (int)((((unsigned)y1 & 255u) >> 1) | ((unsigned)y2 & 255u) << 7);
        fixed = als_mdl_det_bm(lo, hi, shift, own, cross, state, a, b);

        for (i = 0; i < 4; i++) {
            g[i] = (signed char)(own >> (8 * i));
            g[4 + i] = (signed char)(cross >> (8 * i));
        }
        t = (2 * bin + 1) / 32.0;
        s3 = state & 8 ? 1 : -1;
        s2 = state & 4 ? 1 : -1;
        s1 = state & 2 ? 1 : -1;
        s0 = state & 1 ? 1 : -1;
        A = a ? 1 : -1;
        B = b ? 1 : -1;
        /* g0 g1 f0 f1 c0 c1 d0 d1 */
        if (type == 0) {
            e1 = g[0] * s3 + g[1] * s2 + t * g[4] * B + ((1 - t) * g[4] + t * g[5]) * s1 + (1 - t) * g[5] * s0;
            e2 = g[2] * B + g[3] * s1 + (1 - t) * g[6] * A + (t * g[6] + (1 - t) * g[7]) * s3 + t * g[7] * s2;
        } else if (type == 1) {
            e2 = g[2] * B + g[3] * s1 + g[6] * s3 + g[7] * s2;
        } else if (type == 2) {
            e1 = g[0] * s3 + g[1] * s2 + g[4] * s1 + g[5] * s0;
        }
        d1 = y1 - floor(e1 + 0.5);
        d2 = y2 - floor(e2 + 0.5);
        sq = type == 0 ? d1 * d1 + d2 * d2 : (type == 1 ? d2 * d2 : (type == 2 ? d1 * d1 : 0));
        ref = floor(sq / (double)(1 << shift));
        if (ref > 511)
            ref = 511;
        if (fixed != (int)ref)
            bad++;
        /* the unrounded expected values differ by at most half a sample */
        if (type == 0 && fabs((y1 - e1) * (y1 - e1) + (y2 - e2) * (y2 - e2) - sq) >
                             fabs(d1) + fabs(d2) + 0.5 + 1e-9)
            bad++;
    }
    printf("branch metric: %ld mismatches against double\n", bad);
    check(bad == 0, "branch metric matches double arithmetic");
}

/* lms in known-data or decision-directed mode, with a swap requested in the middle of a sector */
static void lms_swap_test(const bank_t *b, int known, double offset)
{
    void *chan = als_chan_create(31);
    void *m = als_mdl_create();
    const char *mode = known ? "known-data" : "decision-directed";
    long samples = 2L * SECTOR_LEN + 300;
    long c;
    long swap_cycle = 0;
    int t;
    int f;
    int i;
    int err;
    long data_steps = 0;
    long bank_errors = 0;
    long known_errors = 0;
    long bit_errors = 0;
    long count[2] = {0, 0};
    int changed = 0;
    int frozen_ok = 1;
    int lo;
    int hi;
    int l1;
    int l2;
    char what[200];

    als_chan_set(chan, "noiseless", 1);
    als_chan_set(chan, "t2_offset", offset);
    for (t = 1; t <= 2; t++)
        for (c = 0; c < 3; c++)
            als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);

    install_bank(m, b);
    idle(m, 700);
    for (f = 0; f < 4; f++)
        for (i = 0; i < TAPS; i++) {
            idle(m, 1);
            check(als_mdl_apb_write_err(m, 0x1000 + 4 * (TAPS * f + i)) == 0, "drained bank 0 write allowed");
            als_mdl_apb_write(m, 0x1000 + 4 * (TAPS * f + i), (unsigned)b->coef[f][i] & 1023u);
        }
    idle(m, 1);
    als_mdl_apb_write(m, 0x1100, b->own);
    idle(m, 1);
    als_mdl_apb_write(m, 0x1104, b->cross);
    idle(m, 1);
    als_mdl_apb_write(m, 0x0004, known ? 3u : 1u);

    /* known data of both sectors, ahead of the read */
    if (known)
        for (t = 1; t <= 2; t++)
            for (c = 0; c < 2; c++)
                for (i = 0; i < SECTOR; i += 2) {
                    int first = c * SECTOR_LEN + PREAMBLE + 32;
                    als_mdl_kd_beat(m, t, als_chan_bit(chan, t, first + i) | als_chan_bit(chan, t, first + i + 1) << 1,
                                    i == 0);
                }

    for (c = 0; c < samples / 2; c++) {
        als_mdl_cycle(m, 1, als_chan_sample(chan, 1, 2 * c), als_chan_sample(chan, 1, 2 * c + 1),
                      als_chan_sample(chan, 2, 2 * c), als_chan_sample(chan, 2, 2 * c + 1), 1);
        if (c == SECTOR_LEN / 4) {
            als_mdl_apb_write(m, 0x0004, (known ? 3u : 1u) | 4u);
            swap_cycle = c;
        }
    }
    idle(m, 40);
    als_mdl_flush(m);
    check(als_mdl_active_bank(m) == 0, "swap applied during the read");

    /* every data bit of the first sectors on bank 1, of the second on bank 0 */
    while (als_mdl_step_pop(m, &lo, &hi, &l1, &l2)) {
        int type = lo & 3;
        int bank = (lo >> 6) & 1;
        for (t = 0; t < 2; t++) {
            int dat = (lo >> (9 + 3 * t)) & 1;
            int llr = t ? l2 : l1;
            long sector;
            long index;
            int written;
            if (!dat || type == 3 || (t == 0 && type == 1) || (t == 1 && type == 2))
                continue;
            sector = count[t] / SECTOR;
            index = sector * SECTOR_LEN + PREAMBLE + 32 + count[t] % SECTOR;
            written = als_chan_bit(chan, t + 1, (int)index);
            data_steps++;
            if (bank != (sector == 0 ? 1 : 0))
                bank_errors++;
            if (known && (((lo >> (16 + 2 * t)) & 1) != 1 || ((lo >> (15 + 2 * t)) & 1) != written))
                known_errors++;
            if (!known && ((lo >> (16 + 2 * t)) & 1))
                known_errors++;
            if ((llr > 0) != written)
                bit_errors++;
            count[t]++;
        }
    }
    for (f = 0; f < 4; f++)
        for (i = 0; i < TAPS; i++) {
            int v = (int)als_mdl_apb_read(m, 0x2000 + 4 * (TAPS * f + i), &err);
            if (v != b->coef[f][i]) {
                changed++;
                if ((f == 0 || f == 3) && (i == 5 || i == 6))
                    frozen_ok = 0;
            }
        }
    printf("lms %s, offset %+.0e: swap written in cycle %ld, %ld+%ld data bits, %ld bank errors, "
           "%ld known-bit errors, %ld bit errors, %d coefficients adapted\n",
           mode, offset, swap_cycle, count[0], count[1], bank_errors, known_errors, bit_errors, changed);
    snprintf(what, sizeof(what), "lms %s, offset %+.0e: both sectors delivered", mode, offset);
    check(count[0] == 2 * SECTOR && count[1] == 2 * SECTOR, what);
    snprintf(what, sizeof(what), "lms %s, offset %+.0e: no sector mixes banks", mode, offset);
    check(bank_errors == 0, what);
    snprintf(what, sizeof(what), "lms %s, offset %+.0e: known bits attached", mode, offset);
    check(known_errors == 0, what);
    snprintf(what, sizeof(what), "lms %s, offset %+.0e: decisions stay right", mode, offset);
    check(bit_errors == 0, what);
    snprintf(what, sizeof(what), "lms %s, offset %+.0e: taps adapted, taps 5 and 6 of F11 and F22 held", mode,
             offset);
    check(changed > 0 && frozen_ok, what);
    als_mdl_free(m);
    als_chan_free(chan);
}

/* a read that ends inside a sector, with a wrong track-2 mark so that track 2 misses */
static void truncate_miss_test(const bank_t *b)
{
    void *chan = als_chan_create(41);
    void *m = als_mdl_create();
    long stop = SECTOR_LEN + 2001;
    long c;
    long bits[2] = {0, 0};
    long beats_last[2] = {0, 0};
    int keep_last = 0;
    long errors = 0;
    unsigned sticky;
    unsigned mask;
    int err;
    int t;
    int tdata;
    int tkeep;
    int tlast;
    int due;

    als_chan_set(chan, "noiseless", 1);
    for (t = 1; t <= 2; t++)
        for (c = 0; c < 2; c++)
            als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);
    install_bank(m, b);
    als_mdl_apb_write(m, 0x001C, ~SYNC_MARK);
    idle(m, 1);
    for (c = 0; c < stop / 2; c++)
        als_mdl_cycle(m, 1, als_chan_sample(chan, 1, 2 * c), als_chan_sample(chan, 1, 2 * c + 1),
                      als_chan_sample(chan, 2, 2 * c), als_chan_sample(chan, 2, 2 * c + 1), 1);
    idle(m, 100);
    als_mdl_flush(m);
    for (t = 1; t <= 2; t++)
        while (als_mdl_beat_pop(m, t, &tdata, &tkeep, &tlast, &due)) {
            int lane;
            for (lane = 0; lane < 2; lane++) {
                long sector;
                long index;
                int v;
                if (!(tkeep >> lane & 1))
                    continue;
                sector = bits[t - 1] / SECTOR;
                index = sector * SECTOR_LEN + PREAMBLE + 32 + bits[t - 1] % SECTOR;
                v = (tdata >> (8 * lane)) & 63;
                v = v >= 32 ? v - 64 : v;
                if ((v > 0) != als_chan_bit(chan, t, (int)index))
                    errors++;
                bits[t - 1]++;
            }
            if (tlast) {
                beats_last[t - 1]++;
                keep_last = tkeep;
            }
        }
    sticky = als_mdl_apb_read(m, 0x000C, &err);
    mask = als_mdl_apb_mask(m, 0x000C);
    printf("truncated read: track 1 %ld bits with %ld tlast beats (last tkeep %d), track 2 %ld bits, %ld errors, "
           "sticky 0x%04x mask 0x%04x, misses %u\n",
           bits[0], beats_last[0], keep_last, bits[1], errors, sticky, mask & 0x7FFF,
           als_mdl_apb_read(m, 0x004C, &err));
    /* the read holds SECTOR_LEN + 2001 samples, so track 1 receives data bits of its second sector */
    check(bits[0] > SECTOR && beats_last[0] == 2, "truncated sector ends with tlast");
    check(errors == 0, "truncated sector decisions");
    check(bits[1] == 0, "missed track-2 sectors are not delivered");
    check((sticky & (1u << 5)) && (mask & (1u << 5)), "truncation sticky bit");
    check((sticky & (1u << 4)) && (mask & (1u << 4)) && !(sticky & (1u << 3)), "track-2 miss sticky bit");
    check(als_mdl_apb_read(m, 0x004C, &err) >= 1 && als_mdl_apb_read(m, 0x0048, &err) == 0, "miss counters");
    als_mdl_apb_write(m, 0x000C, 1u << 5);
    idle(m, 1);
    check(!(als_mdl_apb_read(m, 0x000C, &err) & (1u << 5)), "truncation sticky bit clears");
    als_mdl_apb_write(m, 0x004C, 0);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x004C, &err) == 0, "miss counter clears");
    als_mdl_free(m);
    als_chan_free(chan);
}

#if ALS_MODEL_CAPTURE
/* pass 1 of the capture records with the step-0 position given, targets and BM_SHIFT read back */
static int capture_pass1(void *m, const unsigned *words, int records, int step0, int llr[2][4096], int *valid)
{
    int err;
    return als_mdl_capture_pass1(words, records, step0 & 63, (int)(als_mdl_apb_read(m, 0x0020, &err) >> 8) & 15,
                                 als_mdl_apb_read(m, 0x1100, &err), als_mdl_apb_read(m, 0x1104, &err),
                                 als_mdl_apb_read(m, 0x2100, &err), als_mdl_apb_read(m, 0x2104, &err), llr[0], llr[1],
                                 valid);
}

/* Capture of 4096 steps from track-1 data bit 0, with known bits attached, and pass 1 repeated from it.
   On random data the warm-ups converge and the window position changes no LLR, so the repeat is also run
   on 1010 data, where it does. */
static void capture_test(const bank_t *b, int pattern, int noiseless, int pen)
{
    void *chan = als_chan_create(53);
    void *m = als_mdl_create();
    long samples = SECTOR_LEN + 300;
    long c;
    int t;
    int i;
    int err;
    int busy_error = -2;
    long records = 0;
    long known_errors = 0;
    long track1 = 0;
    long slips = 0;
    unsigned status;
    static unsigned words[4096];
    static int llr[2][4096];
    static int valid[4096];
    static int moved[2][4096];
    static int moved_valid[4096];
    int step0 = 0;
    int serial = 0;
    int cappos;
    int repeated;
    long serials = 0;
    long compared = 0;
    long llr_errors = 0;
    int rec_lo;
    int rec_hi;
    int l1;
    int l2;
    long moved_errors = 0;

    als_chan_set(chan, "noiseless", noiseless);
    als_chan_set(chan, "t2_offset", 5e-4);
    for (t = 1; t <= 2; t++)
        for (c = 0; c < 2; c++)
            als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, SECTOR, pattern);
    install_bank(m, b);
    for (t = 1; t <= 2; t++)
        for (i = 0; i < SECTOR; i += 2) {
            int first = PREAMBLE + 32;
            als_mdl_kd_beat(m, t, als_chan_bit(chan, t, first + i) | als_chan_bit(chan, t, first + i + 1) << 1, i == 0);
        }
    als_mdl_apb_write(m, 0x0020, 0x408u | (unsigned)pen << 16);
    idle(m, 1);
    als_mdl_apb_write(m, 0x0004, 8);
    idle(m, 1);
    check((als_mdl_apb_read(m, 0x0008, &err) & 0x100u) != 0 && (als_mdl_apb_read(m, 0x0004, &err) & 8u) == 0,
          "capture armed, STATUS.CAP_BUSY set and CTRL.CAP_ARM reading zero");
    for (c = 0; c < samples / 2; c++) {
        als_mdl_cycle(m, 1, als_chan_sample(chan, 1, 2 * c), als_chan_sample(chan, 1, 2 * c + 1),
                      als_chan_sample(chan, 2, 2 * c), als_chan_sample(chan, 2, 2 * c + 1), 1);
        if (c == (PREAMBLE + 32) / 2 + 1500)
            als_mdl_apb_read(m, 0x8000, &busy_error);
    }
    idle(m, 600);
    als_mdl_flush(m);
    status = als_mdl_apb_read(m, 0x0008, &err);
    check(busy_error == 1, "capture read while capturing is refused");
    check((status & 0x300u) == 0x200u && (als_mdl_apb_mask(m, 0x0008) & 0x300u) == 0x300u, "capture done");
    check((als_mdl_apb_read(m, 0x0004, &err) & 8u) == 0, "capture disarmed when done");
    for (i = 0; i < 4096; i++) {
        unsigned lo = als_mdl_apb_read(m, 0x8000 + 8 * i, &err);
        unsigned hi;
        int type;
        if (err || !(als_mdl_apb_mask(m, 0x8000 + 8 * i)))
            break;
        hi = als_mdl_apb_read(m, 0x8004 + 8 * i, &err);
        type = (int)(lo >> 24) & 3;
        words[records] = lo;
        records++;
        if (hi > 0x7Fu)
            known_errors++;
        if (type == 1 || type == 2)
            slips++;
        if (type == 1)
            continue;
        if (!(lo >> 17 & 1) || (int)(lo >> 16 & 1) != als_chan_bit(chan, 1, (int)(PREAMBLE + 32 + track1)))
            known_errors++;
        track1++;
    }
    printf("capture, %s, %s: %ld records, %ld track-1 bits, %ld slip records, %ld known-bit errors, busy read error %d\n",
           pattern == ALS_CHAN_RANDOM ? "random data" : "1010 data", noiseless ? "noiseless" : "default noise",
           records, track1, slips, known_errors, busy_error);
    check(records == 4096 && known_errors == 0 && slips > 0, "capture records hold the known bits from data bit 0");

    /* pass 1 repeated from the records and CAPPOS against the model's own pass-1 LLRs of those steps */
    cappos = (int)als_mdl_apb_read(m, 0x0060, &err);
    check(als_mdl_capture_origin(m, &step0, &serial) && (als_mdl_apb_mask(m, 0x0060) & 0x3Fu) == 0x3Fu &&
              cappos == (step0 & 63) && !err,
          "CAPPOS holds the read step number of capture step 0 modulo 64");
    repeated = capture_pass1(m, words, (int)records, cappos, llr, valid);
    while (als_mdl_step1_pop(m, &rec_lo, &rec_hi, &l1, &l2)) {
        long index = serials++ - serial;
        if (index < 0 || index >= records || !valid[index])
            continue;
        compared++;
        if (llr[0][index] != l1 || llr[1][index] != l2)
            llr_errors++;
    }

    /* windows placed half a window off, which differs where a warm-up has not converged */
    capture_pass1(m, words, (int)records, cappos + 32, moved, moved_valid);
    for (i = 0; i < records; i++)
        if (valid[i] && moved_valid[i] && (llr[0][i] != moved[0][i] || llr[1][i] != moved[1][i]))
            moved_errors++;
    printf("capture pass 1, %s, %s: step 0 is read step %d (CAPPOS %d), %d steps repeated, %ld compared, %ld differ, "
           "%ld differ with the windows moved by 32 steps\n",
           pattern == ALS_CHAN_RANDOM ? "random data" : "1010 data", noiseless ? "noiseless" : "default noise",
           step0, cappos, repeated, compared, llr_errors, moved_errors);
    check(repeated >= 4096 - 3 * 64 && compared == repeated && llr_errors == 0,
          "pass-1 llrs repeated from the capture equal the model's own");
    if (pattern == ALS_CHAN_ALL_TRANSITION)
        check(moved_errors > 0, "pass-1 llrs repeated from the capture depend on the window position");
    als_mdl_free(m);
    als_chan_free(chan);
}
#else
/* without the capture SRAM every access to its window is refused and arming does nothing */
static void capture_test(const bank_t *b, int pattern, int noiseless, int pen)
{
    static const int words[] = {0x8000, 0x8001, 0x8004, 0x8007, 0x9FF8, 0xC000, 0xFFFC, 0xFFFF};
    void *m = als_mdl_create();
    unsigned v;
    int err;
    int bad = 0;
    int i;

    (void)pattern;
    (void)noiseless;
    (void)pen;
    install_bank(m, b);
    als_mdl_apb_write(m, 0x0004, 8);
    idle(m, 1);
    v = als_mdl_apb_read(m, 0x0004, &err);
    check(!(v & 8u) && (als_mdl_apb_mask(m, 0x0004) & 8u) && err == 0, "CAP_ARM has no effect without capture");
    v = als_mdl_apb_read(m, 0x0008, &err);
    check(!(v & 0x300u) && (als_mdl_apb_mask(m, 0x0008) & 0x300u) == 0x300u, "capture status stays clear");
    for (i = 0; i < (int)(sizeof(words) / sizeof(words[0])); i++) {
        idle(m, 1);
        v = als_mdl_apb_read(m, words[i], &err);
        if (v != 0 || err != 1)
            bad++;
        if (als_mdl_apb_write_err(m, words[i]) != 1)
            bad++;
    }
    printf("capture window without capture SRAM: %d unexpected outcomes\n", bad);
    check(bad == 0, "capture window reads and writes are PSLVERR and read zero");
    als_mdl_free(m);
}
#endif

/* reset values, ignored address bits, sign extension in the bank window */
static void register_test(void)
{
    void *m = als_mdl_create();
    unsigned v;
    int err;
    int i;
    int bad = 0;

    idle(m, 2);
    check(als_mdl_apb_read(m, 0x0024, &err) == 0x004B294Du && err == 0, "LOOP reset value");
    check(als_mdl_apb_read(m, 0x0028, &err) == 0x00004000u && err == 0, "PREEQ reset value");
    check(als_mdl_apb_read(m, 0x0014, &err) == 0x12800040u && err == 0, "FRAME reset value");
    check(als_mdl_apb_read(m, 0x0020, &err) == 0x003F0408u && err == 0, "DET reset value");
    check(als_mdl_apb_read(m, 0x0010, &err) == 590u && err == 0, "LATENCY reset value");
    for (i = 1; i < 4; i++) {
        if (als_mdl_apb_read(m, i, &err) != 0x414C5301u || err)
            bad++;
        if (als_mdl_apb_read(m, 0x0024 + i, &err) != 0x004B294Du || err)
            bad++;
    }
    check(bad == 0, "address bits 1:0 ignored on reads");
    als_mdl_apb_write(m, 0x0033, 0x5A);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x0030, &err) == 0x5Au, "address bits 1:0 ignored on writes");
    als_mdl_apb_write(m, 0x0020, 0xFFFFFFFFu);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x0020, &err) == 0x003F0FFFu && err == 0, "DET holds LLR_SCALE, BM_SHIFT and WARM_PEN");
    check(als_mdl_apb_read(m, 0x0034, &err) == 0x13FF0005u && err == 0, "GEAR reset value");
    check(als_mdl_apb_read(m, 0x0038, &err) == 0x04100805u && err == 0, "TONE reset value");
    als_mdl_apb_write(m, 0x0038, 0xFFFFFFFFu);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x0038, &err) == 0x0F1F3F05u && err == 0, "TONE holds EN, XACQ, THR, LEN and CROSS only");
    als_mdl_apb_write(m, 0x0038, 0x04100805u);
    idle(m, 1);
    als_mdl_apb_write(m, 0x0034, 0xFFFFFFFFu);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x0034, &err) == 0x13FF000Au && err == 0,
          "GEAR holds TRK_KI2, GEAR_LEN and FHOLD only, TRK_KI2 at its largest value");
    als_mdl_apb_write(m, 0x0034, 0x00000009u);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x0034, &err) == 0x00000009u && err == 0, "TRK_KI2 inside its range kept");

    /* gain fields clamped into their ranges, ACQ_LEN kept */
    als_mdl_apb_write(m, 0x0024, 0xFFFFFFFFu);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x0024, &err) == 0x03FF3A5Du && err == 0, "LOOP gains at their largest values");
    als_mdl_apb_write(m, 0x0024, 0x0000F0F0u);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x0024, &err) == 0x0000395Cu && err == 0,
          "LOOP proportional gains at their smallest values");
    als_mdl_apb_write(m, 0x0024, 0x00000000u);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x0024, &err) == 0x0000190Cu && err == 0, "LOOP gains at their smallest values");
    als_mdl_apb_write(m, 0x0024, 0x0123294Du);
    idle(m, 1);
    check(als_mdl_apb_read(m, 0x0024, &err) == 0x0123294Du && err == 0, "LOOP inside the ranges kept");
    als_mdl_apb_write(m, 0x0024, 0x004B294Du);
    idle(m, 1);
    als_mdl_apb_write(m, 0x2400 + 4 * 7 + 2, 0x000000F3u);
    idle(m, 1);
    als_mdl_apb_write(m, 0x2A00 + 4 * 33 + 1, 0x12345680u);
    idle(m, 1);
    als_mdl_apb_write(m, 0x2A00, 0x7Fu);
    idle(m, 1);
    v = als_mdl_apb_read(m, 0x2400 + 4 * 7, &err);
    check(v == 0xFFFFFFF3u && err == 0, "perceptron weight reads back sign-extended");
    v = als_mdl_apb_read(m, 0x2A00 + 4 * 33, &err);
    check(v == 0xFFFFFF80u && err == 0, "perceptron bias reads back sign-extended");
    check(als_mdl_apb_read(m, 0x2A00, &err) == 0x7Fu, "positive bias reads back unchanged");
    check(als_mdl_apb_write_err(m, 0x2A00 + 4 * 34) == 1 && als_mdl_apb_write_err(m, 0x2400 + 4 * 368) == 1,
          "offsets past the perceptron tables are unmapped");
    als_mdl_free(m);
}

/* te words recomputed from the track-1 samples that the steps carry */
static void te_test(const bank_t *b, double offset)
{
    enum { CYCLES = 6000 };
    void *chan = als_chan_create(61);
    void *m = als_mdl_create();
    static int y1[2 * CYCLES + 8];
    int g0 = (signed char)(b->own & 255);
    int g1 = (signed char)((b->own >> 8) & 255);
    long n1 = 0;
    long words = 0;
    long mismatches = 0;
    long nonzero = 0;
    long c;
    int lo;
    int hi;
    int l1;
    int l2;
    int te;
    int cycle;
    int first_cycle = -1;
    int prev_dec = -1;
    int prev_shape = -(g0 + g1);
    int prev_y = 0;
    char what[256];

    als_chan_set(chan, "noiseless", 1);
    als_chan_set(chan, "t2_offset", offset);
    als_chan_write_sector(chan, 1, PREAMBLE, SYNC_MARK, 2 * CYCLES, ALS_CHAN_RANDOM);
    als_chan_write_sector(chan, 2, PREAMBLE, SYNC_MARK, 2 * CYCLES, ALS_CHAN_RANDOM);
    install_bank(m, b);
    idle(m, 10);
    for (c = 0; c < CYCLES; c++)
        als_mdl_cycle(m, 1, als_chan_sample(chan, 1, 2 * c), als_chan_sample(chan, 1, 2 * c + 1),
                      als_chan_sample(chan, 2, 2 * c), als_chan_sample(chan, 2, 2 * c + 1), 1);
    idle(m, 40);
    als_mdl_flush(m);

    /* track-1 step n carries y1[n - 1] */
    while (als_mdl_step_pop(m, &lo, &hi, &l1, &l2)) {
        int type = lo & 3;
        int y = (int)((((unsigned)lo >> 31) | ((unsigned)hi << 1)) & 255u);
        if (type == 1 || type == 3)
            continue;
        if (n1 > 0 && n1 <= 2 * CYCLES)
            y1[n1 - 1] = y >= 128 ? y - 256 : y;
        n1++;
    }
    while (als_mdl_te_pop_at(m, &te, &cycle)) {
        int lane;
        long i;
        long sum = 0;
        long want;
        if (first_cycle < 0)
            first_cycle = cycle;
        i = cycle - first_cycle;
        if (2 * i + 1 >= n1 - 1)
            break;
        for (lane = 0; lane < 2; lane++) {
            int y = y1[2 * i + lane];
            int dec = y - g1 * prev_dec >= 0 ? 1 : -1;
            int shape = g0 * dec + g1 * prev_dec;
            sum += (long)prev_y * shape - (long)y * prev_shape;
            prev_y = y;
            prev_dec = dec;
            prev_shape = shape;
        }
        want = (long)floor((sum + 16) / 32.0);
        want = want > 511 ? 511 : (want < -512 ? -512 : want);
        if (te != want)
            mismatches++;
        if (te != 0)
            nonzero++;
        words++;
    }
    printf("te words, offset %+.0e: %ld words checked against the step samples, %ld mismatches, %ld nonzero\n",
           offset, words, mismatches, nonzero);
    snprintf(what, sizeof(what), "te word follows the shaped timing error, offset %+.0e", offset);
    check(words >= CYCLES - 2 && mismatches == 0 && nonzero > CYCLES / 4, what);
    als_mdl_free(m);
    als_chan_free(chan);
}

/* known bits per delivered sector of each track */
typedef struct {
    long bits;
    long valid;
    long wrong;
    long first_invalid;
    long last_valid;
} kd_sector_t;

static void kd_collect(void *m, void *chan, const int *first_sector, kd_sector_t out[2][4])
{
    long sector[2] = {-1, -1};
    long pos[2] = {0, 0};
    int lo;
    int hi;
    int l1;
    int l2;
    int t;

    memset(out, 0, sizeof(kd_sector_t) * 8);
    for (t = 0; t < 2; t++) {
        int i;
        for (i = 0; i < 4; i++) {
            out[t][i].first_invalid = -1;
            out[t][i].last_valid = -1;
        }
    }
    while (als_mdl_step_pop(m, &lo, &hi, &l1, &l2)) {
        int type = lo & 3;
        for (t = 0; t < 2; t++) {
            unsigned u = (unsigned)lo;
            kd_sector_t *k;
            int kb;
            int kv;
            if (type == 3 || (t == 0 && type == 1) || (t == 1 && type == 2) || !((u >> (9 + 3 * t)) & 1))
                continue;
            if ((u >> (10 + 3 * t)) & 1) {
                sector[t]++;
                pos[t] = 0;
            }
            if (sector[t] < 0 || sector[t] > 3)
                continue;
            k = &out[t][sector[t]];
            kb = (int)((u >> (15 + 2 * t)) & 1);
            kv = (int)((u >> (16 + 2 * t)) & 1);
            k->bits++;
            if (kv) {
                int index = (int)((first_sector[t] + sector[t]) * SECTOR_LEN + PREAMBLE + 32 + pos[t]);
                k->valid++;
                k->last_valid = pos[t];
                if (kb != als_chan_bit(chan, t + 1, index))
                    k->wrong++;
            } else if (k->first_invalid < 0) {
                k->first_invalid = pos[t];
            }
            pos[t]++;
        }
    }
}

static void kd_feed(void *m, void *chan, int track, int sector, int bits)
{
    int first = sector * SECTOR_LEN + PREAMBLE + 32;
    int i;

    for (i = 0; i < bits; i += 2)
        als_mdl_kd_beat(m, track, als_chan_bit(chan, track, first + i) | als_chan_bit(chan, track, first + i + 1) << 1,
                        i == 0);
}

static void read_samples(void *m, void *chan, long from, long cycles)
{
    long c;

    for (c = 0; c < cycles; c++)
        als_mdl_cycle(m, 1, als_chan_sample(chan, 1, from + 2 * c), als_chan_sample(chan, 1, from + 2 * c + 1),
                      als_chan_sample(chan, 2, from + 2 * c), als_chan_sample(chan, 2, from + 2 * c + 1), 1);
}

/* an underrun ends the sector's known bits, and sets its sticky bit only under known-data LMS */
static void kd_underrun_test(const bank_t *b, unsigned ctrl)
{
    void *chan = als_chan_create(71);
    void *m = als_mdl_create();
    static const int first_sector[2] = {0, 0};
    kd_sector_t k[2][4];
    unsigned sticky;
    unsigned mask;
    int expect = (ctrl & 3u) == 3u;
    int err;
    int t;
    int ok = 1;
    char what[256];

    als_chan_set(chan, "noiseless", 1);
    for (t = 1; t <= 2; t++)
        als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);
    install_bank(m, b);
    idle(m, 10);
    als_mdl_apb_write(m, 0x0004, ctrl);
    idle(m, 1);
    for (t = 1; t <= 2; t++)
        kd_feed(m, chan, t, 0, 1000);
    read_samples(m, chan, 0, (PREAMBLE + 32 + 3000) / 2);
    idle(m, 200);
    als_mdl_flush(m);
    kd_collect(m, chan, first_sector, k);
    for (t = 0; t < 2; t++)
        if (k[t][0].valid != 1000 || k[t][0].wrong || k[t][0].first_invalid != 1000 || k[t][0].last_valid != 999)
            ok = 0;
    sticky = als_mdl_apb_read(m, 0x000C, &err);
    mask = als_mdl_apb_mask(m, 0x000C);
    printf("known-data underrun, CTRL 0x%x: track 1 %ld of %ld bits known (first invalid %ld), track 2 %ld of %ld, "
           "sticky 0x%04x mask 0x%04x\n",
           ctrl, k[0][0].valid, k[0][0].bits, k[0][0].first_invalid, k[1][0].valid, k[1][0].bits, sticky,
           mask & 0x7FFF);
    snprintf(what, sizeof(what), "known bits end at the underrun, CTRL 0x%x", ctrl);
    check(ok, what);
    snprintf(what, sizeof(what), "underrun sticky bits %s, CTRL 0x%x", expect ? "set" : "clear", ctrl);
    check((mask & 0x3000u) == 0x3000u && (sticky & 0x3000u) == (expect ? 0x3000u : 0u), what);
    als_mdl_free(m);
    als_chan_free(chan);
}

/* a sync miss drops the sector's own first beat, a truncation drops up to the next first beat */
static void kd_discard_test(const bank_t *b)
{
    void *chan = als_chan_create(73);
    void *m = als_mdl_create();
    static const int miss_first[2] = {0, 1};
    static const int trunc_first[2] = {1, 1};
    kd_sector_t k[2][4];
    int t;
    int err;

    /* track 2 writes a wrong mark in its first sector */
    als_chan_set(chan, "noiseless", 1);
    als_chan_write_sector(chan, 1, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);
    als_chan_write_sector(chan, 1, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);
    als_chan_write_sector(chan, 2, PREAMBLE, ~SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);
    als_chan_write_sector(chan, 2, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);
    install_bank(m, b);
    idle(m, 10);
    als_mdl_apb_write(m, 0x0004, 3);
    idle(m, 1);
    for (t = 1; t <= 2; t++) {
        kd_feed(m, chan, t, 0, SECTOR);
        kd_feed(m, chan, t, 1, SECTOR);
    }
    read_samples(m, chan, 0, (2 * SECTOR_LEN + 300) / 2);
    idle(m, 200);
    als_mdl_flush(m);
    kd_collect(m, chan, miss_first, k);
    printf("known data after a track-2 miss: track 1 %ld+%ld known, track 2 %ld of %ld known with %ld wrong, "
           "sticky 0x%04x\n",
           k[0][0].valid, k[0][1].valid, k[1][0].valid, k[1][0].bits, k[1][0].wrong,
           als_mdl_apb_read(m, 0x000C, &err) & 0x7FFFu);
    check(k[0][0].valid == SECTOR && k[0][1].valid == SECTOR && !k[0][0].wrong && !k[0][1].wrong,
          "track-1 known bits of both sectors");
    check(k[1][0].bits == SECTOR && k[1][0].valid == SECTOR && k[1][0].wrong == 0 && k[1][1].bits == 0,
          "known bits after a sync miss belong to the next sector");
    als_mdl_free(m);
    als_chan_free(chan);

    /* a read ends inside the first sector, the next read starts at the second */
    chan = als_chan_create(79);
    m = als_mdl_create();
    als_chan_set(chan, "noiseless", 1);
    for (t = 1; t <= 2; t++) {
        als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);
        als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);
    }
    install_bank(m, b);
    idle(m, 10);
    for (t = 1; t <= 2; t++) {
        kd_feed(m, chan, t, 0, SECTOR);
        kd_feed(m, chan, t, 1, SECTOR);
    }
    read_samples(m, chan, 0, SECTOR_LEN / 4);
    idle(m, 700);
    als_mdl_flush(m);
    while (als_mdl_step_pop(m, &t, &t, &t, &t))
        ;

    /* the read's end dropped every beat it left, so the next read brings its own */
    for (t = 1; t <= 2; t++)
        kd_feed(m, chan, t, 1, SECTOR);
    read_samples(m, chan, SECTOR_LEN, (SECTOR_LEN + 300) / 2);
    idle(m, 200);
    als_mdl_flush(m);
    kd_collect(m, chan, trunc_first, k);
    printf("known data after a truncated sector: track 1 %ld of %ld known with %ld wrong, track 2 %ld of %ld with "
           "%ld wrong\n",
           k[0][0].valid, k[0][0].bits, k[0][0].wrong, k[1][0].valid, k[1][0].bits, k[1][0].wrong);
    check(k[0][0].bits == SECTOR && k[0][0].valid == SECTOR && !k[0][0].wrong && k[1][0].bits == SECTOR &&
              k[1][0].valid == SECTOR && !k[1][0].wrong,
          "known bits after a truncation belong to the next sector");
    als_mdl_free(m);
    als_chan_free(chan);
}

/* a swap waits for a write to the other bank and for the other bank to drain */
static void swap_wait_test(const bank_t *b)
{
    void *chan = als_chan_create(83);
    void *m;
    int pass;
    int err;
    int early;
    int late;
    unsigned status;
    unsigned mask;

    for (pass = 0; pass < 2; pass++) {
        int before;
        m = als_mdl_create();
        idle(m, 5);
        als_mdl_apb_write(m, 0x0004, 4);
        idle(m, 1);
        if (pass)
            als_mdl_apb_write(m, 0x2000, 0x5);
        idle(m, 1);
        before = als_mdl_active_bank(m);
        idle(m, 1);
        if (pass)
            check(before == 0 && als_mdl_active_bank(m) == 1, "swap waits one cycle for a write to the other bank");
        else
            check(before == 1, "swap applies at once between reads");
        als_mdl_free(m);
    }

    als_chan_set(chan, "noiseless", 1);
    als_chan_write_sector(chan, 1, PREAMBLE, SYNC_MARK, 4000, ALS_CHAN_RANDOM);
    als_chan_write_sector(chan, 2, PREAMBLE, SYNC_MARK, 4000, ALS_CHAN_RANDOM);
    m = als_mdl_create();
    install_bank(m, b);
    idle(m, 10);
    read_samples(m, chan, 0, 1500);
    idle(m, 1);
    als_mdl_apb_write(m, 0x0004, 4);
    idle(m, 2);
    check(als_mdl_active_bank(m) == 0, "swap back to bank 0 after the read");
    als_mdl_apb_write(m, 0x0004, 4);
    idle(m, 100);
    status = als_mdl_apb_read(m, 0x0008, &err);
    mask = als_mdl_apb_mask(m, 0x0008);
    early = als_mdl_active_bank(m);
    check(early == 0 && (mask & 0xCCu) == 0xCCu && (status & 0xCCu) == 0x88u,
          "swap waits while the other bank drains");
    idle(m, 400);
    late = als_mdl_active_bank(m);
    mask = als_mdl_apb_mask(m, 0x0008);
    idle(m, 300);
    printf("swap during a drain: active bank %d after 100 cycles, %d after 500, %d after 800\n", early, late,
           als_mdl_active_bank(m));
    check(late == -1 && !(mask & 4u), "swap held inside the drain bounds is not predicted");
    check(als_mdl_active_bank(m) == 1, "swap applies once the drain has ended");
    als_mdl_free(m);
    als_chan_free(chan);
}

/* y1[k] of a read from the raw samples and the bank, with LMS off */
static int fir_y1(void *chan, const bank_t *b, long k)
{
    long sum = 0;
    int i;

    for (i = 0; i < TAPS; i++)
        if (k - i >= 0)
            sum += (long)b->coef[0][i] * als_chan_sample(chan, 1, k - i) +
                   (long)b->coef[1][i] * als_chan_sample(chan, 2, k - i);
    sum = (long)floor((sum + 64) / 128.0);
    return sum > 127 ? 127 : (sum < -128 ? -128 : (int)sum);
}

static int rec_y1(int lo, int hi)
{
    int y = (int)((((unsigned)lo >> 31) | ((unsigned)hi << 1)) & 255u);
    return y >= 128 ? y - 256 : y;
}

/* cycles of a read, counted from its first, whose lane-1 track-1 step is a track-1 slip or follows a
   track-2 slip */
static void find_slip_ends(void *m, long *slip1_end, long *slip2_end)
{
    int lo = 0;
    int hi;
    int l1;
    int l2;
    int prev_stamp = -1;
    long cycle = -1;
    int types[4];
    int n = 0;

    *slip1_end = -1;
    *slip2_end = -1;
    for (;;) {
        int more = als_mdl_step_pop(m, &lo, &hi, &l1, &l2);
        int stamp = (int)(((unsigned)lo >> 19) & 4095u);
        int type = lo & 3;
        int closing = !more || type == 3 || (lo >> 8 & 1);

        /* the stamps of one cycle's steps are equal and wrap at 4096 */
        if (closing || stamp != prev_stamp) {
            if (n >= 2 && cycle > (PREAMBLE + 32) / 2 + 100) {
                if (types[n - 1] == 2 && *slip1_end < 0)
                    *slip1_end = cycle;
                if (n == 3 && types[1] == 1 && *slip2_end < 0)
                    *slip2_end = cycle;
            }
            n = 0;
            if (!closing)
                cycle = prev_stamp < 0 ? 0 : cycle + (stamp - prev_stamp + 4096) % 4096;
        }
        if (closing)
            break;
        if (n < 4)
            types[n++] = type;
        prev_stamp = stamp;
    }
    while (als_mdl_step_pop(m, &lo, &hi, &l1, &l2))
        ;
}

/* reads cut inside a sector: the closing track-1 slip step and the last delivered track-1 bit */
static void read_end_test(const bank_t *b, double offset, int noiseless)
{
    enum { ENDS = 12 };
    void *chan = als_chan_create(noiseless ? 89 : 97);
    void *m = als_mdl_create();
    const char *channel = noiseless ? "noiseless" : "noisy";
    long ends[ENDS] = {300, 400, 725, 1024, 1311, 1600, 2047, 2500, 2968, 3333, -1, -1};
    long reads = 0;
    long last_errors = 0;
    long other_errors = 0;
    long other_bits = 0;
    long count_errors = 0;
    long tlast_errors = 0;
    long record_errors = 0;
    long y1_errors = 0;
    long pad_errors = 0;
    long after_slip1 = 0;
    long after_slip2 = 0;
    double last_mag = 0;
    double other_mag = 0;
    int t;
    int r;
    int spread;
    char what[200];

    als_chan_set(chan, "noiseless", noiseless);
    als_chan_set(chan, "t2_offset", offset);
    for (t = 1; t <= 2; t++)
        als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, SECTOR, ALS_CHAN_RANDOM);
    install_bank(m, b);
    idle(m, 10);

    /* probe read for the cycles that end on a slip, where every later read of the same samples slips too */
    read_samples(m, chan, 0, 8000);
    idle(m, 700);
    als_mdl_flush(m);
    find_slip_ends(m, &ends[ENDS - 2], &ends[ENDS - 1]);
    for (t = 1; t <= 2; t++) {
        int tdata;
        int tkeep;
        int tlast;
        int due;
        while (als_mdl_beat_pop(m, t, &tdata, &tkeep, &tlast, &due))
            ;
    }

    for (r = 0; r < ENDS; r++) {
        long cycles = ends[r] + 1;
        long samples = 2 * cycles;
        long want_bits = samples - MAIN_TAP - (PREAMBLE + 32);
        long bits = 0;
        long steps = 0;
        long real = -1;
        int last_bit = -1;
        int last_llr = 0;
        int tlast_seen = 0;
        int beats_after = 0;
        int prev_lo = 0;
        int prev_hi = 0;
        int prev2_lo = 0;
        int lo;
        int hi;
        int l1;
        int l2;
        int tdata;
        int tkeep;
        int tlast;
        int due;

        if (ends[r] < 0)
            continue;
        reads++;
        read_samples(m, chan, 0, cycles);
        idle(m, 700);
        als_mdl_flush(m);

        /* track-1 beats of the truncated sector */
        while (als_mdl_beat_pop(m, 1, &tdata, &tkeep, &tlast, &due)) {
            int lane;
            for (lane = 0; lane < 2; lane++) {
                int v;
                if (!(tkeep >> lane & 1))
                    continue;
                v = (tdata >> (8 * lane)) & 63;
                v = v >= 32 ? v - 64 : v;
                if (last_bit == 0)
                    other_errors++;
                last_bit = (v > 0) == als_chan_bit(chan, 1, (int)(PREAMBLE + 32 + bits));
                bits++;
            }
            if (tlast) {
                tlast_seen = 1;
                break;
            }
        }
        while (als_mdl_beat_pop(m, 1, &tdata, &tkeep, &tlast, &due))
            beats_after++;
        while (als_mdl_beat_pop(m, 2, &tdata, &tkeep, &tlast, &due))
            ;
        if (bits != want_bits)
            count_errors++;
        if (!tlast_seen || beats_after)
            tlast_errors++;
        if (last_bit == 0)
            last_errors++;
        other_bits += bits - 1;

        /* step records: the closing step, then padding to 64 W + 32 */
        while (als_mdl_step_pop(m, &lo, &hi, &l1, &l2)) {
            int type = lo & 3;
            unsigned u = (unsigned)lo;
            if (steps == 0 && !(u >> 7 & 1))
                record_errors++;
            if (u >> 8 & 1) {
                unsigned prev = (unsigned)prev_lo;
                if (real >= 0)
                    record_errors++;
                real = steps + 1;
                if (type != 2 || (u & 0x7FFBCu) != 0x100u || (hi >> 7 & 255) != 0 || steps == 0)
                    record_errors++;
                if ((u >> 19 & 4095u) != (prev >> 19 & 4095u) || (u >> 6 & 1) != (prev >> 6 & 1) ||
                    (prev & 3) == 1 || (prev >> 8 & 1))
                    record_errors++;
                if (rec_y1(lo, hi) != fir_y1(chan, b, samples - 1) ||
                    rec_y1(prev_lo, prev_hi) != fir_y1(chan, b, samples - 2))
                    y1_errors++;
                if ((prev & 3) == 2)
                    after_slip1++;
                if ((prev2_lo & 3) == 1 && steps >= 3)
                    after_slip2++;
            } else if ((real < 0) == (type == 3)) {
                record_errors++;
            }
            if (type != 3 && (u >> 9 & 1) && (u >> 11 & 1)) {
                last_llr = l1;
            } else if (type != 3 && type != 1 && (u >> 9 & 1)) {
                other_mag += l1 < 0 ? -l1 : l1;
            }
            prev2_lo = prev_lo;
            prev_lo = lo;
            prev_hi = hi;
            steps++;
        }
        last_mag += last_llr < 0 ? -last_llr : last_llr;
        if (real < 0 || steps != (real + 64 - 1) / 64 * 64 + 32)
            pad_errors++;
    }
    spread = als_mdl_spread_max(m);

    printf("read ends, %s, offset %+.0e: %ld reads (slip ends at cycles %ld and %ld), last track-1 bit wrong in %ld, "
           "%ld other bit errors in %ld bits, mean |L| %.1f on the last bit and %.1f on the others, %ld ends after "
           "a track-1 slip and %ld after a track-2 slip, metric spread %d\n",
           channel, offset, reads, ends[ENDS - 2], ends[ENDS - 1], last_errors, other_errors, other_bits,
           reads ? last_mag / reads : 0.0, other_bits ? other_mag / other_bits : 0.0, after_slip1, after_slip2,
           spread);
    printf("read ends, %s, offset %+.0e: %ld count, %ld tlast, %ld record, %ld y1 and %ld padding mismatches\n",
           channel, offset, count_errors, tlast_errors, record_errors, y1_errors, pad_errors);
    snprintf(what, sizeof(what), "read ends, %s, offset %+.0e: truncated sectors deliver up to the last sample",
             channel, offset);
    check(reads >= ENDS - 2 && count_errors == 0 && tlast_errors == 0, what);
    snprintf(what, sizeof(what), "read ends, %s, offset %+.0e: closing step is a flagless track-1 slip with the end "
             "flag", channel, offset);
    check(record_errors == 0, what);
    snprintf(what, sizeof(what), "read ends, %s, offset %+.0e: closing step carries the last y1 sample", channel,
             offset);
    check(y1_errors == 0, what);
    snprintf(what, sizeof(what), "read ends, %s, offset %+.0e: padding counts the closing step", channel, offset);
    check(pad_errors == 0, what);
    snprintf(what, sizeof(what), "read ends, %s, offset %+.0e: metric spread within 1533", channel, offset);
    check(spread >= 0 && spread <= 1533, what);
    snprintf(what, sizeof(what), "read ends, %s, offset %+.0e: reads end on the slips found", channel, offset);
    check((ends[ENDS - 2] >= 0 || ends[ENDS - 1] >= 0) && after_slip1 == (ends[ENDS - 2] >= 0) &&
              after_slip2 == (ends[ENDS - 1] >= 0),
          what);
    if (noiseless) {
        snprintf(what, sizeof(what), "read ends, noiseless, offset %+.0e: last track-1 bit equals the written bit",
                 offset);
        check(last_errors == 0 && other_errors == 0, what);
    }
    als_mdl_free(m);
    als_chan_free(chan);
}

/* pass 2 against the perceptron stream and the detector pass alone on the cleaned steps, with a trained
   perceptron in bank 1 and a noisy read */
#define PASS2_STEPS 20000

static void pass2_test(const bank_t *b, const char *nn_path)
{
    static int lo1[PASS2_STEPS], hi1[PASS2_STEPS], llr1[PASS2_STEPS][2];
    static int lo2[PASS2_STEPS], hi2[PASS2_STEPS], llr2[PASS2_STEPS][2];
    static int y1[PASS2_STEPS], y2[PASS2_STEPS], l1[PASS2_STEPS], l2[PASS2_STEPS], d1[PASS2_STEPS], d2[PASS2_STEPS];
    static unsigned rec[PASS2_STEPS];
    static unsigned long long out[PASS2_STEPS];
    static als_mdl_nn_bank_t nn[2];
    void *chan = als_chan_create(97);
    void *m = als_mdl_create();
    FILE *f = fopen(nn_path, "r");
    char line[256];
    int n1 = 0;
    int n2 = 0;
    int entries = 0;
    int record_errors = 0;
    int llr_errors = 0;
    int cleaned = 0;
    int err;
    int i;
    void *det;

    check(f != NULL, "perceptron bank loads");
    if (!f)
        return;
    memset(nn, 0, sizeof(nn));
    while (fgets(line, sizeof(line), f)) {
        unsigned offset;
        unsigned value;
        int v;
        if (line[0] == '#' || sscanf(line, "%x %x", &offset, &value) != 2)
            continue;
        v = (int)(value & 255u) >= 128 ? (int)(value & 255u) - 256 : (int)(value & 255u);
        if (offset >= 0x400 && offset < 0x400 + 4 * 368)
            nn[1].w[(offset - 0x400) / 4] = v;
        else if (offset >= 0xA00 && offset < 0xA00 + 4 * 34)
            nn[1].b[(offset - 0xA00) / 4] = v;
        else if (offset == 0xB00)
            nn[1].shifts = (int)value;
        idle(m, 1);
        als_mdl_apb_write(m, 0x2000 + (int)offset, value);
        entries++;
    }
    fclose(f);
    check(entries == 368 + 34 + 1, "perceptron bank holds every weight, bias and the shift word");

    als_chan_set(chan, "jitter", 0.1);
    als_chan_set(chan, "snr_db", 28);
    als_chan_write_sector(chan, 1, PREAMBLE, SYNC_MARK, 12000, ALS_CHAN_RANDOM);
    als_chan_write_sector(chan, 2, PREAMBLE, SYNC_MARK, 12000, ALS_CHAN_RANDOM);
    install_bank(m, b);
    idle(m, 10);
    read_samples(m, chan, 0, 6000);
    idle(m, 40);
    als_mdl_flush(m);
    while (n1 < PASS2_STEPS && als_mdl_step1_pop(m, &lo1[n1], &hi1[n1], &llr1[n1][0], &llr1[n1][1]))
        n1++;
    while (n2 < PASS2_STEPS && als_mdl_step_pop(m, &lo2[n2], &hi2[n2], &llr2[n2][0], &llr2[n2][1]))
        n2++;
    check(n1 == n2 && n1 > 12000 && n1 < PASS2_STEPS, "every step leaves pass 1 and pass 2 once");

    for (i = 0; i < n1; i++) {
        rec[i] = (unsigned)lo1[i] & 0x7FFFFFFFu;
        y1[i] = rec_y1(lo1[i], hi1[i]);
        y2[i] = (int)(((unsigned)hi1[i] >> 7) & 255u) >= 128 ? (int)(((unsigned)hi1[i] >> 7) & 255u) - 256
                                                                 : (int)(((unsigned)hi1[i] >> 7) & 255u);
        l1[i] = llr1[i][0];
        l2[i] = llr1[i][1];
    }
    als_mdl_nn_stream(nn, n1, rec, y1, y2, l1, l2, out);
    for (i = 0; i < n1 && i < n2; i++) {
        unsigned long long mine = ((unsigned long long)(unsigned)hi2[i] << 32 | (unsigned)lo2[i]) & ((1ULL << 47) - 1);
        if (mine != out[i])
            record_errors++;
        if (rec_y1(lo2[i], hi2[i]) != y1[i] || ((unsigned)hi2[i] >> 7 & 255u) != ((unsigned)hi1[i] >> 7 & 255u))
            cleaned++;
    }
    det = als_mdl_det_create();
    als_mdl_det_warm(det, (int)(als_mdl_apb_read(m, 0x0020, &err) >> 16));
    for (i = 0; i < n2; i++)
        als_mdl_det_push(det, lo2[i], hi2[i]);
    als_mdl_det_finish(det, 4, 0, 0, b->own, b->cross);
    for (i = 0; i < n2; i++)
        if (!als_mdl_det_get(det, i, &d1[i], &d2[i]) || d1[i] != llr2[i][0] || d2[i] != llr2[i][1])
            llr_errors++;
    als_mdl_det_free(det);
    printf("pass 2: %d steps, %d with cleaned samples, %d record and %d llr mismatches\n", n2, cleaned, record_errors,
           llr_errors);
    check(cleaned > n2 / 2, "the trained perceptron changes most samples");
    check(record_errors == 0, "cleaned steps equal the perceptron stream of the pass-1 steps");
    check(llr_errors == 0, "pass-2 LLRs equal the detector pass alone on the cleaned steps");
    als_mdl_free(m);
    als_chan_free(chan);
}

/* Warm-ups from the early decisions, written out again from the rules of the detector: the early-decision
   state before every step, a warm-up start of WARM_PEN per differing state bit, exact metrics, and each
   metric taken relative to state 0 for the LLR sums. WARM_PEN 0 is the detector with zero warm-ups. */
#define WARM_STEPS 40000

static int warm_popcount(int x) { return (x & 1) + (x >> 1 & 1) + (x >> 2 & 1) + (x >> 3 & 1); }

static int warm_next(int type, int s, int a, int b)
{
    if (type == 1)
        return (s & 12) | b << 1 | (s >> 1 & 1);
    if (type == 2)
        return a << 3 | (s >> 3 & 1) << 2 | (s & 3);
    return a << 3 | (s >> 3 & 1) << 2 | b << 1 | (s >> 1 & 1);
}

static int warm_wrap(long long x, int bits)
{
    long long m = 1LL << bits;
    x &= m - 1;
    return (int)(x >= m / 2 ? x - m : x);
}

static void reference_pass(const int *lo, const int *hi, int n, int bm_shift, const unsigned *own,
                           const unsigned *cross, int pen, int *l1, int *l2)
{
    static int early[WARM_STEPS + 1];
    static long long alpha[64][16];
    int windows = (n - 32) / 64;
    int i;
    int w;

    early[0] = 0;
    for (i = 0; i < n; i++) {
        int type = lo[i] & 3;
        early[i + 1] = warm_next(type == 3 ? 0 : type, early[i], (unsigned)hi[i] >> 15 & 1, (unsigned)hi[i] >> 16 & 1);
        l1[i] = 0;
        l2[i] = 0;
    }
    for (w = 0; w < windows; w++) {
        long long metric[16];
        long long next[16];
        int base = 64 * w;
        int s;
        int v;

        for (s = 0; s < 16; s++)
            metric[s] = w ? (long long)pen * warm_popcount(s ^ early[base - 32]) : 0;
        for (i = w ? base - 32 : base; i < base + 64; i++) {
            int type = lo[i] & 3;
            int bank = (unsigned)lo[i] >> 6 & 1;
            if (i >= base)
                memcpy(alpha[i - base], metric, sizeof(metric));
            for (s = 0; s < 16; s++)
                next[s] = 1LL << 40;
            for (s = 0; s < 16; s++)
                for (v = 0; v < 4; v++) {
                    int a = v >> 1;
                    int b = v & 1;
                    long long m;
                    if ((type == 1 && a) || (type == 2 && b))
                        continue;
                    m = metric[s] + als_mdl_det_bm(lo[i], hi[i], bm_shift, own[bank], cross[bank], s, a, b);
                    if (m < next[warm_next(type == 3 ? 0 : type, s, a, b)])
                        next[warm_next(type == 3 ? 0 : type, s, a, b)] = m;
                }
            memcpy(metric, next, sizeof(metric));
        }

        for (s = 0; s < 16; s++)
            metric[s] = (long long)pen * warm_popcount(s ^ early[base + 96]);
        for (i = base + 95; i >= base; i--) {
            int type = lo[i] & 3;
            int bank = (unsigned)lo[i] >> 6 & 1;
            long long best[2][2] = {{1LL << 40, 1LL << 40}, {1LL << 40, 1LL << 40}};
            for (s = 0; s < 16; s++)
                next[s] = 1LL << 40;
            for (s = 0; s < 16; s++)
                for (v = 0; v < 4; v++) {
                    int a = v >> 1;
                    int b = v & 1;
                    int to = warm_next(type == 3 ? 0 : type, s, a, b);
                    int bm;
                    if ((type == 1 && a) || (type == 2 && b))
                        continue;
                    bm = als_mdl_det_bm(lo[i], hi[i], bm_shift, own[bank], cross[bank], s, a, b);
                    if (metric[to] + bm < next[s])
                        next[s] = metric[to] + bm;
                    if (i < base + 64) {
                        int sum = warm_wrap(alpha[i - base][s] - alpha[i - base][0] + bm + metric[to] - metric[0], 14);
                        if (sum < best[0][a])
                            best[0][a] = sum;
                        if (sum < best[1][b])
                            best[1][b] = sum;
                    }
                }
            if (i < base + 64) {
                l1[i] = type == 1 ? 0 : warm_wrap(best[0][0] - best[0][1], 14);
                l2[i] = type == 2 ? 0 : warm_wrap(best[1][0] - best[1][1], 14);
            }
            memcpy(metric, next, sizeof(metric));
        }
    }
}

typedef struct {
    int n;
    int lo[WARM_STEPS];
    int hi[WARM_STEPS];
    int llr[WARM_STEPS][2];
} warm_steps_t;

/* one read at a WARM_PEN, with known bits, and its pass-1 and pass-2 steps */
static int warm_read(const bank_t *b, int pattern, double snr_db, int pen, warm_steps_t *pass1, warm_steps_t *pass2)
{
    void *chan = als_chan_create(31);
    void *m = als_mdl_create();
    int bits = 24000;
    int spread;
    int t;
    int i;

    if (snr_db > 0)
        als_chan_set(chan, "snr_db", snr_db);
    else
        als_chan_set(chan, "noiseless", 1);
    als_chan_set(chan, "t2_offset", 5e-4);
    for (t = 1; t <= 2; t++)
        als_chan_write_sector(chan, t, PREAMBLE, SYNC_MARK, bits, pattern);
    install_bank(m, b);
    for (t = 1; t <= 2; t++)
        for (i = 0; i < bits; i += 2) {
            int first = PREAMBLE + 32;
            als_mdl_kd_beat(m, t, als_chan_bit(chan, t, first + i) | als_chan_bit(chan, t, first + i + 1) << 1, i == 0);
        }
    idle(m, 1);
    als_mdl_apb_write(m, 0x0020, 0x408u | (unsigned)pen << 16);
    idle(m, 10);
    read_samples(m, chan, 0, (PREAMBLE + 32 + bits) / 2 - 200);
    idle(m, 40);
    als_mdl_flush(m);
    pass1->n = 0;
    while (pass1->n < WARM_STEPS && als_mdl_step1_pop(m, &pass1->lo[pass1->n], &pass1->hi[pass1->n],
                                                        &pass1->llr[pass1->n][0], &pass1->llr[pass1->n][1]))
        pass1->n++;
    pass2->n = 0;
    while (pass2->n < WARM_STEPS && als_mdl_step_pop(m, &pass2->lo[pass2->n], &pass2->hi[pass2->n],
                                                       &pass2->llr[pass2->n][0], &pass2->llr[pass2->n][1]))
        pass2->n++;
    spread = als_mdl_spread_max(m);
    als_mdl_free(m);
    als_chan_free(chan);
    return spread;
}

/* llrs of the steps against the rules written out above, at the read's own pen */
static long warm_compare(const warm_steps_t *s, const bank_t *b, int pen)
{
    static int l1[WARM_STEPS];
    static int l2[WARM_STEPS];
    unsigned own[2] = {0, b->own};
    unsigned cross[2] = {0, b->cross};
    long wrong = 0;
    int i;

    reference_pass(s->lo, s->hi, s->n, 4, own, cross, pen, l1, l2);
    for (i = 0; i < s->n; i++)
        wrong += l1[i] != s->llr[i][0] || l2[i] != s->llr[i][1];
    return wrong;
}

static void warm_test(const bank_t *b)
{
    static warm_steps_t pass1[4];
    static warm_steps_t pass2;
    static const int pens[4] = {0, 16, 48, 63};
    static int lo[64 * 40 + 32];
    static int hi[64 * 40 + 32];
    char what[200];
    long ed_errors = 0;
    long ed_checked = 0;
    long ed_rule = 0;
    long ed_pass2 = 0;
    long changed;
    int spread;
    int p;
    int i;
    void *d;
    unsigned seed = 777;

    /* llrs on a noisy random read, pass 1 and pass 2, against the rules; WARM_PEN 0 is the old detector */
    for (p = 0; p < 4; p++) {
        long wrong1;
        long wrong2;
        spread = warm_read(b, ALS_CHAN_RANDOM, 14, pens[p], &pass1[p], &pass2);
        wrong1 = warm_compare(&pass1[p], b, pens[p]);
        wrong2 = warm_compare(&pass2, b, pens[p]);
        for (i = 0; i < pass1[p].n && i < pass2.n; i++)
            ed_pass2 += ((unsigned)pass1[p].hi[i] >> 15 & 3u) != ((unsigned)pass2.hi[i] >> 15 & 3u);
        printf("warm-up, WARM_PEN %d, random read at 14 dB: %d steps, %ld pass-1 and %ld pass-2 llrs differ from the "
               "rule, metric spread %d\n", pens[p], pass1[p].n, wrong1, wrong2, spread);
        snprintf(what, sizeof(what), "WARM_PEN %d pass-1 and pass-2 llrs follow the warm-up rule", pens[p]);
        check(pass1[p].n > 12000 && pass2.n == pass1[p].n && wrong1 == 0 && wrong2 == 0, what);
        snprintf(what, sizeof(what), "WARM_PEN %d metric spread within 1533", pens[p]);
        check(spread >= 0 && spread <= 1533, what);
    }
    check(ed_pass2 == 0, "pass 2 sees the early decisions of pass 1");
    changed = 0;
    for (i = 0; i < pass1[0].n && i < pass1[1].n; i++)
        changed += pass1[0].llr[i][0] != pass1[1].llr[i][0] || pass1[0].llr[i][1] != pass1[1].llr[i][1];
    printf("warm-up, random read at 14 dB: %ld pass-1 steps change from WARM_PEN 0 to 16\n", changed);

    /* a 1010 read, where the warm-up start decides whole windows */
    warm_read(b, ALS_CHAN_ALL_TRANSITION, 0, 0, &pass1[0], &pass2);
    warm_read(b, ALS_CHAN_ALL_TRANSITION, 0, 16, &pass1[1], &pass2);
    changed = 0;
    for (i = 0; i < pass1[0].n && i < pass1[1].n; i++)
        changed += pass1[0].llr[i][0] != pass1[1].llr[i][0] || pass1[0].llr[i][1] != pass1[1].llr[i][1];
    printf("warm-up, noiseless 1010 read: %ld of %d pass-1 steps change from WARM_PEN 0 to 16, %ld differ from the "
           "rule\n", changed, pass1[1].n, warm_compare(&pass1[1], b, 16));
    check(changed > 0 && warm_compare(&pass1[1], b, 16) == 0, "WARM_PEN changes pass 1 on 1010 data by the rule");

    /* early decisions against the known bits at zero noise, and zero where a step adds no bit */
    warm_read(b, ALS_CHAN_RANDOM, 0, 16, &pass1[0], &pass2);
    for (i = 0; i < pass1[0].n; i++) {
        unsigned l = (unsigned)pass1[0].lo[i];
        unsigned h = (unsigned)pass1[0].hi[i];
        int type = (int)(l & 3u);
        if ((l >> 16 & 1) && (type == 0 || type == 2)) {
            ed_checked++;
            ed_errors += (h >> 15 & 1) != (l >> 15 & 1);
        }
        if ((l >> 18 & 1) && (type == 0 || type == 1)) {
            ed_checked++;
            ed_errors += (h >> 16 & 1) != (l >> 17 & 1);
        }
        ed_rule += (type == 1 && (h >> 15 & 1)) || (type == 2 && (h >> 16 & 1)) || (type == 3 && (h >> 15 & 3u)) ||
                   ((l >> 8 & 1) && (h >> 15 & 1));
    }
    printf("warm-up, noiseless random read: %ld known bits, %ld early decisions differ, %ld steps with an early "
           "decision on a bit they do not add\n", ed_checked, ed_errors, ed_rule);
    check(ed_checked > 40000 && ed_errors == 0, "early decisions of the steps equal the known bits at zero noise");
    check(ed_rule == 0, "early decisions are zero for bits a step does not add");

    /* random records with the largest branch metrics and random early decisions at WARM_PEN 63 */
    for (i = 0; i < 64 * 40 + 32; i++) {
        int type = i % 64 == 17 ? 1 + (i / 64) % 2 : 0;
        int y1;
        int y2;
        seed = seed * 1103515245u + 12345u;
        y1 = (int)(seed >> 24) - 128;
        seed = seed * 1103515245u + 12345u;
        y2 = (int)(seed >> 24) - 128;
        lo[i] = (int)((unsigned)type | ((seed >> 8) & 15u) << 2 | ((unsigned)y1 & 1u) << 31);
        hi[i] = (int)((((unsigned)y1 & 255u) >> 1) | ((unsigned)y2 & 255u) << 7 | ((seed >> 4) & 3u) << 15);
        if (i >= 64 * 40)
            lo[i] = 3, hi[i] = 0;
    }
    d = als_mdl_det_create();
    als_mdl_det_warm(d, 63);
    for (i = 0; i < 64 * 40 + 32; i++)
        als_mdl_det_push(d, lo[i], hi[i]);
    als_mdl_det_finish(d, 0, 0x7f817f81u, 0x40c040c0u, 0, 0);
    spread = als_mdl_det_spread(d);
    printf("random records at WARM_PEN 63: metric spread %d\n", spread);
    check(spread >= 0 && spread <= 1533, "random records at WARM_PEN 63 keep the metric spread within 1533");
    als_mdl_det_free(d);
}

static void print_bank(const bank_t *b)
{
    int f;
    int i;

    printf("bank: %s\n", b->source);
    for (f = 0; f < 4; f++) {
        printf("  F%d%d", f % 2 + 1, f / 2 + 1);
        for (i = 0; i < TAPS; i++)
            printf(" %d", b->coef[f][i]);
        printf("\n");
    }
    printf("  own 0x%08x cross 0x%08x\n", b->own, b->cross);
}

/* preamble tone estimate of the loop unit, against a separate reading of the rule */
#define TONE_CYCLES 160

typedef struct {
    int64_t word[TONE_CYCLES];
    int64_t tau[TONE_CYCLES];
    int n[TONE_CYCLES];
    int r1[TONE_CYCLES][3];
    int r2[TONE_CYCLES][3];
    long c0[TONE_CYCLES];
} tone_trace_t;

static int tone_vector_angle(int64_t c_sum, int64_t s_sum, int64_t *level)
{
    static const int step[4] = {19, 10, 5, 3};
    int64_t u = c_sum + s_sum;
    int64_t v = s_sum - c_sum;
    int64_t x;
    int64_t y;
    int a = 0;
    int i;

    if (llabs(u) >= llabs(v)) {
        x = llabs(u);
        y = u >= 0 ? v : -v;
    } else {
        x = llabs(v);
        y = v >= 0 ? -u : u;
    }
    *level = x;
    for (i = 1; i <= 4; i++) {
        int64_t x_next = y >= 0 ? x + floor_shift(y, i) : x - floor_shift(y, i);
        int64_t y_next = y >= 0 ? y - floor_shift(x, i) : y + floor_shift(x, i);
        a += y >= 0 ? step[i - 1] : -step[i - 1];
        x = x_next;
        y = y_next;
    }
    return a;
}

/* Reader 2 carries a tone of 1100 at the given phase (or a constant), reader 1 a weaker tone that CROSS takes
   out, no tracking errors. pre2_after lists the cycles after which the framing reports a start, and the read
   is low in cycles gap_from to gap_from + gap_len - 1. */
static void tone_run(unsigned tone, int constant, double phase, const long *pre2_after, int pre2_count,
                     long gap_from, long gap_len, tone_trace_t *t)
{
    void *h = als_mdl_itr_create();
    long c;
    long c0 = 0;
    int i;

    memset(t, 0, sizeof(*t));
    als_mdl_itr_tone(h, tone);
    for (c = 0; c <= TONE_CYCLES; c++) {
        int rd = !(c >= gap_from && c < gap_from + gap_len);
        int x1[2];
        int x2[2];
        int lane;
        int kind;
        int bin;
        int n;
        int r1[3];
        int r2[3];
        int lock;

        if (rd && c > 0 && c == gap_from + gap_len)
            c0 = c;
        for (lane = 0; lane < 2; lane++) {
            double arg = M_PI / 2 * (2 * c + lane) + phase;
            x2[lane] = constant ? 20 : (int)lrint(40.0 * sin(arg));
            x1[lane] = constant ? 20 : (int)lrint(12.0 * sin(arg + 1.1));
        }
        als_mdl_itr_cycle(h, rd, x1[0] & 127, x1[1] & 127, x2[0] & 127, x2[1] & 127, 0, 0, &kind, &bin, &n, r1, r2,
                          &lock);
        for (i = 0; i < pre2_count; i++)
            if (pre2_after[i] == c)
                als_mdl_itr_pre2(h);
        if (c < TONE_CYCLES) {
            t->word[c] = rd ? als_mdl_itr_word(h) : 0;
            t->tau[c] = als_mdl_itr_tau(h);
            t->c0[c] = c0;
        }
        if (c > 0) {
            t->n[c - 1] = n;
            for (i = 0; i < n; i++) {
                t->r1[c - 1][i] = r1[i];
                t->r2[c - 1][i] = r2[i];
            }
        }
    }
    als_mdl_itr_free(h);
}

/* estimate of the block of cycles first to last, track-2 index from the read start c0 */
static int tone_block(const tone_trace_t *t, long c0, long first, long last, int cross, int64_t *level)
{
    int64_t sum[2] = {0, 0};
    long j = 0;
    long c;
    int i;

    for (c = c0; c <= last; c++)
        for (i = 0; i < t->n[c]; i++, j++) {
            int64_t q = 16 * t->r2[c][i] - cross * t->r1[c][i];
            if (c >= first)
                sum[j & 1] += (j & 2) ? -q : q;
        }
    return tone_vector_angle(sum[0], sum[1], level);
}

static void tone_angle_test(void)
{
    unsigned seed = 909;
    int bad = 0;
    int values = 0;
    int i;

    for (i = 0; i < 200000; i++) {
        int c_sum = (int)(rand24(&seed) % 262144u) - 131072;
        int s_sum = (int)(rand24(&seed) % 262144u) - 131072;
        int level;
        int64_t expected_level;
        int e = als_tone_angle(c_sum >> (i % 17), s_sum >> (i % 13), &level);
        int expected = tone_vector_angle(c_sum >> (i % 17), s_sum >> (i % 13), &expected_level);
        int magnitude = e < 0 ? -e : e;

        if (e != expected || level != expected_level)
            bad++;
        if (magnitude != 1 && magnitude != 7 && magnitude != 11 && magnitude != 17 && magnitude != 21 &&
            magnitude != 27 && magnitude != 31 && magnitude != 37)
            values++;
    }
    check(bad == 0 && values == 0, "tone angle: fold and four vectoring steps, only the 16 listed values");
}

static void tone_test(void)
{
    const unsigned on = 0x04100805u;
    const unsigned no_kick = 0x04103F05u;
    tone_trace_t kick;
    tone_trace_t held;
    tone_trace_t other;
    int64_t level;
    long restart[1];
    long c;
    int e;
    int bad;
    char what[200];

    /* the kick alone, against the same block with THR 63 */
    tone_run(on, 0, 0.9, NULL, 0, -1, 0, &kick);
    tone_run(no_kick, 0, 0.9, NULL, 0, -1, 0, &held);
    e = tone_block(&kick, 0, 0, 15, 4, &level);
    check(level >= ALS_TONE_LEVEL && (e >= 8 || e <= -8), "tone: the test tone gives a kicked estimate");
    bad = 0;
    for (c = 0; c < 40; c++) {
        int64_t expected = (c == 28 || c == 29) ? ((int64_t)(-e) << 16) : 0;
        if (kick.word[c] != expected || held.word[c] != 0)
            bad++;
    }
    snprintf(what, sizeof(what), "tone: estimate %d level %ld, w = (-e) << 16 in cycles b + 13 and b + 14 and 0 "
             "elsewhere up to b + 24, %d wrong", e, (long)level, bad);
    printf("%s\n", what);
    check(bad == 0, what);
    check(kick.tau[29] - kick.tau[27] == 4 * ((int64_t)(-e) << 16) && held.tau[29] == held.tau[27],
          "tone: the kick moves tau by -e/64 bit over its four bits");

    /* LEN 0 is EN 0 */
    tone_run(0x04000805u, 0, 0.9, NULL, 0, -1, 0, &kick);
    tone_run(0x04100804u, 0, 0.9, NULL, 0, -1, 0, &other);
    bad = 0;
    for (c = 0; c < TONE_CYCLES; c++)
        if (kick.word[c] != other.word[c])
            bad++;
    check(bad == 0 && other.word[10] != 0, "tone: LEN 0 gives no estimate and no hold");

    /* constant samples fail the level gate, although their estimate is above THR */
    tone_run(on, 1, 0.0, NULL, 0, -1, 0, &kick);
    tone_run(no_kick, 1, 0.0, NULL, 0, -1, 0, &held);
    e = tone_block(&kick, 0, 0, 15, 4, &level);
    bad = 0;
    for (c = 0; c < TONE_CYCLES; c++)
        if (kick.word[c] != held.word[c])
            bad++;
    snprintf(what, sizeof(what), "tone: constant samples, estimate %d level %ld, no kick, %d words differ", e,
             (long)level, bad);
    check(level < ALS_TONE_LEVEL && (e >= 8 || e <= -8) && bad == 0, what);

    /* a start at b + 4 cancels the pending kick and begins a new block */
    restart[0] = 13;
    tone_run(on, 0, 0.9, restart, 1, -1, 0, &kick);
    e = tone_block(&kick, 0, 19, 34, 4, &level);
    bad = 0;
    for (c = 0; c < 59; c++) {
        int64_t expected = (c == 47 || c == 48) ? ((int64_t)(-e) << 16) : 0;
        if (kick.word[c] != expected)
            bad++;
    }
    snprintf(what, sizeof(what), "tone: a start at b + 4 cancels the kick, the new block kicks %d in b' + 13 and "
             "b' + 14, %d words wrong", -e, bad);
    check(bad == 0 && e != 0 && level >= ALS_TONE_LEVEL, what);

    /* a start at b + 5 or later is known only after the kick words are formed, so both shares stay */
    restart[0] = 14;
    tone_run(on, 0, 0.9, restart, 1, -1, 0, &kick);
    e = tone_block(&kick, 0, 0, 15, 4, &level);
    check(e != 0 && kick.word[28] == ((int64_t)(-e) << 16) && kick.word[29] == ((int64_t)(-e) << 16),
          "tone: a start at b + 5 leaves both shares of the kick");
    restart[0] = 23;
    tone_run(on, 0, 0.9, restart, 1, -1, 0, &kick);
    e = tone_block(&kick, 0, 0, 15, 4, &level);
    check(e != 0 && kick.word[28] == ((int64_t)(-e) << 16) && kick.word[29] == ((int64_t)(-e) << 16),
          "tone: a start at b + 14 leaves both shares of the kick");

    /* a read start cancels the kick of the read before, ended at b + 2 and at b + 12 */
    for (c = 18; c <= 28; c += 10) {
        long c1 = c + 3;
        long k;
        tone_run(on, 0, 0.9, NULL, 0, c, 3, &kick);
        e = tone_block(&kick, c1, c1, c1 + 15, 4, &level);
        bad = 0;
        for (k = c1; k < c1 + 40; k++) {
            int64_t expected = (k == c1 + 28 || k == c1 + 29) ? ((int64_t)(-e) << 16) : 0;
            if (kick.c0[k] != c1 || kick.word[k] != expected)
                bad++;
        }
        snprintf(what, sizeof(what), "tone: a read ending in cycle b + %ld, new read 3 cycles later kicks only its "
                 "own %d, %d words wrong", c - 16, -e, bad);
        check(bad == 0 && level >= ALS_TONE_LEVEL, what);
    }
}

int main(int argc, char **argv)
{
    bank_t fitted;
    bank_t fallback;
    const char *path = argc > 1 ? argv[1] : "dv/tests/cases/bank_default.txt";

    farrow_test();
    slip_guard_words_test();
    slip_guard_tone_test();
    gear_random_test();
    gear_directed_test(5);
    gear_directed_test(0);
    gear_directed_test(1023);
    tone_angle_test();
    tone_test();
    bm_test();
    random_spread_test();

    /* the fitted bank is required; the fallback runs too, so that a failure can be told apart */
    memset(&fitted, 0, sizeof(fitted));
    check(load_bank(&fitted, path) == 0, "fitted bank loads");
    memset(&fallback, 0, sizeof(fallback));
    fit_bank(&fallback);
    if (fitted.source[0]) {
        print_bank(&fitted);
        sector_test(&fitted, 0.0, 2);
        sector_test(&fitted, 5e-4, 2);
        sector_test(&fitted, -5e-4, 2);
    }
    print_bank(&fallback);
    sector_test(&fallback, 0.0, 2);
    sector_test(&fallback, 5e-4, 2);
    sector_test(&fallback, -5e-4, 2);
    noisy_spread_test(&fallback);
    truncate_miss_test(&fallback);
    capture_test(&fallback, ALS_CHAN_RANDOM, 1, 48);

    /* the capture record holds no early decisions, so its warm-ups can be repeated only at WARM_PEN 0 */
    capture_test(&fallback, ALS_CHAN_ALL_TRANSITION, 0, 0);
    register_test();
    swap_wait_test(&fallback);
    if (fitted.source[0]) {
        te_test(&fitted, 0.0);
        te_test(&fitted, 5e-4);
        kd_underrun_test(&fitted, 3);
        kd_underrun_test(&fitted, 1);
        kd_underrun_test(&fitted, 0);
        kd_discard_test(&fitted);
        read_end_test(&fitted, 5e-4, 1);
        read_end_test(&fitted, -5e-4, 1);
        read_end_test(&fitted, 5e-4, 0);
        read_end_test(&fitted, -5e-4, 0);
    }
    lms_swap_test(&fallback, 1, 0.0);
    lms_swap_test(&fallback, 0, 0.0);
    lms_swap_test(&fallback, 1, 5e-4);
    if (fitted.source[0]) {
        pass2_test(&fitted, argc > 2 ? argv[2] : "dv/tests/cases/nnp_bank.txt");
        warm_test(&fitted);
    }

    printf("%d checks, %d failures\n", checks, failures);
    return failures ? 1 : 0;
}
