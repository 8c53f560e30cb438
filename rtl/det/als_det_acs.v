module als_det_acs #(
    parameter integer FWD_EN = 1,
    parameter integer BWD_EN = 1
) (
    input wire clk,

    input wire         load_i,
    input wire [191:0] init_i,

    input wire         step_vld_i,
    input wire [  1:0] step_type_i,
    input wire         step_bwd_i,
    input wire [575:0] cand_i,
    input wire [959:0] diff_i,

    output wire [191:0] metric_o,
    output wire [191:0] metric_next_o
);

  `include "als_defs.vh"

  localparam integer DIFF_W = ALS_BM_W + 1;

  reg [ALS_STATES*ALS_PM_W-1:0] metric_q;

  // state whose metric feeds candidate i of state n
  function automatic [3:0] source_state;
    input bwd;
    input [1:0] kind;
    input [3:0] n;
    input [1:0] i;
    begin
      if (bwd) begin
        case (kind)
          ALS_ST_SLIP2: source_state = {n[3], n[2], i[0], n[1]};
          ALS_ST_SLIP1: source_state = {i[0], n[3], n[1], n[0]};
          default: source_state = {i[1], n[3], i[0], n[1]};
        endcase
      end else begin
        case (kind)
          ALS_ST_SLIP2: source_state = {n[3], n[2], n[0], i[0]};
          ALS_ST_SLIP1: source_state = {n[2], i[0], n[1], n[0]};
          default: source_state = {n[2], i[1], n[0], i[0]};
        endcase
      end
    end
  endfunction

  // sign of (m_j + bm_j) - (m_i + bm_i) from one carry-save row and one carry chain
  function automatic less;
    input [ALS_PM_W-1:0] metric_j;
    input [ALS_PM_W-1:0] metric_i;
    input [DIFF_W-1:0] bm_diff;
    reg [ALS_PM_W-1:0] addend;
    reg [ALS_PM_W-1:0] save_sum;
    reg [ALS_PM_W-2:0] majority;
    reg [ALS_PM_W-1:0] save_carry;
    reg [ALS_PM_W-1:0] total;
    begin
      addend = {{(ALS_PM_W - DIFF_W) {bm_diff[DIFF_W-1]}}, bm_diff};
      save_sum = metric_j ^ ~metric_i ^ addend;
      majority = (metric_j[ALS_PM_W-2:0] & ~metric_i[ALS_PM_W-2:0])
          | (metric_j[ALS_PM_W-2:0] & addend[ALS_PM_W-2:0])
          | (~metric_i[ALS_PM_W-2:0] & addend[ALS_PM_W-2:0]);
      save_carry = {majority, 1'b1};
      total = save_sum + save_carry;
      less = total[ALS_PM_W-1];
    end
  endfunction

  wire bwd = (BWD_EN != 0) && ((FWD_EN == 0) || step_bwd_i);
  wire two_way = (step_type_i == ALS_ST_SLIP2) || (step_type_i == ALS_ST_SLIP1);

  reg [ALS_STATES*ALS_PM_W-1:0] metric_next;
  reg [4*ALS_PM_W-1:0] metric_c;
  reg [4*ALS_PM_W-1:0] sum_c;
  reg [3:0] select;
  reg l10;
  reg l20;
  reg l30;
  reg l21;
  reg l31;
  reg l32;
  reg [ALS_PM_W-1:0] chosen;
  integer n;
  integer c;
  always @* begin
    for (n = 0; n < ALS_STATES; n = n + 1) begin

      // candidates
      for (c = 0; c < 4; c = c + 1) begin
        metric_c[c*ALS_PM_W+:ALS_PM_W] =
            metric_q[source_state(bwd, step_type_i, n[3:0], c[1:0])*ALS_PM_W+:ALS_PM_W];
        sum_c[c*ALS_PM_W+:ALS_PM_W] = metric_c[c*ALS_PM_W+:ALS_PM_W]
            + {{(ALS_PM_W - ALS_BM_W) {1'b0}}, cand_i[(4*n+c)*ALS_BM_W+:ALS_BM_W]};
      end

      // pairwise decisions, pair order 01 02 03 12 13 23
      l10 = less(metric_c[1*ALS_PM_W+:ALS_PM_W], metric_c[0+:ALS_PM_W],
                 diff_i[(6*n+0)*DIFF_W+:DIFF_W]);
      l20 = less(metric_c[2*ALS_PM_W+:ALS_PM_W], metric_c[0+:ALS_PM_W],
                 diff_i[(6*n+1)*DIFF_W+:DIFF_W]);
      l30 = less(metric_c[3*ALS_PM_W+:ALS_PM_W], metric_c[0+:ALS_PM_W],
                 diff_i[(6*n+2)*DIFF_W+:DIFF_W]);
      l21 = less(
        metric_c[2*ALS_PM_W+:ALS_PM_W],
        metric_c[1*ALS_PM_W+:ALS_PM_W],
        diff_i[(6*n+3)*DIFF_W+:DIFF_W]
      );
      l31 = less(
        metric_c[3*ALS_PM_W+:ALS_PM_W],
        metric_c[1*ALS_PM_W+:ALS_PM_W],
        diff_i[(6*n+4)*DIFF_W+:DIFF_W]
      );
      l32 = less(
        metric_c[3*ALS_PM_W+:ALS_PM_W],
        metric_c[2*ALS_PM_W+:ALS_PM_W],
        diff_i[(6*n+5)*DIFF_W+:DIFF_W]
      );

      // one-hot select, ties to the lower candidate
      if (two_way) begin
        select = {2'b00, l10, ~l10};
      end else begin
        select[0] = ~l10 & ~l20 & ~l30;
        select[1] = l10 & ~l21 & ~l31;
        select[2] = l20 & l21 & ~l32;
        select[3] = l30 & l31 & l32;
      end
      chosen = ({ALS_PM_W{select[0]}} & sum_c[0+:ALS_PM_W])
          | ({ALS_PM_W{select[1]}} & sum_c[1*ALS_PM_W+:ALS_PM_W])
          | ({ALS_PM_W{select[2]}} & sum_c[2*ALS_PM_W+:ALS_PM_W])
          | ({ALS_PM_W{select[3]}} & sum_c[3*ALS_PM_W+:ALS_PM_W]);
      metric_next[n*ALS_PM_W+:ALS_PM_W] = chosen;
    end
  end


  always @(posedge clk) begin
    if (load_i) begin
      metric_q <= init_i;
    end else if (step_vld_i) begin
      metric_q <= metric_next;
    end
  end

  assign metric_o      = metric_q;
  assign metric_next_o = metric_next;

endmodule
