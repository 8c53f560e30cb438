module als_itr_tone (
    input wire clk,
    input wire rst_n,

    input wire eq_xrd_i,
    input wire eq_xsor_i,

    input wire [23:0] itr_r1_s8_i,
    input wire [23:0] itr_r2_s8_i,
    input wire [ 1:0] itr_count_s8_i,
    input wire        itr_rd_s8_i,
    input wire        itr_sor_s8_i,
    input wire        frm_pre2_i,

    input wire       csr_tone_en_i,
    input wire [5:0] csr_tone_thr_i,
    input wire [4:0] csr_tone_len_i,
    input wire [3:0] csr_tone_cross_i,
    input wire [9:0] csr_acq_len_i,

    output reg        itr_hold_s10_o,
    output wire       itr_kick_s13_o,
    output reg  [5:0] itr_kick_est_s13_o
);

  `include "als_defs.vh"

  localparam integer LANES = ALS_T2_LANES;
  localparam integer RW = ALS_RI_W;
  localparam integer QW = ALS_TONE_Q_W;
  localparam integer SW = ALS_TONE_SUM_W;
  localparam integer FW = ALS_TONE_SUM_W + 1;
  localparam integer VW = ALS_TONE_VEC_W;
  localparam integer EW = ALS_TONE_EST_W;
  localparam integer LEN_W = ALS_TONE_LEN_W;
  localparam integer ACQ_W = 10;
  localparam integer AGE_W = 6;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam integer HOLD_LAST = ALS_TONE_DLY + ALS_TONE_KICK_CYCLES - 2;
  localparam integer SPAN_LAST = ALS_TONE_DLY + ALS_TONE_KICK_CYCLES - 1;
  localparam [AGE_W-1:0] HOLD_EXTRA = HOLD_LAST[AGE_W-1:0];
  localparam [ACQ_W-1:0] SPAN_EXTRA = SPAN_LAST[ACQ_W-1:0];
  localparam signed [VW-1:0] LEVEL = ALS_TONE_LEVEL[VW-1:0];
  localparam [1:0] KICK_FIRST = ALS_TONE_KICK_CYCLES[1:0];
  localparam integer FIRST_SHARE_AGE = ALS_TONE_DLY - 2;
  localparam [AGE_W-1:0] SHARE_AGE = FIRST_SHARE_AGE[AGE_W-1:0];
  localparam signed [EW:0] ANGLE1 = 19;
  localparam signed [EW:0] ANGLE2 = 10;
  localparam signed [EW:0] ANGLE3 = 5;
  localparam signed [EW:0] ANGLE4 = 3;

  integer i;

  // estimate and hold only when the kick ends inside the interval
  wire [AGE_W-1:0] len = {{(AGE_W - LEN_W) {1'b0}}, csr_tone_len_i};
  wire tone_used = csr_tone_en_i && csr_tone_len_i != {LEN_W{1'b0}} &&
      {{(ACQ_W - LEN_W) {1'b0}}, csr_tone_len_i} + SPAN_EXTRA <= csr_acq_len_i;

  // track-2 index modulo four, from the read start
  reg [1:0] jmod_q;
  wire [1:0] jbase_s8 = itr_sor_s8_i ? 2'd0 : jmod_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jmod_q <= 2'd0;
    end else if (itr_rd_s8_i) begin
      jmod_q <= jbase_s8 + itr_count_s8_i;
    end
  end

  // crosstalk-free samples, signed by the index
  reg signed [QW-1:0] term_s8[0:LANES-1];
  reg signed [QW-1:0] cross_prod;
  reg signed [QW-1:0] own_part;
  reg lane_neg;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      cross_prod = $signed({1'b0, csr_tone_cross_i}) * $signed(itr_r1_s8_i[i*RW+:RW]);
      own_part   = {{(QW - RW) {itr_r2_s8_i[i*RW+RW-1]}}, itr_r2_s8_i[i*RW+:RW]} <<< 4;
      lane_neg   = jbase_s8[1] ^ (jbase_s8[0] && i[0]) ^ i[1];
      if (i >= {30'd0, itr_count_s8_i}) begin
        term_s8[i] = {QW{1'b0}};
      end else if (lane_neg) begin
        term_s8[i] = cross_prod - own_part;
      end else begin
        term_s8[i] = own_part - cross_prod;
      end
    end
  end

  // even indices go to C and odd ones to S, at most two of each a cycle
  reg signed [QW-1:0] c_a_s9;
  reg signed [QW-1:0] c_b_s9;
  reg signed [QW-1:0] s_a_s9;
  reg signed [QW-1:0] s_b_s9;
  reg                 rd_s9;
  reg                 sor_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_a_s9 <= {QW{1'b0}};
      c_b_s9 <= {QW{1'b0}};
      s_a_s9 <= {QW{1'b0}};
      s_b_s9 <= {QW{1'b0}};
      rd_s9  <= 1'b0;
      sor_s9 <= 1'b0;
    end else begin
      if (jbase_s8[0]) begin
        c_a_s9 <= term_s8[1];
        c_b_s9 <= {QW{1'b0}};
        s_a_s9 <= term_s8[0];
        s_b_s9 <= term_s8[2];
      end else begin
        c_a_s9 <= term_s8[0];
        c_b_s9 <= term_s8[2];
        s_a_s9 <= term_s8[1];
        s_b_s9 <= {QW{1'b0}};
      end
      rd_s9  <= itr_rd_s8_i;
      sor_s9 <= itr_sor_s8_i && itr_rd_s8_i;
    end
  end

  // intake cycles since the latest start
  // The framing reports a start in stage 9 of its first intake cycle, so the start, the block and the
  // hold are all decided here. A start also cancels every estimate still in the pipeline below.
  wire start_s9 = rd_s9 && (sor_s9 || frm_pre2_i);
  wire cancel_s9 = start_s9 || !rd_s9;
  reg [AGE_W-1:0] age_q;
  wire [AGE_W-1:0] age_s9 = start_s9 ? {AGE_W{1'b0}} : (age_q == AGE_MAX ? AGE_MAX : age_q + 1'b1);
  wire block_s9 = tone_used && rd_s9 && age_s9 < len;
  wire last_s9 = tone_used && rd_s9 && age_s9 == len - 1'b1;
  wire hold_s9 = tone_used && rd_s9 && age_s9 <= len + HOLD_EXTRA;

  // tone sums
  reg signed [SW-1:0] c_sum_q;
  reg signed [SW-1:0] s_sum_q;
  wire signed [SW-1:0] c_base = start_s9 ? {SW{1'b0}} : c_sum_q;
  wire signed [SW-1:0] s_base = start_s9 ? {SW{1'b0}} : s_sum_q;
  wire signed [SW-1:0] c_a_wide = {{(SW - QW) {c_a_s9[QW-1]}}, c_a_s9};
  wire signed [SW-1:0] c_b_wide = {{(SW - QW) {c_b_s9[QW-1]}}, c_b_s9};
  wire signed [SW-1:0] s_a_wide = {{(SW - QW) {s_a_s9[QW-1]}}, s_a_s9};
  wire signed [SW-1:0] s_b_wide = {{(SW - QW) {s_b_s9[QW-1]}}, s_b_s9};
  reg last_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q          <= AGE_MAX;
      c_sum_q        <= {SW{1'b0}};
      s_sum_q        <= {SW{1'b0}};
      last_s10       <= 1'b0;
      itr_hold_s10_o <= 1'b0;
    end else begin
      age_q <= age_s9;
      if (block_s9) begin
        c_sum_q <= c_base + c_a_wide + c_b_wide;
        s_sum_q <= s_base + s_a_wide + s_b_wide;
      end
      last_s10       <= last_s9;
      itr_hold_s10_o <= hold_s9;
    end
  end

  // fold into the quarter turn around zero
  // |U| >= |V| exactly when C S >= 0, since U^2 - V^2 = 4 C S, so the compare needs no adder.
  wire signed [FW-1:0] c_wide = {c_sum_q[SW-1], c_sum_q};
  wire signed [FW-1:0] s_wide = {s_sum_q[SW-1], s_sum_q};
  wire signed [FW-1:0] u_pos = s_wide + c_wide;
  wire signed [FW-1:0] u_neg = -s_wide - c_wide;
  wire signed [FW-1:0] v_pos = s_wide - c_wide;
  wire signed [FW-1:0] v_neg = c_wide - s_wide;
  wire c_zero = c_sum_q == {SW{1'b0}};
  wire s_zero = s_sum_q == {SW{1'b0}};
  wire u_larger = c_zero || s_zero || c_sum_q[SW-1] == s_sum_q[SW-1];
  reg signed [FW-1:0] x_fold;
  reg signed [FW-1:0] y_fold;

  always @(*) begin
    if (u_larger) begin
      x_fold = u_pos[FW-1] ? u_neg : u_pos;
      y_fold = u_pos[FW-1] ? v_neg : v_pos;
    end else begin
      x_fold = v_pos[FW-1] ? v_neg : v_pos;
      y_fold = v_pos[FW-1] ? u_pos : u_neg;
    end
  end

  reg signed [VW-1:0] x_s11;
  reg signed [VW-1:0] y_s11;
  reg                 valid_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_s11     <= {VW{1'b0}};
      y_s11     <= {VW{1'b0}};
      valid_s11 <= 1'b0;
    end else begin
      x_s11     <= {{(VW - FW) {x_fold[FW-1]}}, x_fold};
      y_s11     <= {{(VW - FW) {y_fold[FW-1]}}, y_fold};
      valid_s11 <= last_s10 && !cancel_s9;
    end
  end

  // vectoring steps 1 and 2
  wire                 up1 = !y_s11[VW-1];
  wire signed [VW-1:0] x1 = up1 ? x_s11 + (y_s11 >>> 1) : x_s11 - (y_s11 >>> 1);
  wire signed [VW-1:0] y1 = up1 ? y_s11 - (x_s11 >>> 1) : y_s11 + (x_s11 >>> 1);
  wire                 up2 = !y1[VW-1];
  wire signed [VW-1:0] x2 = up2 ? x1 + (y1 >>> 2) : x1 - (y1 >>> 2);
  wire signed [VW-1:0] y2 = up2 ? y1 - (x1 >>> 2) : y1 + (x1 >>> 2);

  reg signed  [VW-1:0] x_s12;
  reg signed  [VW-1:0] y_s12;
  reg                  up1_s12;
  reg                  up2_s12;
  reg                  level_s12;
  reg                  valid_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_s12     <= {VW{1'b0}};
      y_s12     <= {VW{1'b0}};
      up1_s12   <= 1'b0;
      up2_s12   <= 1'b0;
      level_s12 <= 1'b0;
      valid_s12 <= 1'b0;
    end else begin
      x_s12     <= x2;
      y_s12     <= y2;
      up1_s12   <= up1;
      up2_s12   <= up2;
      level_s12 <= x_s11 >= LEVEL;
      valid_s12 <= valid_s11 && !cancel_s9;
    end
  end

  // steps 3 and 4 need only the signs of y, so the last step takes no adder
  wire up3 = !y_s12[VW-1];
  wire signed [VW-1:0] y3 = up3 ? y_s12 - (x_s12 >>> 3) : y_s12 + (x_s12 >>> 3);
  wire up4 = !y3[VW-1];
  wire signed [EW:0] est = (up1_s12 ? ANGLE1 : -ANGLE1) + (up2_s12 ? ANGLE2 : -ANGLE2) +
      (up3 ? ANGLE3 : -ANGLE3) + (up4 ? ANGLE4 : -ANGLE4);
  wire [EW:0] est_mag = est[EW] ? -est : est;
  wire kick_go = valid_s12 && !cancel_s9 && level_s12 && est_mag >= {1'b0, csr_tone_thr_i};

  // kick shares in the two cycles that load the loop words of b + 13 and b + 14
  // A start reported in the cycle of the first share still cancels the kick. A later one finds the first
  // share in the loop already.
  reg [1:0] kick_left_q;
  wire kick_cancel = kick_left_q == KICK_FIRST && cancel_s9;

  // read age of the intake on the port
  // A share loads the word of the intake two cycles after the one on the port, and a read start after
  // b + 4 reaches stage 9 too late to cancel it. So a share also needs the read on the port to have
  // started at or before b, or a short gap would let it into the next read.
  reg [AGE_W-1:0] port_age_q;
  wire [AGE_W-1:0] port_age = eq_xrd_i && eq_xsor_i ? {AGE_W{1'b0}} : port_age_q;
  wire [AGE_W-1:0] share_age = kick_left_q == KICK_FIRST ? SHARE_AGE : SHARE_AGE + 1'b1;
  wire kick_stale = port_age < share_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_age_q <= AGE_MAX;
    end else begin
      port_age_q <= port_age == AGE_MAX ? AGE_MAX : port_age + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kick_left_q        <= 2'd0;
      itr_kick_est_s13_o <= {EW{1'b0}};
    end else if (kick_go) begin
      kick_left_q        <= KICK_FIRST;
      itr_kick_est_s13_o <= est[EW-1:0];
    end else if (kick_cancel) begin
      kick_left_q <= 2'd0;
    end else if (kick_left_q != 2'd0) begin
      kick_left_q <= kick_left_q - 1'b1;
    end
  end

  assign itr_kick_s13_o = kick_left_q != 2'd0 && !kick_cancel && !kick_stale;

endmodule
