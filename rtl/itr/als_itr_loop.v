module als_itr_loop (
    input wire clk,
    input wire rst_n,

    input wire eq_xrd_i,
    input wire eq_xsor_i,

    input wire [3:0] csr_acq_kp_i,
    input wire [3:0] csr_acq_ki_i,
    input wire [3:0] csr_trk_kp_i,
    input wire [3:0] csr_trk_ki_i,
    input wire [4:0] csr_trk_ki2_i,
    input wire [9:0] csr_gear_len_i,
    input wire       csr_fhold_i,
    input wire [9:0] csr_acq_len_i,
    input wire [7:0] csr_lock_thr_i,
    input wire [3:0] csr_lock_down_i,
    input wire [5:0] csr_lock_on_i,
    input wire [5:0] csr_lock_off_i,

    input wire        frm_ted_vld_i,
    input wire [10:0] frm_ted_i,
    input wire        frm_pre2_i,
    input wire [10:0] ted_acq_s10_i,
    input wire        itr_hold_s10_i,
    input wire        itr_burst_s10_i,
    input wire        itr_kick_s13_i,
    input wire [ 5:0] itr_kick_est_s13_i,

    output reg  [27:0] itr_w_s2_o,
    output wire        itr_lock_s3_o,
    output wire        itr_trk_s10_o
);

  `include "als_defs.vh"

  localparam integer AGE_W = 12;
  localparam integer TERM_W = ALS_TED_W + 15;
  localparam integer SUM_W = TERM_W + 1;
  localparam integer INT_W = ALS_LOOP_INT_W;
  localparam integer FRAC = ALS_LOOP_INT_FRAC;
  localparam integer KI_W = ALS_LOOP_KI_W;
  localparam integer GEAR_W = ALS_LOOP_GEAR_W;
  localparam integer SHIFT_W = ALS_TED_W + (1 << KI_W) - 1;
  localparam integer TERM_LIMIT = (1 << (TERM_W - 1)) - 1;
  localparam integer TERM_FLOOR = -TERM_LIMIT;
  localparam signed [TERM_W-1:0] TERM_MAX = TERM_LIMIT[TERM_W-1:0];
  localparam signed [TERM_W-1:0] TERM_MIN = TERM_FLOOR[TERM_W-1:0];
  localparam [KI_W-1:0] KI_FRAC = FRAC[KI_W-1:0];
  localparam [AGE_W-1:0] AGE_MAX = {1'b0, {(AGE_W - 1) {1'b1}}};
  localparam [AGE_W-1:0] AGE_TWO = 2;
  localparam [AGE_W-1:0] AGE_THREE = 3;
  localparam [AGE_W-1:0] ACQ_DLY = ALS_LOOP_DLY_ACQ[AGE_W-1:0];
  localparam [AGE_W-1:0] TRK_DLY = ALS_LOOP_DLY_TRK[AGE_W-1:0];
  localparam integer INT_LIMIT = ALS_LOOP_INT_MAX;
  localparam integer INT_FLOOR = -INT_LIMIT;
  localparam signed [SUM_W-1:0] INT_MAX = INT_LIMIT[SUM_W-1:0];
  localparam signed [SUM_W-1:0] INT_MIN = INT_FLOOR[SUM_W-1:0];
  localparam integer W_FLOOR = -ALS_LOOP_W_MAX;
  localparam signed [SUM_W-1:0] W_MAX = ALS_LOOP_W_MAX[SUM_W-1:0];
  localparam signed [SUM_W-1:0] W_MIN = W_FLOOR[SUM_W-1:0];
  localparam signed [ALS_TAU_W-1:0] W_MAX_T = ALS_LOOP_W_MAX[ALS_TAU_W-1:0];
  localparam signed [ALS_TAU_W-1:0] W_MIN_T = W_FLOOR[ALS_TAU_W-1:0];
  localparam integer LEN_W = 10;
  localparam integer MODE_DLY = ALS_LOOP_DLY_TRK - ALS_LOOP_DLY_ACQ;
  localparam integer COUNT_W = 6;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam integer EST_W = ALS_TONE_EST_W;
  localparam integer LOCK_AGE = ALS_LOOP_DLY_ACQ - 2;

  // read age of the last intake seen on the port, plus three
  reg  [AGE_W-1:0] ahead_q;
  wire [AGE_W-1:0] age_port = eq_xsor_i ? {AGE_W{1'b0}} : ahead_q - AGE_TWO;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= AGE_THREE;
    end else if (eq_xrd_i) begin
      if (eq_xsor_i) begin
        ahead_q <= AGE_THREE;
      end else if (ahead_q != AGE_MAX) begin
        ahead_q <= ahead_q + 1'b1;
      end
    end
  end

  // The flags of intake p reach the port only at p+2, so the error for intake p is chosen from the
  // age of intake p-2 plus two. The guess can be wrong only in the first two cycles of a read, whose
  // loop words are forced to zero later, here for the integrator and in als_itr_nco for w.
  wire [AGE_W-1:0] acq_len = {{(AGE_W - LEN_W) {1'b0}}, csr_acq_len_i};
  wire [AGE_W-1:0] age_ahead = eq_xsor_i ? AGE_TWO : ahead_q;
  wire read_start = eq_xrd_i && eq_xsor_i;

  // acquisition intervals
  // One cycle after frm_pre2 the acquisition error of the interval's first intake arrives, so pre_q
  // starts the interval there. A start while one runs reloads the count.
  reg pre_q;
  reg [LEN_W-1:0] acq_left_q;
  reg [MODE_DLY-1:0] mode_q;
  wire len_zero = csr_acq_len_i == {LEN_W{1'b0}};
  wire acq_restart = pre_q && !len_zero;
  wire acq_first = age_ahead < acq_len + ACQ_DLY;
  wire acq_mode = age_ahead >= ACQ_DLY && (acq_first || acq_restart || acq_left_q != {LEN_W{1'b0}});
  // a tracking error is dropped when any acquisition cycle lies between its cycle and the applying one
  wire trk_mode = frm_ted_vld_i && age_ahead >= TRK_DLY && mode_q == {MODE_DLY{1'b0}} && !acq_mode;
  wire acq_apply = eq_xrd_i && acq_mode && !itr_hold_s10_i;
  wire trk_apply = eq_xrd_i && trk_mode && !itr_hold_s10_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_q      <= 1'b0;
      acq_left_q <= {LEN_W{1'b0}};
      mode_q     <= {MODE_DLY{1'b0}};
    end else begin
      pre_q  <= frm_pre2_i && !read_start;
      mode_q <= {mode_q[MODE_DLY-2:0], acq_mode};
      if (read_start) begin
        acq_left_q <= {LEN_W{1'b0}};
      end else if (acq_restart) begin
        acq_left_q <= csr_acq_len_i - 1'b1;
      end else if (acq_left_q != {LEN_W{1'b0}}) begin
        acq_left_q <= acq_left_q - 1'b1;
      end
    end
  end

  // frequency hold
  // An interval is seen here when its first acquisition error arrives, eight cycles after its start, so
  // T2_LOCK of the start cycle is taken from a history of the lock flag. The history is cleared at a
  // read start, so a late framing start of the read before never holds the frequency.
  reg lock_q;
  reg [LOCK_AGE-1:0] lock_hist_q;
  reg freq_hold_q;
  wire freq_hold = acq_restart ? csr_fhold_i && lock_hist_q[LOCK_AGE-1] : freq_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_hist_q <= {LOCK_AGE{1'b0}};
      freq_hold_q <= 1'b0;
    end else if (read_start) begin
      lock_hist_q <= {LOCK_AGE{1'b0}};
      freq_hold_q <= 1'b0;
    end else begin
      lock_hist_q <= {lock_hist_q[LOCK_AGE-2:0], lock_q};
      freq_hold_q <= freq_hold;
    end
  end

  // gear count, restarted at a read start and by every acquisition error of an interval without the
  // frequency hold, held by the tone or not
  reg [GEAR_W-1:0] gear_q;
  wire gear_clear = eq_xrd_i && acq_mode && !freq_hold;
  wire gear_fast = gear_q < csr_gear_len_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_q <= {GEAR_W{1'b0}};
    end else if (read_start || gear_clear) begin
      gear_q <= {GEAR_W{1'b0}};
    end else if (trk_apply && gear_fast) begin
      gear_q <= gear_q + 1'b1;
    end
  end

  // error and gains of the cycle
  wire [ALS_TED_W-1:0] err = acq_apply ? ted_acq_s10_i : (trk_apply ? frm_ted_i : {ALS_TED_W{1'b0}});
  wire [3:0] kp = acq_apply ? csr_acq_kp_i : csr_trk_kp_i;
  wire [KI_W-1:0] ki_acq = {1'b0, csr_acq_ki_i} + KI_FRAC;
  wire [KI_W-1:0] ki_fast = {1'b0, csr_trk_ki_i} + KI_FRAC;
  wire [KI_W-1:0] ki = acq_apply ? ki_acq : (gear_fast ? ki_fast : csr_trk_ki2_i);
  wire signed [TERM_W-1:0] err_wide = {{(TERM_W - ALS_TED_W) {err[ALS_TED_W-1]}}, err};
  wire signed [SHIFT_W-1:0] err_long = {{(SHIFT_W - ALS_TED_W) {err[ALS_TED_W-1]}}, err};
  wire signed [SHIFT_W-1:0] intg_long = err_long <<< ki;

  // The integral term is saturated to the width of the proportional term. Any term that large moves I
  // from anywhere in its range past the opposite limit, so the clamp below gives the same result.
  wire intg_fits = intg_long[SHIFT_W-1:TERM_W-1] == {(SHIFT_W - TERM_W + 1) {intg_long[SHIFT_W-1]}};
  wire signed [TERM_W-1:0] intg_term = intg_fits ? intg_long[TERM_W-1:0] :
      (intg_long[SHIFT_W-1] ? TERM_MIN : TERM_MAX);

  // tone kick
  // The kick takes the place of P, which the hold keeps at zero in both kick cycles, so no third
  // operand reaches the adder of w.
  wire kick_apply = itr_kick_s13_i && itr_hold_s10_i && eq_xrd_i;
  wire signed [TERM_W-1:0] kick_est = {
    {(TERM_W - EST_W) {itr_kick_est_s13_i[EST_W-1]}}, itr_kick_est_s13_i
  };
  wire signed [TERM_W-1:0] kick_term = (-kick_est) <<< ALS_TONE_KICK_SHIFT;

  reg signed [TERM_W-1:0] prop_s1;
  reg signed [TERM_W-1:0] intg_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_s1 <= {TERM_W{1'b0}};
      intg_s1 <= {TERM_W{1'b0}};
    end else begin
      prop_s1 <= kick_apply ? kick_term : err_wide <<< kp;
      intg_s1 <= acq_apply && freq_hold ? {TERM_W{1'b0}} : intg_term;
    end
  end

  // integrator and loop word
  // The integrator is held within 2^-9 bit per bit, four times the specified offset range. A wider
  // range let clipped reader samples walk it past the pull-in range of the error detectors.
  // A read start on the port zeroes the integrator of the cycle after it, the first one that can
  // still be corrected.
  reg signed [INT_W-1:0] int_q;
  wire signed [INT_W-1:0] int_use = eq_xsor_i ? {INT_W{1'b0}} : int_q;
  wire signed [SUM_W-1:0] int_sum = {{(SUM_W - INT_W) {int_use[INT_W-1]}}, int_use} +
      {intg_s1[TERM_W-1], intg_s1};
  wire signed [SUM_W-1:0] int_word = {
    {(SUM_W - INT_W + FRAC) {int_use[INT_W-1]}}, int_use[INT_W-1:FRAC]
  };
  wire signed [SUM_W-1:0] w_sum = int_word + {prop_s1[TERM_W-1], prop_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_q      <= {INT_W{1'b0}};
      itr_w_s2_o <= {ALS_TAU_W{1'b0}};
    end else begin
      if (int_sum > INT_MAX) begin
        int_q <= INT_MAX[INT_W-1:0];
      end else if (int_sum < INT_MIN) begin
        int_q <= INT_MIN[INT_W-1:0];
      end else begin
        int_q <= int_sum[INT_W-1:0];
      end
      if (w_sum > W_MAX) begin
        itr_w_s2_o <= W_MAX_T;
      end else if (w_sum < W_MIN) begin
        itr_w_s2_o <= W_MIN_T;
      end else begin
        itr_w_s2_o <= {{(ALS_TAU_W - SUM_W) {w_sum[SUM_W-1]}}, w_sum};
      end
    end
  end

  // lock count, judged two cycles late on the exact read age
  reg [ALS_TED_W-1:0] ted_s1;
  reg [ALS_TED_W-1:0] ted_s2;
  reg                 trk_s1;
  reg                 trk_s2;
  reg                 burst_s1;
  reg                 burst_s2;
  reg [  COUNT_W-1:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_s1   <= {ALS_TED_W{1'b0}};
      ted_s2   <= {ALS_TED_W{1'b0}};
      trk_s1   <= 1'b0;
      trk_s2   <= 1'b0;
      burst_s1 <= 1'b0;
      burst_s2 <= 1'b0;
    end else begin
      ted_s1   <= frm_ted_i;
      ted_s2   <= ted_s1;
      trk_s1   <= trk_mode && !itr_hold_s10_i;
      trk_s2   <= trk_s1;
      burst_s1 <= trk_mode && itr_burst_s10_i;
      burst_s2 <= burst_s1;
    end
  end

  wire signed [ALS_TED_W:0] ted_value = {ted_s2[ALS_TED_W-1], ted_s2};
  wire signed [ALS_TED_W:0] lock_thr = {{(ALS_TED_W - 7) {1'b0}}, csr_lock_thr_i};
  // an error of the burst hold counts as one outside LOCK_THR
  wire lock_count = eq_xrd_i && (trk_s2 || burst_s2) && age_port >= TRK_DLY;
  wire lock_inside = !burst_s2 && ted_value <= lock_thr && ted_value >= -lock_thr;
  wire [COUNT_W-1:0] lock_down = {{(COUNT_W - 4) {1'b0}}, csr_lock_down_i};
  reg [COUNT_W-1:0] count_next;

  always @(*) begin
    if (lock_inside) begin
      count_next = count_q == COUNT_MAX ? COUNT_MAX : count_q + 1'b1;
    end else begin
      count_next = count_q > lock_down ? count_q - lock_down : {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
      lock_q  <= 1'b0;
    end else if (read_start) begin
      count_q <= {COUNT_W{1'b0}};
      lock_q  <= 1'b0;
    end else if (lock_count) begin
      count_q <= count_next;
      if (count_next >= csr_lock_on_i) begin
        lock_q <= 1'b1;
      end else if (count_next <= csr_lock_off_i) begin
        lock_q <= 1'b0;
      end
    end
  end

  assign itr_lock_s3_o = lock_q;
  assign itr_trk_s10_o = trk_mode;

endmodule
