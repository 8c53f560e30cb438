module als_nnp_layer_miter (
    input wire        clk,
    input wire        rst_n,
    input wire        vld,
    input wire        bank,
    input wire [15:0] x,
    input wire [15:0] weight0,
    input wire [15:0] weight1,
    input wire [ 7:0] bias0,
    input wire [ 7:0] bias1,
    input wire [ 3:0] shift0,
    input wire [ 3:0] shift1
);

  // both copies leave reset together in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  wire vld_gold;
  wire vld_gate;
  wire bank_gold;
  wire bank_gate;
  wire [7:0] y_gold;
  wire [7:0] y_gate;
  wire busy_gold;
  wire busy_gate;

  // Two inputs and one neuron, because the stage valid and bank flops do not depend on the sizes.
  gold_als_nnp_layer #(
      .IN_NUM (2),
      .OUT_NUM(1),
      .TANH   (1)
  ) u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .vld_i    (vld),
      .bank_i   (bank),
      .x_i      (x),
      .weight0_i(weight0),
      .weight1_i(weight1),
      .bias0_i  (bias0),
      .bias1_i  (bias1),
      .shift0_i (shift0),
      .shift1_i (shift1),
      .vld_o    (vld_gold),
      .bank_o   (bank_gold),
      .y_o      (y_gold),
      .busy_o   (busy_gold)
  );

  gate_als_nnp_layer #(
      .IN_NUM (2),
      .OUT_NUM(1),
      .TANH   (1)
  ) u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .vld_i    (vld),
      .bank_i   (bank),
      .x_i      (x),
      .weight0_i(weight0),
      .weight1_i(weight1),
      .bias0_i  (bias0),
      .bias1_i  (bias1),
      .shift0_i (shift0),
      .shift1_i (shift1),
      .vld_o    (vld_gate),
      .bank_o   (bank_gate),
      .y_o      (y_gate),
      .busy_o   (busy_gate)
  );

  // The next layer and the lane output take bank and data only with the valid flag, so the copies
  // must agree on the flags always and on the rest while valid.
  always @* begin
    if (!init) begin
      assert (vld_gold == vld_gate && busy_gold == busy_gate);
      assert (!vld_gold || (bank_gold == bank_gate && y_gold == y_gate));
    end
  end

endmodule
