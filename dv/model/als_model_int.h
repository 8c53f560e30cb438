#ifndef ALS_MODEL_INT_H
#define ALS_MODEL_INT_H

#include <stdint.h>

/* fixed sizes, matching the shared localparams */
#define ALS_TAPS 12
#define ALS_FIR_NUM 4
#define ALS_COEF_NUM 48
#define ALS_STATES 16
#define ALS_WIN 64
#define ALS_WARM 32
#define ALS_SECTOR_BITS 36864
#define ALS_FRONT_LAT 12
#define ALS_LOOP_DLY_ACQ 10
#define ALS_LOOP_DLY_TRK 16
#define ALS_LMS_DLY 16
#define ALS_LMS_PERIOD 4
#define ALS_SPREAD_BOUND 1533

#define ALS_ST_NORMAL 0
#define ALS_ST_SLIP2 1
#define ALS_ST_SLIP1 2
#define ALS_ST_PAD 3

#define ALS_FS_IDLE 0
#define ALS_FS_PRE 1
#define ALS_FS_SYNC 2
#define ALS_FS_DATA 3

#define ALS_BK_FREE 0
#define ALS_BK_ACTIVE 1
#define ALS_BK_DRAINING 2

/* step record fields */
#define SR_BANK 6
#define SR_SOR 7
#define SR_EOR 8
#define SR_DAT1 9
#define SR_FIRST1 10
#define SR_LAST1 11
#define SR_DAT2 12
#define SR_FIRST2 13
#define SR_LAST2 14
#define SR_KB1 15
#define SR_KV1 16
#define SR_KB2 17
#define SR_KV2 18
#define SR_STAMP 19

/* early decisions of the step's own bits, record bits 47 and 48, held in bits 15 and 16 of the high word */
#define SR_HI_ED1 15
#define SR_HI_ED2 16
#define SR_HI_MASK 0x1FFFFu

/* kinds of read end: closing step alone, after a tail slip2 step, after bit N - 6 formed as a slip1
   step, and reads that an overrun ends */
#define ALS_END_CLOSING 0
#define ALS_END_TAIL 1
#define ALS_END_FORMED 2
#define ALS_END_OVERRUN 3

/* warm-up penalty, DET[21:16] */
#define ALS_DET_WARM_PEN_LSB 16
#define ALS_DET_WARM_PEN_MASK 63

/* sticky bits */
#define STK_SAT1 0
#define STK_SAT2 1
#define STK_GAP 2
#define STK_MISS1 3
#define STK_MISS2 4
#define STK_TRUNC1 5
#define STK_TRUNC2 6
#define STK_LATE1 7
#define STK_LATE2 8
#define STK_OVERRUN 9
#define STK_OVFL1 10
#define STK_OVFL2 11
#define STK_UNDER1 12
#define STK_UNDER2 13
#define STK_LOCKLOSS 14
#define STK_NUM 15

static inline int64_t als_asr(int64_t x, int n) { return x >= 0 ? x >> n : -((-x - 1) >> n) - 1; }

static inline int64_t als_sat(int64_t x, int bits)
{
    int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
    int64_t lo = -hi - 1;
    return x > hi ? hi : (x < lo ? lo : x);
}

static inline int als_sext(uint32_t x, int bits)
{
    uint32_t m = (uint32_t)1 << (bits - 1);
    x &= (m << 1) - 1;
    return (int)((x ^ m) - m);
}

static inline int als_amp(int bit) { return bit ? 1 : -1; }

/* growable queue of fixed-size items */
typedef struct {
    unsigned char *data;
    long head;
    long count;
    long cap;
    int size;
} als_queue_t;

void als_queue_init(als_queue_t *q, int size);
void als_queue_free(als_queue_t *q);
void als_queue_clear(als_queue_t *q);
void als_queue_push(als_queue_t *q, const void *item);
int als_queue_pop(als_queue_t *q, void *item);
void *als_queue_at(als_queue_t *q, long index);

/* detector */
typedef struct {
    uint32_t lo;
    uint32_t hi;
    uint32_t own;
    uint32_t cross;
    int64_t cycle;
    int64_t arrive;
    int early_state;
} als_step_t;

typedef struct {
    uint32_t lo;
    uint32_t hi;
    uint32_t own;
    uint32_t cross;
    int llr1;
    int llr2;
    int64_t cycle;
    int64_t exit;
} als_det_out_t;

/* window schedule of one pass, kept across reads */
typedef struct {
    int engine;
    int prev_engine;
    int prev_last;
    int64_t acq_free[2];
    int64_t fu_free[2];
    int64_t bu_free[2];
    int64_t bu_prev;
    int64_t exit_next;
} als_sched_t;

typedef struct {
    als_step_t *steps;
    long count;
    long cap;
    long next_window;
    int closed;
    int bm_shift;
    int warm_pen;
    int early_state;
    int spread_max;
    long spread_errors;
    long llr_errors;
    als_sched_t sched;
    als_queue_t out;
} als_det_t;

void als_det_init(als_det_t *d);
void als_det_sched_reset(als_det_t *d);
void als_det_free(als_det_t *d);
void als_det_clear(als_det_t *d);
void als_det_push(als_det_t *d, const als_step_t *step);
void als_det_process(als_det_t *d);
void als_det_close(als_det_t *d);
int als_det_branch_metric(const als_step_t *step, int bm_shift, int state, int bit_a, int bit_b);
void als_det_expected_x32(uint32_t own, uint32_t cross, int type, int bin, int state, int bit_a, int bit_b,
                          int *x1, int *x2);
int als_det_expected(uint32_t own, uint32_t cross, int type, int bin, int state, int bit_a, int bit_b, int *e1,
                     int *e2);

/* timing loop */
#define ALS_ACQ_STARTS 32
#define ALS_LOOP_ACQ_START 6
#define ALS_LOCK_MAX 63
#define ALS_SLIP_GAP 64
#define ALS_LOOP_RESET 0x004B294Du

/* stable range of each loop gain field, every LOOP and GEAR write clamped into it */
#define ALS_ACQ_KP_MIN 12
#define ALS_ACQ_KP_MAX 13
#define ALS_ACQ_KI_MAX 5
#define ALS_TRK_KP_MIN 9
#define ALS_TRK_KP_MAX 10
#define ALS_TRK_KI_MIN 1
#define ALS_TRK_KI_MAX 3
#define ALS_TRK_KI2_MAX 10
#define ALS_GEAR_RESET 0x13FF0005u
#define ALS_GEAR_MASK 0x13FF001Fu
#define ALS_TONE_RESET 0x04100805u
#define ALS_TONE_MASK 0x0F1F3F05u
#define ALS_BURST_RESET 0x40100381u
#define ALS_BURST_MASK 0xFFFF3FF1u
#define ALS_BURST_THR_LSB 4
#define ALS_BURST_LEN_LSB 16
#define ALS_BURST_MAX_LSB 24
#define ALS_BURST_DECAY 4
#define ALS_TONE_LEVEL 2048
#define ALS_TONE_DLY 13
#define ALS_KICK_CYCLES 2

typedef struct {
    int acq_kp;
    int acq_ki;
    int trk_kp;
    int trk_ki;
    int trk_ki2;
    int gear_len;
    int fhold;
    int acq_len;
    int preeq[3];
    int lock_thr;
    int lock_down;
    int lock_on;
    int lock_off;
    int tone_en;
    int tone_thr;
    int tone_len;
    int tone_cross;
    int acq_cancel;
    int burst_en;
    int burst_thr;
    int burst_len;
    int burst_max;
} als_loop_cfg_t;

typedef struct {
    int kind[2];
    int bin[2];
    int n;
    int64_t pos[3];
    int64_t tau_bit[2];
} als_loop_slots_t;

typedef struct {
    int64_t tau;
    int64_t integ;
    int64_t word;
    int64_t c0;
    int in_read;
    int guard;
    int gear_count;
    int lock;
    int lock_count;
    int lock_hist[32];
    int64_t acq_start[ALS_ACQ_STARTS];
    int acq_hold[ALS_ACQ_STARTS];
    int acq_starts;
    int err_acq[32];
    int err_acq_vld[32];
    int err_trk[32];
    int err_trk_vld[32];
    int64_t kick;
    int64_t kick_at;
    int64_t kick_start;
    int64_t burst_sum;
    int64_t burst_from;
    int64_t burst_last;
    int burst_prev;
    int burst_barred;
    int trk_seen;
    int trk_err;
    int burst_held;
    int burst_start;
} als_loop_t;

void als_loop_start(als_loop_t *l, int64_t c);
void als_loop_acq_start(als_loop_t *l, int64_t c);
void als_loop_post(als_loop_t *l, const als_loop_cfg_t *cfg, int64_t c_apply, int err, int acq);
void als_loop_kick(als_loop_t *l, int64_t start, int64_t c_kick, int64_t amount);
int als_tone_used(const als_loop_cfg_t *cfg);
int als_tone_angle(int in_phase, int quadrature, int *level);
void als_loop_cycle(als_loop_t *l, const als_loop_cfg_t *cfg, int64_t c, als_loop_slots_t *slots);
int als_farrow(int xm1, int x0, int xp1, int xp2, int mu);

/* interpolator with its sample histories; sample and track-2 indices are absolute */
#define ALS_XHIST 256
#define ALS_RHIST 256

typedef struct {
    int n;
    int kind[2];
    int bin[2];
    int64_t j[3];
    int r1[3];
    int r2[3];
    int ted_acq;
} als_itr_out_t;

typedef struct {
    als_loop_cfg_t cfg;
    als_loop_t loop;
    int in_read;
    int tail;
    int64_t c0;
    int64_t j0;
    int64_t jnext;
    int x[2][ALS_XHIST];
    als_loop_slots_t slots[64];
    int slot_read[64];
    int64_t slot_c0[64];
    int64_t slot_j[64];
    int r[2][ALS_RHIST];
    int z_acq[ALS_RHIST];
    int d_acq[ALS_RHIST];
    int64_t tone_start;
    int tone_estimate;
    int tone_level;
    int64_t tone_at;
} als_itr_t;

void als_itr_reset(als_itr_t *it);
void als_itr_intake(als_itr_t *it, int64_t c, int rd, const int *x1, const int *x2);
void als_itr_finish(als_itr_t *it, int64_t c, als_itr_out_t *out);
int als_itr_x(const als_itr_t *it, int reader, int64_t c0, int64_t index);
int als_itr_r(const als_itr_t *it, int reader, int64_t j0, int64_t j);

/* registers and banks */
typedef struct {
    int64_t clear;
    int64_t last;
    int64_t old_last;
    int64_t first_after;
} als_sticky_t;

typedef struct {
    int64_t clear;
    int64_t *events;
    long count;
    long cap;
} als_counter_t;

#define CNT_SAT1 0
#define CNT_SAT2 1
#define CNT_MISS1 2
#define CNT_MISS2 3
#define CNT_BURST 4
#define CNT_NUM 5

typedef struct {
    uint32_t ctrl;
    int swap_pending;
    int64_t swap_from;
    uint32_t latency;
    uint32_t frame;
    uint32_t sync[2];
    uint32_t det;
    uint32_t loop;
    uint32_t gear;
    uint32_t tone;
    uint32_t burst;
    uint32_t preeq;
    uint32_t lms;
    uint32_t lock;
    int32_t acc[2][ALS_COEF_NUM];
    uint32_t own[2];
    uint32_t cross[2];
    uint8_t weight[2][368];
    uint8_t bias[2][34];
    uint32_t nn_shift[2];
    int active;
    int bank_state[2];
    int64_t drain_until;
    int64_t drain_min;
    int64_t read_last;
    int swap_unsure;
    int64_t free_write_cycle;
    int64_t free_write_first;
    int64_t lms_last[2];
    als_sticky_t sticky[STK_NUM];
    als_counter_t counter[CNT_NUM];
    int cap_enable;
    int cap_state;
    int cap_uncertain;
    int cap_valid;
    int64_t cap_arm;
    int64_t cap_start;
    int64_t cap_end;
    int cap_count;
    uint64_t cap_mem[4096];
    int cap_pos;
    int cap_taken;
    long cap_read_step;
    long cap_serial;
    long step_serial;
} als_csr_t;

#define CAP_IDLE 0
#define CAP_ARMED 1
#define CAP_RUN 2
#define CAP_DONE 3

/* one intake cycle after the FIRs */
typedef struct {
    int read;
    int first;
    int last;
    int64_t c0;
    int64_t j0;
    int bank;
    int kind[2];
    int bin[2];
    int n;
    int64_t j[3];
    int y1[2];
    int dec1[2];
    int y2[3];
    int dec2[3];
} als_front_t;

typedef struct {
    int64_t effect;
    int bank;
    int32_t delta[ALS_COEF_NUM];
} als_lms_update_t;

/* known-data fifo of one track, one bit per entry */
typedef struct {
    unsigned char bit;
    unsigned char first;
} als_kd_bit_t;

typedef struct {
    int state;
    int pre_count;
    uint32_t shift;
    int win_count;
    int data_count;
    int d1;
    int d2;
    als_queue_t kd;
    int kd_active;
    int discard;
    int drop_first;
    int hist_bit[3];
    int hist_kb[3];
    int hist_kv[3];
    int pre_entry;
    int missed;
    /* framing events of the back-stage cycle under way, and counts of the read cycles that held them */
    int decisions;
    int cycle_first;
    int cycle_misses;
    int cycle_mark_after_miss;
    int cycle_drops;
    int cycle_drop_start;
    long frame_cycles[4];
    int frame_first[4];
} als_track_t;

/* step pairing: loop decisions per track-1 bit, track-2 samples in emission order, and the one step
   that can wait a cycle for its sample */
#define ALS_PAIR_DELAY 5
#define ALS_PAIR_QUEUE 16

typedef struct {
    int y2;
    int flags;
    int kb;
    int kv;
    int early;
} als_pair_sample_t;

typedef struct {
    int64_t c;
    int64_t k;
    int bank;
    int kind;
    int bin;
    int y1;
    int flags1;
    int kb1;
    int kv1;
    int early1;
} als_pair_step_t;

typedef struct {
    int kind[64];
    int bin[64];
    als_pair_sample_t queue[ALS_PAIR_QUEUE];
    int head;
    int count;
    als_pair_step_t waiting[2];
    int waiting_count;
    int lock_pending;
    int64_t lock_sync;
} als_pairing_t;

typedef struct {
    int pending;
    int llr0;
    int64_t cycle0;
    int64_t last_depart;
} als_packer_t;

typedef struct {
    int tdata;
    int tkeep;
    int tlast;
    int64_t due;
    int64_t depart;
    int64_t stamp[2];
} als_beat_t;

typedef struct {
    int te;
    int64_t cycle;
} als_te_t;

typedef struct {
    int64_t cycle;
    als_csr_t csr;
    als_itr_t itr;
    int bank_of[64];
    int gate_of[64];
    int lock_of[64];
    int fs_of[64][2];

    /* front stage */
    int64_t front_next;
    als_front_t front[64];
    int y1_prev;
    int dec1_prev;
    int shape1_prev;
    int y2_prev;
    int dec2_prev;
    int shape2_prev;
    int dec1_of[64];
    int place_bit[64];
    int place_weight[64];
    int64_t places;
    als_queue_t lms;

    /* back stage */
    int64_t back_next;
    als_track_t track[2];
    int back_y1_prev;
    als_pairing_t pair;
    long read_steps;
    als_step_t last_real;
    als_det_t det;

    /* noise predictor and pass 2 */
    als_det_out_t *nn_steps;
    long nn_count;
    long nn_cap;
    long nn_next;
    long nn_last_real;
    als_det_t det2;

    /* outputs */
    als_packer_t pack[2];
    als_queue_t te;
    als_queue_t beats[2];
    als_queue_t steps;
    als_queue_t steps1;
    als_queue_t taus;
    int spread_max;
    long spread_errors;

    /* step issue and the step fifo */
    als_queue_t held;
    int64_t issue_last;
    int issue_lane;
    int overrun;
    long last_index[2];
    int last_dat[2];

    /* reads ended by kind of end (ALS_END_*), never cleared */
    long read_ends[4];
} als_model_t;

#define ALS_BACK_LAG 13

/* predictor depth after the move that evaluates a step */
#define ALS_NNP_LAT 21

/* cycles from a step's stamp to its earliest issue and from pass 2 to the port; intake cycle c overruns
   the step fifo when the steps formed before it and not issued up to c + 14, with its own, exceed 506 */
#define ALS_ISSUE_LAT 20
#define ALS_OUT_LAT 7
#define ALS_FIFO_ISSUE_LAG 14
#define ALS_FIFO_LIMIT 506

/* units of the block model */
void als_csr_reset(als_csr_t *r);
void als_csr_free(als_csr_t *r);
void als_csr_event(als_csr_t *r, int bit, int64_t c);
void als_csr_count(als_csr_t *r, int counter, int64_t c, int n);
void als_csr_swap_check(als_model_t *m, int64_t p);
void als_csr_loop_cfg(const als_csr_t *r, als_loop_cfg_t *cfg);
int als_csr_coef(const als_csr_t *r, int bank, int index);
void als_csr_capture(als_csr_t *r, const als_step_t *s, long read_step);
void als_csr_access(als_model_t *m, int addr, int write, uint32_t data, uint32_t *value, uint32_t *mask, int *err);

void als_eq_front(als_model_t *m, int64_t c);
void als_eq_lms_apply(als_model_t *m, int64_t c);
void als_eq_lms(als_model_t *m, const als_front_t *f, int64_t c, int j, int bin, const int *a_bits,
                const int *b_bits);

void als_frm_reset(als_model_t *m);
void als_frm_fifo_free(als_model_t *m);
void als_frm_back(als_model_t *m, int64_t c);
void als_frm_kd_beat(als_model_t *m, int track, int data, int first);

void als_out_reset(als_model_t *m);
void als_out_drain(als_model_t *m);
void als_nnp_close(als_model_t *m);
void als_nnp_clean(const als_csr_t *r, const als_det_out_t *steps, long count, long k, long last_real,
                   uint32_t *lo, uint32_t *hi);

#endif
