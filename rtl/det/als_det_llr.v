module als_det_llr #(
    parameter integer TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire             vld_i,
    input wire [      1:0] type_i,
    input wire [TAG_W-1:0] tag_i,
    input wire [    191:0] alpha_i,
    input wire [    191:0] beta_i,
    input wire [    575:0] tab_i,

    output wire             vld_o,
    output wire [TAG_W-1:0] tag_o,
    output wire [     13:0] llr1_o,
    output wire [     13:0] llr2_o
);

  `include "als_defs.vh"

  localparam integer BRANCHES = ALS_STATES * 4;
  localparam integer GROUP = ALS_STATES / 4;

  // smallest of four signed sums
  function automatic [ALS_LLR_W-1:0] min4;
    input [4*ALS_LLR_W-1:0] value;
    reg signed [ALS_LLR_W-1:0] v0;
    reg signed [ALS_LLR_W-1:0] v1;
    reg signed [ALS_LLR_W-1:0] v2;
    reg signed [ALS_LLR_W-1:0] v3;
    reg signed [ALS_LLR_W-1:0] low01;
    reg signed [ALS_LLR_W-1:0] low23;
    begin
      v0 = value[0*ALS_LLR_W+:ALS_LLR_W];
      v1 = value[1*ALS_LLR_W+:ALS_LLR_W];
      v2 = value[2*ALS_LLR_W+:ALS_LLR_W];
      v3 = value[3*ALS_LLR_W+:ALS_LLR_W];
      low01 = (v1 < v0) ? v1 : v0;
      low23 = (v3 < v2) ? v3 : v2;
      min4 = (low23 < low01) ? low23 : low01;
    end
  endfunction

  // alpha relative to state 0, beta arrives relative already
  reg [ALS_STATES*ALS_PM_W-1:0] alpha_rel;
  integer s;
  always @* begin
    for (s = 0; s < ALS_STATES; s = s + 1) begin
      alpha_rel[s*ALS_PM_W+:ALS_PM_W] = alpha_i[s*ALS_PM_W+:ALS_PM_W] - alpha_i[0+:ALS_PM_W];
    end
  end

  // l2 branch sums in 14 bits, slip branches duplicated over the absent bit
  reg l2_vld_q;
  reg [1:0] l2_type_q;
  reg [TAG_W-1:0] l2_tag_q;
  reg [BRANCHES*ALS_LLR_W-1:0] l2_sum_q;

  reg [BRANCHES*ALS_LLR_W-1:0] branch_sum;
  reg [3:0] from;
  reg [3:0] to;
  reg [5:0] index;
  reg [ALS_PM_W-1:0] alpha_s;
  reg [ALS_PM_W-1:0] beta_s;
  integer b;
  always @* begin
    for (b = 0; b < BRANCHES; b = b + 1) begin
      from = b[5:2];
      case (type_i)
        ALS_ST_SLIP2: begin
          to = {from[3], from[2], b[0], from[1]};
          index = {from, 1'b0, b[0]};
        end
        ALS_ST_SLIP1: begin
          to = {b[1], from[3], from[1], from[0]};
          index = {from, b[1], 1'b0};
        end
        default: begin
          to = {b[1], from[3], b[0], from[1]};
          index = b[5:0];
        end
      endcase
      alpha_s = alpha_rel[from*ALS_PM_W+:ALS_PM_W];
      beta_s = beta_i[to*ALS_PM_W+:ALS_PM_W];
      branch_sum[b*ALS_LLR_W+:ALS_LLR_W] = {{2{alpha_s[ALS_PM_W-1]}}, alpha_s}
          + {{2{beta_s[ALS_PM_W-1]}}, beta_s}
          + {{(ALS_LLR_W - ALS_BM_W) {1'b0}}, tab_i[index*ALS_BM_W+:ALS_BM_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_vld_q  <= 1'b0;
      l2_type_q <= 2'd0;
      l2_tag_q  <= {TAG_W{1'b0}};
    end else begin
      l2_vld_q  <= vld_i;
      l2_type_q <= type_i;
      l2_tag_q  <= tag_i;
    end
  end

  always @(posedge clk) begin
    l2_sum_q <= branch_sum;
  end

  // l3 and l4 minimum per pair of new bits {a,b}
  reg l3_vld_q;
  reg [1:0] l3_type_q;
  reg [TAG_W-1:0] l3_tag_q;
  reg [4*GROUP*ALS_LLR_W-1:0] l3_min_q;

  reg [4*GROUP*ALS_LLR_W-1:0] partial;
  integer g;
  integer h;
  always @* begin
    for (g = 0; g < 4; g = g + 1) begin
      for (h = 0; h < GROUP; h = h + 1) begin
        partial[(GROUP*g+h)*ALS_LLR_W+:ALS_LLR_W] = min4(
          {
            l2_sum_q[(16*h+12+g)*ALS_LLR_W+:ALS_LLR_W],
            l2_sum_q[(16*h+8+g)*ALS_LLR_W+:ALS_LLR_W],
            l2_sum_q[(16*h+4+g)*ALS_LLR_W+:ALS_LLR_W],
            l2_sum_q[(16*h+g)*ALS_LLR_W+:ALS_LLR_W]
          }
        );
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l3_vld_q  <= 1'b0;
      l3_type_q <= 2'd0;
      l3_tag_q  <= {TAG_W{1'b0}};
    end else begin
      l3_vld_q  <= l2_vld_q;
      l3_type_q <= l2_type_q;
      l3_tag_q  <= l2_tag_q;
    end
  end

  always @(posedge clk) begin
    l3_min_q <= partial;
  end

  reg l4_vld_q;
  reg [1:0] l4_type_q;
  reg [TAG_W-1:0] l4_tag_q;
  reg [4*ALS_LLR_W-1:0] l4_min_q;

  reg [4*ALS_LLR_W-1:0] best;
  integer m;
  always @* begin
    for (m = 0; m < 4; m = m + 1) begin
      best[m*ALS_LLR_W+:ALS_LLR_W] = min4(l3_min_q[GROUP*m*ALS_LLR_W+:GROUP*ALS_LLR_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l4_vld_q  <= 1'b0;
      l4_type_q <= 2'd0;
      l4_tag_q  <= {TAG_W{1'b0}};
    end else begin
      l4_vld_q  <= l3_vld_q;
      l4_type_q <= l3_type_q;
      l4_tag_q  <= l3_tag_q;
    end
  end

  always @(posedge clk) begin
    l4_min_q <= best;
  end

  // llr = M0 - M1, zero for a track the step does not advance
  wire [ALS_LLR_W-1:0] best00 = l4_min_q[0*ALS_LLR_W+:ALS_LLR_W];
  wire [ALS_LLR_W-1:0] best01 = l4_min_q[1*ALS_LLR_W+:ALS_LLR_W];
  wire [ALS_LLR_W-1:0] best10 = l4_min_q[2*ALS_LLR_W+:ALS_LLR_W];
  wire [ALS_LLR_W-1:0] best11 = l4_min_q[3*ALS_LLR_W+:ALS_LLR_W];
  wire signed [ALS_LLR_W-1:0] zero1 = ($signed(best01) < $signed(best00)) ? best01 : best00;
  wire signed [ALS_LLR_W-1:0] one1 = ($signed(best11) < $signed(best10)) ? best11 : best10;
  wire signed [ALS_LLR_W-1:0] zero2 = ($signed(best10) < $signed(best00)) ? best10 : best00;
  wire signed [ALS_LLR_W-1:0] one2 = ($signed(best11) < $signed(best01)) ? best11 : best01;
  wire [ALS_LLR_W-1:0] llr1 = zero1 - one1;
  wire [ALS_LLR_W-1:0] llr2 = zero2 - one2;

  assign vld_o  = l4_vld_q;
  assign tag_o  = l4_tag_q;
  assign llr1_o = (l4_type_q == ALS_ST_SLIP2) ? {ALS_LLR_W{1'b0}} : llr1;
  assign llr2_o = (l4_type_q == ALS_ST_SLIP1) ? {ALS_LLR_W{1'b0}} : llr2;

endmodule
