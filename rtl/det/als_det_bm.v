module als_det_bm #(
    parameter integer TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire             rec_vld_i,
    input wire [     46:0] rec_i,
    input wire             bwd_i,
    input wire [TAG_W-1:0] tag_i,

    input wire [ 3:0] csr_bm_shift_i,
    input wire [63:0] csr_tgt0_i,
    input wire [63:0] csr_tgt1_i,

    output wire [575:0] tab_o,
    output wire [  1:0] tab_type_o,

    output wire             bm_vld_o,
    output wire [      1:0] bm_type_o,
    output wire             bm_bwd_o,
    output wire [TAG_W-1:0] bm_tag_o,
    output wire [    575:0] bm_cand_o,
    output wire [    959:0] bm_diff_o
);

  `include "als_defs.vh"

  localparam integer PROD_W = 15;
  localparam integer SUM_W = 17;
  localparam integer D_W = 11;
  localparam integer SQ_W = 20;
  localparam integer DIFF_W = ALS_BM_W + 1;
  localparam integer COMBOS = 32;
  localparam integer BRANCHES = ALS_STATES * 4;
  localparam [8:0] BM_MAX = 9'd511;

  // step fields and target bank
  wire [1:0] step_type = rec_i[ALS_SR_TYPE_LSB+:2];
  wire [ALS_BIN_W-1:0] step_bin = rec_i[ALS_SR_BIN_LSB+:ALS_BIN_W];
  wire [ALS_TGT_WORD_W-1:0] target = rec_i[ALS_SR_BANK] ? csr_tgt1_i : csr_tgt0_i;

  // weight of the newer cross bit, 32 for track-2 slips and 0 for track-1 slips
  reg [5:0] weight;
  always @* begin
    case (step_type)
      ALS_ST_NORMAL: weight = {1'b0, step_bin, 1'b1};
      ALS_ST_SLIP2: weight = 6'd32;
      default: weight = 6'd0;
    endcase
  end

  wire signed [6:0] weight_s = {1'b0, weight};
  wire signed [ALS_TGT_W-1:0] c0 = target[ALS_TGT_C0_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] c1 = target[ALS_TGT_C1_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] d0 = target[ALS_TGT_D0_LSB+:ALS_TGT_W];
  wire signed [ALS_TGT_W-1:0] d1 = target[ALS_TGT_D1_LSB+:ALS_TGT_W];

  // s1 registers
  reg s1_vld_q;
  reg s1_bwd_q;
  reg [TAG_W-1:0] s1_tag_q;
  reg [1:0] s1_type_q;
  reg signed [ALS_Y_W-1:0] s1_y1_q;
  reg signed [ALS_Y_W-1:0] s1_y2_q;
  reg signed [ALS_TGT_W-1:0] s1_g0_q;
  reg signed [ALS_TGT_W-1:0] s1_g1_q;
  reg signed [ALS_TGT_W-1:0] s1_f0_q;
  reg signed [ALS_TGT_W-1:0] s1_f1_q;
  reg signed [ALS_TGT_W-1:0] s1_c0_q;
  reg signed [ALS_TGT_W-1:0] s1_c1_q;
  reg signed [ALS_TGT_W-1:0] s1_d0_q;
  reg signed [ALS_TGT_W-1:0] s1_d1_q;
  reg signed [PROD_W-1:0] s1_tc0_q;
  reg signed [PROD_W-1:0] s1_tc1_q;
  reg signed [PROD_W-1:0] s1_td0_q;
  reg signed [PROD_W-1:0] s1_td1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_vld_q  <= 1'b0;
      s1_bwd_q  <= 1'b0;
      s1_tag_q  <= {TAG_W{1'b0}};
      s1_type_q <= 2'd0;
    end else begin
      s1_vld_q  <= rec_vld_i;
      s1_bwd_q  <= bwd_i;
      s1_tag_q  <= tag_i;
      s1_type_q <= step_type;
    end
  end

  always @(posedge clk) begin
    s1_y1_q  <= rec_i[ALS_SR_Y1_LSB+:ALS_Y_W];
    s1_y2_q  <= rec_i[ALS_SR_Y2_LSB+:ALS_Y_W];
    s1_g0_q  <= target[ALS_TGT_G0_LSB+:ALS_TGT_W];
    s1_g1_q  <= target[ALS_TGT_G1_LSB+:ALS_TGT_W];
    s1_f0_q  <= target[ALS_TGT_F0_LSB+:ALS_TGT_W];
    s1_f1_q  <= target[ALS_TGT_F1_LSB+:ALS_TGT_W];
    s1_c0_q  <= c0;
    s1_c1_q  <= c1;
    s1_d0_q  <= d0;
    s1_d1_q  <= d1;
    s1_tc0_q <= weight_s * c0;
    s1_tc1_q <= weight_s * c1;
    s1_td0_q <= weight_s * d0;
    s1_td1_q <= weight_s * d1;
  end

  // s2 tap coefficients scaled by 32
  wire signed [SUM_W-1:0] g0_x = {{(SUM_W - 13) {s1_g0_q[7]}}, s1_g0_q, 5'd0};
  wire signed [SUM_W-1:0] g1_x = {{(SUM_W - 13) {s1_g1_q[7]}}, s1_g1_q, 5'd0};
  wire signed [SUM_W-1:0] f0_x = {{(SUM_W - 13) {s1_f0_q[7]}}, s1_f0_q, 5'd0};
  wire signed [SUM_W-1:0] f1_x = {{(SUM_W - 13) {s1_f1_q[7]}}, s1_f1_q, 5'd0};
  wire signed [SUM_W-1:0] c0_x = {{(SUM_W - 13) {s1_c0_q[7]}}, s1_c0_q, 5'd0};
  wire signed [SUM_W-1:0] c1_x = {{(SUM_W - 13) {s1_c1_q[7]}}, s1_c1_q, 5'd0};
  wire signed [SUM_W-1:0] d0_x = {{(SUM_W - 13) {s1_d0_q[7]}}, s1_d0_q, 5'd0};
  wire signed [SUM_W-1:0] d1_x = {{(SUM_W - 13) {s1_d1_q[7]}}, s1_d1_q, 5'd0};
  wire signed [SUM_W-1:0] tc0 = {{(SUM_W - PROD_W) {s1_tc0_q[PROD_W-1]}}, s1_tc0_q};
  wire signed [SUM_W-1:0] tc1 = {{(SUM_W - PROD_W) {s1_tc1_q[PROD_W-1]}}, s1_tc1_q};
  wire signed [SUM_W-1:0] td0 = {{(SUM_W - PROD_W) {s1_td0_q[PROD_W-1]}}, s1_td0_q};
  wire signed [SUM_W-1:0] td1 = {{(SUM_W - PROD_W) {s1_td1_q[PROD_W-1]}}, s1_td1_q};
  wire signed [SUM_W-1:0] y1_x = {{(SUM_W - 13) {s1_y1_q[7]}}, s1_y1_q, 5'd15};
  wire signed [SUM_W-1:0] y2_x = {{(SUM_W - 13) {s1_y2_q[7]}}, s1_y2_q, 5'd15};

  wire signed [SUM_W-1:0] x1_tap = c0_x - tc0 + tc1;
  wire signed [SUM_W-1:0] x2_tap = c1_x - tc1;
  wire signed [SUM_W-1:0] y0_tap = d0_x - td0;
  wire signed [SUM_W-1:0] y1_tap = td0 + d1_x - td1;

  // s2 partial sums, with the rounding folded in as d = (32 y + 15 - E) >>> 5
  reg s2_vld_q;
  reg s2_bwd_q;
  reg [TAG_W-1:0] s2_tag_q;
  reg [1:0] s2_type_q;
  reg [4*SUM_W-1:0] s2_u1_q;
  reg [4*SUM_W-1:0] s2_v1_q;
  reg signed [SUM_W-1:0] s2_w1_q;
  reg [4*SUM_W-1:0] s2_u2_q;
  reg [4*SUM_W-1:0] s2_v2_q;
  reg signed [SUM_W-1:0] s2_w2_q;

  reg [4*SUM_W-1:0] u1;
  reg [4*SUM_W-1:0] v1;
  reg [4*SUM_W-1:0] u2;
  reg [4*SUM_W-1:0] v2;
  integer p;
  always @* begin
    for (p = 0; p < 4; p = p + 1) begin
      u1[p*SUM_W+:SUM_W] = y1_x - (p[1] ? g0_x : -g0_x) - (p[0] ? g1_x : -g1_x);
      v1[p*SUM_W+:SUM_W] = (p[1] ? x1_tap : -x1_tap) + (p[0] ? x2_tap : -x2_tap);
      u2[p*SUM_W+:SUM_W] = y2_x - (p[1] ? f0_x : -f0_x) - (p[0] ? f1_x : -f1_x);
      v2[p*SUM_W+:SUM_W] = (p[1] ? y1_tap : -y1_tap) + (p[0] ? td1 : -td1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_vld_q  <= 1'b0;
      s2_bwd_q  <= 1'b0;
      s2_tag_q  <= {TAG_W{1'b0}};
      s2_type_q <= 2'd0;
    end else begin
      s2_vld_q  <= s1_vld_q;
      s2_bwd_q  <= s1_bwd_q;
      s2_tag_q  <= s1_tag_q;
      s2_type_q <= s1_type_q;
    end
  end

  always @(posedge clk) begin
    s2_u1_q <= u1;
    s2_v1_q <= v1;
    s2_w1_q <= tc0;
    s2_u2_q <= u2;
    s2_v2_q <= v2;
    s2_w2_q <= y0_tap;
  end

  // s3 sample errors, d1 by {s3,s2,s1,s0,b} and d2 by {s3,s2,s1,a,b}
  reg s3_vld_q;
  reg s3_bwd_q;
  reg [TAG_W-1:0] s3_tag_q;
  reg [1:0] s3_type_q;
  reg [COMBOS*D_W-1:0] s3_d1_q;
  reg [COMBOS*D_W-1:0] s3_d2_q;

  reg [COMBOS*D_W-1:0] err1;
  reg [COMBOS*D_W-1:0] err2;
  // the low five bits are the fraction that the shift drops, the top bit is a guard
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SUM_W-1:0] sum1;
  reg signed [SUM_W-1:0] sum2;
  /* verilator lint_on UNUSEDSIGNAL */
  integer k;
  always @* begin
    for (k = 0; k < COMBOS; k = k + 1) begin
      sum1 = $signed(s2_u1_q[k[4:3]*SUM_W+:SUM_W]) - $signed(s2_v1_q[k[2:1]*SUM_W+:SUM_W]) -
          (k[0] ? s2_w1_q : -s2_w1_q);
      sum2 = $signed(s2_u2_q[{k[0], k[2]}*SUM_W+:SUM_W]) - $signed(s2_v2_q[k[4:3]*SUM_W+:SUM_W]) -
          (k[1] ? s2_w2_q : -s2_w2_q);
      err1[k*D_W+:D_W] = sum1[5+:D_W];
      err2[k*D_W+:D_W] = sum2[5+:D_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_vld_q  <= 1'b0;
      s3_bwd_q  <= 1'b0;
      s3_tag_q  <= {TAG_W{1'b0}};
      s3_type_q <= 2'd0;
    end else begin
      s3_vld_q  <= s2_vld_q;
      s3_bwd_q  <= s2_bwd_q;
      s3_tag_q  <= s2_tag_q;
      s3_type_q <= s2_type_q;
    end
  end

  always @(posedge clk) begin
    s3_d1_q <= err1;
    s3_d2_q <= err2;
  end

  // s4 squares
  reg s4_vld_q;
  reg s4_bwd_q;
  reg [TAG_W-1:0] s4_tag_q;
  reg [1:0] s4_type_q;
  reg [COMBOS*SQ_W-1:0] s4_sq1_q;
  reg [COMBOS*SQ_W-1:0] s4_sq2_q;

  reg [COMBOS*SQ_W-1:0] square1;
  reg [COMBOS*SQ_W-1:0] square2;
  // errors stay within +-769, so their squares fit 20 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [2*D_W-1:0] product1;
  reg signed [2*D_W-1:0] product2;
  /* verilator lint_on UNUSEDSIGNAL */
  integer q;
  always @* begin
    for (q = 0; q < COMBOS; q = q + 1) begin
      product1 = $signed(s3_d1_q[q*D_W+:D_W]) * $signed(s3_d1_q[q*D_W+:D_W]);
      product2 = $signed(s3_d2_q[q*D_W+:D_W]) * $signed(s3_d2_q[q*D_W+:D_W]);
      square1[q*SQ_W+:SQ_W] = product1[SQ_W-1:0];
      square2[q*SQ_W+:SQ_W] = product2[SQ_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_vld_q  <= 1'b0;
      s4_bwd_q  <= 1'b0;
      s4_tag_q  <= {TAG_W{1'b0}};
      s4_type_q <= 2'd0;
    end else begin
      s4_vld_q  <= s3_vld_q;
      s4_bwd_q  <= s3_bwd_q;
      s4_tag_q  <= s3_tag_q;
      s4_type_q <= s3_type_q;
    end
  end

  always @(posedge clk) begin
    s4_sq1_q <= square1;
    s4_sq2_q <= square2;
  end

  // s5 branch metric table by {s3,s2,s1,s0,a,b}
  reg s5_vld_q;
  reg s5_bwd_q;
  reg [TAG_W-1:0] s5_tag_q;
  reg [1:0] s5_type_q;
  reg [BRANCHES*ALS_BM_W-1:0] s5_tab_q;

  wire use1 = (s4_type_q == ALS_ST_NORMAL) || (s4_type_q == ALS_ST_SLIP1);
  wire use2 = (s4_type_q == ALS_ST_NORMAL) || (s4_type_q == ALS_ST_SLIP2);

  reg [BRANCHES*ALS_BM_W-1:0] table_next;
  reg [SQ_W:0] total;
  reg [SQ_W:0] scaled;
  reg [4:0] index1;
  reg [4:0] index2;
  integer b;
  always @* begin
    for (b = 0; b < BRANCHES; b = b + 1) begin
      index1 = {b[5:2], b[0]};
      index2 = {b[5:3], b[1:0]};
      total = (use1 ? {1'b0, s4_sq1_q[index1*SQ_W+:SQ_W]} : {(SQ_W + 1) {1'b0}})
          + (use2 ? {1'b0, s4_sq2_q[index2*SQ_W+:SQ_W]} : {(SQ_W + 1) {1'b0}});
      scaled = total >> csr_bm_shift_i;
      table_next[b*ALS_BM_W+:ALS_BM_W] = (scaled > {{(SQ_W - 8) {1'b0}}, BM_MAX}) ? BM_MAX
          : scaled[ALS_BM_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_vld_q  <= 1'b0;
      s5_bwd_q  <= 1'b0;
      s5_tag_q  <= {TAG_W{1'b0}};
      s5_type_q <= 2'd0;
    end else begin
      s5_vld_q  <= s4_vld_q;
      s5_bwd_q  <= s4_bwd_q;
      s5_tag_q  <= s4_tag_q;
      s5_type_q <= s4_type_q;
    end
  end

  always @(posedge clk) begin
    s5_tab_q <= table_next;
  end

  assign tab_o = s5_tab_q;
  assign tab_type_o = s5_type_q;

  // s6 metrics of each state's candidates and their pairwise differences
  reg s6_vld_q;
  reg s6_bwd_q;
  reg [TAG_W-1:0] s6_tag_q;
  reg [1:0] s6_type_q;
  reg [BRANCHES*ALS_BM_W-1:0] s6_cand_q;
  reg [ALS_STATES*6*DIFF_W-1:0] s6_diff_q;

  function automatic [5:0] branch_index;
    input bwd;
    input [1:0] kind;
    input [3:0] n;
    input [1:0] i;
    begin
      if (bwd) begin
        case (kind)
          ALS_ST_SLIP2: branch_index = {n, 1'b0, i[0]};
          ALS_ST_SLIP1: branch_index = {n, i[0], 1'b0};
          default: branch_index = {n, i};
        endcase
      end else begin
        case (kind)
          ALS_ST_SLIP2: branch_index = {n[3], n[2], n[0], i[0], 1'b0, n[1]};
          ALS_ST_SLIP1: branch_index = {n[2], i[0], n[1], n[0], n[3], 1'b0};
          default: branch_index = {n[2], i[1], n[0], i[0], n[3], n[1]};
        endcase
      end
    end
  endfunction

  reg [BRANCHES*ALS_BM_W-1:0] cand;
  reg [ALS_STATES*6*DIFF_W-1:0] diff;
  reg [5:0] branch;
  reg [ALS_BM_W-1:0] metric_i;
  reg [ALS_BM_W-1:0] metric_j;
  integer n;
  integer c;
  integer first;
  integer second;
  integer pair;
  always @* begin
    for (n = 0; n < ALS_STATES; n = n + 1) begin
      for (c = 0; c < 4; c = c + 1) begin
        branch = branch_index(s5_bwd_q, s5_type_q, n[3:0], c[1:0]);
        cand[(4*n+c)*ALS_BM_W+:ALS_BM_W] = s5_tab_q[branch*ALS_BM_W+:ALS_BM_W];
      end
      pair = 0;
      for (first = 0; first < 3; first = first + 1) begin
        for (second = first + 1; second < 4; second = second + 1) begin
          metric_i = cand[(4*n+first)*ALS_BM_W+:ALS_BM_W];
          metric_j = cand[(4*n+second)*ALS_BM_W+:ALS_BM_W];
          diff[(6*n+pair)*DIFF_W+:DIFF_W] = {1'b0, metric_j} - {1'b0, metric_i};
          pair = pair + 1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_vld_q  <= 1'b0;
      s6_bwd_q  <= 1'b0;
      s6_tag_q  <= {TAG_W{1'b0}};
      s6_type_q <= 2'd0;
    end else begin
      s6_vld_q  <= s5_vld_q;
      s6_bwd_q  <= s5_bwd_q;
      s6_tag_q  <= s5_tag_q;
      s6_type_q <= s5_type_q;
    end
  end

  always @(posedge clk) begin
    s6_cand_q <= cand;
    s6_diff_q <= diff;
  end

  assign bm_vld_o  = s6_vld_q;
  assign bm_type_o = s6_type_q;
  assign bm_bwd_o  = s6_bwd_q;
  assign bm_tag_o  = s6_tag_q;
  assign bm_cand_o = s6_cand_q;
  assign bm_diff_o = s6_diff_q;

endmodule
