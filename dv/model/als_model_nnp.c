#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "als_model.h"

#define NN_INPUTS 20
#define NN_HIDDEN 8
#define NN_LAYERS 4
#define NN_WINDOW 2
#define NN_TABLE 33

#define REC_TYPE(r) ((int)((r) & 3u))
#define REC_BANK(r) ((int)(((r) >> 6) & 1u))
#define REC_FIRST(r) ((int)(((r) >> 7) & 1u))
#define REC_LAST(r) ((int)(((r) >> 8) & 1u))

enum { TYPE_NORMAL = 0, TYPE_SLIP2 = 1, TYPE_SLIP1 = 2, TYPE_PAD = 3 };

static int shift_right(int x, int n) { return x >= 0 ? x >> n : -((-x - 1) >> n) - 1; }

static int sat8(int x) { return x > 127 ? 127 : (x < -128 ? -128 : x); }

static int sext(int x, int bits)
{
    unsigned mask = (1u << bits) - 1u;
    unsigned v = (unsigned)x & mask;
    return (v & (1u << (bits - 1))) ? (int)v - (int)(mask + 1u) : (int)v;
}

/* tanh inputs seen and accumulator range per layer, output layer last */
static unsigned cover[NN_LAYERS][256];
static int acc_low[NN_LAYERS + 1];
static int acc_high[NN_LAYERS + 1];
static int cover_ready;

static int table_ready;
static int table[NN_TABLE];

/* T[s] for s = -16..16, halves away from zero */
static void table_fill(void)
{
    int s;

    for (s = -16; s <= 16; s++)
        table[s + 16] = (int)round(127.0 * tanh(s / 4.0));
    table_ready = 1;
}

int als_mdl_nn_tanh(int u)
{
    int s;
    int off;

    if (!table_ready)
        table_fill();
    u = sat8(u);
    s = shift_right(u, 3);
    off = u & 7;
    return table[s + 16] + shift_right((table[s + 17] - table[s + 16]) * off + 4, 3);
}

static int neuron(const int *w, const int *x, int count, int bias, int shift, int layer)
{
    int acc = 0;
    int i;

    for (i = 0; i < count; i++)
        acc += sext(w[i], 8) * x[i];
    if (!cover_ready)
        als_mdl_nn_cover_clear();
    if (acc < acc_low[layer])
        acc_low[layer] = acc;
    if (acc > acc_high[layer])
        acc_high[layer] = acc;
    if (shift > 0)
        acc += 1 << (shift - 1);
    return sat8(shift_right(acc, shift) + sext(bias, 8));
}

static int activation(int u, int layer)
{
    cover[layer][u & 255]++;
    return als_mdl_nn_tanh(u);
}

void als_mdl_nn_cover_clear(void)
{
    int l;

    memset(cover, 0, sizeof(cover));
    cover_ready = 1;
    for (l = 0; l <= NN_LAYERS; l++) {
        acc_low[l] = 1 << 30;
        acc_high[l] = -(1 << 30);
    }
}

int als_mdl_nn_cover(int layer, int u)
{
    if (layer < 1 || layer > NN_LAYERS)
        return 0;
    return (int)cover[layer - 1][u & 255];
}

int als_mdl_nn_acc_range(int layer, int *low, int *high)
{
    if (!cover_ready)
        als_mdl_nn_cover_clear();
    if (layer < 1 || layer > NN_LAYERS + 1 || acc_low[layer - 1] > acc_high[layer - 1])
        return 0;
    *low = acc_low[layer - 1];
    *high = acc_high[layer - 1];
    return 1;
}

void als_mdl_nn_eval(const als_mdl_nn_bank_t *bank, const int x[20], int est[2])
{
    int l1_shift = (bank->shifts >> 4) & 15;
    int hid_shift = (bank->shifts >> 8) & 15;
    int out_shift = (bank->shifts >> 12) & 15;
    int in[NN_INPUTS];
    int h[NN_HIDDEN];
    int next[NN_HIDDEN];
    int layer;
    int j;
    int o;

    for (j = 0; j < NN_INPUTS; j++)
        in[j] = sat8(x[j]);

    for (j = 0; j < NN_HIDDEN; j++)
        h[j] = activation(neuron(&bank->w[20 * j], in, NN_INPUTS, bank->b[j], l1_shift, 0), 0);

    for (layer = 2; layer <= NN_LAYERS; layer++) {
        for (j = 0; j < NN_HIDDEN; j++)
            next[j] = activation(neuron(&bank->w[160 + 64 * (layer - 2) + 8 * j], h, NN_HIDDEN,
                                        bank->b[8 * (layer - 1) + j], hid_shift, layer - 1),
                                 layer - 1);
        memcpy(h, next, sizeof(h));
    }

    for (o = 0; o < 2; o++)
        est[o] = neuron(&bank->w[352 + 8 * o], h, NN_HIDDEN, bank->b[32 + o], out_shift, NN_LAYERS);
}

int als_mdl_nn_eval_flat(const int bytes[402], int shifts, const int x[20], int *n1, int *n2)
{
    als_mdl_nn_bank_t bank;
    int est[2];

    memcpy(bank.w, bytes, sizeof(bank.w));
    memcpy(bank.b, bytes + 368, sizeof(bank.b));
    bank.shifts = shifts;
    als_mdl_nn_eval(&bank, x, est);
    *n1 = est[0];
    *n2 = est[1];
    return 0;
}

/* step history of one stream */
typedef struct {
    unsigned rec;
    int y1;
    int y2;
    int llr1;
    int llr2;
    int read;
    int after_last;
    int done;
} nn_step_t;

/* window places: 0 holds step k + 2, 2 the middle, 4 step k - 2; -1 is an empty place */
typedef struct {
    als_mdl_nn_bank_t bank[2];
    nn_step_t *step;
    int count;
    int size;
    int reads;
    int last_seen;
    unsigned long long *out;
    int *release;
    int place[2 * NN_WINDOW + 1];
    int started;
    int cycle;
    int slots;
    int errors;
} nn_stream_t;

static void stream_add(nn_stream_t *s, unsigned rec, int y1, int y2, int llr1, int llr2)
{
    nn_step_t *p;

    if (s->count == s->size) {
        s->size = s->size ? 2 * s->size : 1024;
        s->step = (nn_step_t *)realloc(s->step, (size_t)s->size * sizeof(nn_step_t));
        s->out = (unsigned long long *)realloc(s->out, (size_t)s->size * sizeof(unsigned long long));
        s->release = (int *)realloc(s->release, (size_t)s->size * sizeof(int));
    }
    rec &= 0x7fffffffu;
    if (REC_FIRST(rec) || s->count == 0) {
        s->reads++;
        s->last_seen = -1;
    }
    p = &s->step[s->count];
    p->rec = rec;
    p->y1 = sext(y1, 8);
    p->y2 = sext(y2, 8);
    p->llr1 = sext(llr1, 14);
    p->llr2 = sext(llr2, 14);
    p->read = s->reads;
    p->after_last = s->last_seen >= 0 ? s->count - s->last_seen : -1;
    p->done = 0;
    s->release[s->count] = -1;
    if (REC_LAST(rec) && s->last_seen < 0)
        s->last_seen = s->count;
    s->count++;
}

/* the four inputs of neighbour j for step k, zero outside the read of k */
static void neighbour(const nn_stream_t *s, int k, int j, int llr_shift, int *y1, int *y2, int *l1, int *l2)
{
    const nn_step_t *p;
    int type;

    *y1 = *y2 = *l1 = *l2 = 0;
    if (j < 0 || j >= s->count)
        return;
    p = &s->step[j];
    if (p->read != s->step[k].read || p->after_last > 0)
        return;
    type = REC_TYPE(p->rec);
    if (type == TYPE_PAD)
        return;
    if (type != TYPE_SLIP2) {
        *y1 = p->y1;
        *l1 = sat8(shift_right(p->llr1, llr_shift));
    }
    if (type != TYPE_SLIP1) {
        *y2 = p->y2;
        *l2 = sat8(shift_right(p->llr2, llr_shift));
    }
}

static void stream_eval(nn_stream_t *s, int k)
{
    nn_step_t *p = &s->step[k];
    const als_mdl_nn_bank_t *bank = &s->bank[REC_BANK(p->rec)];
    int llr_shift = bank->shifts & 15;
    int type = REC_TYPE(p->rec);
    int x[NN_INPUTS];
    int est[2];
    int y1 = 0;
    int y2 = 0;
    int d;

    for (d = -NN_WINDOW; d <= NN_WINDOW; d++)
        neighbour(s, k, k + d, llr_shift, &x[2 + d], &x[7 + d], &x[12 + d], &x[17 + d]);
    als_mdl_nn_eval(bank, x, est);
    if ((type == TYPE_NORMAL || type == TYPE_SLIP1) && !REC_FIRST(p->rec))
        y1 = sat8(p->y1 - est[0]);
    if (type == TYPE_NORMAL || type == TYPE_SLIP2)
        y2 = sat8(p->y2 - est[1]);
    s->out[k] = (unsigned long long)p->rec | ((unsigned long long)(y1 & 0xff) << 31) |
                ((unsigned long long)(y2 & 0xff) << 39);
    p->done = 1;
}

/* one slot of a cycle: a step enters, or an empty place where the middle needs no later step */
static void window_move(nn_stream_t *s, int entering)
{
    int middle;
    int i;

    for (i = 2 * NN_WINDOW; i > 0; i--)
        s->place[i] = s->place[i - 1];
    s->place[0] = entering;
    middle = s->place[NN_WINDOW];
    if (middle >= 0) {
        stream_eval(s, middle);
        s->release[middle] = s->cycle;
    }
}

static int window_can_drain(const nn_stream_t *s)
{
    int i;
    int any = 0;

    for (i = 0; i <= 2 * NN_WINDOW; i++)
        any |= s->place[i] >= 0;
    for (i = 0; i < NN_WINDOW; i++)
        if (s->place[i] >= 0 && REC_TYPE(s->step[s->place[i]].rec) != TYPE_PAD)
            return 0;
    return any;
}

/* closes every cycle before the given one; its free slots are empty */
static void stream_advance(nn_stream_t *s, int cycle)
{
    if (!s->started) {
        s->started = 1;
        s->cycle = cycle;
        s->slots = 0;
    }
    if (cycle < s->cycle)
        s->errors++;
    while (s->cycle < cycle) {
        for (; s->slots < 2; s->slots++)
            if (window_can_drain(s))
                window_move(s, -1);
        s->slots = 0;
        s->cycle = window_can_drain(s) ? s->cycle + 1 : cycle;
    }
}

static void stream_push(nn_stream_t *s, unsigned rec, int y1, int y2, int llr1, int llr2, int cycle)
{
    stream_add(s, rec, y1, y2, llr1, llr2);
    stream_advance(s, cycle);
    if (s->slots >= 2)
        s->errors++;
    s->slots++;
    window_move(s, s->count - 1);
}

static void *stream_create(void)
{
    nn_stream_t *s = (nn_stream_t *)calloc(1, sizeof(nn_stream_t));
    int i;

    for (i = 0; i <= 2 * NN_WINDOW; i++)
        s->place[i] = -1;
    return s;
}

void *als_mdl_nn_create(void) { return stream_create(); }

void als_mdl_nn_free(void *h)
{
    nn_stream_t *s = (nn_stream_t *)h;

    if (!s)
        return;
    free(s->step);
    free(s->out);
    free(s->release);
    free(s);
}

void als_mdl_nn_set_bank(void *h, int bank, const int bytes[402], int shifts)
{
    nn_stream_t *s = (nn_stream_t *)h;

    memcpy(s->bank[bank & 1].w, bytes, sizeof(s->bank[0].w));
    memcpy(s->bank[bank & 1].b, bytes + 368, sizeof(s->bank[0].b));
    s->bank[bank & 1].shifts = shifts & 0xffff;
}

void als_mdl_nn_push(void *h, int rec, int y1, int y2, int llr1, int llr2, int cycle)
{
    stream_push((nn_stream_t *)h, (unsigned)rec, y1, y2, llr1, llr2, cycle);
}

void als_mdl_nn_advance(void *h, int cycle) { stream_advance((nn_stream_t *)h, cycle); }

int als_mdl_nn_count(void *h) { return ((nn_stream_t *)h)->count; }

int als_mdl_nn_errors(void *h) { return ((nn_stream_t *)h)->errors; }

int als_mdl_nn_get(void *h, int index, int *step_lo, int *step_hi, int *release)
{
    nn_stream_t *s = (nn_stream_t *)h;

    if (index < 0 || index >= s->count || !s->step[index].done)
        return 0;
    *step_lo = (int)(unsigned)(s->out[index] & 0xffffffffu);
    *step_hi = (int)(unsigned)(s->out[index] >> 32);
    *release = s->release[index];
    return 1;
}

void als_mdl_nn_stream(const als_mdl_nn_bank_t bank[2], int n, const unsigned *rec, const int *y1, const int *y2,
                       const int *llr1, const int *llr2, unsigned long long *out_step)
{
    nn_stream_t *s = (nn_stream_t *)stream_create();
    int k;

    s->bank[0] = bank[0];
    s->bank[1] = bank[1];
    for (k = 0; k < n; k++)
        stream_add(s, rec[k], y1[k], y2[k], llr1[k], llr2[k]);

    /* the values do not depend on the arrival pattern, and the end of the sequence ends every window */
    for (k = 0; k < n; k++)
        stream_eval(s, k);
    memcpy(out_step, s->out, (size_t)n * sizeof(unsigned long long));
    als_mdl_nn_free(s);
}

void als_mdl_nn_release(int n, const unsigned *rec, const int *arrival, int *release)
{
    nn_stream_t *s = (nn_stream_t *)stream_create();
    int k;

    for (k = 0; k < n; k++)
        stream_push(s, rec[k], 0, 0, 0, 0, arrival[k]);
    if (n > 0)
        stream_advance(s, arrival[n - 1] + 2 * NN_WINDOW + 2);
    memcpy(release, s->release, (size_t)n * sizeof(int));
    als_mdl_nn_free(s);
}
