// included inside every module, so there is no include guard; each module uses a part of the set
/* verilator lint_off UNUSEDPARAM */

// samples
localparam integer ALS_ADC_W = 7;
localparam integer ALS_LANES = 2;
localparam integer ALS_T2_LANES = 3;
localparam integer ALS_RI_W = 8;
localparam integer ALS_Y_W = 8;
localparam integer ALS_Y1_W = ALS_LANES * ALS_Y_W;
localparam integer ALS_Y2_W = ALS_T2_LANES * ALS_Y_W;
localparam integer ALS_X2_W = ALS_Y_W + 2;
localparam [ALS_Y_W-1:0] ALS_Y_MAX = {1'b0, {(ALS_Y_W - 1) {1'b1}}};
localparam [ALS_Y_W-1:0] ALS_Y_MIN = {1'b1, {(ALS_Y_W - 1) {1'b0}}};

// equalizer
localparam integer ALS_TAPS = 12;
localparam integer ALS_COEF_W = 10;
localparam integer ALS_COEF_FRAC = 8;
localparam integer ALS_COEF_ACC_W = ALS_COEF_W + ALS_COEF_FRAC;
localparam integer ALS_FIR_NUM = 4;
localparam integer ALS_FIR_F11 = 0;
localparam integer ALS_FIR_F21 = 1;
localparam integer ALS_FIR_F12 = 2;
localparam integer ALS_FIR_F22 = 3;
localparam integer ALS_COEF_NUM = ALS_FIR_NUM * ALS_TAPS;
localparam integer ALS_MAIN_TAP = 5;
localparam integer ALS_TGT_W = 8;
localparam integer ALS_TE_W = 10;
localparam integer ALS_LMS_E_W = 9;
localparam [ALS_LMS_E_W-1:0] ALS_LMS_E_MAX = {1'b0, {(ALS_LMS_E_W - 1) {1'b1}}};
localparam [ALS_LMS_E_W-1:0] ALS_LMS_E_MIN = {1'b1, {(ALS_LMS_E_W - 1) {1'b0}}};

// target word, one signed tap per byte
localparam integer ALS_TGT_TAPS = 8;
localparam integer ALS_TGT_WORD_W = ALS_TGT_TAPS * ALS_TGT_W;
localparam integer ALS_TGT_PAIR_W = 2 * ALS_TGT_W;
localparam integer ALS_TGT_G0_LSB = 0;
localparam integer ALS_TGT_G1_LSB = ALS_TGT_G0_LSB + ALS_TGT_W;
localparam integer ALS_TGT_F0_LSB = ALS_TGT_G1_LSB + ALS_TGT_W;
localparam integer ALS_TGT_F1_LSB = ALS_TGT_F0_LSB + ALS_TGT_W;
localparam integer ALS_TGT_C0_LSB = ALS_TGT_F1_LSB + ALS_TGT_W;
localparam integer ALS_TGT_C1_LSB = ALS_TGT_C0_LSB + ALS_TGT_W;
localparam integer ALS_TGT_D0_LSB = ALS_TGT_C1_LSB + ALS_TGT_W;
localparam integer ALS_TGT_D1_LSB = ALS_TGT_D0_LSB + ALS_TGT_W;

// timing loop
localparam integer ALS_TAU_FRAC = 24;
localparam integer ALS_TAU_W = 28;
localparam integer ALS_MU_W = 6;
localparam integer ALS_BIN_W = 4;
localparam integer ALS_TED_W = 11;
localparam [ALS_TED_W-1:0] ALS_TED_MAX = {1'b0, {(ALS_TED_W - 1) {1'b1}}};
localparam [ALS_TED_W-1:0] ALS_TED_MIN = {1'b1, {(ALS_TED_W - 1) {1'b0}}};
localparam integer ALS_LOOP_DLY_ACQ = 10;
localparam integer ALS_LOOP_DLY_TRK = 16;
localparam integer ALS_LOOP_ACQ_START = 6;
localparam integer ALS_LOOP_W_MAX = (1 << (ALS_TAU_FRAC - 2)) - 1;
localparam integer ALS_SLIP_GAP = 64;
localparam integer ALS_LOOP_INT_FRAC = 8;
localparam integer ALS_LOOP_INT_W = 24;
localparam integer ALS_LOOP_INT_MAX = (1 << (ALS_LOOP_INT_W - 1)) - (1 << ALS_LOOP_INT_FRAC);
localparam integer ALS_LOOP_KI_W = 5;
localparam integer ALS_LOOP_GEAR_W = 10;

// stable range of the loop gain fields, each write clamped into it
localparam integer ALS_LOOP_ACQ_KP_MIN = 12;
localparam integer ALS_LOOP_ACQ_KP_MAX = 13;
localparam integer ALS_LOOP_ACQ_KI_MAX = 5;
localparam integer ALS_LOOP_TRK_KP_MIN = 9;
localparam integer ALS_LOOP_TRK_KP_MAX = 10;
localparam integer ALS_LOOP_TRK_KI_MIN = 1;
localparam integer ALS_LOOP_TRK_KI_MAX = 3;
localparam integer ALS_LOOP_TRK_KI2_MAX = 10;

// preamble tone estimate
localparam integer ALS_TONE_THR_W = 6;
localparam integer ALS_TONE_LEN_W = 5;
localparam integer ALS_TONE_CROSS_W = 4;
localparam integer ALS_TONE_Q_W = 13;
localparam integer ALS_TONE_SUM_W = 19;
localparam integer ALS_TONE_VEC_W = 22;
localparam integer ALS_TONE_EST_W = 6;
localparam integer ALS_TONE_LEVEL = 2048;
localparam integer ALS_TONE_DLY = 13;
localparam integer ALS_TONE_KICK_CYCLES = 2;
localparam integer ALS_TONE_KICK_SHIFT = 16;

// burst hold
localparam integer ALS_BURST_THR_W = 10;
localparam integer ALS_BURST_LEN_W = 8;
localparam integer ALS_BURST_DECAY = 4;
localparam integer ALS_BURST_SUM_W = 15;
localparam integer ALS_BURST_RUN_W = 10;

// fixed pipeline offsets
localparam integer ALS_INTAKE_LAT = 2;
localparam integer ALS_ITR_LAT = 6;
localparam integer ALS_FIR_LAT = 4;
localparam integer ALS_FRONT_LAT = ALS_INTAKE_LAT + ALS_ITR_LAT + ALS_FIR_LAT;
localparam integer ALS_FRM_DEC_LAT = 3;
localparam integer ALS_FRM_LMS_LAT = 6;
localparam integer ALS_FRM_TED_LAT = 4;
localparam integer ALS_FRM_PRE_LAT = 3;
localparam integer ALS_LMS_DLY = 16;
localparam integer ALS_LMS_PERIOD = 4;
localparam integer ALS_TE_LAT = 18;

// step record
localparam integer ALS_STAMP_W = 12;
localparam [1:0] ALS_ST_NORMAL = 2'd0;
localparam [1:0] ALS_ST_SLIP2 = 2'd1;
localparam [1:0] ALS_ST_SLIP1 = 2'd2;
localparam [1:0] ALS_ST_PAD = 2'd3;

localparam integer ALS_SR_TYPE_LSB = 0;
localparam integer ALS_SR_BIN_LSB = 2;
localparam integer ALS_SR_BANK = 6;
localparam integer ALS_SR_SOR = 7;
localparam integer ALS_SR_EOR = 8;
localparam integer ALS_SR_DAT1 = 9;
localparam integer ALS_SR_FIRST1 = 10;
localparam integer ALS_SR_LAST1 = 11;
localparam integer ALS_SR_DAT2 = 12;
localparam integer ALS_SR_FIRST2 = 13;
localparam integer ALS_SR_LAST2 = 14;
localparam integer ALS_SR_KB1 = 15;
localparam integer ALS_SR_KV1 = 16;
localparam integer ALS_SR_KB2 = 17;
localparam integer ALS_SR_KV2 = 18;
localparam integer ALS_SR_STAMP_LSB = 19;
localparam integer ALS_SR_CTL_W = 31;
localparam integer ALS_SR_Y1_LSB = 31;
localparam integer ALS_SR_Y2_LSB = 39;
localparam integer ALS_SR_ED1 = 47;
localparam integer ALS_SR_ED2 = 48;
localparam integer ALS_SR_W = 49;
// samples and early decisions, which wait in the alignment fifo while a pass holds the step
localparam integer ALS_SR_HI_W = ALS_SR_W - ALS_SR_CTL_W;
// part of the record held in a pass's step buffers
localparam integer ALS_SR_BUF_W = ALS_SR_ED1;

// detector
localparam integer ALS_STATES = 16;
localparam integer ALS_PM_W = 12;
localparam integer ALS_BM_W = 9;
localparam integer ALS_LLR_W = 14;
localparam integer ALS_WIN = 64;
localparam integer ALS_WARM = 32;
localparam integer ALS_WARM_PEN_W = 6;
localparam integer ALS_DET_LAT = 186;

// output
localparam integer ALS_OUT_LLR_W = 6;
localparam integer ALS_OUT_LLR_MAX = 31;
localparam integer ALS_OUT_BUF_DEPTH = 256;
localparam integer ALS_LATENCY_W = 10;
localparam integer ALS_LATENCY_DEFAULT = 590;

// sector format
localparam integer ALS_SECTOR_BITS = 36864;
localparam integer ALS_SYNC_W = 32;
localparam integer ALS_KD_FIFO_BITS = 64;
localparam integer ALS_KD_DROP_W = 4;
localparam integer ALS_KD_DROP_MAX = 15;
localparam integer ALS_STEP_FIFO_DEPTH = 512;
localparam integer ALS_ALIGN1_DEPTH = 512;

// framing states
localparam [1:0] ALS_FS_IDLE = 2'd0;
localparam [1:0] ALS_FS_PRE = 2'd1;
localparam [1:0] ALS_FS_SYNC = 2'd2;
localparam [1:0] ALS_FS_DATA = 2'd3;

// bank states
localparam [1:0] ALS_BK_FREE = 2'd0;
localparam [1:0] ALS_BK_ACTIVE = 2'd1;
localparam [1:0] ALS_BK_DRAINING = 2'd2;

// perceptron
localparam integer ALS_NN_IN = 20;
localparam integer ALS_NN_HID = 8;
localparam integer ALS_NN_LAYERS = 4;
localparam integer ALS_NN_OUT = 2;
localparam integer ALS_NN_W_NUM = 368;
localparam integer ALS_NN_B_NUM = 34;
localparam integer ALS_NN_NUM = ALS_NN_W_NUM + ALS_NN_B_NUM;
localparam integer ALS_NN_ACC_W = 21;
localparam integer ALS_NN_ACT_W = 8;
localparam [ALS_NN_ACT_W-1:0] ALS_NN_ACT_MAX = {1'b0, {(ALS_NN_ACT_W - 1) {1'b1}}};
localparam [ALS_NN_ACT_W-1:0] ALS_NN_ACT_MIN = {1'b1, {(ALS_NN_ACT_W - 1) {1'b0}}};
localparam integer ALS_NN_SHIFT_W = 16;
localparam integer ALS_NN_TANH_SEG = 32;
localparam integer ALS_NNP_LAT = 21;

// apb and registers
localparam integer ALS_APB_AW = 16;
localparam integer ALS_CAP_STEPS = 4096;
localparam integer ALS_CAP_W = 39;
localparam integer ALS_CAP_POS_W = 6;

/* verilator lint_on UNUSEDPARAM */
