module als_out_scale (
    input  wire        clk,
    input  wire [13:0] llr_i,
    input  wire [ 7:0] scale_i,
    output wire [ 5:0] llr_o
);

  `include "als_defs.vh"

  localparam integer PROD_W = ALS_LLR_W + 9;
  localparam integer MAG_W = PROD_W - 8;
  localparam [PROD_W-1:0] HALF = 128;
  localparam [MAG_W-1:0] MAG_MAX = ALS_OUT_LLR_MAX[MAG_W-1:0];
  localparam [ALS_OUT_LLR_W-1:0] LLR_MAX = ALS_OUT_LLR_MAX[ALS_OUT_LLR_W-1:0];
  localparam [ALS_OUT_LLR_W-1:0] LLR_MIN = 1;

  reg signed [PROD_W-1:0] prod_s1;
  reg pos_s1;

  // scale
  always @(posedge clk) begin
    prod_s1 <= $signed(llr_i) * $signed({1'b0, scale_i});
    pos_s1  <= !llr_i[ALS_LLR_W-1] && (llr_i != {ALS_LLR_W{1'b0}});
  end

  // magnitude and rounding in one add
  wire neg_s1 = prod_s1[PROD_W-1];
  // the bits below the rounding point are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] round_s1 = (prod_s1 ^ {PROD_W{neg_s1}}) + HALF +
      {{(PROD_W - 1) {1'b0}}, neg_s1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAG_W-1:0] mag_s1 = round_s1[PROD_W-1:8];

  // saturate, never zero, sign
  wire [ALS_OUT_LLR_W-1:0] sat_s1 = (mag_s1 > MAG_MAX) ? LLR_MAX :
      (mag_s1 == {MAG_W{1'b0}}) ? LLR_MIN : mag_s1[ALS_OUT_LLR_W-1:0];

  assign llr_o = pos_s1 ? sat_s1 : (~sat_s1 + 1'b1);

endmodule
