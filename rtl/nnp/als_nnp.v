module als_nnp (
    input wire clk,
    input wire rst_n,

    input wire [ 1:0] det_vld_i,
    input wire [61:0] det_rec_i,
    input wire [27:0] det_llr1_i,
    input wire [27:0] det_llr2_i,
    input wire [35:0] frm_al1_y_i,

    input wire [3215:0] csr_nn0_i,
    input wire [3215:0] csr_nn1_i,
    input wire [  15:0] csr_nns0_i,
    input wire [  15:0] csr_nns1_i,

    output wire [ 1:0] nnp_step_vld_o,
    output wire [97:0] nnp_step_o,
    output wire        nnp_busy_o
);

  `include "als_defs.vh"

  localparam integer X_W = ALS_NN_IN * ALS_NN_ACT_W;

  // window
  wire [1:0] win_vld;
  wire [2*ALS_SR_CTL_W-1:0] win_rec;
  wire [2*ALS_SR_HI_W-1:0] win_y;
  wire [2*X_W-1:0] win_x;
  wire win_busy;

  als_nnp_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .det_vld_i   (det_vld_i),
      .det_rec_i   (det_rec_i),
      .det_llr1_i  (det_llr1_i),
      .det_llr2_i  (det_llr2_i),
      .frm_al1_y_i (frm_al1_y_i),
      .llr_shift0_i(csr_nns0_i[3:0]),
      .llr_shift1_i(csr_nns1_i[3:0]),
      .win_vld_o   (win_vld),
      .win_rec_o   (win_rec),
      .win_y_o     (win_y),
      .win_x_o     (win_x),
      .win_busy_o  (win_busy)
  );

  // one perceptron per move of the window
  wire [1:0] lane_vld;
  wire [2*ALS_SR_W-1:0] lane_step;
  wire [1:0] lane_busy;

  genvar n;
  generate
    for (n = 0; n < 2; n = n + 1) begin : g_lane
      als_nnp_lane u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .vld_i    (win_vld[n]),
          .rec_i    (win_rec[n*ALS_SR_CTL_W+:ALS_SR_CTL_W]),
          .y_i      (win_y[n*ALS_SR_HI_W+:ALS_SR_HI_W]),
          .x_i      (win_x[n*X_W+:X_W]),
          .csr_nn0_i(csr_nn0_i),
          .csr_nn1_i(csr_nn1_i),
          .shift0_i (csr_nns0_i[15:4]),
          .shift1_i (csr_nns1_i[15:4]),
          .vld_o    (lane_vld[n]),
          .step_o   (lane_step[n*ALS_SR_W+:ALS_SR_W]),
          .busy_o   (lane_busy[n])
      );
    end
  endgenerate

  // pack into lane 0 first, the slot-0 move is the older step
  wire [ALS_SR_W-1:0] step0 = lane_vld[0] ? lane_step[0+:ALS_SR_W] : lane_step[ALS_SR_W+:ALS_SR_W];

  reg [1:0] out_vld_q;
  reg [2*ALS_SR_W-1:0] out_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_vld_q <= 2'b00;
    end else begin
      out_vld_q <= {&lane_vld, |lane_vld};
    end
  end

  always @(posedge clk) begin
    out_step_q <= {lane_step[ALS_SR_W+:ALS_SR_W], step0};
  end

  assign nnp_step_vld_o = out_vld_q;
  assign nnp_step_o     = out_step_q;
  assign nnp_busy_o     = win_busy || (|lane_busy) || (|out_vld_q);

endmodule
