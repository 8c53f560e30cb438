#ifndef ALS_TWIN_H
#define ALS_TWIN_H

#ifdef __cplusplus
extern "C" {
#endif

#define ALS_TWIN_TAPS 12

enum { ALS_TWIN_NORMAL = 0, ALS_TWIN_SLIP2 = 1, ALS_TWIN_SLIP1 = 2 };

#define ALS_TWIN_NN_INPUTS 20
#define ALS_TWIN_NN_HIDDEN 8
#define ALS_TWIN_NN_LAYERS 4

/* perceptron in float, inputs in sample and LLR units, estimates in sample units; zero weights
   (loaded 0) skip pass 2 */
struct als_twin_nn {
  int loaded;
  int llr_shift;
  double w1[ALS_TWIN_NN_HIDDEN][ALS_TWIN_NN_INPUTS];
  double b1[ALS_TWIN_NN_HIDDEN];
  double wh[ALS_TWIN_NN_LAYERS - 1][ALS_TWIN_NN_HIDDEN][ALS_TWIN_NN_HIDDEN];
  double bh[ALS_TWIN_NN_LAYERS - 1][ALS_TWIN_NN_HIDDEN];
  double wo[2][ALS_TWIN_NN_HIDDEN];
  double bo[2];
};

/* coefficients and targets in the integer units of a bank, gains as register fields;
   ted_target 1 weights the tracking decisions by the own target of track 2 (divided by 32),
   step_lag 5 pairs each step with the equalized samples that hold its bits, loop_only skips detection */
struct als_twin_config {
  double coef[4][ALS_TWIN_TAPS];
  double g0, g1, f0, f1, c0, c1, d0, d1;
  int acq_kp, acq_ki, trk_kp, trk_ki, acq_len;
  int trk_ki2, gear_len;
  double preeq[3];
  int bm_shift;
  int ted_target;
  int loop_only;
  int step_lag;
  /* true_phase replaces the loop by the channel's phase: tau starts at tau0, moves by word per bit and
     wraps at 0 and 1 */
  int true_phase;
  double tau0, word;
  /* windows 1 detects in the 64-step windows with 32-step warm-ups of the architecture manual, 0 over the
     whole read */
  int windows;
  /* warm-up start penalty in units of the fixed-point metric (DET.WARM_PEN), windowed mode only */
  int warm_pen;
  struct als_twin_nn nn;
};

struct als_twin_step {
  int type;
  long k;
  long j;
  double tau;
  double y1, y2;
  int early1, early2;
  double llr1, llr2;
  double clean1, clean2;
  double pass2_llr1, pass2_llr2;
};

struct als_twin_read {
  long samples;
  double *tau;
  double *error;
  long cycles;
  long t2_count;
  double *y1, *y2;
  double *dec1, *dec2;
  long step_count;
  struct als_twin_step *steps;
  long slips1, slips2;
};

void als_twin_default(struct als_twin_config *cfg);
/* WARM_PEN that als_twin_default and the channel reads take, 63 (the DET default) unless set */
void als_twin_warm_default(int warm_pen);
/* BM_SHIFT that als_twin_default and the channel reads take, 4 (the DET default) unless set */
void als_twin_bm_shift_default(int bm_shift);
int als_twin_load_bank(struct als_twin_config *cfg, const char *path);
int als_twin_load_nn(struct als_twin_config *cfg, const char *path);
void als_twin_nn_eval(const struct als_twin_nn *nn, const double x[ALS_TWIN_NN_INPUTS], double est[2]);

/* media-noise test channel at an electronic-noise SNR */
void als_twin_media_channel(void *chan, double snr_db);

/* one read of n samples per reader, starting at sample 0 */
struct als_twin_read *als_twin_run(const struct als_twin_config *cfg, const double *x1, const double *x2, long n);
void als_twin_free(struct als_twin_read *read);

/* one read of a channel between sample indices start and stop, detected by the twin, and its decision
   errors on the written bits first_bit to first_bit + bits - 1 of a track; pass is 1 or 2 */
void *als_twin_chan_run(void *chan, int start, int stop, const char *bank_path, const char *nn_path);
int als_twin_chan_errors(void *handle, int track, int pass, int first_bit, int bits, int *errors);
void als_twin_chan_free(void *handle);

/* the same read with the loop replaced by the channel's true phase, track 2 numbered from that phase */
void *als_twin_chan_run_true(void *chan, int start, int stop, const char *bank_path, const char *nn_path);
/* the same with the twin's loop, detected in the manual's windows */
void *als_twin_chan_run_loop_windows(void *chan, int start, int stop, const char *bank_path, const char *nn_path);
/* the same on the true phase, detected in the manual's windows */
void *als_twin_chan_run_windows(void *chan, int start, int stop, const char *bank_path, const char *nn_path);
/* a detector pass over given steps (y1, y2, tau and type set), LLRs written back */
void als_twin_detect_steps(const struct als_twin_config *cfg, struct als_twin_step *steps, long count);
/* the decision of pass 1 or 2 on one written bit (-1 outside the read), and the relative phase of its step */
int als_twin_chan_bit(void *handle, int track, int pass, int index);
double als_twin_chan_bit_phase(void *handle, int track, int index);

#ifdef __cplusplus
}
#endif

#endif
