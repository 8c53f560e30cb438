#include <stdlib.h>
#include <string.h>

#include "als_model.h"
#include "als_model_int.h"

/* queue */
void als_queue_init(als_queue_t *q, int size)
{
    memset(q, 0, sizeof(*q));
    q->size = size;
}

void als_queue_free(als_queue_t *q)
{
    free(q->data);
    q->data = NULL;
    q->head = q->count = q->cap = 0;
}

void als_queue_clear(als_queue_t *q)
{
    q->head = 0;
    q->count = 0;
}

void als_queue_push(als_queue_t *q, const void *item)
{
    if (q->count == q->cap) {
        long cap = q->cap ? 2 * q->cap : 64;
        unsigned char *data = (unsigned char *)malloc((size_t)cap * (size_t)q->size);
        long i;
        for (i = 0; i < q->count; i++)
            memcpy(data + i * q->size, q->data + ((q->head + i) % q->cap) * q->size, (size_t)q->size);
        free(q->data);
        q->data = data;
        q->cap = cap;
        q->head = 0;
    }
    memcpy(q->data + ((q->head + q->count) % q->cap) * q->size, item, (size_t)q->size);
    q->count++;
}

int als_queue_pop(als_queue_t *q, void *item)
{
    if (!q->count)
        return 0;
    if (item)
        memcpy(item, q->data + q->head * q->size, (size_t)q->size);
    q->head = (q->head + 1) % q->cap;
    q->count--;
    return 1;
}

void *als_queue_at(als_queue_t *q, long index) { return (void *)(q->data + ((q->head + index) % q->cap) * q->size); }

/* block model */
static void model_clear(als_model_t *m)
{
    int t;

    m->cycle = -1;
    als_csr_reset(&m->csr);
    memset(&m->itr, 0, sizeof(m->itr));
    als_csr_loop_cfg(&m->csr, &m->itr.cfg);
    memset(m->bank_of, 0, sizeof(m->bank_of));
    memset(m->gate_of, 0, sizeof(m->gate_of));
    memset(m->lock_of, 0, sizeof(m->lock_of));
    memset(m->fs_of, 0, sizeof(m->fs_of));
    memset(m->front, 0, sizeof(m->front));
    m->front_next = 0;
    m->back_next = 0;
    m->y1_prev = 0;
    m->dec1_prev = -1;
    m->shape1_prev = 0;
    m->y2_prev = 0;
    m->dec2_prev = -1;
    m->shape2_prev = 0;
    m->back_y1_prev = 0;
    m->read_steps = 0;
    als_queue_clear(&m->lms);
    als_frm_reset(m);
    als_det_clear(&m->det);
    als_det_sched_reset(&m->det);
    als_queue_clear(&m->det.out);
    m->det.spread_max = 0;
    m->det.spread_errors = 0;
    m->det.llr_errors = 0;
    m->nn_count = 0;
    m->nn_next = 0;
    als_det_clear(&m->det2);
    als_det_sched_reset(&m->det2);
    als_queue_clear(&m->det2.out);
    m->det2.spread_max = 0;
    m->det2.spread_errors = 0;
    m->det2.llr_errors = 0;
    als_out_reset(m);
    als_queue_clear(&m->te);
    for (t = 0; t < 2; t++)
        als_queue_clear(&m->beats[t]);
    als_queue_clear(&m->steps);
    als_queue_clear(&m->steps1);
    als_queue_clear(&m->taus);
    m->spread_max = 0;
    m->spread_errors = 0;
}

void *als_mdl_create(void)
{
    als_model_t *m = (als_model_t *)calloc(1, sizeof(als_model_t));
    int t;

    als_queue_init(&m->lms, sizeof(als_lms_update_t));
    for (t = 0; t < 2; t++)
        als_queue_init(&m->track[t].kd, sizeof(als_kd_bit_t));
    als_det_init(&m->det);
    als_det_init(&m->det2);
    als_queue_init(&m->te, sizeof(als_te_t));
    als_queue_init(&m->beats[0], sizeof(als_beat_t));
    als_queue_init(&m->beats[1], sizeof(als_beat_t));
    als_queue_init(&m->steps, 4 * sizeof(int));
    als_queue_init(&m->steps1, 4 * sizeof(int));
    als_queue_init(&m->taus, sizeof(int));
    model_clear(m);
    return m;
}

void als_mdl_free(void *h)
{
    als_model_t *m = (als_model_t *)h;
    int t;

    if (!m)
        return;
    als_csr_free(&m->csr);
    als_queue_free(&m->lms);
    for (t = 0; t < 2; t++) {
        als_queue_free(&m->track[t].kd);
        als_queue_free(&m->beats[t]);
    }
    als_det_free(&m->det);
    als_det_free(&m->det2);
    free(m->nn_steps);
    als_queue_free(&m->te);
    als_queue_free(&m->steps);
    als_queue_free(&m->steps1);
    als_queue_free(&m->taus);
    als_frm_fifo_free(m);
    free(m);
}

void als_mdl_reset(void *h) { model_clear((als_model_t *)h); }

static void run_stages(als_model_t *m, int64_t front_end, int64_t back_end)
{
    while (m->front_next <= front_end) {
        als_eq_lms_apply(m, m->front_next);
        als_eq_front(m, m->front_next);
        m->front_next++;
    }
    while (m->back_next <= back_end) {
        als_frm_back(m, m->back_next);
        m->back_next++;
    }
}

void als_mdl_cycle(void *h, int adc_valid, int r1_0, int r1_1, int r2_0, int r2_1, int read_gate)
{
    als_model_t *m = (als_model_t *)h;
    int64_t c = ++m->cycle;
    int rd = read_gate != 0;
    int present = rd && adc_valid;
    int x1[2];
    int x2[2];
    int lane;
    int n1 = 0;
    int n2 = 0;

    /* swap decided in the previous cycle, after its apb access */
    als_csr_swap_check(m, c - 1);
    m->bank_of[c & 63] = m->csr.active;
    m->gate_of[c & 63] = rd;
    if (rd)
        m->csr.read_last = c;

    /* intake */
    x1[0] = present ? als_sext((uint32_t)r1_0, 7) : 0;
    x1[1] = present ? als_sext((uint32_t)r1_1, 7) : 0;
    x2[0] = present ? als_sext((uint32_t)r2_0, 7) : 0;
    x2[1] = present ? als_sext((uint32_t)r2_1, 7) : 0;
    for (lane = 0; lane < 2; lane++) {
        n1 += present && (x1[lane] == -64 || x1[lane] == 63);
        n2 += present && (x2[lane] == -64 || x2[lane] == 63);
    }
    if (n1) {
        als_csr_event(&m->csr, STK_SAT1, c);
        als_csr_count(&m->csr, CNT_SAT1, c, n1);
    }
    if (n2) {
        als_csr_event(&m->csr, STK_SAT2, c);
        als_csr_count(&m->csr, CNT_SAT2, c, n2);
    }
    if (rd && !adc_valid)
        als_csr_event(&m->csr, STK_GAP, c);

    /* loop of this cycle, then the stages that wait for later samples */
    als_csr_loop_cfg(&m->csr, &m->itr.cfg);
    als_itr_intake(&m->itr, c, rd, x1, x2);
    m->lock_of[c & 63] = m->itr.loop.lock;
    if (m->itr.loop.burst_start)
        als_csr_count(&m->csr, CNT_BURST, c, 1);
    run_stages(m, c - 1, c - ALS_BACK_LAG);
}

void als_mdl_flush(void *h)
{
    als_model_t *m = (als_model_t *)h;

    run_stages(m, m->cycle - 1, m->cycle);
    als_out_drain(m);
}

void als_mdl_apb_write(void *h, int addr, unsigned data)
{
    uint32_t value;
    uint32_t mask;
    int err;

    als_csr_access((als_model_t *)h, addr, 1, data, &value, &mask, &err);
}

unsigned als_mdl_apb_read(void *h, int addr, int *slverr)
{
    uint32_t value;
    uint32_t mask;
    int err;

    als_csr_access((als_model_t *)h, addr, 0, 0, &value, &mask, &err);
    *slverr = err;
    return value & mask;
}

unsigned als_mdl_apb_mask(void *h, int addr)
{
    uint32_t value;
    uint32_t mask;
    int err;

    als_csr_access((als_model_t *)h, addr, 0, 0, &value, &mask, &err);
    return err < 0 ? 0 : mask;
}

int als_mdl_apb_write_err(void *h, int addr)
{
    als_model_t *m = (als_model_t *)h;
    als_csr_t saved = m->csr;
    uint32_t value;
    uint32_t mask;
    int err;
    int i;

    /* probe on a copy so that nothing changes */
    for (i = 0; i < CNT_NUM; i++) {
        saved.counter[i].events = NULL;
        saved.counter[i].count = saved.counter[i].cap = 0;
    }
    {
        als_csr_t keep = m->csr;
        m->csr = saved;
        als_csr_access(m, addr, 1, 0, &value, &mask, &err);
        m->csr = keep;
    }
    return err;
}

void als_mdl_kd_beat(void *h, int track, int data, int first)
{
    als_model_t *m = (als_model_t *)h;

    if (track == 1 || track == 2)
        als_frm_kd_beat(m, track - 1, data, first);
}

/* expected outputs */
int als_mdl_te_pop(void *h, int *te)
{
    int cycle;
    return als_mdl_te_pop_at(h, te, &cycle);
}

int als_mdl_te_pop_at(void *h, int *te, int *cycle)
{
    als_model_t *m = (als_model_t *)h;
    als_te_t t;

    if (!als_queue_pop(&m->te, &t))
        return 0;
    *te = t.te;
    *cycle = (int)t.cycle;
    return 1;
}

int als_mdl_beat_pop(void *h, int track, int *tdata, int *tkeep, int *tlast, int *due)
{
    int depart;
    return als_mdl_beat_pop_at(h, track, tdata, tkeep, tlast, due, &depart);
}

int als_mdl_beat_pop_at(void *h, int track, int *tdata, int *tkeep, int *tlast, int *due, int *depart)
{
    int stamp0;
    int stamp1;
    return als_mdl_beat_pop_stamped(h, track, tdata, tkeep, tlast, due, depart, &stamp0, &stamp1);
}

int als_mdl_beat_pop_stamped(void *h, int track, int *tdata, int *tkeep, int *tlast, int *due, int *depart,
                             int *stamp0, int *stamp1)
{
    als_model_t *m = (als_model_t *)h;
    als_beat_t b;

    if (track < 1 || track > 2 || !als_queue_pop(&m->beats[track - 1], &b))
        return 0;
    *tdata = b.tdata;
    *tkeep = b.tkeep;
    *tlast = b.tlast;
    *due = (int)b.due;
    *depart = (int)b.depart;
    *stamp0 = (int)b.stamp[0];
    *stamp1 = (int)b.stamp[1];
    return 1;
}

int als_mdl_step_pop(void *h, int *rec_lo, int *rec_hi, int *llr1, int *llr2)
{
    als_model_t *m = (als_model_t *)h;
    int e[4];

    if (!als_queue_pop(&m->steps, e))
        return 0;
    *rec_lo = e[0];
    *rec_hi = e[1];
    *llr1 = e[2];
    *llr2 = e[3];
    return 1;
}

int als_mdl_step1_pop(void *h, int *rec_lo, int *rec_hi, int *llr1, int *llr2)
{
    als_model_t *m = (als_model_t *)h;
    int e[4];

    if (!als_queue_pop(&m->steps1, e))
        return 0;
    *rec_lo = e[0];
    *rec_hi = e[1];
    *llr1 = e[2];
    *llr2 = e[3];
    return 1;
}

int als_mdl_tau_pop(void *h, int *tau)
{
    als_model_t *m = (als_model_t *)h;
    return als_queue_pop(&m->taus, tau);
}

int als_mdl_cycle_count(void *h) { return (int)(((als_model_t *)h)->cycle + 1); }

int als_mdl_spread_max(void *h)
{
    als_model_t *m = (als_model_t *)h;
    return m->spread_errors ? -m->spread_max - 1 : m->spread_max;
}

int als_mdl_read_ends(void *h, int kind)
{
    return kind >= 0 && kind < 4 ? (int)((als_model_t *)h)->read_ends[kind] : 0;
}

int als_mdl_sticky(void *h)
{
    uint32_t value;
    uint32_t mask;
    int err;

    als_csr_access((als_model_t *)h, 0x0C, 0, 0, &value, &mask, &err);
    return (int)value;
}

int als_mdl_frame_state(void *h, int track)
{
    als_model_t *m = (als_model_t *)h;
    return track == 2 ? m->track[1].state : m->track[0].state;
}

int als_mdl_active_bank(void *h)
{
    als_model_t *m = (als_model_t *)h;
    return m->csr.swap_unsure ? -1 : m->csr.active;
}

int als_mdl_capture_built(void) { return ALS_MODEL_CAPTURE; }
