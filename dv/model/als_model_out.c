#include <limits.h>
#include <stdlib.h>
#include <string.h>

#include "als_model.h"
#include "als_model_int.h"

typedef struct {
    uint32_t lo;
    uint32_t hi;
    int llr1;
    int llr2;
} step_entry_t;

void als_out_reset(als_model_t *m)
{
    int t;

    for (t = 0; t < 2; t++) {
        memset(&m->pack[t], 0, sizeof(als_packer_t));
        m->pack[t].last_depart = INT64_MIN / 2;
    }
}

static int scale(int llr, int factor)
{
    int mag = llr < 0 ? -llr : llr;
    int v = (mag * factor + 128) >> 8;

    if (v > 31)
        v = 31;
    if (v == 0)
        v = 1;
    return llr > 0 ? v : -v;
}

/* A beat whose later bit leaves pass 2 fewer than ALS_OUT_LAT cycles before its due time is late. */
static void emit(als_model_t *m, int t, int first_llr, int second_llr, int keep, int last, int64_t stamp0,
                 int64_t stamp1, int64_t leave)
{
    als_packer_t *pk = &m->pack[t];
    als_beat_t b;

    b.tdata = (first_llr & 63) | (keep == 3 ? (second_llr & 63) << 8 : 0);
    b.tkeep = keep;
    b.tlast = last;
    b.stamp[0] = stamp0;
    b.stamp[1] = stamp1;
    b.due = stamp0 + (int64_t)(m->csr.latency & 1023);
    b.depart = b.due;
    if (leave + ALS_OUT_LAT > b.due) {
        b.depart = leave + ALS_OUT_LAT;
        if (b.depart <= pk->last_depart)
            b.depart = pk->last_depart + 1;
        als_csr_event(&m->csr, STK_LATE1 + t, b.depart);
    } else if (b.depart <= pk->last_depart) {
        b.depart = pk->last_depart + 1;
    }
    pk->last_depart = b.depart;
    als_queue_push(&m->beats[t], &b);
}

static void bit_in(als_model_t *m, int t, int llr, int first, int last, int64_t cycle, int64_t leave)
{
    als_packer_t *pk = &m->pack[t];
    int v = scale(llr, (int)(m->csr.det & 255));

    if (first)
        pk->pending = 0;
    if (!pk->pending) {
        if (last) {
            emit(m, t, v, 0, 1, 1, cycle, cycle, leave);
        } else {
            pk->pending = 1;
            pk->llr0 = v;
            pk->cycle0 = cycle;
        }
    } else {
        emit(m, t, pk->llr0, v, 3, last, pk->cycle0, cycle, leave);
        pk->pending = 0;
    }
}

static int rec_y1(const als_det_out_t *o) { return als_sext((o->lo >> 31) | (o->hi << 1), 8); }
static int rec_y2(const als_det_out_t *o) { return als_sext(o->hi >> 7, 8); }

/* inputs of one neighbour, zero for a track the step does not advance */
static void nn_inputs(const als_det_out_t *o, int llr_shift, int d, int *x)
{
    int type = (int)(o->lo & 3);

    if (type != ALS_ST_SLIP2 && type != ALS_ST_PAD) {
        x[2 + d] = rec_y1(o);
        x[12 + d] = (int)als_sat(als_asr(o->llr1, llr_shift), 8);
    }
    if (type != ALS_ST_SLIP1 && type != ALS_ST_PAD) {
        x[7 + d] = rec_y2(o);
        x[17 + d] = (int)als_sat(als_asr(o->llr2, llr_shift), 8);
    }
}

/* cleaned samples of step k of a read, written into the sample bits of hi and lo */
void als_nnp_clean(const als_csr_t *r, const als_det_out_t *steps, long count, long k, long last_real,
                   uint32_t *lo, uint32_t *hi)
{
    const als_det_out_t *o = &steps[k];
    int type = (int)(o->lo & 3);
    int bank = (o->lo >> SR_BANK) & 1;
    als_mdl_nn_bank_t nn;
    int x[20];
    int est[2];
    int y1 = 0;
    int y2 = 0;
    int d;
    int i;

    if (type != ALS_ST_PAD) {
        for (i = 0; i < 368; i++)
            nn.w[i] = (int8_t)r->weight[bank][i];
        for (i = 0; i < 34; i++)
            nn.b[i] = (int8_t)r->bias[bank][i];
        nn.shifts = (int)r->nn_shift[bank];
        memset(x, 0, sizeof(x));
        for (d = -2; d <= 2; d++)
            if (k + d >= 0 && k + d < count && k + d <= last_real)
                nn_inputs(&steps[k + d], nn.shifts & 15, d, x);
        als_mdl_nn_eval(&nn, x, est);
        if (type != ALS_ST_SLIP2 && !(o->lo >> SR_SOR & 1))
            y1 = (int)als_sat(rec_y1(o) - est[0], 8);
        if (type != ALS_ST_SLIP1)
            y2 = (int)als_sat(rec_y2(o) - est[1], 8);
    }
    *lo = (o->lo & 0x7FFFFFFFu) | (uint32_t)(y1 & 1) << 31;
    *hi = (uint32_t)((y1 & 255) >> 1) | (uint32_t)(y2 & 255) << 7 | (o->hi & (1u << SR_HI_ED1 | 1u << SR_HI_ED2));
}

/* predictor window over the steps of one read as they leave pass 1 */
static void nnp_push(als_model_t *m, const als_det_out_t *o)
{
    if (o->lo >> SR_SOR & 1) {
        m->nn_count = 0;
        m->nn_next = 0;
        m->nn_last_real = LONG_MAX;
    }
    if (m->nn_count == m->nn_cap) {
        m->nn_cap = m->nn_cap ? 2 * m->nn_cap : 4096;
        m->nn_steps = (als_det_out_t *)realloc(m->nn_steps, (size_t)m->nn_cap * sizeof(als_det_out_t));
    }
    m->nn_steps[m->nn_count] = *o;
    if (o->lo >> SR_EOR & 1)
        m->nn_last_real = m->nn_count;
    m->nn_count++;
}

/* a step is evaluated once the step two places later has left pass 1, or at the end of its read */
static void nnp_release(als_model_t *m, int all)
{
    while (m->nn_next < m->nn_count && (all || m->nn_next + 2 < m->nn_count)) {
        const als_det_out_t *o = &m->nn_steps[m->nn_next];
        als_step_t s;

        memset(&s, 0, sizeof(s));
        als_nnp_clean(&m->csr, m->nn_steps, m->nn_count, m->nn_next, m->nn_last_real, &s.lo, &s.hi);
        s.own = o->own;
        s.cross = o->cross;
        s.cycle = o->cycle;
        if (m->nn_next + 2 < m->nn_count)
            s.arrive = m->nn_steps[m->nn_next + 2].exit + ALS_NNP_LAT;
        else
            s.arrive = o->exit + 1 + ALS_NNP_LAT;
        m->det2.bm_shift = m->det.bm_shift;
        m->det2.warm_pen = m->det.warm_pen;
        als_det_push(&m->det2, &s);
        m->nn_next++;
    }
    als_det_process(&m->det2);
}

static void pass1_drain(als_model_t *m)
{
    als_det_out_t o;

    while (als_queue_pop(&m->det.out, &o)) {
        step_entry_t e;
        e.lo = o.lo;
        e.hi = o.hi;
        e.llr1 = o.llr1;
        e.llr2 = o.llr2;
        als_queue_push(&m->steps1, &e);
        nnp_push(m, &o);
    }
    nnp_release(m, 0);
}

/* pass 1 has closed the read, so its last steps and pass 2 are finished */
void als_nnp_close(als_model_t *m)
{
    pass1_drain(m);
    nnp_release(m, 1);
    als_det_close(&m->det2);
    m->nn_count = 0;
    m->nn_next = 0;
}

/* steps leaving pass 2, split into the two bit streams */
void als_out_drain(als_model_t *m)
{
    als_det_out_t o;

    pass1_drain(m);
    while (als_queue_pop(&m->det2.out, &o)) {
        step_entry_t e;
        int type = (int)(o.lo & 3);
        int64_t leave = o.exit;

        e.lo = o.lo;
        e.hi = o.hi;
        e.llr1 = o.llr1;
        e.llr2 = o.llr2;
        als_queue_push(&m->steps, &e);
        if (type == ALS_ST_PAD)
            continue;
        if (type != ALS_ST_SLIP2 && (o.lo >> SR_DAT1 & 1))
            bit_in(m, 0, o.llr1, o.lo >> SR_FIRST1 & 1, o.lo >> SR_LAST1 & 1, o.cycle, leave);
        if (type != ALS_ST_SLIP1 && (o.lo >> SR_DAT2 & 1))
            bit_in(m, 1, o.llr2, o.lo >> SR_FIRST2 & 1, o.lo >> SR_LAST2 & 1, o.cycle, leave);
    }
    if (m->det.spread_max > m->spread_max)
        m->spread_max = m->det.spread_max;
    if (m->det2.spread_max > m->spread_max)
        m->spread_max = m->det2.spread_max;
    m->spread_errors = m->det.spread_errors + m->det.llr_errors + m->det2.spread_errors + m->det2.llr_errors;
}
