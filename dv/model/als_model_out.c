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

static void emit(als_model_t *m, int t, int first_llr, int second_llr, int keep, int last, int64_t cycle)
{
    als_packer_t *pk = &m->pack[t];
    als_beat_t b;

    b.tdata = (first_llr & 63) | (keep == 3 ? (second_llr & 63) << 8 : 0);
    b.tkeep = keep;
    b.tlast = last;
    b.due = cycle + (int64_t)(m->csr.latency & 1023);
    b.depart = b.due;
    if (t == 1 && b.depart <= pk->last_depart)
        b.depart = pk->last_depart + 1;
    pk->last_depart = b.depart;
    als_queue_push(&m->beats[t], &b);
}

static void bit_in(als_model_t *m, int t, int llr, int first, int last, int64_t cycle)
{
    als_packer_t *pk = &m->pack[t];
    int v = scale(llr, (int)(m->csr.det & 255));

    if (first)
        pk->pending = 0;
    if (!pk->pending) {
        if (last) {
            emit(m, t, v, 0, 1, 1, cycle);
        } else {
            pk->pending = 1;
            pk->llr0 = v;
            pk->cycle0 = cycle;
        }
    } else {
        emit(m, t, pk->llr0, v, 3, last, cycle);
        pk->pending = 0;
    }
}

/* steps leaving the pass, split into the two bit streams */
void als_out_drain(als_model_t *m)
{
    als_det_out_t o;

    while (als_queue_pop(&m->det.out, &o)) {
        step_entry_t e;
        int type = (int)(o.lo & 3);

        e.lo = o.lo;
        e.hi = o.hi;
        e.llr1 = o.llr1;
        e.llr2 = o.llr2;
        als_queue_push(&m->steps, &e);
        if (type == ALS_ST_PAD)
            continue;
        if (type != ALS_ST_SLIP2 && (o.lo >> SR_DAT1 & 1))
            bit_in(m, 0, o.llr1, o.lo >> SR_FIRST1 & 1, o.lo >> SR_LAST1 & 1, o.cycle);
        if (type != ALS_ST_SLIP1 && (o.lo >> SR_DAT2 & 1))
            bit_in(m, 1, o.llr2, o.lo >> SR_FIRST2 & 1, o.lo >> SR_LAST2 & 1, o.cycle);
    }
    if (m->det.spread_max > m->spread_max)
        m->spread_max = m->det.spread_max;
    m->spread_errors = m->det.spread_errors + m->det.llr_errors;
}
