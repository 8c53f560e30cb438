#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "als_model.h"
#include "als_model_int.h"

static int step_type(const als_step_t *s) { return (int)(s->lo & 3u); }
static int step_bin(const als_step_t *s) { return (int)((s->lo >> 2) & 15u); }
static int step_y1(const als_step_t *s) { return als_sext((s->lo >> 31) | (s->hi << 1), 8); }
static int step_y2(const als_step_t *s) { return als_sext(s->hi >> 7, 8); }

/* expected values times 32, and rounded to the sample scale */
void als_det_expected_x32(uint32_t own, uint32_t cross, int type, int bin, int state, int bit_a, int bit_b,
                          int *x1_out, int *x2_out)
{
    int g0 = als_sext(own, 8);
    int g1 = als_sext(own >> 8, 8);
    int f0 = als_sext(own >> 16, 8);
    int f1 = als_sext(own >> 24, 8);
    int c0 = als_sext(cross, 8);
    int c1 = als_sext(cross >> 8, 8);
    int d0 = als_sext(cross >> 16, 8);
    int d1 = als_sext(cross >> 24, 8);
    int s3 = als_amp((state >> 3) & 1);
    int s2 = als_amp((state >> 2) & 1);
    int s1 = als_amp((state >> 1) & 1);
    int s0 = als_amp(state & 1);
    int a = als_amp(bit_a);
    int b = als_amp(bit_b);
    int t = 2 * bin + 1;
    int x1 = 0;
    int x2 = 0;

    if (type == ALS_ST_NORMAL) {
        x1 = 32 * g0 * s3 + 32 * g1 * s2 + t * c0 * b + ((32 - t) * c0 + t * c1) * s1 + (32 - t) * c1 * s0;
        x2 = 32 * f0 * b + 32 * f1 * s1 + (32 - t) * d0 * a + (t * d0 + (32 - t) * d1) * s3 + t * d1 * s2;
    } else if (type == ALS_ST_SLIP2) {
        x2 = 32 * f0 * b + 32 * f1 * s1 + 32 * d0 * s3 + 32 * d1 * s2;
    } else if (type == ALS_ST_SLIP1) {
        x1 = 32 * g0 * s3 + 32 * g1 * s2 + 32 * c0 * s1 + 32 * c1 * s0;
    }
    *x1_out = x1;
    *x2_out = x2;
}

int als_det_expected(uint32_t own, uint32_t cross, int type, int bin, int state, int bit_a, int bit_b, int *e1,
                     int *e2)
{
    int x1;
    int x2;

    als_det_expected_x32(own, cross, type, bin, state, bit_a, bit_b, &x1, &x2);
    *e1 = (int)als_asr(x1 + 16, 5);
    *e2 = (int)als_asr(x2 + 16, 5);
    return 0;
}

int als_det_branch_metric(const als_step_t *step, int bm_shift, int state, int bit_a, int bit_b)
{
    int type = step_type(step);
    int e1;
    int e2;
    int64_t d1;
    int64_t d2;
    int64_t sq;

    if (type == ALS_ST_PAD)
        return 0;
    als_det_expected(step->own, step->cross, type, step_bin(step), state, bit_a, bit_b, &e1, &e2);
    d1 = step_y1(step) - e1;
    d2 = step_y2(step) - e2;
    if (type == ALS_ST_NORMAL)
        sq = d1 * d1 + d2 * d2;
    else if (type == ALS_ST_SLIP2)
        sq = d2 * d2;
    else
        sq = d1 * d1;
    sq = als_asr(sq, bm_shift);
    return sq > 511 ? 511 : (int)sq;
}

/* trellis */
static int next_state(int type, int s, int a, int b)
{
    if (type == ALS_ST_SLIP2)
        return (s & 12) | (b << 1) | ((s >> 1) & 1);
    if (type == ALS_ST_SLIP1)
        return (a << 3) | (((s >> 3) & 1) << 2) | (s & 3);
    return (a << 3) | (((s >> 3) & 1) << 2) | (b << 1) | ((s >> 1) & 1);
}

/* early-decision state after a step; padding moves as a normal step */
static int early_next(const als_step_t *s)
{
    int type = step_type(s);
    int a = (int)(s->hi >> SR_HI_ED1) & 1;
    int b = (int)(s->hi >> SR_HI_ED2) & 1;

    return next_state(type == ALS_ST_PAD ? ALS_ST_NORMAL : type, s->early_state, a, b);
}

/* warm-up start, each state charged WARM_PEN per bit that differs from the early decisions */
static void warm_start(const als_det_t *d, int early, int *metric)
{
    int s;

    for (s = 0; s < ALS_STATES; s++) {
        int x = s ^ early;
        metric[s] = d->warm_pen * ((x & 1) + (x >> 1 & 1) + (x >> 2 & 1) + (x >> 3 & 1));
    }
}

/* branch list of one step: state, bits, next state, metric */
typedef struct {
    int count;
    int s[64];
    int a[64];
    int b[64];
    int ns[64];
    int bm[64];
} branches_t;

static void step_branches(const als_step_t *step, int bm_shift, branches_t *br)
{
    int type = step_type(step);
    int s;
    int v;

    br->count = 0;
    for (s = 0; s < ALS_STATES; s++) {
        for (v = 0; v < 4; v++) {
            int a = (v >> 1) & 1;
            int b = v & 1;
            int i = br->count;
            if (type == ALS_ST_SLIP2 && a != 0)
                continue;
            if (type == ALS_ST_SLIP1 && b != 0)
                continue;
            br->s[i] = s;
            br->a[i] = a;
            br->b[i] = b;
            br->ns[i] = next_state(type, s, a, b);
            br->bm[i] = als_det_branch_metric(step, bm_shift, s, a, b);
            br->count++;
        }
    }
}

static void check_spread(als_det_t *d, int *metric)
{
    int lo = metric[0];
    int hi = metric[0];
    int s;

    for (s = 1; s < ALS_STATES; s++) {
        if (metric[s] < lo)
            lo = metric[s];
        if (metric[s] > hi)
            hi = metric[s];
    }
    for (s = 0; s < ALS_STATES; s++)
        metric[s] -= lo;
    if (hi - lo > d->spread_max)
        d->spread_max = hi - lo;
    if (hi - lo > ALS_SPREAD_BOUND && d->spread_errors++ == 0)
        fprintf(stderr, "als model: path metric spread %d exceeds %d\n", hi - lo, ALS_SPREAD_BOUND);
}

static void forward(als_det_t *d, const branches_t *br, const int *alpha, int *out)
{
    int s;
    int i;

    for (s = 0; s < ALS_STATES; s++)
        out[s] = 1 << 30;
    for (i = 0; i < br->count; i++) {
        int m = alpha[br->s[i]] + br->bm[i];
        if (m < out[br->ns[i]])
            out[br->ns[i]] = m;
    }
    check_spread(d, out);
}

static void backward(als_det_t *d, const branches_t *br, const int *beta, int *out)
{
    int s;
    int i;

    for (s = 0; s < ALS_STATES; s++)
        out[s] = 1 << 30;
    for (i = 0; i < br->count; i++) {
        int m = beta[br->ns[i]] + br->bm[i];
        if (m < out[br->s[i]])
            out[br->s[i]] = m;
    }
    check_spread(d, out);
}

/* each metric relative to state 0, read as a signed 12-bit number */
static void relative(const int *metric, int *rel)
{
    int s;

    for (s = 0; s < ALS_STATES; s++)
        rel[s] = als_sext((uint32_t)(metric[s] - metric[0]), 12);
}

static int llr_word(als_det_t *d, int m0, int m1)
{
    int l = m0 - m1;

    if ((l < -8192 || l > 8191) && d->llr_errors++ == 0)
        fprintf(stderr, "als model: LLR %d exceeds 14 bits\n", l);
    return als_sext((uint32_t)l, 14);
}

static void step_llr(als_det_t *d, const als_step_t *step, const branches_t *br, const int *alpha,
                     const int *beta, int *llr1, int *llr2)
{
    int type = step_type(step);
    int ar[ALS_STATES];
    int br_rel[ALS_STATES];
    int best[2][2];
    int i;

    relative(alpha, ar);
    relative(beta, br_rel);
    best[0][0] = best[0][1] = best[1][0] = best[1][1] = 1 << 30;
    for (i = 0; i < br->count; i++) {
        int sum = als_sext((uint32_t)(ar[br->s[i]] + br->bm[i] + br_rel[br->ns[i]]), 14);
        if (sum < best[0][br->a[i]])
            best[0][br->a[i]] = sum;
        if (sum < best[1][br->b[i]])
            best[1][br->b[i]] = sum;
    }
    *llr1 = type == ALS_ST_SLIP2 ? 0 : llr_word(d, best[0][0], best[0][1]);
    *llr2 = type == ALS_ST_SLIP1 ? 0 : llr_word(d, best[1][0], best[1][1]);
}

static void emit(als_det_t *d, const als_step_t *step, int llr1, int llr2)
{
    als_det_out_t o;

    o.lo = step->lo;
    o.hi = step->hi;
    o.own = step->own;
    o.cross = step->cross;
    o.llr1 = llr1;
    o.llr2 = llr2;
    o.cycle = step->cycle;
    o.exit = d->sched.exit_next;
    als_queue_push(&d->out, &o);
}

/* first cycle from c on in which engine e starts its units, engine 0 on even cycles */
static int64_t engine_cycle(int64_t c, int e) { return c + ((c ^ e) & 1); }

static int64_t later(int64_t a, int64_t b) { return a > b ? a : b; }

/* Window w of the read starts each unit once its steps have arrived and the engine is free, on the
   engine's parity. An arrival counts from the next cycle. The first pair of the window leaves the pass in
   exit_next, and each later pair one cycle after the one before. */
static void schedule(als_det_t *d, long w, int last)
{
    als_sched_t *sc = &d->sched;
    const als_step_t *st = &d->steps[w * ALS_WIN];
    int e = sc->engine;
    int64_t warm_done = sc->acq_free[e];
    int64_t bwd;
    int64_t fwd;
    int64_t bu;
    int64_t need;

    /* acquisition unit, forward warm-up then backward warm-up */
    if (w > 0)
        warm_done = engine_cycle(later(sc->acq_free[e], st[0].arrive + 1), e) + ALS_WARM;
    bwd = engine_cycle(later(later(warm_done, st[ALS_WIN + ALS_WARM - 1].arrive + 1), sc->bu_free[e] - 63), e);
    sc->acq_free[e] = bwd + ALS_WARM;

    /* forward unit */
    fwd = later(st[ALS_WIN - 1].arrive + 1, sc->fu_free[e]);
    if (w > 0)
        fwd = later(fwd, warm_done);
    fwd = engine_cycle(later(fwd, sc->bu_free[e] - 64), e);
    sc->fu_free[e] = fwd + ALS_WIN;

    /* backward unit, in window order and spaced so that the drains never overlap */
    need = (e == 0 ? 31 : 33) + (sc->prev_last ? 16 : 0);
    bu = later(later(fwd + 62, bwd + ALS_WARM), later(sc->bu_free[e], sc->bu_prev + need));
    bu = engine_cycle(bu, e);
    sc->bu_free[e] = bu + ALS_WIN;
    sc->bu_prev = bu;
    sc->prev_last = last;

    /* engine 0 drains one cycle later than engine 1 */
    sc->exit_next = bu + 75 + (e == 0);
    sc->engine = !e;
}

static void run_window(als_det_t *d, long w)
{
    long base = w * ALS_WIN;
    int alpha_store[ALS_WIN][ALS_STATES];
    int llr_store[ALS_WIN][2];
    int alpha[ALS_STATES];
    int beta[ALS_STATES];
    int next[ALS_STATES];
    branches_t br;
    long n;
    int s;

    /* forward, with warm-up from the early decisions past window 0 */
    memset(alpha, 0, sizeof(alpha));
    if (w > 0) {
        warm_start(d, d->steps[base - ALS_WARM].early_state, alpha);
        for (n = base - ALS_WARM; n < base; n++) {
            step_branches(&d->steps[n], d->bm_shift, &br);
            forward(d, &br, alpha, next);
            memcpy(alpha, next, sizeof(alpha));
        }
    }
    for (n = 0; n < ALS_WIN; n++) {
        memcpy(alpha_store[n], alpha, sizeof(alpha));
        step_branches(&d->steps[base + n], d->bm_shift, &br);
        forward(d, &br, alpha, next);
        memcpy(alpha, next, sizeof(alpha));
    }

    /* backward warm-up over the next 32 steps */
    warm_start(d, early_next(&d->steps[base + ALS_WIN + ALS_WARM - 1]), beta);
    for (n = base + ALS_WIN + ALS_WARM - 1; n >= base + ALS_WIN; n--) {
        step_branches(&d->steps[n], d->bm_shift, &br);
        backward(d, &br, beta, next);
        memcpy(beta, next, sizeof(beta));
    }

    /* backward unit and LLRs */
    for (n = ALS_WIN - 1; n >= 0; n--) {
        step_branches(&d->steps[base + n], d->bm_shift, &br);
        step_llr(d, &d->steps[base + n], &br, alpha_store[n], beta, &llr_store[n][0], &llr_store[n][1]);
        backward(d, &br, beta, next);
        memcpy(beta, next, sizeof(beta));
    }
    for (s = 0; s < ALS_WIN; s++) {
        if (s == 0) {
            int last = 0;
            for (n = 0; n < ALS_WIN; n++)
                last |= (int)(d->steps[base + n].lo >> SR_EOR & 1);
            schedule(d, w, last);
        }
        emit(d, &d->steps[base + s], llr_store[s][0], llr_store[s][1]);
        d->sched.exit_next += s & 1;
    }
}

void als_det_sched_reset(als_det_t *d)
{
    als_sched_t *sc = &d->sched;

    memset(sc, 0, sizeof(*sc));
    sc->acq_free[0] = sc->acq_free[1] = INT64_MIN / 4;
    sc->fu_free[0] = sc->fu_free[1] = INT64_MIN / 4;
    sc->bu_free[0] = sc->bu_free[1] = INT64_MIN / 4;
    sc->bu_prev = INT64_MIN / 4;
}

void als_det_init(als_det_t *d)
{
    memset(d, 0, sizeof(*d));
    als_det_sched_reset(d);
    d->bm_shift = 4;
    als_queue_init(&d->out, sizeof(als_det_out_t));
}

void als_det_free(als_det_t *d)
{
    free(d->steps);
    als_queue_free(&d->out);
    d->steps = NULL;
}

void als_det_clear(als_det_t *d)
{
    d->count = 0;
    d->next_window = 0;
    d->closed = 0;
    d->early_state = 0;
}

void als_det_push(als_det_t *d, const als_step_t *step)
{
    if (d->closed)
        als_det_clear(d);
    if (d->count == d->cap) {
        d->cap = d->cap ? 2 * d->cap : 4096;
        d->steps = (als_step_t *)realloc(d->steps, (size_t)d->cap * sizeof(als_step_t));
    }
    d->steps[d->count] = *step;
    d->steps[d->count].early_state = d->early_state;
    d->early_state = early_next(&d->steps[d->count]);
    d->count++;
}

void als_det_process(als_det_t *d)
{
    while ((d->next_window + 1) * ALS_WIN + ALS_WARM <= d->count) {
        run_window(d, d->next_window);
        d->next_window++;
    }
}

/* steps past the last complete window have no look-ahead and leave with zero LLRs */
void als_det_close(als_det_t *d)
{
    long n;

    als_det_process(d);
    for (n = d->next_window * ALS_WIN; n < d->count; n++) {
        emit(d, &d->steps[n], 0, 0);
        d->sched.exit_next += (n - d->next_window * ALS_WIN) & 1;
    }
    d->closed = 1;
    d->count = 0;
    d->next_window = 0;
    d->early_state = 0;
}

/* unit entry points */
void *als_mdl_det_create(void)
{
    als_det_t *d = (als_det_t *)malloc(sizeof(als_det_t));
    als_det_init(d);
    return d;
}

void als_mdl_det_free(void *h)
{
    als_det_t *d = (als_det_t *)h;
    if (!d)
        return;
    als_det_free(d);
    free(d);
}

void als_mdl_det_push(void *h, int rec_lo, int rec_hi)
{
    als_det_t *d = (als_det_t *)h;
    als_step_t s;

    if (d->closed) {
        als_det_clear(d);
        als_queue_clear(&d->out);
    }
    memset(&s, 0, sizeof(s));
    s.lo = (uint32_t)rec_lo;
    s.hi = (uint32_t)rec_hi & SR_HI_MASK;
    s.cycle = d->count;
    als_det_push(d, &s);
}

void als_mdl_det_finish(void *h, int bm_shift, unsigned tgt0_own, unsigned tgt0_cross, unsigned tgt1_own,
                        unsigned tgt1_cross)
{
    als_det_t *d = (als_det_t *)h;
    long n;

    for (n = 0; n < d->count; n++) {
        int bank = (d->steps[n].lo >> SR_BANK) & 1;
        d->steps[n].own = bank ? tgt1_own : tgt0_own;
        d->steps[n].cross = bank ? tgt1_cross : tgt0_cross;
    }
    d->bm_shift = bm_shift & 15;
    als_det_close(d);
}

void als_mdl_det_warm(void *h, int warm_pen)
{
    als_det_t *d = (als_det_t *)h;
    d->warm_pen = warm_pen & ALS_DET_WARM_PEN_MASK;
}

int als_mdl_det_get(void *h, int index, int *llr1, int *llr2)
{
    als_det_t *d = (als_det_t *)h;
    als_det_out_t *o;

    if (index < 0 || index >= d->out.count)
        return 0;
    o = (als_det_out_t *)als_queue_at(&d->out, index);
    *llr1 = o->llr1;
    *llr2 = o->llr2;
    return 1;
}

int als_mdl_det_spread(void *h)
{
    als_det_t *d = (als_det_t *)h;
    return d->spread_errors || d->llr_errors ? -d->spread_max - 1 : d->spread_max;
}

void als_mdl_det_run2(const int *rec_lo, const int *rec_hi, int n, int bm_shift, unsigned tgt0_own,
                      unsigned tgt0_cross, unsigned tgt1_own, unsigned tgt1_cross, int *llr1, int *llr2)
{
    void *d = als_mdl_det_create();
    int i;

    for (i = 0; i < n; i++)
        als_mdl_det_push(d, rec_lo[i], rec_hi[i]);
    als_mdl_det_finish(d, bm_shift, tgt0_own, tgt0_cross, tgt1_own, tgt1_cross);
    for (i = 0; i < n; i++)
        als_mdl_det_get(d, i, &llr1[i], &llr2[i]);
    als_mdl_det_free(d);
}

void als_mdl_det_run(const int *rec_lo, const int *rec_hi, int n, int bm_shift, unsigned tgt_own,
                     unsigned tgt_cross, int *llr1, int *llr2)
{
    als_mdl_det_run2(rec_lo, rec_hi, n, bm_shift, tgt_own, tgt_cross, tgt_own, tgt_cross, llr1, llr2);
}

int als_mdl_det_bm(int rec_lo, int rec_hi, int bm_shift, unsigned tgt_own, unsigned tgt_cross, int state,
                   int bit_a, int bit_b)
{
    als_step_t s;

    memset(&s, 0, sizeof(s));
    s.lo = (uint32_t)rec_lo;
    s.hi = (uint32_t)rec_hi;
    s.own = tgt_own;
    s.cross = tgt_cross;
    return als_det_branch_metric(&s, bm_shift & 15, state & 15, bit_a & 1, bit_b & 1);
}

/* Pass 1 from capture records. Window starts lie where (step0 + i) mod 64 is zero. The run begins 64
   steps before the first window that has a captured forward warm-up, with 32 padding steps in front, so
   that its window 1 is that window and every later complete window of the run is one of the read's. */
int als_mdl_capture_pass1(const unsigned *lo, int n, int step0, int bm_shift,
                          unsigned tgt0_own, unsigned tgt0_cross, unsigned tgt1_own, unsigned tgt1_cross,
                          int *llr1, int *llr2, int *valid)
{
    als_det_t d;
    als_step_t s;
    int first = (ALS_WIN - (step0 & (ALS_WIN - 1))) & (ALS_WIN - 1);
    long from;
    long complete;
    long i;
    int count = 0;

    for (i = 0; i < n; i++) {
        llr1[i] = 0;
        llr2[i] = 0;
        valid[i] = 0;
    }
    if (first < ALS_WARM)
        first += ALS_WIN;
    from = first - ALS_WARM;
    if (from >= n)
        return 0;

    als_det_init(&d);
    d.bm_shift = bm_shift & 15;
    memset(&s, 0, sizeof(s));
    s.lo = ALS_ST_PAD;
    for (i = 0; i < ALS_WARM; i++)
        als_det_push(&d, &s);
    for (i = from; i < n; i++) {
        int bank = (int)(lo[i] >> 26) & 1;
        unsigned y1 = lo[i] & 255u;
        unsigned y2 = (lo[i] >> 8) & 255u;
        s.lo = ((lo[i] >> 24) & 3u) | ((lo[i] >> 20) & 15u) << 2 | (uint32_t)bank << SR_BANK | (y1 & 1u) << 31;
        s.hi = (y1 >> 1) | y2 << 7;
        s.own = bank ? tgt1_own : tgt0_own;
        s.cross = bank ? tgt1_cross : tgt0_cross;
        s.cycle = i;
        als_det_push(&d, &s);
    }
    complete = (d.count - ALS_WARM) / ALS_WIN;
    als_det_close(&d);

    /* run step j is capture step first - 64 + j */
    for (i = ALS_WIN; i < complete * ALS_WIN; i++) {
        als_det_out_t *o = (als_det_out_t *)als_queue_at(&d.out, i);
        long index = first - ALS_WIN + i;
        llr1[index] = o->llr1;
        llr2[index] = o->llr2;
        valid[index] = 1;
        count++;
    }
    als_det_free(&d);
    return count;
}
