// engine: smtbmc yices, depth 3
module als_itr_ted_miter (
    input wire        clk,
    input wire        rst_n,
    input wire [23:0] r2,
    input wire [ 1:0] count,
    input wire        sor,
    input wire [23:0] preeq
);

  // both copies leave reset together in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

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

  // The copies hold the same state except the start-of-read flag, which reset alone sets differently and
  // which then selects the same zero history. Stating this with the output makes the property inductive.
  always @*
    if (!init)
      assert (ted_gold == ted_gate && u_gold.hist1_q == u_gate.hist1_q && u_gold.hist2_q == u_gate.hist2_q &&
              u_gold.taps_q == u_gate.taps_q && u_gold.z_s9[0] == u_gate.z_s9[0] &&
              u_gold.z_s9[1] == u_gate.z_s9[1] && u_gold.z_s9[2] == u_gate.z_s9[2] &&
              u_gold.count_s9 == u_gate.count_s9 && u_gold.zlast_q == u_gate.zlast_q &&
              u_gold.dlast_q == u_gate.dlast_q &&
              (u_gold.sor_s9 == u_gate.sor_s9 || (u_gold.zlast_q == 0 && !u_gold.dlast_q)));

endmodule
