module als_frm_dfe #(
    parameter integer LANES = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               rd_i,
    input  wire               sor_i,
    input  wire [  LANES-1:0] vld_i,
    input  wire [LANES*8-1:0] y_i,
    input  wire [        7:0] tap_i,
    output wire [  LANES-1:0] dec_o,
    output reg  [  LANES-1:0] dec_s1_o
);

  `include "als_defs.vh"

  integer lane;

  reg prev_q;

  // both slicer outcomes per lane, then the feedback chain
  reg [LANES-1:0] dec;
  reg chain;
  reg [ALS_Y_W:0] sample;
  reg [ALS_Y_W:0] diff_up;
  reg [ALS_Y_W:0] diff_down;
  wire [ALS_Y_W:0] tap = {tap_i[ALS_TGT_W-1], tap_i};
  always @* begin
    chain = sor_i ? 1'b0 : prev_q;
    dec   = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sample = {y_i[lane*ALS_Y_W+ALS_Y_W-1], y_i[lane*ALS_Y_W+:ALS_Y_W]};
      diff_up = sample - tap;
      diff_down = sample + tap;
      if (vld_i[lane]) begin
        dec[lane] = chain ? ~diff_up[ALS_Y_W] : ~diff_down[ALS_Y_W];
        chain = dec[lane];
      end
    end
  end

  assign dec_o = dec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q   <= 1'b0;
      dec_s1_o <= {LANES{1'b0}};
    end else begin
      if (rd_i) begin
        prev_q <= chain;
      end
      dec_s1_o <= dec;
    end
  end

endmodule
