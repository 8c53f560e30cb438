module als_frm_form (
    input wire clk,
    input wire rst_n,

    input wire        accept_s2_i,
    input wire        sor_s2_i,
    input wire        eor_s2_i,
    input wire [ 3:0] kind_s2_i,
    input wire [ 7:0] bin_s2_i,
    input wire        bank_s2_i,
    input wire [11:0] stamp_s2_i,
    input wire [15:0] y1_s2_i,
    input wire [ 7:0] y1_prev_s2_i,
    input wire [23:0] y2_s2_i,

    input wire [1:0] dat1_s3_i,
    input wire [1:0] first1_s3_i,
    input wire [1:0] last1_s3_i,
    input wire [2:0] dat2_s3_i,
    input wire [2:0] first2_s3_i,
    input wire [2:0] last2_s3_i,

    input wire [1:0] kb1_s4_i,
    input wire [1:0] kv1_s4_i,
    input wire [2:0] kb2_s4_i,
    input wire [2:0] kv2_s4_i,

    output reg [  2:0] rec_vld_s4_o,
    output reg [140:0] rec_s4_o
);

  `include "als_defs.vh"

  integer i;
  integer n;
  integer m;

  // slots of the cycle in time order, a track-2 slip ahead of its lane's normal step
  reg [2:0] slot_vld;
  reg [5:0] slot_type;
  reg [2:0] slot_lane;
  reg [5:0] slot_t2;
  reg [2:0] slot_num;
  reg [1:0] t2_base;
  reg [1:0] kind;
  always @* begin
    slot_vld  = 3'd0;
    slot_type = 6'd0;
    slot_lane = 3'd0;
    slot_t2   = 6'd0;
    slot_num  = 3'd0;
    t2_base   = 2'd0;
    for (i = 0; i < 2; i = i + 1) begin
      kind = kind_s2_i[2*i+:2];
      if (kind == 2'd1 && slot_num < 3) begin
        slot_vld[slot_num[1:0]] = 1'b1;
        slot_type[2*slot_num[1:0]+:2] = ALS_ST_SLIP2;
        slot_lane[slot_num[1:0]] = i[0];
        slot_t2[2*slot_num[1:0]+:2] = t2_base;
        slot_num = slot_num + 1'b1;
        t2_base = t2_base + 1'b1;
      end
      if (slot_num < 3) begin
        slot_vld[slot_num[1:0]]  = 1'b1;
        slot_lane[slot_num[1:0]] = i[0];
        if (kind == 2'd2) begin
          slot_type[2*slot_num[1:0]+:2] = ALS_ST_SLIP1;
        end else begin
          slot_type[2*slot_num[1:0]+:2] = ALS_ST_NORMAL;
          slot_t2[2*slot_num[1:0]+:2] = t2_base;
          t2_base = t2_base + 1'b1;
        end
        slot_num = slot_num + 1'b1;
      end
    end
    if (!accept_s2_i) begin
      slot_vld = 3'd0;
    end
  end

  reg [2:0] slot_vld_s3_q;
  reg [5:0] slot_type_s3_q;
  reg [2:0] slot_lane_s3_q;
  reg [5:0] slot_t2_s3_q;
  reg sor_s3_q;
  reg eor_s3_q;
  reg close_s3_q;
  reg bank_s3_q;
  reg [7:0] bin_s3_q;
  reg [ALS_STAMP_W-1:0] stamp_s3_q;
  reg [2*ALS_Y_W-1:0] y1_s3_q;
  reg [ALS_Y_W-1:0] y1_prev_s3_q;
  reg [23:0] y2_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_vld_s3_q <= 3'd0;
      slot_type_s3_q <= 6'd0;
      slot_lane_s3_q <= 3'd0;
      slot_t2_s3_q <= 6'd0;
      sor_s3_q <= 1'b0;
      eor_s3_q <= 1'b0;
      close_s3_q <= 1'b0;
      bank_s3_q <= 1'b0;
      bin_s3_q <= 8'd0;
      stamp_s3_q <= {ALS_STAMP_W{1'b0}};
      y1_s3_q <= {2 * ALS_Y_W{1'b0}};
      y1_prev_s3_q <= {ALS_Y_W{1'b0}};
      y2_s3_q <= 24'd0;
    end else begin
      slot_vld_s3_q <= slot_vld;
      slot_type_s3_q <= slot_type;
      slot_lane_s3_q <= slot_lane;
      slot_t2_s3_q <= slot_t2;
      sor_s3_q <= sor_s2_i && accept_s2_i;
      eor_s3_q <= eor_s2_i;
      close_s3_q <= eor_s3_q;
      bin_s3_q <= bin_s2_i;
      y1_prev_s3_q <= y1_prev_s2_i;
      y2_s3_q <= y2_s2_i;
      if (accept_s2_i) begin
        bank_s3_q  <= bank_s2_i;
        stamp_s3_q <= stamp_s2_i;
        y1_s3_q    <= y1_s2_i;
      end
    end
  end

  // records with framing flags
  reg [3*ALS_SR_W-1:0] rec;
  reg [ALS_SR_W-1:0] one;
  reg [1:0] slot_kind;
  reg lane;
  reg [1:0] t2;
  always @* begin
    rec = {3 * ALS_SR_W{1'b0}};
    for (n = 0; n < 3; n = n + 1) begin
      slot_kind = slot_type_s3_q[2*n+:2];
      lane = slot_lane_s3_q[n];
      t2 = slot_t2_s3_q[2*n+:2];
      one = {ALS_SR_W{1'b0}};
      one[ALS_SR_TYPE_LSB+:2] = slot_kind;
      if (slot_kind == ALS_ST_NORMAL) begin
        one[ALS_SR_BIN_LSB+:ALS_BIN_W] = bin_s3_q[4*lane+:4];
      end
      one[ALS_SR_BANK] = bank_s3_q;
      one[ALS_SR_SOR]  = sor_s3_q && n == 0;
      if (slot_kind != ALS_ST_SLIP2) begin
        one[ALS_SR_DAT1] = dat1_s3_i[lane];
        one[ALS_SR_FIRST1] = first1_s3_i[lane];
        one[ALS_SR_LAST1] = last1_s3_i[lane];
        one[ALS_SR_Y1_LSB+:ALS_Y_W] = lane ? y1_s3_q[ALS_Y_W-1:0] : y1_prev_s3_q;
      end
      if (slot_kind != ALS_ST_SLIP1) begin
        one[ALS_SR_DAT2] = dat2_s3_i[t2];
        one[ALS_SR_FIRST2] = first2_s3_i[t2];
        one[ALS_SR_LAST2] = last2_s3_i[t2];
        one[ALS_SR_Y2_LSB+:ALS_Y_W] = y2_s3_q[8*t2+:8];
      end
      one[ALS_SR_STAMP_LSB+:ALS_STAMP_W] = stamp_s3_q;
      rec[n*ALS_SR_W+:ALS_SR_W] = one;
    end

    // closing track-1 slip on the last y1 sample, alone because no step is accepted after a read ends
    if (close_s3_q) begin
      one = {ALS_SR_W{1'b0}};
      one[ALS_SR_TYPE_LSB+:2] = ALS_ST_SLIP1;
      one[ALS_SR_BANK] = bank_s3_q;
      one[ALS_SR_EOR] = 1'b1;
      one[ALS_SR_STAMP_LSB+:ALS_STAMP_W] = stamp_s3_q;
      one[ALS_SR_Y1_LSB+:ALS_Y_W] = y1_s3_q[ALS_Y_W+:ALS_Y_W];
      rec[0+:ALS_SR_W] = one;
    end
  end

  reg [5:0] slot_type_s4_q;
  reg [2:0] slot_lane_s4_q;
  reg [5:0] slot_t2_s4_q;
  reg close_s4_q;
  reg [3*ALS_SR_W-1:0] rec_s4_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_vld_s4_o <= 3'd0;
      slot_type_s4_q <= 6'd0;
      slot_lane_s4_q <= 3'd0;
      slot_t2_s4_q <= 6'd0;
      close_s4_q <= 1'b0;
      rec_s4_q <= {3 * ALS_SR_W{1'b0}};
    end else begin
      rec_vld_s4_o <= slot_vld_s3_q | {2'b00, close_s3_q};
      slot_type_s4_q <= slot_type_s3_q;
      slot_lane_s4_q <= slot_lane_s3_q;
      slot_t2_s4_q <= slot_t2_s3_q;
      close_s4_q <= close_s3_q;
      rec_s4_q <= rec;
    end
  end

  // known bits, none on the closing step
  reg [1:0] slot_kind_s4;
  reg lane_s4;
  reg [1:0] t2_s4;
  always @* begin
    rec_s4_o = rec_s4_q;
    for (m = 0; m < 3; m = m + 1) begin
      slot_kind_s4 = slot_type_s4_q[2*m+:2];
      lane_s4 = slot_lane_s4_q[m];
      t2_s4 = slot_t2_s4_q[2*m+:2];
      if (slot_kind_s4 != ALS_ST_SLIP2 && !close_s4_q) begin
        rec_s4_o[m*ALS_SR_W+ALS_SR_KB1] = kb1_s4_i[lane_s4];
        rec_s4_o[m*ALS_SR_W+ALS_SR_KV1] = kv1_s4_i[lane_s4];
      end
      if (slot_kind_s4 != ALS_ST_SLIP1 && !close_s4_q) begin
        rec_s4_o[m*ALS_SR_W+ALS_SR_KB2] = kb2_s4_i[t2_s4];
        rec_s4_o[m*ALS_SR_W+ALS_SR_KV2] = kv2_s4_i[t2_s4];
      end
    end
  end

endmodule
