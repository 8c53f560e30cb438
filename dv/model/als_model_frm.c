#include <string.h>

#include "als_model.h"
#include "als_model_int.h"

#define FLAG_DATA 1
#define FLAG_FIRST 2
#define FLAG_LAST 4
#define LOCK_SYNC_DELAY 6

/* kinds of als_mdl_frame_cycles */
#define ALS_FC_THREE 0
#define ALS_FC_TWO_MISSES 1
#define ALS_FC_MISS_MARK 2
#define ALS_FC_TWO_DROPS_AT_14 3

static int popcount32(uint32_t x)
{
    int n = 0;
    while (x) {
        x &= x - 1;
        n++;
    }
    return n;
}

/* first beats still to be discarded, one per sector that never consumed its own; the count holds at
   its limit until the read ends */
#define KD_DROP_MAX 15

static void kd_drop_more(als_track_t *tr)
{
    tr->cycle_drops++;
    if (tr->drop_first < KD_DROP_MAX)
        tr->drop_first++;
}

/* known-data discard: drop beats up to the next first beat, and before that as many first beats as
   the count holds */
static void kd_settle(als_track_t *tr)
{
    while (tr->discard && tr->kd.count) {
        als_kd_bit_t *head = (als_kd_bit_t *)als_queue_at(&tr->kd, 0);
        if (head->first) {
            if (!tr->drop_first) {
                tr->discard = 0;
                break;
            }
            if (tr->drop_first < KD_DROP_MAX)
                tr->drop_first--;
        }
        als_queue_pop(&tr->kd, NULL);
    }
}

int als_mdl_kd_drop(void *h, int track)
{
    als_model_t *m = (als_model_t *)h;
    return m->track[track == 2 ? 1 : 0].drop_first;
}

int als_mdl_frame_cycles(void *h, int track, int kind, int *first)
{
    als_track_t *tr = &((als_model_t *)h)->track[track == 2 ? 1 : 0];

    if (kind < 0 || kind > 3) {
        *first = -1;
        return 0;
    }
    *first = tr->frame_first[kind];
    return (int)tr->frame_cycles[kind];
}

static void cycle_open(als_track_t *tr)
{
    tr->cycle_first = tr->decisions;
    tr->cycle_misses = 0;
    tr->cycle_mark_after_miss = 0;
    tr->cycle_drops = 0;
    tr->cycle_drop_start = tr->drop_first;
}

static void cycle_note(als_track_t *tr, int kind)
{
    tr->frame_cycles[kind]++;
    tr->frame_first[kind] = tr->cycle_first;
}

static void cycle_close(als_track_t *tr)
{
    if (tr->decisions - tr->cycle_first == 3)
        cycle_note(tr, ALS_FC_THREE);
    if (tr->cycle_misses == 2)
        cycle_note(tr, ALS_FC_TWO_MISSES);
    if (tr->cycle_mark_after_miss)
        cycle_note(tr, ALS_FC_MISS_MARK);
    if (tr->cycle_drops >= 2 && tr->cycle_drop_start == KD_DROP_MAX - 1)
        cycle_note(tr, ALS_FC_TWO_DROPS_AT_14);
}

static void kd_end(als_track_t *tr)
{
    tr->kd_active = 0;
    tr->discard = 1;
    kd_settle(tr);
}

static void kd_underrun(als_model_t *m, int t, int64_t c)
{
    if ((m->csr.ctrl & 3u) == 3u)
        als_csr_event(&m->csr, STK_UNDER1 + t, c);
    kd_end(&m->track[t]);
}

/* read end: beats left over from the read are dropped, the next read brings its own */
static void kd_flush(als_model_t *m)
{
    int t;

    for (t = 0; t < 2; t++) {
        als_queue_clear(&m->track[t].kd);
        m->track[t].kd_active = 0;
        m->track[t].discard = 0;
        m->track[t].drop_first = 0;
    }
}

void als_frm_kd_beat(als_model_t *m, int track, int data, int first)
{
    als_track_t *tr = &m->track[track];
    als_kd_bit_t b;

    b.bit = (unsigned char)(data & 1);
    b.first = (unsigned char)(first != 0);
    als_queue_push(&tr->kd, &b);
    b.bit = (unsigned char)((data >> 1) & 1);
    b.first = 0;
    als_queue_push(&tr->kd, &b);
    kd_settle(tr);
}

static void known_bit(als_model_t *m, int t, int flags, int64_t c, int *kb, int *kv)
{
    als_track_t *tr = &m->track[t];
    als_kd_bit_t b;

    *kb = 0;
    *kv = 0;
    if (!(flags & FLAG_DATA))
        return;
    kd_settle(tr);
    if (flags & FLAG_FIRST) {
        tr->kd_active = 0;
        /* the sector's own first beat is late or behind stale beats, so it goes too */
        if (tr->kd.count == 0) {
            kd_drop_more(tr);
            kd_underrun(m, t, c);
        } else if (!((als_kd_bit_t *)als_queue_at(&tr->kd, 0))->first) {
            kd_drop_more(tr);
            kd_end(tr);
        } else {
            als_queue_pop(&tr->kd, &b);
            *kb = b.bit;
            *kv = 1;
            tr->kd_active = 1;
        }
    } else if (tr->kd_active) {
        /* a first beat in mid-sector ends the sector like an empty fifo and stays for the next one */
        if (tr->kd.count == 0 || ((als_kd_bit_t *)als_queue_at(&tr->kd, 0))->first) {
            kd_underrun(m, t, c);
        } else {
            als_queue_pop(&tr->kd, &b);
            *kb = b.bit;
            *kv = 1;
        }
    }
    if (flags & FLAG_LAST)
        tr->kd_active = 0;
}

/* framing state machine, one decision at a time */
static int framing(als_model_t *m, int t, int bit, int64_t c)
{
    als_track_t *tr = &m->track[t];
    uint32_t frame = m->csr.frame;
    int pre_det = (int)(frame & 0x3FF);
    int sync_win = (int)((frame >> 16) & 0x3FF);
    int sync_tol = (int)((frame >> 28) & 7);
    int flags = 0;

    tr->shift = (tr->shift << 1) | (uint32_t)bit;
    tr->decisions++;
    switch (tr->state) {
    case ALS_FS_PRE:
        tr->pre_count = bit != tr->d2 ? tr->pre_count + 1 : 0;
        if (tr->pre_count >= pre_det) {
            tr->state = ALS_FS_SYNC;
            tr->win_count = 0;
            tr->pre_entry |= tr->missed;
            tr->missed = 0;
        }
        break;
    case ALS_FS_SYNC:
        tr->win_count++;
        if (popcount32(tr->shift ^ m->csr.sync[t]) <= sync_tol) {
            tr->state = ALS_FS_DATA;
            tr->data_count = 0;
            if (tr->cycle_misses)
                tr->cycle_mark_after_miss = 1;
            if (t == 1) {
                m->pair.lock_pending = 1;
                m->pair.lock_sync = c;
            }
        } else if (tr->win_count >= sync_win) {
            als_csr_event(&m->csr, STK_MISS1 + t, c);
            als_csr_count(&m->csr, CNT_MISS1 + t, c, 1);
            tr->cycle_misses++;
            tr->state = ALS_FS_PRE;
            tr->pre_count = 0;
            tr->missed = 1;
            tr->kd_active = 0;
            tr->discard = 1;
            kd_drop_more(tr);
            kd_settle(tr);
        }
        break;
    case ALS_FS_DATA:
        flags = FLAG_DATA | (tr->data_count == 0 ? FLAG_FIRST : 0);
        tr->data_count++;
        if (tr->data_count == ALS_SECTOR_BITS) {
            flags |= FLAG_LAST;
            tr->state = ALS_FS_PRE;
            tr->pre_count = 0;
            tr->pre_entry = 1;
        }
        break;
    default:
        break;
    }
    tr->d2 = tr->d1;
    tr->d1 = bit;
    return flags;
}

static void history_push(als_track_t *tr, int bit, int kb, int kv)
{
    tr->hist_bit[2] = tr->hist_bit[1];
    tr->hist_bit[1] = tr->hist_bit[0];
    tr->hist_bit[0] = bit;
    tr->hist_kb[2] = tr->hist_kb[1];
    tr->hist_kb[1] = tr->hist_kb[0];
    tr->hist_kb[0] = kb;
    tr->hist_kv[2] = tr->hist_kv[1];
    tr->hist_kv[1] = tr->hist_kv[0];
    tr->hist_kv[0] = kv;
}

static void track_start(als_track_t *tr)
{
    tr->state = ALS_FS_PRE;
    tr->pre_count = 0;
    tr->shift = 0;
    tr->win_count = 0;
    tr->data_count = 0;
    tr->d1 = 0;
    tr->d2 = 0;
    tr->kd_active = 0;
    tr->missed = 0;
    tr->decisions = 0;
    memset(tr->hist_bit, 0, sizeof(tr->hist_bit));
    memset(tr->hist_kb, 0, sizeof(tr->hist_kb));
    memset(tr->hist_kv, 0, sizeof(tr->hist_kv));
}

/* issue cycles of the steps held in the step fifo */
static void fifo_reset(als_model_t *m)
{
    if (!m->held.size)
        als_queue_init(&m->held, sizeof(int64_t));
    als_queue_clear(&m->held);
    m->issue_last = INT64_MIN / 2;
    m->issue_lane = 0;
    m->overrun = 0;
    m->last_index[0] = m->last_index[1] = -1;
    m->last_dat[0] = m->last_dat[1] = 0;
}

void als_frm_fifo_free(als_model_t *m)
{
    als_queue_free(&m->held);
}

void als_frm_reset(als_model_t *m)
{
    int t;

    fifo_reset(m);

    for (t = 0; t < 2; t++) {
        als_queue_clear(&m->track[t].kd);
        m->track[t].discard = 0;
        m->track[t].drop_first = 0;
        track_start(&m->track[t]);
        m->track[t].state = ALS_FS_IDLE;
        memset(m->track[t].frame_cycles, 0, sizeof(m->track[t].frame_cycles));
        memset(m->track[t].frame_first, 0, sizeof(m->track[t].frame_first));
    }
    memset(&m->pair, 0, sizeof(m->pair));
}

static void step_set(als_step_t *s, int type, int bin, int bank, int64_t c, int y1, int y2)
{
    uint64_t rec = (uint64_t)type | ((uint64_t)bin << 2) | ((uint64_t)bank << SR_BANK) |
                   ((uint64_t)(c & 4095) << SR_STAMP) | ((uint64_t)(y1 & 255) << 31) | ((uint64_t)(y2 & 255) << 39);
    memset(s, 0, sizeof(*s));
    s->lo = (uint32_t)rec;
    s->hi = (uint32_t)(rec >> 32);
    s->cycle = c;
}

static void step_flags(als_step_t *s, int track, int flags, int kb, int kv)
{
    int base = track ? SR_DAT2 : SR_DAT1;
    int kbit = track ? SR_KB2 : SR_KB1;

    if (flags & FLAG_DATA)
        s->lo |= 1u << base;
    if (flags & FLAG_FIRST)
        s->lo |= 1u << (base + 1);
    if (flags & FLAG_LAST)
        s->lo |= 1u << (base + 2);
    if (kv)
        s->lo |= (uint32_t)kb << kbit | 1u << (kbit + 1);
}

static void step_early(als_step_t *s, int track, int bit)
{
    s->hi |= (uint32_t)(bit & 1) << (track ? SR_HI_ED2 : SR_HI_ED1);
}

/* Two steps issue per cycle from their stamp plus the issue depth on, lane 1 only with lane 0. */
static int64_t step_issue(als_model_t *m, const als_step_t *s)
{
    int64_t ready = s->cycle + ALS_ISSUE_LAT;

    if (m->issue_lane && ready <= m->issue_last) {
        m->issue_lane = 0;
    } else {
        m->issue_last = ready > m->issue_last + 1 ? ready : m->issue_last + 1;
        m->issue_lane = 1;
    }
    return m->issue_last;
}

static void det_push(als_model_t *m, als_step_t *s)
{
    int bank = (s->lo >> SR_BANK) & 1;
    int type = (int)(s->lo & 3);
    int64_t issue = step_issue(m, s);

    s->own = m->csr.own[bank];
    s->cross = m->csr.cross[bank];
    s->arrive = issue;
    if (type != ALS_ST_PAD) {
        als_queue_push(&m->held, &issue);
        if (type != ALS_ST_SLIP2) {
            m->last_index[0] = m->det.closed ? 0 : m->det.count;
            m->last_dat[0] = (s->lo >> SR_DAT1) & 1;
        }
        if (type != ALS_ST_SLIP1) {
            m->last_index[1] = m->det.closed ? 0 : m->det.count;
            m->last_dat[1] = (s->lo >> SR_DAT2) & 1;
        }
    }
    als_csr_capture(&m->csr, s, m->det.closed ? 0 : m->det.count);
    als_det_push(&m->det, s);
}

/* steps of earlier cycles not issued up to cycle c + ALS_FIFO_ISSUE_LAG, plus those cycle c forms */
static int fifo_overrun(als_model_t *m, int64_t c, int ns)
{
    int64_t issue;

    while (m->held.count) {
        issue = *(int64_t *)als_queue_at(&m->held, 0);
        if (issue > c + ALS_FIFO_ISSUE_LAG)
            break;
        als_queue_pop(&m->held, NULL);
    }
    return m->held.count + ns > ALS_FIFO_LIMIT;
}

/* track-2 sample queue */
static void pair_push(als_pairing_t *p, const als_pair_sample_t *q)
{
    p->queue[(p->head + p->count) % ALS_PAIR_QUEUE] = *q;
    p->count++;
}

static void pair_pop(als_pairing_t *p, als_pair_sample_t *q)
{
    *q = p->queue[p->head];
    p->head = (p->head + 1) % ALS_PAIR_QUEUE;
    p->count--;
}

static int pair_normal(const als_pairing_t *p, int64_t k)
{
    return k < 0 || p->kind[k & 63] == 0;
}

/* lms on the normal step of track-1 bit n - 4 in every fourth cycle, only where that step's track-2
   sample is the last one of the cycle */
static void pair_lms(als_model_t *m, const als_front_t *f, int64_t c, const als_pair_step_t *d,
                     const als_pair_sample_t *q)
{
    const als_pairing_t *p = &m->pair;
    const als_track_t *t1 = &m->track[0];
    const als_track_t *t2 = &m->track[1];
    int64_t n = 2 * (c - f->c0);
    int abits[3];
    int bbits[3];
    int i;

    if (d->c != c || d->k != n + 1 - ALS_PAIR_DELAY || ((c - f->c0) & 3) != 0 || c - f->c0 < 16 ||
        !(m->csr.ctrl & 1) || !(d->flags1 & FLAG_DATA) || !(q->flags & FLAG_DATA))
        return;
    for (i = 1; i <= ALS_PAIR_DELAY; i++)
        if (!pair_normal(p, d->k + i))
            return;
    for (i = 0; i < 3; i++) {
        if (m->csr.ctrl & 2) {
            abits[i] = t1->hist_kb[i];
            bbits[i] = t2->hist_kb[i];
            if (!t1->hist_kv[i] || !t2->hist_kv[i])
                return;
        } else {
            abits[i] = t1->hist_bit[i];
            bbits[i] = t2->hist_bit[i];
        }
    }
    als_eq_lms(m, f, c, f->n - 1, d->bin, abits, bbits);
}

/* waiting steps in order of their bits, as long as their track-2 samples are in */
static int pair_emit(als_model_t *m, const als_front_t *f, int64_t c, als_step_t *steps, int ns, int *last_step,
                     int *last_data)
{
    als_pairing_t *p = &m->pair;
    als_pair_sample_t q;

    while (p->waiting_count) {
        als_pair_step_t d = p->waiting[0];
        int need = d.kind == 2 ? 0 : (d.kind == 1 ? 2 : 1);

        if (p->count < need)
            break;
        if (d.kind == 1) {
            pair_pop(p, &q);
            step_set(&steps[ns], ALS_ST_SLIP2, 0, d.bank, d.c, 0, q.y2);
            step_flags(&steps[ns], 1, q.flags, q.kb, q.kv);
            step_early(&steps[ns], 1, q.early);
            last_step[1] = ns;
            last_data[1] = q.flags & FLAG_DATA;
            ns++;
        }
        if (d.kind == 2) {
            step_set(&steps[ns], ALS_ST_SLIP1, 0, d.bank, d.c, d.y1, 0);
            step_flags(&steps[ns], 0, d.flags1, d.kb1, d.kv1);
            step_early(&steps[ns], 0, d.early1);
        } else {
            pair_pop(p, &q);
            step_set(&steps[ns], ALS_ST_NORMAL, d.bin, d.bank, d.c, d.y1, q.y2);
            step_flags(&steps[ns], 0, d.flags1, d.kb1, d.kv1);
            step_flags(&steps[ns], 1, q.flags, q.kb, q.kv);
            step_early(&steps[ns], 0, d.early1);
            step_early(&steps[ns], 1, q.early);
            last_step[1] = ns;
            last_data[1] = q.flags & FLAG_DATA;
            pair_lms(m, f, c, &d, &q);
        }
        last_step[0] = ns;
        last_data[0] = d.flags1 & FLAG_DATA;
        ns++;
        p->waiting[0] = p->waiting[1];
        p->waiting_count--;
    }
    return ns;
}

/* end of read after cycle c: the missing or spare track-2 sample, truncation and the closing step. A
   track's last step may already be in the pass where the read ends at an overrun. */
static int read_end(als_model_t *m, int64_t c, int bank, als_step_t *steps, int ns, int *last_step,
                    int *last_data, int in_pass)
{
    als_pairing_t *p = &m->pair;
    int t;

    m->read_ends[p->waiting_count ? ALS_END_FORMED : p->count ? ALS_END_TAIL : ALS_END_CLOSING]++;
    if (p->waiting_count) {
        als_pair_step_t d = p->waiting[0];
        step_set(&steps[ns], ALS_ST_SLIP1, 0, d.bank, d.c, d.y1, 0);
        step_flags(&steps[ns], 0, d.flags1, d.kb1, d.kv1);
        step_early(&steps[ns], 0, d.early1);
        last_step[0] = ns;
        last_data[0] = d.flags1 & FLAG_DATA;
        ns++;
        p->waiting_count = 0;
    }
    if (p->count) {
        als_pair_sample_t q;
        pair_pop(p, &q);
        step_set(&steps[ns], ALS_ST_SLIP2, 0, bank, c, 0, q.y2);
        step_flags(&steps[ns], 1, q.flags, q.kb, q.kv);
        step_early(&steps[ns], 1, q.early);
        last_step[1] = ns;
        last_data[1] = q.flags & FLAG_DATA;
        ns++;
    }
    for (t = 0; t < 2; t++) {
        als_track_t *tr = &m->track[t];
        if (tr->state == ALS_FS_DATA) {
            als_csr_event(&m->csr, STK_TRUNC1 + t, c);
            if (last_step[t] >= 0 && last_data[t])
                steps[last_step[t]].lo |= 1u << (t ? SR_LAST2 : SR_LAST1);
            else if (last_step[t] < 0 && in_pass && m->last_index[t] >= 0 && m->last_dat[t])
                m->det.steps[m->last_index[t]].lo |= 1u << (t ? SR_LAST2 : SR_LAST1);
            kd_end(tr);
        }
        tr->state = ALS_FS_IDLE;
    }

    /* a step carries the y1 sample before its track-1 bit, so the last sample needs one more
       track-1 slip step. The bit that step adds is never delivered, and its early decision is 0
       because its sample follows the read. */
    step_set(&steps[ns], ALS_ST_SLIP1, 0, bank, c, m->back_y1_prev, 0);
    steps[ns].lo |= 1u << SR_EOR;
    return ns + 1;
}

/* back stage of intake cycle c: framing, known bits, steps, lms */
void als_frm_back(als_model_t *m, int64_t c)
{
    const als_front_t *f = &m->front[c & 63];
    als_pairing_t *p = &m->pair;
    als_step_t steps[8];
    int last_step[2] = {-1, -1};
    int last_data[2] = {0, 0};
    int ns = 0;
    int closing = 0;
    int64_t n;
    int lane;
    int i;

    if (c < 0)
        return;

    /* the lock status at a track-2 sync mark is that after intake cycle c + 6, which the back stage
       may run ahead of at the end of a run */
    if (p->lock_pending && p->lock_sync + LOCK_SYNC_DELAY <= m->cycle) {
        if (!m->lock_of[(p->lock_sync + LOCK_SYNC_DELAY) & 63])
            als_csr_event(&m->csr, STK_LOCKLOSS, p->lock_sync);
        p->lock_pending = 0;
    }
    if (!f->read) {
        m->fs_of[c & 63][0] = ALS_FS_IDLE;
        m->fs_of[c & 63][1] = ALS_FS_IDLE;
        return;
    }
    if (f->first) {
        track_start(&m->track[0]);
        track_start(&m->track[1]);
        m->back_y1_prev = 0;
        m->read_steps = 0;
        p->head = 0;
        p->count = 0;
        p->waiting_count = 0;
        m->overrun = 0;
    }

    /* after an overrun every step is dropped until the read gate falls */
    if (m->overrun) {
        if (f->last) {
            m->overrun = 0;
            kd_flush(m);
        }
        m->fs_of[c & 63][0] = ALS_FS_IDLE;
        m->fs_of[c & 63][1] = ALS_FS_IDLE;
        als_out_drain(m);
        return;
    }
    m->det.bm_shift = (int)((m->csr.det >> 8) & 15);
    m->det.warm_pen = (int)((m->csr.det >> ALS_DET_WARM_PEN_LSB) & ALS_DET_WARM_PEN_MASK);
    n = 2 * (c - f->c0);
    m->track[1].pre_entry = 0;
    cycle_open(&m->track[0]);
    cycle_open(&m->track[1]);

    /* loop decisions of bits n and n + 1 */
    for (lane = 0; lane < 2; lane++) {
        p->kind[(n + lane) & 63] = f->kind[lane];
        p->bin[(n + lane) & 63] = f->bin[lane];
    }

    /* track-2 samples of the cycle, framed in emission order */
    for (i = 0; i < f->n; i++) {
        als_pair_sample_t q;
        int b = f->dec2[i] > 0;
        q.y2 = f->y2[i];
        q.early = b;
        q.flags = framing(m, 1, b, c);
        known_bit(m, 1, q.flags, c, &q.kb, &q.kv);
        history_push(&m->track[1], b, q.kb, q.kv);
        pair_push(p, &q);
    }

    /* steps of bits n - 5 and n - 4, decided by the cycle's own track-1 samples; bits before the read
       are normal with the bin of the starting phase */
    for (lane = 0; lane < 2; lane++) {
        als_pair_step_t d;
        int a = f->dec1[lane] > 0;
        d.c = c;
        d.k = n - ALS_PAIR_DELAY + lane;
        d.bank = f->bank;
        d.kind = d.k < 0 ? 0 : p->kind[d.k & 63];
        d.bin = d.k < 0 ? 8 : p->bin[d.k & 63];
        d.y1 = m->back_y1_prev;
        d.early1 = a;
        d.flags1 = framing(m, 0, a, c);
        known_bit(m, 0, d.flags1, c, &d.kb1, &d.kv1);
        history_push(&m->track[0], a, d.kb1, d.kv1);
        m->back_y1_prev = f->y1[lane];
        p->waiting[p->waiting_count++] = d;
        ns = pair_emit(m, f, c, steps, ns, last_step, last_data);
    }

    cycle_close(&m->track[0]);
    cycle_close(&m->track[1]);

    if (m->read_steps == 0 && ns > 0)
        steps[0].lo |= 1u << SR_SOR;

    /* an overrunning cycle is kept whole and closes the read, and later cycles are dropped */
    if (!f->first && !f->last && fifo_overrun(m, c, ns)) {
        als_csr_event(&m->csr, STK_OVERRUN, c);
        m->read_ends[ALS_END_OVERRUN]++;
        ns = read_end(m, c, f->bank, steps, ns, last_step, last_data, 1);
        m->overrun = 1;
        closing = 1;
    } else if (f->last) {
        ns = read_end(m, c, f->bank, steps, ns, last_step, last_data, 0);
        closing = 1;
    }
    /* a track-2 preamble is acquired from ALS_LOOP_ACQ_START cycles after the sample that enters it, or
       that finds it after a miss, unless the read ends first */
    if (m->track[1].pre_entry && !closing && m->itr.in_read && m->itr.c0 == f->c0)
        als_loop_acq_start(&m->itr.loop, c + ALS_LOOP_ACQ_START);

    for (i = 0; i < ns; i++)
        det_push(m, &steps[i]);
    m->read_steps += ns;
    if (ns > 0)
        m->last_real = steps[ns - 1];

    if (f->last)
        kd_flush(m);

    if (closing) {
        long windows = (m->read_steps + ALS_WIN - 1) / ALS_WIN;
        long total = windows * ALS_WIN + ALS_WARM;
        als_step_t pad;
        memset(&pad, 0, sizeof(pad));
        pad.lo = ALS_ST_PAD | (m->last_real.lo & (1u << SR_BANK)) | (m->last_real.lo & (4095u << SR_STAMP));
        pad.cycle = m->last_real.cycle;
        for (i = 0; i < total - m->read_steps; i++)
            det_push(m, &pad);
        als_det_close(&m->det);
        als_nnp_close(m);
    } else {
        als_det_process(&m->det);
    }

    m->fs_of[c & 63][0] = m->track[0].state;
    m->fs_of[c & 63][1] = m->track[1].state;
    als_out_drain(m);
}
