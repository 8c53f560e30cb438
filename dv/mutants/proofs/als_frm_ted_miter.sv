// engine: smtbmc yices, depth 3
module als_frm_ted_miter (
    input wire        clk,
    input wire        rst_n,
    input wire        rd,
    input wire        sor,
    input wire        bank,
    input wire [ 2:0] vld,
    input wire [ 2:0] dec,
    input wire [23:0] y2,
    input wire [29:0] x2,
    input wire [15:0] own0,
    input wire [15:0] own1
);

  // both copies leave reset together in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  wire        valid_gold;
  wire        valid_gate;
  wire [10:0] ted_gold;
  wire [10:0] ted_gate;

  gold_als_frm_ted u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_s1_i      (rd),
      .sor_s1_i     (sor),
      .bank_s1_i    (bank),
      .vld_s1_i     (vld),
      .dec_s1_i     (dec),
      .y2_s1_i      (y2),
      .x2_s1_i      (x2),
      .own0_i       (own0),
      .own1_i       (own1),
      .frm_ted_vld_o(valid_gold),
      .frm_ted_o    (ted_gold)
  );

  gate_als_frm_ted u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_s1_i      (rd),
      .sor_s1_i     (sor),
      .bank_s1_i    (bank),
      .vld_s1_i     (vld),
      .dec_s1_i     (dec),
      .y2_s1_i      (y2),
      .x2_s1_i      (x2),
      .own0_i       (own0),
      .own1_i       (own1),
      .frm_ted_vld_o(valid_gate),
      .frm_ted_o    (ted_gate)
  );

  // The copies hold the same state except the operand that reset sets differently, and that operand
  // only meets a zero weight. Stating this with the outputs makes the property inductive.
  always @*
    if (!init)
      assert (valid_gold == valid_gate && ted_gold == ted_gate && u_gold.z_last_q == u_gate.z_last_q &&
              u_gold.dec_last_q == u_gate.dec_last_q && u_gold.shaped_last_q == u_gate.shaped_last_q &&
              u_gold.z_new_s2_q == u_gate.z_new_s2_q && u_gold.d_old_s2_q == u_gate.d_old_s2_q &&
              u_gold.d_new_s2_q == u_gate.d_new_s2_q && u_gold.rd_s2_q == u_gate.rd_s2_q &&
              u_gold.prod_s3_q == u_gate.prod_s3_q && u_gold.rd_s3_q == u_gate.rd_s3_q &&
              (u_gold.z_old_s2_q == u_gate.z_old_s2_q || u_gold.d_new_s2_q == 0));

endmodule
