// engine: abc dprove
module als_nnp_window_miter (
    input  wire        clk,
    input  wire        rst_in,
    output wire        bad,
    input wire [ 1:0] det_vld,
    input wire [61:0] det_rec,
    input wire [27:0] det_llr1,
    input wire [27:0] det_llr2,
    input wire [31:0] al1_y,
    input wire [ 3:0] shift0,
    input wire [ 3:0] shift1
);

  // both copies leave reset together in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = rst_in && !init;

  wire [  1:0] vld_gold;
  wire [  1:0] vld_gate;
  wire [ 61:0] rec_gold;
  wire [ 61:0] rec_gate;
  wire [ 31:0] y_gold;
  wire [ 31:0] y_gate;
  wire [319:0] x_gold;
  wire [319:0] x_gate;
  wire         busy_gold;
  wire         busy_gate;

  gold_als_nnp_window u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .det_vld_i   (det_vld),
      .det_rec_i   (det_rec),
      .det_llr1_i  (det_llr1),
      .det_llr2_i  (det_llr2),
      .frm_al1_y_i (al1_y),
      .llr_shift0_i(shift0),
      .llr_shift1_i(shift1),
      .win_vld_o   (vld_gold),
      .win_rec_o   (rec_gold),
      .win_y_o     (y_gold),
      .win_x_o     (x_gold),
      .win_busy_o  (busy_gold)
  );

  gate_als_nnp_window u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .det_vld_i   (det_vld),
      .det_rec_i   (det_rec),
      .det_llr1_i  (det_llr1),
      .det_llr2_i  (det_llr2),
      .frm_al1_y_i (al1_y),
      .llr_shift0_i(shift0),
      .llr_shift1_i(shift1),
      .win_vld_o   (vld_gate),
      .win_rec_o   (rec_gate),
      .win_y_o     (y_gate),
      .win_x_o     (x_gate),
      .win_busy_o  (busy_gate)
  );

  // every output in every cycle
  assign bad = !init && (vld_gold != vld_gate || rec_gold != rec_gate || y_gold != y_gate ||
                         x_gold != x_gate || busy_gold != busy_gate);

endmodule
