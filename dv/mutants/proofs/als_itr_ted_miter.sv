// engine: abc dprove
module als_itr_ted_miter (
    input  wire        clk,
    input  wire        rst_in,
    output wire        bad,
    input  wire [23:0] r2,
    input  wire [ 1:0] count,
    input  wire        sor,
    input  wire [23:0] preeq
);

  // both copies leave reset together in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = rst_in && !init;

  wire [10:0] ted_gold;
  wire [10:0] ted_gate;

  gold_als_itr_ted u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .itr_r2_s8_i      (r2),
      .itr_count_s8_i   (count),
      .itr_sor_s8_i     (sor),
      .csr_preeq_i      (preeq),
      .itr_ted_acq_s10_o(ted_gold)
  );

  gate_als_itr_ted u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .itr_r2_s8_i      (r2),
      .itr_count_s8_i   (count),
      .itr_sor_s8_i     (sor),
      .csr_preeq_i      (preeq),
      .itr_ted_acq_s10_o(ted_gate)
  );

  assign bad = !init && ted_gold != ted_gate;

endmodule
