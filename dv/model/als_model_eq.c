#include <string.h>

#include "als_model.h"
#include "als_model_int.h"

#define F11 0
#define F21 1
#define F12 2
#define F22 3

/* lms updates reach the coefficients in order, at their effect cycle */
void als_eq_lms_apply(als_model_t *m, int64_t c)
{
    als_lms_update_t *u;
    int i;

    while (m->lms.count) {
        u = (als_lms_update_t *)als_queue_at(&m->lms, 0);
        if (u->effect > c)
            break;
        for (i = 0; i < ALS_COEF_NUM; i++)
            m->csr.acc[u->bank][i] = (int32_t)als_sat((int64_t)m->csr.acc[u->bank][i] - u->delta[i], 18);
        als_queue_pop(&m->lms, NULL);
    }
}

void als_eq_lms(als_model_t *m, const als_front_t *f, int64_t c, int j, int bin, const int *a_bits,
                const int *b_bits)
{
    als_lms_update_t u;
    int bank = f->bank;
    int state = (a_bits[1] << 3) | (a_bits[2] << 2) | (b_bits[1] << 1) | b_bits[2];
    int mu = (int)(m->csr.lms & 15);
    int64_t round = mu ? (int64_t)1 << (mu - 1) : 0;
    int64_t k = 2 * (c - f->c0) + 1;
    int64_t jj = f->j[j];
    int e1x;
    int e2x;
    int64_t e1;
    int64_t e2;
    int i;

    als_det_expected(m->csr.own[bank], m->csr.cross[bank], ALS_ST_NORMAL, bin, state, a_bits[0], b_bits[0], &e1x,
                     &e2x);
    e1 = als_sat(f->y1[0] - e1x, 9);
    e2 = als_sat(f->y2[j] - e2x, 9);

    memset(&u, 0, sizeof(u));
    u.effect = c + ALS_LMS_DLY;
    u.bank = bank;
    for (i = 0; i < ALS_TAPS; i++) {
        int x1 = als_itr_x(&m->itr, 0, f->c0, k - 1 - i);
        int x2 = als_itr_x(&m->itr, 1, f->c0, k - 1 - i);
        int r1 = als_itr_r(&m->itr, 0, f->j0, jj - i);
        int r2 = als_itr_r(&m->itr, 1, f->j0, jj - i);

        /* taps 5 and 6 of F11 and F22 hold the equalizer delay */
        if (i != 5 && i != 6)
            u.delta[F11 * ALS_TAPS + i] = (int32_t)als_asr(e1 * x1 + round, mu);
        u.delta[F21 * ALS_TAPS + i] = (int32_t)als_asr(e1 * x2 + round, mu);
        u.delta[F12 * ALS_TAPS + i] = (int32_t)als_asr(e2 * r1 + round, mu);
        if (i != 5 && i != 6)
            u.delta[F22 * ALS_TAPS + i] = (int32_t)als_asr(e2 * r2 + round, mu);
    }
    als_queue_push(&m->lms, &u);
    m->csr.lms_last[bank] = c;
}

/* places that the track-1 bits offer to the track-2 samples, with the weight of the newer bit */
static void place_add(als_model_t *m, int64_t k, int weight)
{
    m->place_bit[m->places & 63] = (int)k;
    m->place_weight[m->places & 63] = weight;
    m->places++;
}

/* early decision of y1[n] as seen by a track-2 sample of the cycle whose last track-1 sample is y1[last] */
static int dec1_seen(const als_model_t *m, int64_t n, int64_t last)
{
    if (n < 0)
        return -1;
    return n <= last ? m->dec1_of[n & 63] : 0;
}

/* front stage of intake cycle c, run once the samples of c + 1 are in */
void als_eq_front(als_model_t *m, int64_t c)
{
    als_front_t *f = &m->front[c & 63];
    als_itr_out_t o;
    als_loop_slots_t *slots = &m->itr.slots[c & 63];
    int bank;
    int g0;
    int g1;
    int f0;
    int f1;
    int d0;
    int d1;
    int64_t te = 0;
    int64_t ted = 0;
    int lane;
    int s;
    int i;

    memset(f, 0, sizeof(*f));
    if (c < 0 || !m->itr.slot_read[c & 63])
        return;
    f->read = 1;
    f->c0 = m->itr.slot_c0[c & 63];
    f->j0 = m->itr.j0;
    f->first = c == f->c0;
    f->last = !m->gate_of[(c + 1) & 63];
    f->bank = bank = m->bank_of[c & 63];
    als_itr_finish(&m->itr, c, &o);
    f->n = o.n;
    for (lane = 0; lane < 2; lane++) {
        f->kind[lane] = o.kind[lane];
        f->bin[lane] = o.bin[lane];
    }
    g0 = als_sext(m->csr.own[bank], 8);
    g1 = als_sext(m->csr.own[bank] >> 8, 8);
    f0 = als_sext(m->csr.own[bank] >> 16, 8);
    f1 = als_sext(m->csr.own[bank] >> 24, 8);
    d0 = als_sext(m->csr.cross[bank] >> 16, 8);
    d1 = als_sext(m->csr.cross[bank] >> 24, 8);

    /* shaped decisions before the read are -1, so the shaped values are -(g0 + g1) and -(f0 + f1) */
    if (f->first) {
        m->y1_prev = 0;
        m->dec1_prev = -1;
        m->shape1_prev = -(g0 + g1);
        m->y2_prev = 0;
        m->dec2_prev = -1;
        m->shape2_prev = -(f0 + f1);
        m->places = 0;
        for (i = -5; i < 0; i++)
            place_add(m, i, 17);
    }

    /* track 1: F11 and F21, decisions, timing error */
    for (lane = 0; lane < 2; lane++) {
        int64_t k = 2 * (c - f->c0) + lane;
        int64_t sum = 0;
        int y;
        int d;
        int shape;
        for (i = 0; i < ALS_TAPS; i++) {
            sum += (int64_t)als_csr_coef(&m->csr, bank, 0 * ALS_TAPS + i) * als_itr_x(&m->itr, 0, f->c0, k - i);
            sum += (int64_t)als_csr_coef(&m->csr, bank, 1 * ALS_TAPS + i) * als_itr_x(&m->itr, 1, f->c0, k - i);
        }
        y = (int)als_sat(als_asr(sum + 64, 7), 8);
        d = y - g1 * m->dec1_prev >= 0 ? 1 : -1;
        shape = g0 * d + g1 * m->dec1_prev;
        te += (int64_t)m->y1_prev * shape - (int64_t)y * m->shape1_prev;
        f->y1[lane] = y;
        f->dec1[lane] = d;
        m->dec1_of[k & 63] = d;
        m->y1_prev = y;
        m->dec1_prev = d;
        m->shape1_prev = shape;
    }
    {
        als_te_t t;
        t.te = (int)als_sat(als_asr(te + 16, 5), 10);
        t.cycle = c;
        als_queue_push(&m->te, &t);
    }

    /* places of the cycle's track-1 bits, a slip place ahead of the normal one */
    for (lane = 0; lane < 2; lane++) {
        int64_t k = 2 * (c - f->c0) + lane;
        if (o.kind[lane] == 1)
            place_add(m, k, 32);
        if (o.kind[lane] != 2)
            place_add(m, k, 2 * o.bin[lane] + 1);
    }

    /* track 2: F12 and F22, cross-track part, decisions, tracking error */
    for (s = 0; s < o.n; s++) {
        int64_t j = o.j[s];
        int64_t place = j - f->j0;
        int64_t last = 2 * (c - f->c0) + 1;
        int64_t k = m->place_bit[place & 63];
        int t = m->place_weight[place & 63];
        int64_t sum = 0;
        int64_t cross;
        int x2;
        int y;
        int z;
        int d;
        int shape;
        for (i = 0; i < ALS_TAPS; i++) {
            sum += (int64_t)als_csr_coef(&m->csr, bank, 2 * ALS_TAPS + i) * als_itr_r(&m->itr, 0, f->j0, j - i);
            sum += (int64_t)als_csr_coef(&m->csr, bank, 3 * ALS_TAPS + i) * als_itr_r(&m->itr, 1, f->j0, j - i);
        }
        y = (int)als_sat(als_asr(sum + 128, 8), 8);
        cross = (int64_t)(32 - t) * d0 * dec1_seen(m, k + 5, last) +
                (int64_t)(t * d0 + (32 - t) * d1) * dec1_seen(m, k + 4, last) +
                (int64_t)t * d1 * dec1_seen(m, k + 3, last);
        x2 = (int)als_asr(cross + 16, 5);
        z = y - x2;
        d = z - f1 * m->dec2_prev >= 0 ? 1 : -1;
        shape = f0 * d + f1 * m->dec2_prev;
        ted += (int64_t)m->y2_prev * shape - (int64_t)z * m->shape2_prev;
        f->j[s] = j;
        f->y2[s] = y;
        f->dec2[s] = d;
        m->y2_prev = z;
        m->dec2_prev = d;
        m->shape2_prev = shape;
    }
    if (m->itr.in_read && m->itr.c0 == f->c0)
        als_loop_post(&m->itr.loop, &m->itr.cfg, c + ALS_LOOP_DLY_TRK, (int)als_sat(als_asr(ted + 16, 5), 11), 0);

    /* phase of every track-1 bit */
    for (lane = 0; lane < 2; lane++) {
        int tau = (int)slots->tau_bit[lane];
        als_queue_push(&m->taus, &tau);
    }
}
