module als_nnp_layer #(
    parameter integer IN_NUM = 8,
    parameter integer OUT_NUM = 8,
    parameter integer TANH = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                vld_i,
    input wire                bank_i,
    input wire [IN_NUM*8-1:0] x_i,

    input wire [IN_NUM*OUT_NUM*8-1:0] weight0_i,
    input wire [IN_NUM*OUT_NUM*8-1:0] weight1_i,
    input wire [       OUT_NUM*8-1:0] bias0_i,
    input wire [       OUT_NUM*8-1:0] bias1_i,
    input wire [                 3:0] shift0_i,
    input wire [                 3:0] shift1_i,

    output wire                 vld_o,
    output wire                 bank_o,
    output wire [OUT_NUM*8-1:0] y_o,
    output wire                 busy_o
);

  `include "als_defs.vh"

  localparam integer ACT_W = ALS_NN_ACT_W;
  localparam integer PROD_W = 2 * ACT_W;
  // wide enough for the bias shifted up by 15 on top of the 21-bit accumulator
  localparam integer SUM_W = 24;
  localparam integer ROWS = IN_NUM + 1;
  // stages: products, carry-save tree, final add with shift and saturation, activation
  localparam integer STG_SAVE = 1;
  localparam integer DEPTH = STG_SAVE + 2 + TANH;
  localparam signed [SUM_W-1:0] ACT_HI = (1 <<< (ACT_W - 1)) - 1;
  localparam signed [SUM_W-1:0] ACT_LO = -(1 <<< (ACT_W - 1));

  // stage valids and banks
  reg [DEPTH-1:0] vld_q;
  reg [DEPTH-1:0] bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q  <= {DEPTH{1'b0}};
      bank_q <= {DEPTH{1'b0}};
    end else begin
      vld_q  <= {vld_q[DEPTH-2:0], vld_i};
      bank_q <= {bank_q[DEPTH-2:0], bank_i};
    end
  end

  wire [IN_NUM*OUT_NUM*8-1:0] weight = bank_i ? weight1_i : weight0_i;
  wire [OUT_NUM*8-1:0] bias = bank_i ? bias1_i : bias0_i;
  wire [3:0] shift_prod = bank_i ? shift1_i : shift0_i;
  wire [3:0] shift_act = bank_q[STG_SAVE] ? shift1_i : shift0_i;

  // bias row, scaled up so it can join the sum ahead of the shift, with the rounding bit below it
  wire [SUM_W-1:0] round_row = ({{(SUM_W - 1) {1'b0}}, 1'b1} << shift_prod) >> 1;

  genvar j;
  genvar i;
  generate
    for (j = 0; j < OUT_NUM; j = j + 1) begin : g_neuron

      // products and bias row
      wire [ACT_W-1:0] bias_j = bias[j*ACT_W+:ACT_W];
      reg [IN_NUM*PROD_W-1:0] prod_q;
      reg [SUM_W-1:0] bias_q;
      for (i = 0; i < IN_NUM; i = i + 1) begin : g_prod
        always @(posedge clk) begin
          prod_q[i*PROD_W+:PROD_W] <= $signed(x_i[i*ACT_W+:ACT_W]) *
              $signed(weight[(j*IN_NUM+i)*ACT_W+:ACT_W]);
        end
      end
      always @(posedge clk) begin
        bias_q <= ({{(SUM_W - ACT_W) {bias_j[ACT_W-1]}}, bias_j} << shift_prod) | round_row;
      end

      // carry-save tree
      wire [ROWS*SUM_W-1:0] rows;
      assign rows[IN_NUM*SUM_W+:SUM_W] = bias_q;
      for (i = 0; i < IN_NUM; i = i + 1) begin : g_row
        wire [PROD_W-1:0] p = prod_q[i*PROD_W+:PROD_W];
        assign rows[i*SUM_W+:SUM_W] = {{(SUM_W - PROD_W) {p[PROD_W-1]}}, p};
      end

      wire [SUM_W-1:0] sum;
      wire [SUM_W-1:0] carry;
      als_nnp_csa #(
          .ROWS(ROWS),
          .W   (SUM_W)
      ) u_csa (
          .rows_i (rows),
          .sum_o  (sum),
          .carry_o(carry)
      );

      reg [SUM_W-1:0] sum_q;
      reg [SUM_W-1:0] carry_q;
      always @(posedge clk) begin
        sum_q   <= sum;
        carry_q <= carry;
      end

      // final add, shift, saturate
      wire [SUM_W-1:0] total;
      als_nnp_add #(
          .W(SUM_W)
      ) u_add (
          .a_i  (sum_q),
          .b_i  (carry_q),
          .sum_o(total)
      );

      wire signed [SUM_W-1:0] scaled = $signed(total) >>> shift_act;
      wire [ACT_W-1:0] u = (scaled > ACT_HI) ? ALS_NN_ACT_MAX : (scaled < ACT_LO) ? ALS_NN_ACT_MIN :
          scaled[ACT_W-1:0];

      reg [ACT_W-1:0] u_q;
      always @(posedge clk) begin
        u_q <= u;
      end

      // activation, or the linear output straight to the caller
      if (TANH != 0) begin : g_tanh
        wire [ACT_W-1:0] h;
        reg  [ACT_W-1:0] h_q;
        als_nnp_tanh u_tanh (
            .u_i(u_q),
            .h_o(h)
        );
        always @(posedge clk) begin
          h_q <= h;
        end
        assign y_o[j*ACT_W+:ACT_W] = h_q;
      end else begin : g_linear
        assign y_o[j*ACT_W+:ACT_W] = u_q;
      end
    end
  endgenerate

  assign vld_o  = vld_q[DEPTH-1];
  assign bank_o = bank_q[DEPTH-1];
  assign busy_o = |vld_q;

endmodule
