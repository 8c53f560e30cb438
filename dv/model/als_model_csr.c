#include <stdlib.h>
#include <string.h>

#include "als_model.h"
#include "als_model_int.h"

#define NEVER INT64_MIN

/* cycles from an event's intake cycle to the cycle its pulse can reach the registers */
/* a late bit is taken at the beat's departure, which the register may see somewhat before or after */
static const int sticky_lo[STK_NUM] = {1, 1, 1, 13, 13, 13, 13, -16, -16, 0, 0, 0, 13, 13, 13};
static const int sticky_hi[STK_NUM] = {4, 4, 4, 24, 24, 24, 24, 16, 16, 40, 0, 0, 24, 24, 24};
static const int sticky_modeled[STK_NUM] = {1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 1, 1, 1};
/* a hold is recorded in the cycle that drops its first error and counted exactly one cycle later */
static const int counter_lo[CNT_NUM] = {1, 1, 13, 13, 1};
static const int counter_hi[CNT_NUM] = {4, 4, 24, 24, 1};

/* a drained bank is free at the latest this long after its swap, and at the earliest this long after
   the last read cycle: intake to step issue takes 19 cycles, and a step leaves the pass no sooner than
   128 cycles after issue, once the backward warm-up and backward unit have run over it */
#define DRAIN_CYCLES 600
#define DRAIN_MIN_CYCLES 140

/* with the pipeline already empty the bank is free at once, give or take a register stage */
#define DRAIN_EMPTY_CYCLES 4

/* a step issues between its intake cycle plus the front latency and this many cycles later */
#define ISSUE_SLACK 400

void als_csr_reset(als_csr_t *r)
{
    int i;
    int cap_enable = r->cap_enable;

    for (i = 0; i < CNT_NUM; i++)
        free(r->counter[i].events);
    memset(r, 0, sizeof(*r));
    r->cap_enable = cap_enable;
    r->latency = 590;
    r->frame = 0x12800040u;
    r->sync[0] = 0x1ACFFC1Du;
    r->sync[1] = 0x1ACFFC1Du;
    r->det = 0x003F0408u;
    r->loop = ALS_LOOP_RESET;
    r->preeq = 0x00004000u;
    r->lms = 10;
    r->lock = 0x0C280330u;
    r->gear = ALS_GEAR_RESET;
    r->tone = ALS_TONE_RESET;
    r->burst = ALS_BURST_RESET;
    r->active = 0;
    r->bank_state[0] = ALS_BK_ACTIVE;
    r->bank_state[1] = ALS_BK_FREE;
    r->free_write_cycle = NEVER;
    r->free_write_first = NEVER;
    r->read_last = NEVER;
    r->lms_last[0] = NEVER;
    r->lms_last[1] = NEVER;
    for (i = 0; i < STK_NUM; i++) {
        r->sticky[i].clear = NEVER;
        r->sticky[i].last = NEVER;
        r->sticky[i].old_last = NEVER;
        r->sticky[i].first_after = NEVER;
    }
    for (i = 0; i < CNT_NUM; i++)
        r->counter[i].clear = NEVER;
}

void als_csr_free(als_csr_t *r)
{
    int i;

    for (i = 0; i < CNT_NUM; i++) {
        free(r->counter[i].events);
        r->counter[i].events = NULL;
    }
}

void als_csr_loop_cfg(const als_csr_t *r, als_loop_cfg_t *cfg)
{
    cfg->acq_kp = r->loop & 15;
    cfg->acq_ki = (r->loop >> 4) & 15;
    cfg->trk_kp = (r->loop >> 8) & 15;
    cfg->trk_ki = (r->loop >> 12) & 15;
    cfg->acq_len = (r->loop >> 16) & 1023;
    cfg->trk_ki2 = r->gear & 31;
    cfg->gear_len = (r->gear >> 16) & 1023;
    cfg->fhold = (r->gear >> 28) & 1;
    cfg->tone_en = r->tone & 1;
    cfg->tone_thr = (r->tone >> 8) & 63;
    cfg->tone_len = (r->tone >> 16) & 31;
    cfg->tone_cross = (r->tone >> 24) & 15;
    cfg->acq_cancel = (r->tone >> 2) & 1;
    cfg->burst_en = r->burst & 1;
    cfg->burst_thr = (r->burst >> ALS_BURST_THR_LSB) & 1023;
    cfg->burst_len = (r->burst >> ALS_BURST_LEN_LSB) & 255;
    cfg->burst_max = (r->burst >> ALS_BURST_MAX_LSB) & 255;
    cfg->preeq[0] = als_sext(r->preeq, 8);
    cfg->preeq[1] = als_sext(r->preeq >> 8, 8);
    cfg->preeq[2] = als_sext(r->preeq >> 16, 8);
    cfg->lock_thr = r->lock & 255;
    cfg->lock_down = (r->lock >> 8) & 15;
    cfg->lock_on = (r->lock >> 16) & 63;
    cfg->lock_off = (r->lock >> 24) & 63;
}

/* a gain field of a register word, clamped into its range */
static uint32_t gain_field(uint32_t word, int lsb, uint32_t mask, uint32_t low, uint32_t high)
{
    uint32_t v = (word >> lsb) & mask;

    v = v < low ? low : (v > high ? high : v);
    return (word & ~(mask << lsb)) | (v << lsb);
}

static uint32_t loop_word(uint32_t data)
{
    uint32_t w = data & 0x3FFFFFFu;

    w = gain_field(w, 0, 15, ALS_ACQ_KP_MIN, ALS_ACQ_KP_MAX);
    w = gain_field(w, 4, 15, 0, ALS_ACQ_KI_MAX);
    w = gain_field(w, 8, 15, ALS_TRK_KP_MIN, ALS_TRK_KP_MAX);
    return gain_field(w, 12, 15, ALS_TRK_KI_MIN, ALS_TRK_KI_MAX);
}

int als_csr_coef(const als_csr_t *r, int bank, int index) { return (int)als_asr(r->acc[bank][index], 8); }

/* events */
void als_csr_event(als_csr_t *r, int bit, int64_t c)
{
    als_sticky_t *s = &r->sticky[bit];

    if (s->last == NEVER || c > s->last)
        s->last = c;
    if (s->clear != NEVER && c <= s->clear) {
        if (s->old_last == NEVER || c > s->old_last)
            s->old_last = c;
    } else if (s->first_after == NEVER || c < s->first_after) {
        s->first_after = c;
    }
}

void als_csr_count(als_csr_t *r, int counter, int64_t c, int n)
{
    als_counter_t *k = &r->counter[counter];

    while (n-- > 0) {
        if (k->count >= 70000)
            return;
        if (k->count == k->cap) {
            k->cap = k->cap ? 2 * k->cap : 256;
            k->events = (int64_t *)realloc(k->events, (size_t)k->cap * sizeof(int64_t));
        }
        k->events[k->count++] = c;
    }
}

static void sticky_read(const als_csr_t *r, int bit, int64_t p, uint32_t *value, uint32_t *mask)
{
    const als_sticky_t *s = &r->sticky[bit];
    int lo = sticky_lo[bit];
    int hi = sticky_hi[bit];
    int old_open = s->old_last != NEVER && s->old_last + hi >= s->clear;

    if (!sticky_modeled[bit])
        return;
    if (s->first_after != NEVER && s->first_after + hi < p) {
        *value |= 1u << bit;
        *mask |= 1u << bit;
    } else if (s->first_after != NEVER && s->first_after + lo < p) {
        return;
    } else if (!old_open) {
        *mask |= 1u << bit;
    }
}

static void counter_read(const als_csr_t *r, int counter, int64_t p, uint32_t *value, uint32_t *mask)
{
    const als_counter_t *k = &r->counter[counter];
    int lo = counter_lo[counter];
    int hi = counter_hi[counter];
    long n = 0;
    long i;

    for (i = 0; i < k->count; i++) {
        int64_t e = k->events[i];
        if (k->clear != NEVER && e + hi < k->clear)
            continue;
        if (e + lo >= p)
            continue;
        if ((k->clear != NEVER && e + lo < k->clear) || e + hi >= p)
            return;
        n++;
    }
    *value = n > 65535 ? 65535u : (uint32_t)n;
    *mask |= 0xFFFFu;
}

static void counter_clear(als_counter_t *k, int64_t q)
{
    long i;
    long n = 0;

    k->clear = q;
    for (i = 0; i < k->count; i++)
        if (k->events[i] + 24 >= q)
            k->events[n++] = k->events[i];
    k->count = n;
}

static int cap_built(const als_csr_t *r) { return r->cap_enable ? r->cap_enable == 1 : ALS_MODEL_CAPTURE; }

/* capture of issued steps from the first track-1 data bit 0 after arming; a read's first step arms it
   again, so one capture never spans two reads. read_step numbers the step within its read. */
void als_csr_capture(als_csr_t *r, const als_step_t *s, long read_step)
{
    uint64_t rec;
    long serial = r->step_serial++;

    if ((r->cap_state == CAP_ARMED || r->cap_state == CAP_RUN) && (s->lo >> SR_SOR & 1)) {
        r->cap_state = CAP_ARMED;
        r->cap_count = 0;
        return;
    }
    if (r->cap_state == CAP_ARMED && (s->lo >> SR_FIRST1 & 1)) {
        if (s->cycle >= r->cap_arm) {
            r->cap_state = CAP_RUN;
            r->cap_start = s->cycle;
            r->cap_count = 0;
            r->cap_pos = (int)(read_step & 63);
            r->cap_taken = 1;
            r->cap_read_step = read_step;
            r->cap_serial = serial;
        } else if (s->cycle + ISSUE_SLACK > r->cap_arm) {
            r->cap_uncertain = 1;
        }
    }
    if (r->cap_state != CAP_RUN)
        return;
    rec = (uint64_t)(((s->lo >> 31) | (s->hi << 1)) & 255u) | (uint64_t)((s->hi >> 7) & 255u) << 8 |
          (uint64_t)((s->lo >> SR_KB1) & 15u) << 16 | (uint64_t)((s->lo >> 2) & 15u) << 20 |
          (uint64_t)(s->lo & 3u) << 24 | (uint64_t)((s->lo >> SR_BANK) & 1u) << 26 |
          (uint64_t)((s->lo >> SR_STAMP) & 4095u) << 27;
    r->cap_mem[r->cap_count++] = rec;
    if (r->cap_count == 4096) {
        r->cap_state = CAP_DONE;
        r->cap_end = s->cycle;
        r->cap_valid = !r->cap_uncertain;
    }
}

static int cap_settled(const als_csr_t *r, int64_t p)
{
    return r->cap_state == CAP_DONE && r->cap_end + ISSUE_SLACK < p && !r->cap_uncertain;
}

static void capture_access(als_csr_t *r, int64_t p, int word, int write, uint32_t *value, uint32_t *mask, int *err)
{
    int index = (word - 0x8000) >> 3;

    *value = 0;
    *mask = 0;

    /* refused unless done: idle, armed and filling are certain, and the model's arming is certain */
    if (write || !cap_built(r) || r->cap_state == CAP_IDLE || r->cap_state == CAP_ARMED ||
        (r->cap_state == CAP_RUN && !r->cap_uncertain)) {
        *err = 1;
        *mask = 0xFFFFFFFFu;
        return;
    }
    if (r->cap_uncertain) {
        *err = -1;
        return;
    }
    if (r->cap_state == CAP_DONE && !cap_settled(r, p)) {
        *err = -1;
        return;
    }
    *err = 0;
    if (!r->cap_valid)
        return;
    *value = word & 4 ? (uint32_t)(r->cap_mem[index] >> 32) & 0x7Fu : (uint32_t)r->cap_mem[index];
    *mask = 0xFFFFFFFFu;
}

/* bank states */
static void bank_update(als_csr_t *r, int64_t p)
{
    int b;

    for (b = 0; b < 2; b++)
        if (r->bank_state[b] == ALS_BK_DRAINING && p > r->drain_until)
            r->bank_state[b] = ALS_BK_FREE;
}

static int bank_write_error(const als_csr_t *r, int bank, int64_t p)
{
    if (r->bank_state[bank] == ALS_BK_ACTIVE)
        return 1;
    if (r->bank_state[bank] == ALS_BK_DRAINING && p < r->drain_min)
        return 1;
    if (r->bank_state[bank] == ALS_BK_DRAINING && p <= r->drain_until)
        return -1;
    return 0;
}

void als_csr_swap_check(als_model_t *m, int64_t p)
{
    als_csr_t *r = &m->csr;
    int gate_low;
    int idle;
    int t;
    int old;

    bank_update(r, p);
    if (r->swap_unsure && r->bank_state[1 - r->active] == ALS_BK_FREE && !r->swap_pending)
        r->swap_unsure = 0;
    if (!r->swap_pending || p < r->swap_from || p < 0)
        return;
    gate_low = !m->gate_of[p & 63];
    idle = 1;
    for (t = 0; t < 2; t++) {
        int fs = p - 16 < 0 ? ALS_FS_IDLE : m->fs_of[(p - 16) & 63][t];
        if (fs != ALS_FS_IDLE && fs != ALS_FS_PRE)
            idle = 0;
    }
    if (!gate_low && !idle)
        return;
    if (r->free_write_cycle == p || r->free_write_first == p)
        return;

    /* the drain end is known only within its bounds, so a swap held inside them is not predicted */
    if (r->bank_state[1 - r->active] == ALS_BK_DRAINING) {
        if (p >= r->drain_min)
            r->swap_unsure = 1;
        return;
    }
    old = r->active;
    r->active = 1 - old;
    r->bank_state[r->active] = ALS_BK_ACTIVE;
    r->bank_state[old] = ALS_BK_DRAINING;
    r->drain_until = p + DRAIN_CYCLES;
    r->drain_min = r->read_last == NEVER ? p + 1 : r->read_last + DRAIN_MIN_CYCLES;
    if (r->drain_min <= p || r->swap_unsure)
        r->drain_min = p + 1;
    if (r->read_last == NEVER || r->read_last + DRAIN_CYCLES < p)
        r->drain_until = p + DRAIN_EMPTY_CYCLES;
    r->swap_pending = 0;
}

/* bank window */
static int bank_access(als_model_t *m, int bank, int offset, int write, uint32_t data, uint32_t *value,
                       uint32_t *mask, int *err)
{
    als_csr_t *r = &m->csr;
    int64_t p = m->cycle;
    int index;

    if (offset < 0xC0 && !(offset & 3)) {
        index = offset >> 2;
        if (write) {
            r->acc[bank][index] = als_sext(data, 10) * 256;
        } else {
            *value = (uint32_t)als_csr_coef(r, bank, index);
            *mask = 0xFFFFFFFFu;
            if (r->bank_state[bank] != ALS_BK_FREE && r->lms_last[bank] != NEVER &&
                r->lms_last[bank] + 25 >= p)
                *mask = 0;
        }
    } else if (offset == 0x100 || offset == 0x104) {
        uint32_t *word = offset == 0x100 ? &r->own[bank] : &r->cross[bank];
        if (write)
            *word = data;
        *value = *word;
        *mask = 0xFFFFFFFFu;
    } else if (offset >= 0x400 && offset < 0x400 + 4 * 368) {
        index = (offset - 0x400) >> 2;
        if (write)
            r->weight[bank][index] = (uint8_t)data;
        *value = (uint32_t)(int32_t)(int8_t)r->weight[bank][index];
        *mask = 0xFFFFFFFFu;
    } else if (offset >= 0xA00 && offset < 0xA00 + 4 * 34) {
        index = (offset - 0xA00) >> 2;
        if (write)
            r->bias[bank][index] = (uint8_t)data;
        *value = (uint32_t)(int32_t)(int8_t)r->bias[bank][index];
        *mask = 0xFFFFFFFFu;
    } else if (offset == 0xB00) {
        if (write)
            r->nn_shift[bank] = data & 0xFFFFu;
        *value = r->nn_shift[bank];
        *mask = 0xFFFFFFFFu;
    } else {
        *err = 1;
        return 0;
    }
    (void)err;
    return 1;
}

/* one access in cycle m->cycle; a write is applied when its outcome can be an error-free one */
void als_csr_access(als_model_t *m, int addr, int write, uint32_t data, uint32_t *value, uint32_t *mask, int *err)
{
    als_csr_t *r = &m->csr;
    int64_t p = m->cycle;
    int word = addr & 0xFFFC;
    int i;

    *value = 0;
    *mask = 0xFFFFFFFFu;
    *err = 0;
    bank_update(r, p);

    if (word >= 0x1000 && word < 0x3000) {
        int bank = (word >> 12) - 1;
        uint32_t v = 0;
        uint32_t k = 0;
        int e = 0;
        if (write) {
            int probe = 0;
            if (bank != r->active)
                r->free_write_cycle = p;
            bank_access(m, bank, word & 0xFFF, 0, 0, &v, &k, &probe);
            if (probe) {
                *err = 1;
                return;
            }
            *err = bank_write_error(r, bank, p);
            if (*err == 1)
                return;
            bank_access(m, bank, word & 0xFFF, 1, data, &v, &k, &e);
            return;
        }
        bank_access(m, bank, word & 0xFFF, 0, 0, &v, &k, &e);
        *err = e;
        *value = e ? 0 : v;
        *mask = e ? 0xFFFFFFFFu : k;
        return;
    }
    if (word >= 0x8000) {
        capture_access(r, p, word, write, value, mask, err);
        return;
    }

    switch (word) {
    case 0x00:
        *value = 0x414C5301u;
        break;
    case 0x04:
        if (write) {
            r->ctrl = data & 3u;
            if ((data & 4u) && !r->swap_pending) {
                r->swap_pending = 1;
                r->swap_from = p + 1;
            }
            /* arming in the cycles around the done point has an outcome the model cannot time */
            if (cap_built(r) && (data & 8u) && r->cap_state == CAP_DONE && !cap_settled(r, p))
                r->cap_uncertain = 1;
            else if (cap_built(r) && (data & 8u) && (r->cap_state == CAP_IDLE || r->cap_state == CAP_DONE)) {
                r->cap_state = CAP_ARMED;
                r->cap_arm = p;
                r->cap_uncertain = 0;
                r->cap_valid = 0;
            }
        }
        *value = r->ctrl;
        break;
    case 0x08: {
        int64_t q = p - 16;
        int fs1 = q < 0 ? 0 : m->fs_of[q & 63][0];
        int fs2 = q < 0 ? 0 : m->fs_of[q & 63][1];
        int uncertain = 0;
        for (i = 0; i < 2; i++)
            if (r->bank_state[i] == ALS_BK_DRAINING && p >= r->drain_min)
                uncertain = 1;
        int cap_open = (r->cap_state == CAP_DONE && !cap_settled(r, p)) || r->cap_uncertain;
        int cap_busy = r->cap_state == CAP_ARMED || r->cap_state == CAP_RUN;
        *value = ((uint32_t)r->active << 2) | ((uint32_t)r->swap_pending << 3) | ((uint32_t)r->bank_state[0] << 4) |
                 ((uint32_t)r->bank_state[1] << 6) | ((uint32_t)fs1 << 10) | ((uint32_t)fs2 << 12) |
                 (cap_busy ? 0x100u : 0u) | (r->cap_state == CAP_DONE ? 0x200u : 0u);
        *mask = ~(0x3u | (uncertain ? 0xF0u : 0u) | (cap_open ? 0x300u : 0u) | (r->swap_unsure ? 0xFCu : 0u));
        break;
    }
    case 0x0C:
        if (write) {
            for (i = 0; i < STK_NUM; i++)
                if (data & (1u << i)) {
                    r->sticky[i].clear = p;
                    r->sticky[i].old_last = r->sticky[i].last;
                    r->sticky[i].first_after = NEVER;
                }
        }
        *mask = ~0x7FFFu;
        for (i = 0; i < STK_NUM; i++)
            sticky_read(r, i, p, value, mask);
        break;
    case 0x10:
        if (write)
            r->latency = data & 0x3FFu;
        *value = r->latency;
        break;
    case 0x14:
        if (write)
            r->frame = data & 0x73FF03FFu;
        *value = r->frame;
        break;
    case 0x18:
    case 0x1C:
        if (write)
            r->sync[(word - 0x18) >> 2] = data;
        *value = r->sync[(word - 0x18) >> 2];
        break;
    case 0x20:
        if (write)
            r->det = data & 0x003F0FFFu;
        *value = r->det;
        break;
    case 0x24:
        if (write)
            r->loop = loop_word(data);
        *value = r->loop;
        break;
    case 0x28:
        if (write)
            r->preeq = data & 0xFFFFFFu;
        *value = r->preeq;
        break;
    case 0x2C:
        if (write)
            r->lms = data & 15u;
        *value = r->lms;
        break;
    case 0x30:
        if (write)
            r->lock = data & 0x3F3F0FFFu;
        *value = r->lock;
        break;
    case 0x34:
        if (write)
            r->gear = gain_field(data & ALS_GEAR_MASK, 0, 31, 0, ALS_TRK_KI2_MAX);
        *value = r->gear;
        break;
    case 0x38:
        if (write)
            r->tone = data & ALS_TONE_MASK;
        *value = r->tone;
        break;
    case 0x3C:
        if (write)
            r->burst = data & ALS_BURST_MASK;
        *value = r->burst;
        break;
    case 0x40:
    case 0x44:
    case 0x48:
    case 0x4C:
    case 0x64: {
        int counter = word == 0x64 ? CNT_BURST : (word - 0x40) >> 2;
        if (write) {
            counter_clear(&r->counter[counter], p);
        } else {
            *mask = ~0xFFFFu;
            counter_read(r, counter, p, value, mask);
        }
        break;
    }
    case 0x50:
    case 0x54:
    case 0x58:
    case 0x5C:
        /* drop and end counters depend on the sink */
        *mask = ~0xFFFFu;
        break;
    case 0x60:
        /* the step-0 position is predicted after reset and once a capture has settled */
        *value = (uint32_t)r->cap_pos;
        if (!cap_built(r) || r->cap_uncertain || (r->cap_state != CAP_IDLE && !cap_settled(r, p)))
            *mask = ~0x3Fu;
        break;
    default:
        *err = 1;
        break;
    }
    if (*err == 1)
        *value = 0;
}

/* a write with any strobe low is refused and has no effect, but a refused write to the other bank
   still holds a pending swap for its cycle */
static int write_strobe_refused(als_model_t *m, int addr, int strobe)
{
    int word = addr & 0xFFFC;

    if ((strobe & 15) == 15)
        return 0;
    if (word >= 0x1000 && word < 0x3000 && (word >> 12) - 1 != m->csr.active)
        m->csr.free_write_cycle = m->cycle;
    return 1;
}

/* the first access cycle of a write to the other bank holds a pending swap as well, because the write's
   error is decided in that cycle */
void als_mdl_apb_write_begin(void *h, int addr)
{
    als_model_t *m = (als_model_t *)h;
    int word = addr & 0xFFFC;

    if (word >= 0x1000 && word < 0x3000 && (word >> 12) - 1 != m->csr.active)
        m->csr.free_write_first = m->cycle;
}

int als_mdl_apb_write_strb(void *h, int addr, unsigned data, int strobe)
{
    als_model_t *m = (als_model_t *)h;
    uint32_t value;
    uint32_t mask;
    int err;

    if (write_strobe_refused(m, addr, strobe))
        return 1;
    als_csr_access(m, addr, 1, data, &value, &mask, &err);
    return err;
}

int als_mdl_apb_write_strb_err(void *h, int addr, int strobe)
{
    if ((strobe & 15) != 15)
        return 1;
    return als_mdl_apb_write_err(h, addr);
}

void als_mdl_capture_enable(void *h, int on)
{
    als_model_t *m = (als_model_t *)h;
    m->csr.cap_enable = on ? 1 : 2;
}

int als_mdl_capture_origin(void *h, int *read_step, int *serial)
{
    als_model_t *m = (als_model_t *)h;
    *read_step = (int)m->csr.cap_read_step;
    *serial = (int)m->csr.cap_serial;
    return m->csr.cap_taken;
}

int als_mdl_capture_on(void *h)
{
    als_model_t *m = (als_model_t *)h;
    return cap_built(&m->csr);
}
