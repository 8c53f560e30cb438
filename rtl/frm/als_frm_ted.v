module als_frm_ted (
    input wire clk,
    input wire rst_n,

    input wire        rd_s1_i,
    input wire        sor_s1_i,
    input wire        bank_s1_i,
    input wire [ 2:0] vld_s1_i,
    input wire [ 2:0] dec_s1_i,
    input wire [23:0] y2_s1_i,
    input wire [29:0] x2_s1_i,
    input wire [15:0] own0_i,
    input wire [15:0] own1_i,

    output reg        frm_ted_vld_o,
    output reg [10:0] frm_ted_o
);

  `include "als_defs.vh"

  localparam integer D_W = ALS_TGT_W + 2;
  localparam integer Z_W = ALS_X2_W;
  localparam integer Z2_W = ALS_T2_LANES * Z_W;
  localparam integer PROD_W = Z_W + D_W;
  localparam integer SUM_W = PROD_W + 3;
  localparam signed [SUM_W-1:0] TED_HI = (1 <<< (ALS_TED_W - 1)) - 1;
  localparam signed [SUM_W-1:0] TED_LO = -(1 <<< (ALS_TED_W - 1));

  // own target of track 2 for this cycle's samples
  wire [ALS_TGT_PAIR_W-1:0] own = bank_s1_i ? own1_i : own0_i;
  wire [ALS_TGT_W-1:0] f0 = own[0+:ALS_TGT_W];
  wire [ALS_TGT_W-1:0] f1 = own[ALS_TGT_W+:ALS_TGT_W];
  wire signed [D_W-1:0] f0_ext = {{2{f0[ALS_TGT_W-1]}}, f0};
  wire signed [D_W-1:0] f1_ext = {{2{f1[ALS_TGT_W-1]}}, f1};

  // samples without their cross-track part
  reg [Z2_W-1:0] z;
  always @* begin : p_clean
    integer i;
    for (i = 0; i < 3; i = i + 1) begin
      z[i*Z_W+:Z_W] = {{(Z_W - ALS_Y_W) {y2_s1_i[i*ALS_Y_W+ALS_Y_W-1]}}, y2_s1_i[i*ALS_Y_W+:ALS_Y_W]} -
          x2_s1_i[i*Z_W+:Z_W];
    end
  end

  reg [Z_W-1:0] z_last_q;
  reg dec_last_q;
  reg [D_W-1:0] shaped_last_q;

  // operands of z[j-1] D[j] - z[j] D[j-1], history over the read
  reg [Z_W-1:0] z_prev;
  reg dec_prev;
  reg [D_W-1:0] shaped_prev;
  reg [D_W-1:0] shaped_cur;
  reg [Z2_W-1:0] z_old;
  reg [Z2_W-1:0] z_new;
  reg [3*D_W-1:0] d_old;
  reg [3*D_W-1:0] d_new;
  always @* begin : p_operands
    integer i;
    z_prev = sor_s1_i ? {Z_W{1'b0}} : z_last_q;
    dec_prev = sor_s1_i ? 1'b0 : dec_last_q;
    shaped_prev = sor_s1_i ? -(f0_ext + f1_ext) : shaped_last_q;
    shaped_cur = shaped_prev;
    z_old = {Z2_W{1'b0}};
    z_new = {Z2_W{1'b0}};
    d_old = {3 * D_W{1'b0}};
    d_new = {3 * D_W{1'b0}};
    for (i = 0; i < 3; i = i + 1) begin
      if (vld_s1_i[i]) begin
        shaped_cur = (dec_s1_i[i] ? f0_ext : -f0_ext) + (dec_prev ? f1_ext : -f1_ext);
        z_old[i*Z_W+:Z_W] = z_prev;
        z_new[i*Z_W+:Z_W] = z[i*Z_W+:Z_W];
        d_old[i*D_W+:D_W] = shaped_prev;
        d_new[i*D_W+:D_W] = shaped_cur;
        z_prev = z[i*Z_W+:Z_W];
        dec_prev = dec_s1_i[i];
        shaped_prev = shaped_cur;
      end
    end
  end

  reg [Z2_W-1:0] z_old_s2_q;
  reg [Z2_W-1:0] z_new_s2_q;
  reg [3*D_W-1:0] d_old_s2_q;
  reg [3*D_W-1:0] d_new_s2_q;
  reg rd_s2_q;
  reg [6*PROD_W-1:0] prod_s3_q;
  reg rd_s3_q;

  // products
  reg [6*PROD_W-1:0] prod_s2;
  always @* begin : p_products
    integer i;
    for (i = 0; i < 3; i = i + 1) begin
      prod_s2[(2*i)*PROD_W+:PROD_W] = $signed(z_old_s2_q[i*Z_W+:Z_W]) *
          $signed(d_new_s2_q[i*D_W+:D_W]);
      prod_s2[(2*i+1)*PROD_W+:PROD_W] = $signed(z_new_s2_q[i*Z_W+:Z_W]) *
          $signed(d_old_s2_q[i*D_W+:D_W]);
    end
  end

  // sum, rounding and saturation
  reg signed [SUM_W-1:0] sum_s3;
  reg signed [SUM_W-1:0] scaled_s3;
  always @* begin : p_sum
    integer i;
    sum_s3 = 16;
    for (i = 0; i < 3; i = i + 1) begin
      sum_s3 = sum_s3 + {{3{prod_s3_q[(2*i+1)*PROD_W-1]}}, prod_s3_q[(2*i)*PROD_W+:PROD_W]} -
          {{3{prod_s3_q[(2*i+2)*PROD_W-1]}}, prod_s3_q[(2*i+1)*PROD_W+:PROD_W]};
    end
    scaled_s3 = sum_s3 >>> 5;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_last_q <= {Z_W{1'b0}};
      dec_last_q <= 1'b0;
      shaped_last_q <= {D_W{1'b0}};
      z_old_s2_q <= {Z2_W{1'b0}};
      z_new_s2_q <= {Z2_W{1'b0}};
      d_old_s2_q <= {3 * D_W{1'b0}};
      d_new_s2_q <= {3 * D_W{1'b0}};
      rd_s2_q <= 1'b0;
      prod_s3_q <= {6 * PROD_W{1'b0}};
      rd_s3_q <= 1'b0;
      frm_ted_vld_o <= 1'b0;
      frm_ted_o <= {ALS_TED_W{1'b0}};
    end else begin
      if (rd_s1_i) begin
        z_last_q <= z_prev;
        dec_last_q <= dec_prev;
        shaped_last_q <= shaped_prev;
      end
      z_old_s2_q <= rd_s1_i ? z_old : {Z2_W{1'b0}};
      z_new_s2_q <= rd_s1_i ? z_new : {Z2_W{1'b0}};
      d_old_s2_q <= d_old;
      d_new_s2_q <= d_new;
      rd_s2_q <= rd_s1_i;
      prod_s3_q <= prod_s2;
      rd_s3_q <= rd_s2_q;
      frm_ted_vld_o <= rd_s3_q;
      if (scaled_s3 > TED_HI) begin
        frm_ted_o <= ALS_TED_MAX;
      end else if (scaled_s3 < TED_LO) begin
        frm_ted_o <= ALS_TED_MIN;
      end else begin
        frm_ted_o <= scaled_s3[ALS_TED_W-1:0];
      end
    end
  end

endmodule
