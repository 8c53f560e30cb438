module als_eq_fir #(
    parameter integer SAMPLE_W = 7,
    parameter integer SHIFT    = 7
) (
    input wire clk,

    input wire [          119:0] coef_a_i,
    input wire [          119:0] coef_b_i,
    input wire [12*SAMPLE_W-1:0] win_a_i,
    input wire [12*SAMPLE_W-1:0] win_b_i,
    input wire                   keep_s3_i,

    output reg [7:0] y_o
);

  `include "als_defs.vh"

  localparam integer PROD_W = ALS_COEF_W + SAMPLE_W;
  localparam integer SUM2_W = PROD_W + 2;
  localparam integer SUM3_W = PROD_W + 4;
  localparam integer SUM4_W = PROD_W + 5;
  localparam integer TERMS = 2 * ALS_TAPS;
  localparam integer GROUPS2 = TERMS / 4;
  localparam integer GROUPS3 = GROUPS2 / 3;
  localparam signed [SUM4_W-1:0] ROUND = 1 <<< (SHIFT - 1);
  localparam signed [SUM4_W-1:0] Y_MAX = (1 <<< (ALS_Y_W - 1)) - 1;
  localparam signed [SUM4_W-1:0] Y_MIN = -(1 <<< (ALS_Y_W - 1));

  wire [TERMS*ALS_COEF_W-1:0] coef = {coef_b_i, coef_a_i};
  wire [  TERMS*SAMPLE_W-1:0] win = {win_b_i, win_a_i};

  reg  [    TERMS*PROD_W-1:0] prod_s1;
  reg  [  GROUPS2*SUM2_W-1:0] sum_s2;
  reg  [  GROUPS3*SUM3_W-1:0] sum_s3;

  genvar n;
  generate
    // products
    for (n = 0; n < TERMS; n = n + 1) begin : g_prod
      wire [ALS_COEF_W-1:0] c = coef[n*ALS_COEF_W+:ALS_COEF_W];
      wire [SAMPLE_W-1:0] x = win[n*SAMPLE_W+:SAMPLE_W];
      wire signed [PROD_W-1:0] c_wide = {{SAMPLE_W{c[ALS_COEF_W-1]}}, c};
      wire signed [PROD_W-1:0] x_wide = {{ALS_COEF_W{x[SAMPLE_W-1]}}, x};

      always @(posedge clk) begin
        prod_s1[n*PROD_W+:PROD_W] <= c_wide * x_wide;
      end
    end

    // sums of four
    for (n = 0; n < GROUPS2; n = n + 1) begin : g_sum2
      wire [4*PROD_W-1:0] p = prod_s1[4*n*PROD_W+:4*PROD_W];
      wire [  SUM2_W-1:0] p0 = {{2{p[PROD_W-1]}}, p[0+:PROD_W]};
      wire [  SUM2_W-1:0] p1 = {{2{p[2*PROD_W-1]}}, p[PROD_W+:PROD_W]};
      wire [  SUM2_W-1:0] p2 = {{2{p[3*PROD_W-1]}}, p[2*PROD_W+:PROD_W]};
      wire [  SUM2_W-1:0] p3 = {{2{p[4*PROD_W-1]}}, p[3*PROD_W+:PROD_W]};

      always @(posedge clk) begin
        sum_s2[n*SUM2_W+:SUM2_W] <= p0 + p1 + p2 + p3;
      end
    end

    // sums of three
    for (n = 0; n < GROUPS3; n = n + 1) begin : g_sum3
      wire [3*SUM2_W-1:0] p = sum_s2[3*n*SUM2_W+:3*SUM2_W];
      wire [  SUM3_W-1:0] p0 = {{2{p[SUM2_W-1]}}, p[0+:SUM2_W]};
      wire [  SUM3_W-1:0] p1 = {{2{p[2*SUM2_W-1]}}, p[SUM2_W+:SUM2_W]};
      wire [  SUM3_W-1:0] p2 = {{2{p[3*SUM2_W-1]}}, p[2*SUM2_W+:SUM2_W]};

      always @(posedge clk) begin
        sum_s3[n*SUM3_W+:SUM3_W] <= p0 + p1 + p2;
      end
    end
  endgenerate

  // round, shift and saturate
  wire [SUM3_W-1:0] half0_s4 = sum_s3[0+:SUM3_W];
  wire [SUM3_W-1:0] half1_s4 = sum_s3[SUM3_W+:SUM3_W];
  wire signed [SUM4_W-1:0] total_s4 = {half0_s4[SUM3_W-1], half0_s4} + {half1_s4[SUM3_W-1], half1_s4} + ROUND;
  wire signed [SUM4_W-1:0] shifted_s4 = total_s4 >>> SHIFT;

  always @(posedge clk) begin
    if (!keep_s3_i) begin
      y_o <= 8'd0;
    end else if (shifted_s4 > Y_MAX) begin
      y_o <= Y_MAX[7:0];
    end else if (shifted_s4 < Y_MIN) begin
      y_o <= Y_MIN[7:0];
    end else begin
      y_o <= shifted_s4[7:0];
    end
  end

endmodule
