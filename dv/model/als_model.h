#ifndef ALS_MODEL_H
#define ALS_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* handles are chandles in systemverilog, pointers are output ints */

/* the capture model is on by default; ALS_MODEL_CAPTURE=0 builds a model whose capture window answers
   PSLVERR and ignores CAP_ARM */
#ifndef ALS_MODEL_CAPTURE
#define ALS_MODEL_CAPTURE 1
#endif

/* block model */
void *als_mdl_create(void);
void als_mdl_free(void *m);
void als_mdl_reset(void *m);
void als_mdl_cycle(void *m, int adc_valid, int r1_0, int r1_1, int r2_0, int r2_1, int read_gate);
void als_mdl_apb_write(void *m, int addr, unsigned data);
unsigned als_mdl_apb_read(void *m, int addr, int *slverr);
void als_mdl_kd_beat(void *m, int track, int data, int first);
void als_mdl_flush(void *m);
int als_mdl_te_pop(void *m, int *te);
int als_mdl_beat_pop(void *m, int track, int *tdata, int *tkeep, int *tlast, int *due);
/* steps leaving pass 2 with their cleaned samples, and steps leaving pass 1 */
int als_mdl_step_pop(void *m, int *rec_lo, int *rec_hi, int *llr1, int *llr2);
int als_mdl_step1_pop(void *m, int *rec_lo, int *rec_hi, int *llr1, int *llr2);
int als_mdl_tau_pop(void *m, int *tau);

/* additions to the block model */

/* te word with its intake cycle, beat with the cycle it leaves when the sink is always ready */
int als_mdl_te_pop_at(void *m, int *te, int *cycle);
int als_mdl_beat_pop_at(void *m, int track, int *tdata, int *tkeep, int *tlast, int *due, int *depart);
/* the same with the stamps of the beat's earlier and later llr (equal for a one-llr beat) */
int als_mdl_beat_pop_stamped(void *m, int track, int *tdata, int *tkeep, int *tlast, int *due, int *depart,
                             int *stamp0, int *stamp1);
/* read bits the model predicts exactly; apb_read sets slverr to -1 where the outcome is not predicted */
unsigned als_mdl_apb_mask(void *m, int addr);
int als_mdl_apb_write_err(void *m, int addr);
/* writes with their strobes; any strobe low refuses the write, and the error is returned */
int als_mdl_apb_write_strb(void *m, int addr, unsigned data, int strobe);
void als_mdl_apb_write_begin(void *m, int addr);
int als_mdl_apb_write_strb_err(void *m, int addr, int strobe);
int als_mdl_cycle_count(void *m);
int als_mdl_spread_max(void *m);
int als_mdl_sticky(void *m);
/* reads ended so far by kind: 0 closing step alone, 1 tail slip2 step, 2 bit N - 6 formed as a slip1
   step, 3 ended by an overrun (also counted by its kind) */
int als_mdl_read_ends(void *m, int kind);
int als_mdl_frame_state(void *m, int track);
/* first beats still to be discarded on a track (1 or 2) */
int als_mdl_kd_drop(void *m, int track);
/* read cycles so far in which a track's framing took three decisions (kind 0), met two sync misses (1),
   found the mark after a miss (2), or counted two discarded sectors from a count of 14 (3); first is the
   read's decision number, from 0, of the first decision of the latest such cycle */
int als_mdl_frame_cycles(void *m, int track, int kind, int *first);
/* -1 while a swap waits on a drain whose end the model cannot time; samples of those cycles carry
   a bank bit the model does not predict */
int als_mdl_active_bank(void *m);
int als_mdl_capture_built(void);
/* capture model on (1) or off (0) for this handle, whatever the build default */
void als_mdl_capture_enable(void *m, int on);
int als_mdl_capture_on(void *m);
/* read step number of the last capture step 0 and the number of steps that entered pass 1 before it;
   zero until a capture has taken its step 0 */
int als_mdl_capture_origin(void *m, int *read_step, int *serial);
/* pass 1 repeated from capture records as firmware would, from the records' low words and the step-0
   position of CAPPOS; valid[i] is set for every record whose window and both warm-ups were captured,
   and the count of those is returned */
int als_mdl_capture_pass1(const unsigned *lo, int n, int step0, int bm_shift,
                          unsigned tgt0_own, unsigned tgt0_cross, unsigned tgt1_own, unsigned tgt1_cross,
                          int *llr1, int *llr2, int *valid);

/* detector pass alone
   the 32 look-ahead steps after the last window leave with zero LLRs */
void als_mdl_det_run(const int *rec_lo, const int *rec_hi, int n, int bm_shift, unsigned tgt_own,
                     unsigned tgt_cross, int *llr1, int *llr2);
void als_mdl_det_run2(const int *rec_lo, const int *rec_hi, int n, int bm_shift, unsigned tgt0_own,
                      unsigned tgt0_cross, unsigned tgt1_own, unsigned tgt1_cross, int *llr1, int *llr2);
void *als_mdl_det_create(void);
void als_mdl_det_free(void *d);
void als_mdl_det_push(void *d, int rec_lo, int rec_hi);
/* WARM_PEN of the handle's warm-ups, 0 until set; the array entry points run with 0 */
void als_mdl_det_warm(void *d, int warm_pen);
void als_mdl_det_finish(void *d, int bm_shift, unsigned tgt0_own, unsigned tgt0_cross, unsigned tgt1_own,
                        unsigned tgt1_cross);
int als_mdl_det_get(void *d, int index, int *llr1, int *llr2);
int als_mdl_det_spread(void *d);
int als_mdl_det_bm(int rec_lo, int rec_hi, int bm_shift, unsigned tgt_own, unsigned tgt_cross, int state,
                   int bit_a, int bit_b);

/* timing loop alone
   the interpolator looks one cycle ahead, so each call returns the outputs of the previous
   intake cycle; kind and bin are packed as on itr_kind_o and itr_bin_o, r1 and r2 hold n samples */
void *als_mdl_itr_create(void);
void als_mdl_itr_free(void *h);
void als_mdl_itr_config(void *h, int acq_kp, int acq_ki, int trk_kp, int trk_ki, int acq_len, unsigned preeq,
                        unsigned lock);
/* GEAR register word, TRK_KI2 in [4:0], GEAR_LEN in [25:16] and FHOLD in [28] */
void als_mdl_itr_gear(void *h, unsigned gear);
/* TONE register word, EN [0], XACQ [2], THR [13:8], LEN [20:16], CROSS [27:24] */
void als_mdl_itr_tone(void *h, unsigned tone);
/* BURST register word, EN [0], THR [13:4], LEN [23:16], MAX [31:24] */
void als_mdl_itr_burst(void *h, unsigned burst);
void als_mdl_itr_cycle(void *h, int rd, int x1_0, int x1_1, int x2_0, int x2_1, int ted_trk, int ted_trk_vld,
                       int *kind, int *bin, int *n, int *r1, int *r2, int *lock);
void als_mdl_itr_pre2(void *h);
int als_mdl_itr_tau(void *h);
/* loop word of the latest cycle, in 2^-24 bit per bit */
int als_mdl_itr_word(void *h);
int als_mdl_itr_ted_acq(void *h);
/* holds started so far */
int als_mdl_itr_holds(void *h);
/* 1 when the latest cycle dropped its tracking error in a burst hold */
int als_mdl_itr_held(void *h);

/* arithmetic kernels */
int als_mdl_farrow(int xm1, int x0, int xp1, int xp2, int mu);

/* noise predictor
   a bank is 368 weights and 34 biases, 8-bit signed, and the shift word of bank offset 0xB00 */
typedef struct {
    int w[368];
    int b[34];
    int shifts;
} als_mdl_nn_bank_t;

int als_mdl_nn_tanh(int u);
void als_mdl_nn_eval(const als_mdl_nn_bank_t *bank, const int x[20], int est[2]);
int als_mdl_nn_eval_flat(const int bytes[402], int shifts, const int x[20], int *n1, int *n2);
/* rec is the low 31 bits of a step record as it leaves pass 1, out_step the cleaned 47-bit record;
   steps at the end of the sequence are evaluated without the neighbours that never came */
void als_mdl_nn_stream(const als_mdl_nn_bank_t bank[2], int n, const unsigned *rec, const int *y1, const int *y2,
                       const int *llr1, const int *llr2, unsigned long long *out_step);
/* cycle of the window move that evaluates each step, from the cycles in which the steps left pass 1 (two
   slots a cycle, lane 0 first), -1 for a step never evaluated; the step leaves ALS_NNP_LAT cycles later */
void als_mdl_nn_release(int n, const unsigned *rec, const int *arrival, int *release);

/* the same as a stream handle, fed cycle by cycle; push takes the next slot of its cycle, advance closes
   every cycle before the given one with its free slots empty, and get answers once the step is evaluated,
   with the banks set at that time; errors counts pushes out of order in time or past two per cycle */
void *als_mdl_nn_create(void);
void als_mdl_nn_free(void *h);
void als_mdl_nn_set_bank(void *h, int bank, const int bytes[402], int shifts);
void als_mdl_nn_push(void *h, int rec, int y1, int y2, int llr1, int llr2, int cycle);
void als_mdl_nn_advance(void *h, int cycle);
int als_mdl_nn_count(void *h);
int als_mdl_nn_errors(void *h);
int als_mdl_nn_get(void *h, int index, int *step_lo, int *step_hi, int *release);
/* coverage since the last clear: evaluations whose hidden layer 1..4 saw tanh input u, and the accumulator
   range of layer 1..4 or of the outputs (layer 5); acc_range answers 0 before any evaluation */
void als_mdl_nn_cover_clear(void);
int als_mdl_nn_cover(int layer, int u);
int als_mdl_nn_acc_range(int layer, int *low, int *high);

#ifdef __cplusplus
}
#endif

#endif
