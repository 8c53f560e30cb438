module als_nnp_lane (
    input wire clk,
    input wire rst_n,

    input wire         vld_i,
    input wire [ 30:0] rec_i,
    input wire [ 17:0] y_i,
    input wire [159:0] x_i,

    input wire [3215:0] csr_nn0_i,
    input wire [3215:0] csr_nn1_i,
    input wire [  11:0] shift0_i,
    input wire [  11:0] shift1_i,

    output wire        vld_o,
    output wire [48:0] step_o,
    output wire        busy_o
);

  `include "als_defs.vh"

  localparam integer ACT_W = ALS_NN_ACT_W;
  localparam integer HID_W = ALS_NN_HID * ACT_W;
  localparam integer L1_WEIGHTS = ALS_NN_IN * ALS_NN_HID;
  localparam integer HID_WEIGHTS = ALS_NN_HID * ALS_NN_HID;
  localparam integer OUT_BASE = L1_WEIGHTS + (ALS_NN_LAYERS - 1) * HID_WEIGHTS;
  localparam integer OUT_WEIGHTS = ALS_NN_HID * ALS_NN_OUT;
  localparam integer BIAS_BASE = ALS_NN_W_NUM;
  localparam integer SH_L1 = 0;
  localparam integer SH_HID = 4;
  localparam integer SH_OUT = 8;
  // stages from the window register to the estimates, four per hidden layer and three for the outputs
  localparam integer DEPTH = 4 * ALS_NN_LAYERS + 3;

  // first hidden layer
  wire vld_l1;
  wire bank_l1;
  wire [HID_W-1:0] h_l1;
  wire busy_l1;

  als_nnp_layer #(
      .IN_NUM (ALS_NN_IN),
      .OUT_NUM(ALS_NN_HID),
      .TANH   (1)
  ) u_layer1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .vld_i    (vld_i),
      .bank_i   (rec_i[ALS_SR_BANK]),
      .x_i      (x_i),
      .weight0_i(csr_nn0_i[0+:L1_WEIGHTS*ACT_W]),
      .weight1_i(csr_nn1_i[0+:L1_WEIGHTS*ACT_W]),
      .bias0_i  (csr_nn0_i[BIAS_BASE*ACT_W+:HID_W]),
      .bias1_i  (csr_nn1_i[BIAS_BASE*ACT_W+:HID_W]),
      .shift0_i (shift0_i[SH_L1+:4]),
      .shift1_i (shift1_i[SH_L1+:4]),
      .vld_o    (vld_l1),
      .bank_o   (bank_l1),
      .y_o      (h_l1),
      .busy_o   (busy_l1)
  );

  // hidden layers 2 to 4
  wire [ALS_NN_LAYERS-1:0] vld_h;
  wire [ALS_NN_LAYERS-1:0] bank_h;
  wire [ALS_NN_LAYERS*HID_W-1:0] h;
  wire [ALS_NN_LAYERS-1:1] busy_h;

  assign vld_h[0] = vld_l1;
  assign bank_h[0] = bank_l1;
  assign h[0+:HID_W] = h_l1;

  genvar l;
  generate
    for (l = 1; l < ALS_NN_LAYERS; l = l + 1) begin : g_hidden
      localparam integer W_BASE = L1_WEIGHTS + (l - 1) * HID_WEIGHTS;
      localparam integer B_BASE = BIAS_BASE + l * ALS_NN_HID;
      als_nnp_layer #(
          .IN_NUM (ALS_NN_HID),
          .OUT_NUM(ALS_NN_HID),
          .TANH   (1)
      ) u_layer (
          .clk      (clk),
          .rst_n    (rst_n),
          .vld_i    (vld_h[l-1]),
          .bank_i   (bank_h[l-1]),
          .x_i      (h[(l-1)*HID_W+:HID_W]),
          .weight0_i(csr_nn0_i[W_BASE*ACT_W+:HID_WEIGHTS*ACT_W]),
          .weight1_i(csr_nn1_i[W_BASE*ACT_W+:HID_WEIGHTS*ACT_W]),
          .bias0_i  (csr_nn0_i[B_BASE*ACT_W+:HID_W]),
          .bias1_i  (csr_nn1_i[B_BASE*ACT_W+:HID_W]),
          .shift0_i (shift0_i[SH_HID+:4]),
          .shift1_i (shift1_i[SH_HID+:4]),
          .vld_o    (vld_h[l]),
          .bank_o   (bank_h[l]),
          .y_o      (h[l*HID_W+:HID_W]),
          .busy_o   (busy_h[l])
      );
    end
  endgenerate

  // linear outputs, the two noise estimates
  localparam integer OB_BASE = BIAS_BASE + ALS_NN_LAYERS * ALS_NN_HID;
  wire vld_est;
  wire [ALS_NN_OUT*ACT_W-1:0] est;
  wire busy_est;

  // the estimates need no bank bit after the last layer
  /* verilator lint_off PINCONNECTEMPTY */
  als_nnp_layer #(
      .IN_NUM (ALS_NN_HID),
      .OUT_NUM(ALS_NN_OUT),
      .TANH   (0)
  ) u_output (
      .clk      (clk),
      .rst_n    (rst_n),
      .vld_i    (vld_h[ALS_NN_LAYERS-1]),
      .bank_i   (bank_h[ALS_NN_LAYERS-1]),
      .x_i      (h[(ALS_NN_LAYERS-1)*HID_W+:HID_W]),
      .weight0_i(csr_nn0_i[OUT_BASE*ACT_W+:OUT_WEIGHTS*ACT_W]),
      .weight1_i(csr_nn1_i[OUT_BASE*ACT_W+:OUT_WEIGHTS*ACT_W]),
      .bias0_i  (csr_nn0_i[OB_BASE*ACT_W+:ALS_NN_OUT*ACT_W]),
      .bias1_i  (csr_nn1_i[OB_BASE*ACT_W+:ALS_NN_OUT*ACT_W]),
      .shift0_i (shift0_i[SH_OUT+:4]),
      .shift1_i (shift1_i[SH_OUT+:4]),
      .vld_o    (vld_est),
      .bank_o   (),
      .y_o      (est),
      .busy_o   (busy_est)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // record, samples and early decisions of the step alongside the perceptron
  reg [DEPTH*ALS_SR_W-1:0] step_q;
  always @(posedge clk) begin
    step_q <= {step_q[0+:(DEPTH-1)*ALS_SR_W], y_i, rec_i};
  end
  wire [ALS_SR_W-1:0] step = step_q[(DEPTH-1)*ALS_SR_W+:ALS_SR_W];

  // cleaned samples
  wire [1:0] kind = step[ALS_SR_TYPE_LSB+:2];
  // the first step of a read carries a zero placeholder for y1, not a sample
  wire has_y1 = ((kind == ALS_ST_NORMAL) || (kind == ALS_ST_SLIP1)) && !step[ALS_SR_SOR];
  wire has_y2 = (kind == ALS_ST_NORMAL) || (kind == ALS_ST_SLIP2);
  wire [ALS_Y_W:0] diff1 = {step[ALS_SR_Y1_LSB+ALS_Y_W-1], step[ALS_SR_Y1_LSB+:ALS_Y_W]} -
      {est[ACT_W-1], est[0+:ACT_W]};
  wire [ALS_Y_W:0] diff2 = {step[ALS_SR_Y2_LSB+ALS_Y_W-1], step[ALS_SR_Y2_LSB+:ALS_Y_W]} -
      {est[2*ACT_W-1], est[ACT_W+:ACT_W]};
  wire [ALS_Y_W-1:0] clean1 = !has_y1 ? {ALS_Y_W{1'b0}} :
      (diff1[ALS_Y_W:ALS_Y_W-1] == 2'b01) ? ALS_Y_MAX :
      (diff1[ALS_Y_W:ALS_Y_W-1] == 2'b10) ? ALS_Y_MIN : diff1[ALS_Y_W-1:0];
  wire [ALS_Y_W-1:0] clean2 = !has_y2 ? {ALS_Y_W{1'b0}} :
      (diff2[ALS_Y_W:ALS_Y_W-1] == 2'b01) ? ALS_Y_MAX :
      (diff2[ALS_Y_W:ALS_Y_W-1] == 2'b10) ? ALS_Y_MIN : diff2[ALS_Y_W-1:0];

  assign vld_o  = vld_est;
  assign step_o = {step[ALS_SR_ED1+:2], clean2, clean1, step[0+:ALS_SR_CTL_W]};
  assign busy_o = busy_l1 || (|busy_h) || busy_est;

endmodule
