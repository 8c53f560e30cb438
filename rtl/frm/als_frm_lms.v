module als_frm_lms (
    input wire clk,
    input wire rst_n,

    input wire        csr_lms_en_i,
    input wire        csr_lms_kd_i,
    input wire [63:0] csr_tgt0_i,
    input wire [63:0] csr_tgt1_i,

    input wire        rd_s2_i,
    input wire        sor_s2_i,
    input wire [ 1:0] phase_s2_i,
    input wire [ 1:0] kind1_s2_i,
    input wire [ 3:0] bin1_s2_i,
    input wire        noslip_s2_i,
    input wire        bank_s2_i,
    input wire [ 7:0] y1_s2_i,
    input wire [23:0] y2_s2_i,
    input wire [ 2:0] vld2_s2_i,
    input wire [ 1:0] dec1_s2_i,
    input wire [ 2:0] dec2_s2_i,

    input wire       dat1_s3_i,
    input wire [2:0] dat2_s3_i,

    input wire [1:0] kb1_s4_i,
    input wire [1:0] kv1_s4_i,
    input wire [2:0] kb2_s4_i,
    input wire [2:0] kv2_s4_i,

    output reg       frm_lms_vld_o,
    output reg [8:0] frm_lms_e1_o,
    output reg [8:0] frm_lms_e2_o,
    output reg       frm_lms_bank_o
);

  `include "als_defs.vh"

  localparam integer TERM_W = 16;
  localparam integer SUM_W = 18;
  localparam signed [SUM_W-1:0] ERR_HI = (1 <<< (ALS_LMS_E_W - 1)) - 1;
  localparam signed [SUM_W-1:0] ERR_LO = -(1 <<< (ALS_LMS_E_W - 1));

  integer i;
  integer n;

  reg rd_s3_q;
  reg sor_s3_q;
  reg [1:0] phase_s3_q;
  reg [1:0] kind1_s3_q;
  reg noslip_s3_q;
  reg [3:0] bin_s3_q;
  reg bank_s3_q;
  reg [ALS_TGT_WORD_W-1:0] tgt_s3_q;
  reg [ALS_Y_W-1:0] y1_s3_q;
  reg [ALS_Y2_W-1:0] y2_s3_q;
  reg [2:0] vld2_s3_q;
  reg [1:0] dec1_s3_q;
  reg [2:0] dec2_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s3_q <= 1'b0;
      sor_s3_q <= 1'b0;
      phase_s3_q <= 2'd0;
      kind1_s3_q <= 2'd0;
      noslip_s3_q <= 1'b0;
      bin_s3_q <= 4'd0;
      bank_s3_q <= 1'b0;
      tgt_s3_q <= {ALS_TGT_WORD_W{1'b0}};
      y1_s3_q <= {ALS_Y_W{1'b0}};
      y2_s3_q <= {ALS_Y2_W{1'b0}};
      vld2_s3_q <= 3'd0;
      dec1_s3_q <= 2'd0;
      dec2_s3_q <= 3'd0;
    end else begin
      rd_s3_q <= rd_s2_i;
      sor_s3_q <= sor_s2_i;
      phase_s3_q <= phase_s2_i;
      kind1_s3_q <= kind1_s2_i;
      noslip_s3_q <= noslip_s2_i;
      bin_s3_q <= bin1_s2_i;
      bank_s3_q <= bank_s2_i;
      tgt_s3_q <= bank_s2_i ? csr_tgt1_i : csr_tgt0_i;
      y1_s3_q <= y1_s2_i;
      y2_s3_q <= y2_s2_i;
      vld2_s3_q <= vld2_s2_i;
      dec1_s3_q <= dec1_s2_i;
      dec2_s3_q <= dec2_s2_i;
    end
  end

  // decision history, newest bit first
  reg [2:0] dec2_hist_q;
  reg dec1_hist_q;
  reg [2:0] dec2_hist;
  reg [1:0] last_t2;
  always @* begin
    dec2_hist = sor_s3_q ? 3'd0 : dec2_hist_q;
    last_t2   = 2'd0;
    for (i = 0; i < 3; i = i + 1) begin
      if (vld2_s3_q[i]) begin
        dec2_hist = {dec2_hist[1:0], dec2_s3_q[i]};
        last_t2   = i[1:0];
      end
    end
  end

  reg go_s4_q;
  reg sor_s4_q;
  reg rd_s4_q;
  reg bank_s4_q;
  reg [2:0] vld2_s4_q;
  reg [2:0] dec1_s4_q;
  reg [2:0] dec2_s4_q;
  reg [ALS_Y_W-1:0] y1_s4_q;
  reg [ALS_Y_W-1:0] y2_s4_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec2_hist_q <= 3'd0;
      dec1_hist_q <= 1'b0;
      go_s4_q <= 1'b0;
      sor_s4_q <= 1'b0;
      rd_s4_q <= 1'b0;
      bank_s4_q <= 1'b0;
      vld2_s4_q <= 3'd0;
      dec1_s4_q <= 3'd0;
      dec2_s4_q <= 3'd0;
      y1_s4_q <= {ALS_Y_W{1'b0}};
      y2_s4_q <= {ALS_Y_W{1'b0}};
    end else begin
      if (rd_s3_q) begin
        dec2_hist_q <= dec2_hist;
        dec1_hist_q <= dec1_s3_q[1];
      end
      go_s4_q <= rd_s3_q && phase_s3_q == 2'd0 && kind1_s3_q != 2'd2 && noslip_s3_q && dat1_s3_i &&
          dat2_s3_i[last_t2];
      sor_s4_q <= sor_s3_q;
      rd_s4_q <= rd_s3_q;
      bank_s4_q <= bank_s3_q;
      vld2_s4_q <= vld2_s3_q;
      dec1_s4_q <= {sor_s3_q ? 1'b0 : dec1_hist_q, dec1_s3_q[0], dec1_s3_q[1]};
      dec2_s4_q <= dec2_hist;
      y1_s4_q <= y1_s3_q;
      y2_s4_q <= y2_s3_q[ALS_Y_W*last_t2+:ALS_Y_W];
    end
  end

  // known-bit history, newest bit first
  reg kb1_hist_q;
  reg kv1_hist_q;
  reg [2:0] kb2_hist_q;
  reg [2:0] kv2_hist_q;
  reg [2:0] kb2_hist;
  reg [2:0] kv2_hist;
  always @* begin
    kb2_hist = sor_s4_q ? 3'd0 : kb2_hist_q;
    kv2_hist = sor_s4_q ? 3'd0 : kv2_hist_q;
    for (n = 0; n < 3; n = n + 1) begin
      if (vld2_s4_q[n]) begin
        kb2_hist = {kb2_hist[1:0], kb2_s4_i[n]};
        kv2_hist = {kv2_hist[1:0], kv2_s4_i[n]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb1_hist_q <= 1'b0;
      kv1_hist_q <= 1'b0;
      kb2_hist_q <= 3'd0;
      kv2_hist_q <= 3'd0;
    end else if (rd_s4_q) begin
      kb1_hist_q <= kb1_s4_i[1];
      kv1_hist_q <= kv1_s4_i[1];
      kb2_hist_q <= kb2_hist;
      kv2_hist_q <= kv2_hist;
    end
  end

  wire [2:0] kb1 = {sor_s4_q ? 1'b0 : kb1_hist_q, kb1_s4_i[0], kb1_s4_i[1]};
  wire [2:0] kv1 = {sor_s4_q ? 1'b0 : kv1_hist_q, kv1_s4_i[0], kv1_s4_i[1]};

  // interpolated target terms for the step's bin
  wire signed [ALS_TGT_W-1:0] g0 = tgt_s3_q[ALS_TGT_G0_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] g1 = tgt_s3_q[ALS_TGT_G1_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] f0 = tgt_s3_q[ALS_TGT_F0_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] f1 = tgt_s3_q[ALS_TGT_F1_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] c0 = tgt_s3_q[ALS_TGT_C0_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] c1 = tgt_s3_q[ALS_TGT_C1_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] d0 = tgt_s3_q[ALS_TGT_D0_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] d1 = tgt_s3_q[ALS_TGT_D1_LSB+:ALS_TGT_W];
  wire signed [6:0] wt = {2'b00, bin_s3_q, 1'b1};
  wire signed [6:0] wt_rest = 7'sd32 - wt;

  reg signed [TERM_W-1:0] term1_s4_q[0:4];
  reg signed [TERM_W-1:0] term2_s4_q[0:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term1_s4_q[0] <= {TERM_W{1'b0}};
      term1_s4_q[1] <= {TERM_W{1'b0}};
      term1_s4_q[2] <= {TERM_W{1'b0}};
      term1_s4_q[3] <= {TERM_W{1'b0}};
      term1_s4_q[4] <= {TERM_W{1'b0}};
      term2_s4_q[0] <= {TERM_W{1'b0}};
      term2_s4_q[1] <= {TERM_W{1'b0}};
      term2_s4_q[2] <= {TERM_W{1'b0}};
      term2_s4_q[3] <= {TERM_W{1'b0}};
      term2_s4_q[4] <= {TERM_W{1'b0}};
    end else begin
      term1_s4_q[0] <= 16'sd32 * g0;
      term1_s4_q[1] <= 16'sd32 * g1;
      term1_s4_q[2] <= wt * c0;
      term1_s4_q[3] <= wt_rest * c0 + wt * c1;
      term1_s4_q[4] <= wt_rest * c1;
      term2_s4_q[0] <= 16'sd32 * f0;
      term2_s4_q[1] <= 16'sd32 * f1;
      term2_s4_q[2] <= wt_rest * d0;
      term2_s4_q[3] <= wt * d0 + wt_rest * d1;
      term2_s4_q[4] <= wt * d1;
    end
  end

  // decided bits and the gate
  wire [2:0] bits1 = csr_lms_kd_i ? kb1 : dec1_s4_q;
  wire [2:0] bits2 = csr_lms_kd_i ? kb2_hist : dec2_s4_q;
  wire known_ok = &kv1 && &kv2_hist;
  wire go = csr_lms_en_i && go_s4_q && (!csr_lms_kd_i || known_ok);

  // expected values, bits in order k, k-1, k-2 and j, j-1, j-2
  function automatic signed [SUM_W-1:0] signed_term;
    input signed [TERM_W-1:0] term;
    input bit_value;
    begin
      signed_term = bit_value ? {{(SUM_W - TERM_W) {term[TERM_W-1]}}, term} :
          -{{(SUM_W - TERM_W) {term[TERM_W-1]}}, term};
    end
  endfunction

  wire signed [SUM_W-1:0] sum1 = signed_term(
      term1_s4_q[0], bits1[1]
  ) + signed_term(
      term1_s4_q[1], bits1[2]
  ) + signed_term(
      term1_s4_q[2], bits2[0]
  ) + signed_term(
      term1_s4_q[3], bits2[1]
  ) + signed_term(
      term1_s4_q[4], bits2[2]
  );
  wire signed [SUM_W-1:0] sum2 = signed_term(
      term2_s4_q[0], bits2[0]
  ) + signed_term(
      term2_s4_q[1], bits2[1]
  ) + signed_term(
      term2_s4_q[2], bits1[0]
  ) + signed_term(
      term2_s4_q[3], bits1[1]
  ) + signed_term(
      term2_s4_q[4], bits1[2]
  );

  reg go_s5_q;
  reg bank_s5_q;
  reg [ALS_Y_W-1:0] y1_s5_q;
  reg [ALS_Y_W-1:0] y2_s5_q;
  reg signed [SUM_W-1:0] sum1_s5_q;
  reg signed [SUM_W-1:0] sum2_s5_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_s5_q   <= 1'b0;
      bank_s5_q <= 1'b0;
      y1_s5_q   <= {ALS_Y_W{1'b0}};
      y2_s5_q   <= {ALS_Y_W{1'b0}};
      sum1_s5_q <= {SUM_W{1'b0}};
      sum2_s5_q <= {SUM_W{1'b0}};
    end else begin
      go_s5_q   <= go;
      bank_s5_q <= bank_s4_q;
      y1_s5_q   <= y1_s4_q;
      y2_s5_q   <= y2_s4_q;
      sum1_s5_q <= sum1;
      sum2_s5_q <= sum2;
    end
  end

  // round to the sample scale, error, saturate
  wire signed [SUM_W-1:0] exp1 = (sum1_s5_q + 18'sd16) >>> 5;
  wire signed [SUM_W-1:0] exp2 = (sum2_s5_q + 18'sd16) >>> 5;
  wire signed [SUM_W-1:0] err1 = {{(SUM_W - ALS_Y_W) {y1_s5_q[ALS_Y_W-1]}}, y1_s5_q} - exp1;
  wire signed [SUM_W-1:0] err2 = {{(SUM_W - ALS_Y_W) {y2_s5_q[ALS_Y_W-1]}}, y2_s5_q} - exp2;

  function automatic [ALS_LMS_E_W-1:0] sat9;
    input signed [SUM_W-1:0] value;
    begin
      if (value > ERR_HI) begin
        sat9 = ALS_LMS_E_MAX;
      end else if (value < ERR_LO) begin
        sat9 = ALS_LMS_E_MIN;
      end else begin
        sat9 = value[ALS_LMS_E_W-1:0];
      end
    end
  endfunction

  wire [ALS_LMS_E_W-1:0] err1_sat = sat9(err1);
  wire [ALS_LMS_E_W-1:0] err2_sat = sat9(err2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_lms_vld_o  <= 1'b0;
      frm_lms_e1_o   <= {ALS_LMS_E_W{1'b0}};
      frm_lms_e2_o   <= {ALS_LMS_E_W{1'b0}};
      frm_lms_bank_o <= 1'b0;
    end else begin
      frm_lms_vld_o  <= go_s5_q;
      frm_lms_e1_o   <= go_s5_q ? err1_sat : {ALS_LMS_E_W{1'b0}};
      frm_lms_e2_o   <= go_s5_q ? err2_sat : {ALS_LMS_E_W{1'b0}};
      frm_lms_bank_o <= bank_s5_q;
    end
  end

endmodule
