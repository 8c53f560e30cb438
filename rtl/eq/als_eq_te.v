module als_eq_te (
    input wire clk,
    input wire rst_n,

    input wire [15:0] y1_s12_i,
    input wire        rd_s12_i,
    input wire        sor_s12_i,
    input wire        bank_s12_i,

    input wire [15:0] csr_tgt0_i,
    input wire [15:0] csr_tgt1_i,

    input wire [1:0] frm_dec1_i,
    input wire       frm_dec1_vld_i,

    output reg       te_valid_o,
    output reg [9:0] te_data_o
);

  `include "als_defs.vh"

  localparam integer DLY = ALS_FRM_DEC_LAT;
  localparam integer PAIR_W = ALS_LANES * ALS_Y_W;
  localparam integer SHAPE_W = ALS_TGT_W + 2;
  localparam integer PROD_W = ALS_Y_W + SHAPE_W + 1;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer TE_SHIFT = 5;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (TE_SHIFT - 1);
  localparam signed [SUM_W-1:0] TE_MAX = (1 <<< (ALS_TE_W - 1)) - 1;
  localparam signed [SUM_W-1:0] TE_MIN = -(1 <<< (ALS_TE_W - 1));

  // wait for the decisions
  reg [PAIR_W*DLY-1:0] y1_q;
  reg [DLY-1:0] rd_q;
  reg [DLY-1:0] sor_q;
  reg [DLY-1:0] bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q   <= {DLY{1'b0}};
      sor_q  <= {DLY{1'b0}};
      bank_q <= {DLY{1'b0}};
    end else begin
      rd_q   <= {rd_q[DLY-2:0], rd_s12_i};
      sor_q  <= {sor_q[DLY-2:0], sor_s12_i};
      bank_q <= {bank_q[DLY-2:0], bank_s12_i};
    end
  end

  always @(posedge clk) begin
    y1_q <= {y1_q[PAIR_W*(DLY-1)-1:0], y1_s12_i};
  end

  wire rd_s15 = rd_q[DLY-1];
  wire sor_s15 = sor_q[DLY-1];
  wire [ALS_TGT_PAIR_W-1:0] tgt_s15 = bank_q[DLY-1] ? csr_tgt1_i : csr_tgt0_i;
  wire [ALS_Y_W-1:0] y0_s15 = y1_q[PAIR_W*(DLY-1)+:ALS_Y_W];
  wire [ALS_Y_W-1:0] y1_s15 = y1_q[PAIR_W*(DLY-1)+ALS_Y_W+:ALS_Y_W];

  // own target taps as decision weights
  wire [ALS_TGT_W-1:0] g0 = tgt_s15[0+:ALS_TGT_W];
  wire [ALS_TGT_W-1:0] g1 = tgt_s15[ALS_TGT_W+:ALS_TGT_W];
  wire [SHAPE_W-1:0] g0_pos = {{2{g0[ALS_TGT_W-1]}}, g0};
  wire [SHAPE_W-1:0] g1_pos = {{2{g1[ALS_TGT_W-1]}}, g1};
  wire [SHAPE_W-1:0] g0_neg = -g0_pos;
  wire [SHAPE_W-1:0] g1_neg = -g1_pos;

  // last sample, decision and shaped decision of the previous cycle
  reg [ALS_Y_W-1:0] last_y_q;
  reg last_a_q;
  reg [SHAPE_W-1:0] last_s_q;

  wire [ALS_Y_W-1:0] prev_y_s15 = sor_s15 ? {ALS_Y_W{1'b0}} : last_y_q;
  wire prev_a_s15 = sor_s15 ? 1'b0 : last_a_q;
  wire [SHAPE_W-1:0] prev_s_s15 = sor_s15 ? g0_neg + g1_neg : last_s_q;

  wire [SHAPE_W-1:0] s0_s15 = (frm_dec1_i[0] ? g0_pos : g0_neg) + (prev_a_s15 ? g1_pos : g1_neg);
  wire [SHAPE_W-1:0] s1_s15 = (frm_dec1_i[1] ? g0_pos : g0_neg) + (frm_dec1_i[0] ? g1_pos : g1_neg);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_y_q <= {ALS_Y_W{1'b0}};
      last_a_q <= 1'b0;
      last_s_q <= {SHAPE_W{1'b0}};
    end else if (frm_dec1_vld_i) begin
      last_y_q <= y1_s15;
      last_a_q <= frm_dec1_i[1];
      last_s_q <= s1_s15;
    end
  end

  // y1[k-1] S[k] - y1[k] S[k-1] over the cycle, regrouped as y0 (S1 - Sp) + S0 (yp - y1)
  reg rd_s16;
  reg rd_s17;
  reg signed [ALS_Y_W-1:0] y0_s16;
  reg signed [SHAPE_W-1:0] s0_s16;
  reg signed [SHAPE_W:0] ds_s16;
  reg signed [ALS_Y_W:0] dy_s16;
  reg signed [PROD_W-1:0] p0_s17;
  reg signed [PROD_W-1:0] p1_s17;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s16 <= 1'b0;
      rd_s17 <= 1'b0;
    end else begin
      rd_s16 <= rd_s15;
      rd_s17 <= rd_s16;
    end
  end

  wire signed [PROD_W-1:0] y0_wide = {{(PROD_W - ALS_Y_W) {y0_s16[ALS_Y_W-1]}}, y0_s16};
  wire signed [PROD_W-1:0] ds_wide = {{(PROD_W - SHAPE_W - 1) {ds_s16[SHAPE_W]}}, ds_s16};
  wire signed [PROD_W-1:0] s0_wide = {{(PROD_W - SHAPE_W) {s0_s16[SHAPE_W-1]}}, s0_s16};
  wire signed [PROD_W-1:0] dy_wide = {{(PROD_W - ALS_Y_W - 1) {dy_s16[ALS_Y_W]}}, dy_s16};

  always @(posedge clk) begin
    y0_s16 <= y0_s15;
    s0_s16 <= s0_s15;
    ds_s16 <= {s1_s15[SHAPE_W-1], s1_s15} - {prev_s_s15[SHAPE_W-1], prev_s_s15};
    dy_s16 <= {prev_y_s15[ALS_Y_W-1], prev_y_s15} - {y1_s15[ALS_Y_W-1], y1_s15};
    p0_s17 <= y0_wide * ds_wide;
    p1_s17 <= s0_wide * dy_wide;
  end

  // round, scale and saturate
  wire signed [SUM_W-1:0] sum_s17 = {p0_s17[PROD_W-1], p0_s17} + {p1_s17[PROD_W-1], p1_s17} + ROUND;
  wire signed [SUM_W-1:0] scaled_s17 = sum_s17 >>> TE_SHIFT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_valid_o <= 1'b0;
      te_data_o  <= {ALS_TE_W{1'b0}};
    end else begin
      te_valid_o <= rd_s17;
      if (!rd_s17) begin
        te_data_o <= {ALS_TE_W{1'b0}};
      end else if (scaled_s17 > TE_MAX) begin
        te_data_o <= TE_MAX[ALS_TE_W-1:0];
      end else if (scaled_s17 < TE_MIN) begin
        te_data_o <= TE_MIN[ALS_TE_W-1:0];
      end else begin
        te_data_o <= scaled_s17[ALS_TE_W-1:0];
      end
    end
  end

endmodule
