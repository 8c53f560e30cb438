module als_itr_ted (
    input wire clk,
    input wire rst_n,

    input wire [23:0] itr_r1_s8_i,
    input wire [23:0] itr_r2_s8_i,
    input wire [ 1:0] itr_count_s8_i,
    input wire        itr_sor_s8_i,
    input wire [23:0] csr_preeq_i,
    input wire        csr_tone_xacq_i,
    input wire [ 3:0] csr_tone_cross_i,

    output reg [10:0] itr_ted_acq_s10_o
);

  `include "als_defs.vh"

  localparam integer LANES = ALS_T2_LANES;
  localparam integer RW = ALS_RI_W;
  localparam integer QW = ALS_TONE_Q_W;
  localparam integer SUM_W = 2 * RW + 2;
  localparam integer TERM_W = ALS_TED_W + 1;
  localparam signed [SUM_W-1:0] ROUND = 64;
  localparam signed [SUM_W-1:0] Z_MAX = (1 <<< (RW - 1)) - 1;
  localparam signed [SUM_W-1:0] Z_MIN = -(1 <<< (RW - 1));
  localparam signed [QW-1:0] Q_ROUND = 8;
  localparam signed [QW-1:0] A_MAX = (1 <<< (RW - 1)) - 1;
  localparam signed [QW-1:0] A_MIN = -(1 <<< (RW - 1));
  localparam signed [TERM_W-1:0] TED_MAX = (1 <<< (ALS_TED_W - 1)) - 1;
  localparam signed [TERM_W-1:0] TED_MIN = -(1 <<< (ALS_TED_W - 1));

  integer i;
  integer j;
  integer k;
  integer n;
  integer m;

  // acquisition samples, crosstalk-free with XACQ
  // The rounded sample takes one short adder after q, so that stage 9 starts the pre-equalizer at a flop.
  reg signed [QW-1:0] r2_wide;
  reg signed [QW-1:0] q_round;
  reg signed [QW-1:0] a_wide;
  reg [RW-1:0] a_next[0:LANES-1];
  reg [RW*LANES-1:0] a_s9;
  reg [1:0] count_s9;
  reg sor_s9;

  always @(*) begin
    for (n = 0; n < LANES; n = n + 1) begin
      r2_wide = {{(QW - RW) {itr_r2_s8_i[n*RW+RW-1]}}, itr_r2_s8_i[n*RW+:RW]};
      q_round = (r2_wide <<< 4) + Q_ROUND -
          $signed({1'b0, csr_tone_cross_i}) * $signed(itr_r1_s8_i[n*RW+:RW]);
      a_wide = q_round >>> 4;
      if (!csr_tone_xacq_i) begin
        a_next[n] = itr_r2_s8_i[n*RW+:RW];
      end else if (a_wide > A_MAX) begin
        a_next[n] = A_MAX[RW-1:0];
      end else if (a_wide < A_MIN) begin
        a_next[n] = A_MIN[RW-1:0];
      end else begin
        a_next[n] = a_wide[RW-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_s9     <= {RW * LANES{1'b0}};
      count_s9 <= 2'd0;
      sor_s9   <= 1'b0;
    end else begin
      for (m = 0; m < LANES; m = m + 1) begin
        a_s9[m*RW+:RW] <= a_next[m];
      end
      count_s9 <= itr_count_s8_i;
      sor_s9   <= itr_sor_s8_i;
    end
  end

  // sample history, cleared at the start of a read
  reg [RW-1:0] hist1_q;
  reg [RW-1:0] hist2_q;

  wire [RW-1:0] hist1 = sor_s9 ? {RW{1'b0}} : hist1_q;
  wire [RW-1:0] hist2 = sor_s9 ? {RW{1'b0}} : hist2_q;
  wire [RW*(LANES+2)-1:0] seq = {a_s9, hist1, hist2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist1_q <= {RW{1'b0}};
      hist2_q <= {RW{1'b0}};
    end else begin
      case (count_s9)
        2'd0: begin
          hist1_q <= hist1;
          hist2_q <= hist2;
        end
        2'd1: begin
          hist1_q <= a_s9[0+:RW];
          hist2_q <= hist1;
        end
        2'd2: begin
          hist1_q <= a_s9[RW+:RW];
          hist2_q <= a_s9[0+:RW];
        end
        default: begin
          hist1_q <= a_s9[2*RW+:RW];
          hist2_q <= a_s9[RW+:RW];
        end
      endcase
    end
  end

  // pre-equalizer
  // Taps are registered here so that the three-product sum starts at a local flop.
  reg [3*RW-1:0] taps_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q <= {3 * RW{1'b0}};
    end else begin
      taps_q <= csr_preeq_i;
    end
  end

  wire signed [RW-1:0] tap0 = taps_q[0+:RW];
  wire signed [RW-1:0] tap1 = taps_q[RW+:RW];
  wire signed [RW-1:0] tap2 = taps_q[2*RW+:RW];

  reg signed [SUM_W-1:0] zsum[0:LANES-1];
  reg signed [SUM_W-1:0] zshift[0:LANES-1];
  reg [RW-1:0] znext[0:LANES-1];
  reg [RW-1:0] z_s10[0:LANES-1];
  reg [1:0] count_s10;
  reg sor_s10;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      zsum[i] = tap0 * $signed(seq[(i+2)*RW+:RW]) + tap1 * $signed(seq[(i+1)*RW+:RW]) +
          tap2 * $signed(seq[i*RW+:RW]) + ROUND;
      zshift[i] = zsum[i] >>> 7;
      if (zshift[i] > Z_MAX) begin
        znext[i] = Z_MAX[RW-1:0];
      end else if (zshift[i] < Z_MIN) begin
        znext[i] = Z_MIN[RW-1:0];
      end else begin
        znext[i] = zshift[i][RW-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < LANES; j = j + 1) begin
        z_s10[j] <= {RW{1'b0}};
      end
      count_s10 <= 2'd0;
      sor_s10   <= 1'b0;
    end else begin
      for (j = 0; j < LANES; j = j + 1) begin
        z_s10[j] <= znext[j];
      end
      count_s10 <= count_s9;
      sor_s10   <= sor_s9;
    end
  end

  // sign decisions and the timing error of the cycle
  // The error leaves combinationally in stage 10, where the loop registers it with its gain.
  reg        [    RW-1:0] zlast_q;
  reg                     dlast_q;

  reg signed [TERM_W-1:0] zseq    [0:LANES];
  reg        [   LANES:0] dseq;
  reg signed [TERM_W-1:0] ted;

  always @(*) begin
    zseq[0] = sor_s10 ? {TERM_W{1'b0}} : {{(TERM_W - RW) {zlast_q[RW-1]}}, zlast_q};
    dseq[0] = sor_s10 ? 1'b0 : dlast_q;
    for (k = 0; k < LANES; k = k + 1) begin
      zseq[k+1] = {{(TERM_W - RW) {z_s10[k][RW-1]}}, z_s10[k]};
      dseq[k+1] = !z_s10[k][RW-1];
    end
    ted = {TERM_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (k < {30'd0, count_s10}) begin
        ted = ted + (dseq[k+1] ? zseq[k] : -zseq[k]) - (dseq[k] ? zseq[k+1] : -zseq[k+1]);
      end
    end
    if (ted > TED_MAX) begin
      itr_ted_acq_s10_o = TED_MAX[ALS_TED_W-1:0];
    end else if (ted < TED_MIN) begin
      itr_ted_acq_s10_o = TED_MIN[ALS_TED_W-1:0];
    end else begin
      itr_ted_acq_s10_o = ted[ALS_TED_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zlast_q <= {RW{1'b0}};
      dlast_q <= 1'b0;
    end else begin
      zlast_q <= zseq[count_s10][RW-1:0];
      dlast_q <= dseq[count_s10];
    end
  end

endmodule
