#include <stdlib.h>
#include <string.h>

#include "als_model.h"
#include "als_model_int.h"

#define TAU_ONE ((int64_t)1 << 24)
#define TAU_SLIP2 (TAU_ONE + (TAU_ONE >> 3))
#define TAU_SLIP1 (-(TAU_ONE >> 3))
#define W_MAX ((TAU_ONE >> 2) - 1)
#define I_FRAC 8
#define I_MAX (((int64_t)1 << 23) - 256)
#define TAU_LO (-3 * (TAU_ONE >> 3))
#define TAU_HI (11 * (TAU_ONE >> 3) - 1)

int als_farrow(int xm1, int x0, int xp1, int xp2, int mu)
{
    int64_t d3 = -xm1 + 3 * x0 - 3 * xp1 + xp2;
    int64_t d2 = 3 * xm1 - 6 * x0 + 3 * xp1;
    int64_t d1 = -2 * xm1 - 3 * x0 + 6 * xp1 - xp2;
    int64_t h3 = als_asr(d3 * mu, 6);
    int64_t h2 = als_asr((h3 + d2) * mu, 6);
    int64_t h1 = als_asr((h2 + d1) * mu, 6);

    return (int)als_sat(2 * x0 + als_asr(171 * h1 + 256, 9), 8);
}

/* Phase of the preamble tone in 2^-6 bit, from its quadrature sums. The sums are turned by 45 degrees and folded
   into the quarter turn around zero, which is one bit of timing, and four vectoring steps give the angle. */
static const int tone_step_angle[4] = {19, 10, 5, 3};

int als_tone_angle(int in_phase, int quadrature, int *level)
{
    int64_t u = (int64_t)in_phase + quadrature;
    int64_t v = (int64_t)quadrature - in_phase;
    int64_t x;
    int64_t y;
    int angle = 0;
    int i;

    if ((u < 0 ? -u : u) >= (v < 0 ? -v : v)) {
        x = u < 0 ? -u : u;
        y = u < 0 ? -v : v;
    } else {
        x = v < 0 ? -v : v;
        y = v < 0 ? u : -u;
    }
    *level = (int)x;
    for (i = 0; i < 4; i++) {
        int64_t xs = als_asr(x, i + 1);
        int64_t ys = als_asr(y, i + 1);
        if (y >= 0) {
            x += ys;
            y -= xs;
            angle += tone_step_angle[i];
        } else {
            x -= ys;
            y += xs;
            angle -= tone_step_angle[i];
        }
    }
    return angle;
}

int als_mdl_farrow(int xm1, int x0, int xp1, int xp2, int mu) { return als_farrow(xm1, x0, xp1, xp2, mu & 63); }

/* loop */
void als_loop_start(als_loop_t *l, int64_t c)
{
    memset(l, 0, sizeof(*l));
    l->kick_at = INT64_MIN / 2;
    l->tau = TAU_ONE >> 1;
    l->c0 = c;
    l->in_read = 1;
    als_loop_acq_start(l, c);
}

/* acquisition interval from cycle c on */
void als_loop_acq_start(als_loop_t *l, int64_t c)
{
    l->acq_start[l->acq_starts % ALS_ACQ_STARTS] = c;
    l->acq_hold[l->acq_starts % ALS_ACQ_STARTS] = -1;
    l->acq_starts++;
}

/* an interval restarted within its length runs on from the later start */
static int loop_acq_cycle(const als_loop_t *l, const als_loop_cfg_t *cfg, int64_t c)
{
    int i;

    for (i = l->acq_starts - 1; i >= 0 && i >= l->acq_starts - ALS_ACQ_STARTS; i--) {
        int64_t start = l->acq_start[i % ALS_ACQ_STARTS];
        if (start <= c)
            return c < start + cfg->acq_len;
    }
    return 0;
}

/* slot of the latest start at or before cycle c, or -1 */
static int loop_acq_slot(const als_loop_t *l, int64_t c)
{
    int i;

    for (i = l->acq_starts - 1; i >= 0 && i >= l->acq_starts - ALS_ACQ_STARTS; i--)
        if (l->acq_start[i % ALS_ACQ_STARTS] <= c)
            return i % ALS_ACQ_STARTS;
    return -1;
}

/* start of the interval that holds cycle c */
static int64_t loop_acq_latest(const als_loop_t *l, int64_t c)
{
    int slot = loop_acq_slot(l, c);

    return slot < 0 ? INT64_MIN / 2 : l->acq_start[slot];
}

/* An interval that starts while T2_LOCK is set keeps the frequency when FHOLD is set, so its acquisition errors
   take the proportional gain only and leave I and the gear count alone. The framing may report a start after
   the loop has run its cycle, so the choice is made at the interval's first error from the lock history. */
static int loop_acq_fhold(als_loop_t *l, const als_loop_cfg_t *cfg, int slot)
{
    int64_t start = l->acq_start[slot];

    if (l->acq_hold[slot] < 0)
        l->acq_hold[slot] = cfg->fhold && start > l->c0 && l->lock_hist[(start - 1) & 31];
    return l->acq_hold[slot];
}

/* first tracking cycle after an interval */
static int loop_acq_end(const als_loop_t *l, const als_loop_cfg_t *cfg, int64_t c)
{
    return !loop_acq_cycle(l, cfg, c) && loop_acq_cycle(l, cfg, c - 1);
}

/* phase kick from the tone block of the interval started in cycle start, added to the word of every kick cycle */
void als_loop_kick(als_loop_t *l, int64_t start, int64_t c_kick, int64_t amount)
{
    l->kick = amount;
    l->kick_at = c_kick;
    l->kick_start = start;
}

/* The errors of intake cycles s to b + 14 are held, each by the latest start at or before its own cycle, so a
   restart holds exactly the errors of its own block and kick. */
static int loop_tone_hold(const als_loop_t *l, const als_loop_cfg_t *cfg, int64_t c)
{
    int64_t start = loop_acq_latest(l, c);

    if (!cfg->tone_en || !als_tone_used(cfg) || !loop_acq_cycle(l, cfg, c))
        return 0;
    return c < start + cfg->tone_len + ALS_TONE_DLY + ALS_KICK_CYCLES - 1;
}

int als_tone_used(const als_loop_cfg_t *cfg)
{
    return cfg->tone_len > 0 && cfg->tone_len + ALS_TONE_DLY + ALS_KICK_CYCLES - 1 <= cfg->acq_len;
}

void als_loop_post(als_loop_t *l, const als_loop_cfg_t *cfg, int64_t c_apply, int err, int acq)
{
    int slot = (int)(c_apply & 31);

    (void)cfg;
    if (acq) {
        l->err_acq[slot] = err;
        l->err_acq_vld[slot] = 1;
    } else {
        l->err_trk[slot] = err;
        l->err_trk_vld[slot] = 1;
    }
}

void als_loop_cycle(als_loop_t *l, const als_loop_cfg_t *cfg, int64_t c, als_loop_slots_t *slots)
{
    int slot = (int)(c & 31);
    int acq_vld = l->err_acq_vld[slot] && loop_acq_cycle(l, cfg, c - ALS_LOOP_DLY_ACQ);
    int trk_vld = l->err_trk_vld[slot] && !loop_acq_cycle(l, cfg, c - ALS_LOOP_DLY_TRK) && !acq_vld;
    int held = acq_vld && loop_tone_hold(l, cfg, c - ALS_LOOP_DLY_ACQ);
    int64_t ea = acq_vld && !held ? l->err_acq[slot] : 0;
    int64_t et = trk_vld ? l->err_trk[slot] : 0;
    int fhold;
    int64_t p;
    int64_t w;
    int kt;
    int lane;
    int trigger;
    int over;
    int in_hold;
    int cut;
    int64_t x;

    fhold = acq_vld && loop_acq_fhold(l, cfg, loop_acq_slot(l, c - ALS_LOOP_DLY_ACQ));
    l->err_acq_vld[slot] = 0;
    l->err_trk_vld[slot] = 0;

    /* cycles e + 10 to e + 15 after an interval apply no tracking error, which matters for ACQ_LEN below 6 */
    for (x = c - 15; x <= c - 10; x++)
        if (loop_acq_end(l, cfg, x)) {
            trk_vld = 0;
            et = 0;
        }

    /* Burst hold. A trigger in cycle m holds m to m + LEN. A hold is an unbroken run of held cycles, so a
       trigger in the cycle after a hold's last one extends that hold. A hold from s is cut in s + 4 MAX - 1,
       or in s for MAX 0, and only the cut bars triggers until a tracking error leaves the sum at or below the
       threshold. */
    if (trk_vld)
        l->burst_sum += (et < 0 ? -et : et) - (l->burst_sum >> ALS_BURST_DECAY);
    over = trk_vld && l->burst_sum > ((int64_t)cfg->burst_thr << ALS_BURST_DECAY);
    trigger = cfg->burst_en && over && !l->burst_barred;
    in_hold = trigger || (l->burst_prev && c <= l->burst_last);
    l->trk_seen = trk_vld;
    l->trk_err = (int)et;
    l->burst_start = trigger && !l->burst_prev;
    l->burst_held = trk_vld && in_hold;
    if (l->burst_start)
        l->burst_from = c;
    if (trigger)
        l->burst_last = c + cfg->burst_len;
    cut = in_hold && c >= l->burst_from + (cfg->burst_max > 0 ? 4 * cfg->burst_max - 1 : 0);
    l->burst_prev = in_hold && !cut;
    if (cut)
        l->burst_barred = 1;
    else if (trk_vld && !over)
        l->burst_barred = 0;
    if (l->burst_held) {
        trk_vld = 0;
        et = 0;
    }

    /* gains, the integrator in 2^-32 bit per bit */
    p = ea * ((int64_t)1 << cfg->acq_kp) + et * ((int64_t)1 << cfg->trk_kp);
    w = als_asr(l->integ, I_FRAC) + p;

    /* only a start up to b + 4 cancels the kick, because a later one is known after its words are formed */
    if (c >= l->kick_at && c < l->kick_at + ALS_KICK_CYCLES &&
        loop_acq_latest(l, l->kick_at - ALS_TONE_DLY + 4) == l->kick_start)
        w += l->kick;
    w = w > W_MAX ? W_MAX : (w < -W_MAX ? -W_MAX : w);
    l->word = w;

    /* every acquisition error of an interval without the frequency hold, held by the tone or not, restarts the
       fast gear */
    if (acq_vld && !fhold)
        l->gear_count = 0;
    kt = l->gear_count < cfg->gear_len ? cfg->trk_ki + I_FRAC : cfg->trk_ki2;
    l->integ += (fhold ? 0 : ea * ((int64_t)1 << (cfg->acq_ki + I_FRAC))) + et * ((int64_t)1 << kt);
    l->integ = l->integ > I_MAX ? I_MAX : (l->integ < -I_MAX ? -I_MAX : l->integ);
    if (trk_vld && l->gear_count < cfg->gear_len)
        l->gear_count++;

    /* lock count, where a held error counts as one outside LOCK_THR */
    if (trk_vld || l->burst_held) {
        if (trk_vld && et <= cfg->lock_thr && et >= -cfg->lock_thr)
            l->lock_count = l->lock_count < ALS_LOCK_MAX ? l->lock_count + 1 : ALS_LOCK_MAX;
        else
            l->lock_count = l->lock_count > cfg->lock_down ? l->lock_count - cfg->lock_down : 0;
        if (l->lock_count >= cfg->lock_on)
            l->lock = 1;
        else if (l->lock_count <= cfg->lock_off)
            l->lock = 0;
    }
    l->lock_hist[c & 31] = l->lock;

    /* track-1 bits of the cycle, lane 0 first */
    memset(slots, 0, sizeof(*slots));
    for (lane = 0; lane < 2; lane++) {
        int64_t k = 2 * (c - l->c0) + lane;
        int64_t bin;

        /* no slip within the guard after a slip, so tau is clamped there instead of wrapping */
        if (l->guard > 0) {
            slots->tau_bit[lane] = l->tau;
            slots->pos[slots->n++] = k * TAU_ONE - l->tau;
            bin = als_asr(l->tau, 20);
            slots->bin[lane] = (int)(bin < 0 ? 0 : (bin > 15 ? 15 : bin));
            l->tau += w;
            l->tau = l->tau > TAU_HI ? TAU_HI : (l->tau < TAU_LO ? TAU_LO : l->tau);
            l->guard--;
            continue;
        }

        if (l->tau >= TAU_SLIP2) {
            slots->pos[slots->n++] = k * TAU_ONE - l->tau;
            l->tau = l->tau - TAU_ONE + w;
            slots->kind[lane] = 1;
            l->guard = ALS_SLIP_GAP - 1;
        }
        slots->tau_bit[lane] = l->tau;
        if (l->tau < TAU_SLIP1) {
            slots->kind[lane] = 2;
            slots->bin[lane] = 0;
            l->tau += TAU_ONE;
            l->guard = ALS_SLIP_GAP - 1;
        } else {
            slots->pos[slots->n++] = k * TAU_ONE - l->tau;
            bin = als_asr(l->tau, 20);
            slots->bin[lane] = (int)(bin < 0 ? 0 : (bin > 15 ? 15 : bin));
            l->tau += w;
        }
    }
}

/* interpolator */
void als_itr_reset(als_itr_t *it)
{
    als_loop_cfg_t cfg = it->cfg;

    memset(it, 0, sizeof(*it));
    it->cfg = cfg;
}

int als_itr_x(const als_itr_t *it, int reader, int64_t c0, int64_t index)
{
    if (index < 0)
        return 0;
    return it->x[reader][(2 * c0 + index) & (ALS_XHIST - 1)];
}

int als_itr_r(const als_itr_t *it, int reader, int64_t j0, int64_t j)
{
    if (j < j0)
        return 0;
    return it->r[reader][j & (ALS_RHIST - 1)];
}

void als_itr_intake(als_itr_t *it, int64_t c, int rd, const int *x1, const int *x2)
{
    int lane;
    int tail_start = 0;
    int tail_held = 0;

    it->loop.burst_start = 0;
    it->loop.burst_held = 0;
    if (!rd && it->in_read) {
        it->in_read = 0;
        it->loop.in_read = 0;
        it->tail = 2;
    }

    /* The burst hold decides on a tracking error two cycles before the cycle that applies it, while the read
       gate is still high, so the errors due in the two cycles after a read still update B, can be held and
       can start a hold. Only the hold's own state is taken from them. */
    if (it->tail > 0) {
        als_loop_t tail = it->loop;
        als_loop_slots_t slots;

        it->tail--;
        als_loop_cycle(&tail, &it->cfg, c, &slots);
        tail_start = tail.burst_start;
        tail_held = tail.burst_held;
        it->loop.burst_sum = tail.burst_sum;
        it->loop.burst_from = tail.burst_from;
        it->loop.burst_last = tail.burst_last;
        it->loop.burst_prev = tail.burst_prev;
        it->loop.burst_barred = tail.burst_barred;
    }

    if (rd && !it->in_read) {
        it->in_read = 1;
        it->c0 = c;
        it->j0 = it->jnext;
        it->tone_start = INT64_MIN / 2;
        als_loop_start(&it->loop, c);
    }
    for (lane = 0; lane < 2; lane++) {
        it->x[0][(2 * c + lane) & (ALS_XHIST - 1)] = rd ? x1[lane] : 0;
        it->x[1][(2 * c + lane) & (ALS_XHIST - 1)] = rd ? x2[lane] : 0;
    }
    it->slot_read[c & 63] = rd;
    it->slot_c0[c & 63] = it->c0;
    if (rd)
        als_loop_cycle(&it->loop, &it->cfg, c, &it->slots[c & 63]);
    it->loop.burst_start |= tail_start;
    it->loop.burst_held |= tail_held;
}

/* Tone sums over the samples of the first TONE_LEN cycles of an acquisition interval. A preamble of 1100 is a
   tone at a quarter of the bit rate, so its quadratures are signed sums of the samples by track-2 index modulo 4.
   The track-1 preamble is a tone of the same frequency, so its crosstalk is taken out with reader 1 first. */
static void itr_tone(als_itr_t *it, int64_t c)
{
    const als_loop_cfg_t *cfg = &it->cfg;
    als_loop_t *l = &it->loop;
    int64_t start = loop_acq_latest(l, c);
    int64_t last = start + cfg->tone_len - 1;
    int64_t kick_at = last + ALS_TONE_DLY;
    int64_t j;
    int sum[2] = {0, 0};
    int estimate;
    int level;

    if (!als_tone_used(cfg) || c < last || start == it->tone_start || start < it->c0)
        return;
    it->tone_start = start;
    if (c >= kick_at)
        return;
    for (j = it->slot_j[start & 63]; j < it->slot_j[last & 63] + it->slots[last & 63].n; j++) {
        int sample = 16 * als_itr_r(it, 1, it->j0, j) - cfg->tone_cross * als_itr_r(it, 0, it->j0, j);
        int64_t index = j - it->j0;
        sum[index & 1] += (index & 2) ? -sample : sample;
    }
    estimate = als_tone_angle(sum[0], sum[1], &level);
    it->tone_estimate = estimate;
    it->tone_level = level;
    it->tone_at = last;

    /* amplitude gate and threshold */
    if (level < ALS_TONE_LEVEL || (estimate < cfg->tone_thr && estimate > -cfg->tone_thr))
        return;
    als_loop_kick(l, start, kick_at, (int64_t)(-estimate) * ((int64_t)1 << 16));
}

/* reader 2 for the acquisition error, optionally less the track-1 crosstalk seen through reader 1 */
static int itr_acq_sample(const als_itr_t *it, int64_t j)
{
    int r2 = als_itr_r(it, 1, it->j0, j);

    if (!it->cfg.acq_cancel)
        return r2;
    return (int)als_sat(als_asr(16 * (int64_t)r2 - (int64_t)it->cfg.tone_cross * als_itr_r(it, 0, it->j0, j) + 8, 4), 8);
}

/* samples of cycle c, once the samples of cycle c + 1 are in */
void als_itr_finish(als_itr_t *it, int64_t c, als_itr_out_t *out)
{
    const als_loop_slots_t *sl = &it->slots[c & 63];
    int64_t c0 = it->slot_c0[c & 63];
    int64_t ted = 0;
    int i;
    int reader;

    memset(out, 0, sizeof(*out));
    if (c < 0 || !it->slot_read[c & 63])
        return;
    out->n = sl->n;
    it->slot_j[c & 63] = it->jnext;
    for (i = 0; i < 2; i++) {
        out->kind[i] = sl->kind[i];
        out->bin[i] = sl->bin[i];
    }
    for (i = 0; i < sl->n; i++) {
        int64_t p = sl->pos[i];
        int64_t m = als_asr(p, 24);
        int mu = (int)((p & (TAU_ONE - 1)) >> 18);
        int64_t j = it->jnext++;
        int z;
        int d;
        int zp;
        int dp;

        for (reader = 0; reader < 2; reader++) {
            int v = als_farrow(als_itr_x(it, reader, c0, m - 1), als_itr_x(it, reader, c0, m),
                               als_itr_x(it, reader, c0, m + 1), als_itr_x(it, reader, c0, m + 2), mu);
            it->r[reader][j & (ALS_RHIST - 1)] = v;
        }
        out->j[i] = j;
        out->r1[i] = it->r[0][j & (ALS_RHIST - 1)];
        out->r2[i] = it->r[1][j & (ALS_RHIST - 1)];

        /* acquisition error on the pre-equalized reader 2 */
        z = (int)als_sat(als_asr((int64_t)it->cfg.preeq[0] * itr_acq_sample(it, j) +
                                     (int64_t)it->cfg.preeq[1] * itr_acq_sample(it, j - 1) +
                                     (int64_t)it->cfg.preeq[2] * itr_acq_sample(it, j - 2) + 64,
                                 7),
                         8);
        d = z >= 0 ? 1 : -1;
        it->z_acq[j & (ALS_RHIST - 1)] = z;
        it->d_acq[j & (ALS_RHIST - 1)] = d;
        zp = j - 1 < it->j0 ? 0 : it->z_acq[(j - 1) & (ALS_RHIST - 1)];
        dp = j - 1 < it->j0 ? -1 : it->d_acq[(j - 1) & (ALS_RHIST - 1)];
        ted += (int64_t)zp * d - (int64_t)z * dp;
    }
    out->ted_acq = (int)als_sat(ted, 11);
    if (it->cfg.tone_en && it->in_read && it->c0 == c0)
        itr_tone(it, c);
    if (it->in_read && it->c0 == c0)
        als_loop_post(&it->loop, &it->cfg, c + ALS_LOOP_DLY_ACQ, out->ted_acq, 1);
}

/* unit entry points */
typedef struct {
    als_itr_t it;
    int64_t cycle;
    int ted_acq;
    int holds;
} itr_unit_t;

static void loop_cfg_default(als_loop_cfg_t *cfg)
{
    cfg->acq_kp = 13;
    cfg->acq_ki = 4;
    cfg->trk_kp = 9;
    cfg->trk_ki = 2;
    cfg->trk_ki2 = (int)(ALS_GEAR_RESET & 31u);
    cfg->gear_len = (int)((ALS_GEAR_RESET >> 16) & 1023u);
    cfg->fhold = (int)((ALS_GEAR_RESET >> 28) & 1u);
    cfg->acq_len = 75;
    cfg->preeq[0] = 0;
    cfg->preeq[1] = 64;
    cfg->preeq[2] = 0;
    cfg->lock_thr = 48;
    cfg->lock_down = 3;
    cfg->lock_on = 40;
    cfg->lock_off = 12;
    cfg->tone_en = (int)(ALS_TONE_RESET & 1u);
    cfg->tone_thr = (int)((ALS_TONE_RESET >> 8) & 63u);
    cfg->tone_len = (int)((ALS_TONE_RESET >> 16) & 31u);
    cfg->tone_cross = (int)((ALS_TONE_RESET >> 24) & 15u);
    cfg->acq_cancel = (int)((ALS_TONE_RESET >> 2) & 1u);
    cfg->burst_en = (int)(ALS_BURST_RESET & 1u);
    cfg->burst_thr = (int)((ALS_BURST_RESET >> ALS_BURST_THR_LSB) & 1023u);
    cfg->burst_len = (int)((ALS_BURST_RESET >> ALS_BURST_LEN_LSB) & 255u);
    cfg->burst_max = (int)((ALS_BURST_RESET >> ALS_BURST_MAX_LSB) & 255u);
}

void *als_mdl_itr_create(void)
{
    itr_unit_t *u = (itr_unit_t *)calloc(1, sizeof(itr_unit_t));
    loop_cfg_default(&u->it.cfg);
    return u;
}

void als_mdl_itr_free(void *h) { free(h); }

void als_mdl_itr_config(void *h, int acq_kp, int acq_ki, int trk_kp, int trk_ki, int acq_len, unsigned preeq,
                        unsigned lock)
{
    itr_unit_t *u = (itr_unit_t *)h;

    u->it.cfg.acq_kp = acq_kp & 15;
    u->it.cfg.acq_ki = acq_ki & 15;
    u->it.cfg.trk_kp = trk_kp & 15;
    u->it.cfg.trk_ki = trk_ki & 15;
    u->it.cfg.acq_len = acq_len & 1023;
    u->it.cfg.preeq[0] = als_sext(preeq, 8);
    u->it.cfg.preeq[1] = als_sext(preeq >> 8, 8);
    u->it.cfg.preeq[2] = als_sext(preeq >> 16, 8);
    u->it.cfg.lock_thr = (int)(lock & 255u);
    u->it.cfg.lock_down = (int)((lock >> 8) & 15u);
    u->it.cfg.lock_on = (int)((lock >> 16) & 63u);
    u->it.cfg.lock_off = (int)((lock >> 24) & 63u);
}

void als_mdl_itr_gear(void *h, unsigned gear)
{
    itr_unit_t *u = (itr_unit_t *)h;

    u->it.cfg.trk_ki2 = (int)(gear & 31u);
    u->it.cfg.gear_len = (int)((gear >> 16) & 1023u);
    u->it.cfg.fhold = (int)((gear >> 28) & 1u);
}

void als_mdl_itr_tone(void *h, unsigned tone)
{
    itr_unit_t *u = (itr_unit_t *)h;

    u->it.cfg.tone_en = (int)(tone & 1u);
    u->it.cfg.acq_cancel = (int)((tone >> 2) & 1u);
    u->it.cfg.tone_thr = (int)((tone >> 8) & 63u);
    u->it.cfg.tone_len = (int)((tone >> 16) & 31u);
    u->it.cfg.tone_cross = (int)((tone >> 24) & 15u);
}

void als_mdl_itr_burst(void *h, unsigned burst)
{
    itr_unit_t *u = (itr_unit_t *)h;

    u->it.cfg.burst_en = (int)(burst & 1u);
    u->it.cfg.burst_thr = (int)((burst >> ALS_BURST_THR_LSB) & 1023u);
    u->it.cfg.burst_len = (int)((burst >> ALS_BURST_LEN_LSB) & 255u);
    u->it.cfg.burst_max = (int)((burst >> ALS_BURST_MAX_LSB) & 255u);
}

void als_mdl_itr_cycle(void *h, int rd, int x1_0, int x1_1, int x2_0, int x2_1, int ted_trk, int ted_trk_vld,
                       int *kind, int *bin, int *n, int *r1, int *r2, int *lock)
{
    itr_unit_t *u = (itr_unit_t *)h;
    int64_t c = u->cycle++;
    int x1[2];
    int x2[2];
    als_itr_out_t o;
    int i;

    x1[0] = als_sext((uint32_t)x1_0, 7);
    x1[1] = als_sext((uint32_t)x1_1, 7);
    x2[0] = als_sext((uint32_t)x2_0, 7);
    x2[1] = als_sext((uint32_t)x2_1, 7);
    als_itr_intake(&u->it, c, rd != 0, x1, x2);
    if (u->it.loop.burst_start)
        u->holds++;
    als_itr_finish(&u->it, c - 1, &o);
    if (o.n)
        u->ted_acq = o.ted_acq;
    if (ted_trk_vld && rd && u->it.in_read)
        als_loop_post(&u->it.loop, &u->it.cfg, c + ALS_LOOP_DLY_TRK, als_sext((uint32_t)ted_trk, 11), 0);

    *kind = o.kind[0] | (o.kind[1] << 2);
    *bin = o.bin[0] | (o.bin[1] << 4);
    *n = o.n;
    for (i = 0; i < 3; i++) {
        r1[i] = i < o.n ? o.r1[i] : 0;
        r2[i] = i < o.n ? o.r2[i] : 0;
    }
    *lock = u->it.loop.lock;
}

/* the track-2 framing entered preamble on a sample of intake cycle c, the last one passed in */
void als_mdl_itr_pre2(void *h)
{
    itr_unit_t *u = (itr_unit_t *)h;

    if (u->it.in_read)
        als_loop_acq_start(&u->it.loop, u->cycle - 1 + ALS_LOOP_ACQ_START);
}

int als_mdl_itr_tau(void *h) { return (int)((itr_unit_t *)h)->it.loop.tau; }

int als_mdl_itr_word(void *h) { return (int)((itr_unit_t *)h)->it.loop.word; }

int als_mdl_itr_ted_acq(void *h) { return ((itr_unit_t *)h)->ted_acq; }

int als_mdl_itr_holds(void *h) { return ((itr_unit_t *)h)->holds; }

int als_mdl_itr_held(void *h)
{
    itr_unit_t *u = (itr_unit_t *)h;

    return u->it.loop.burst_held;
}
