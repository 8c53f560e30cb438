// engine: sby tasks
// task flags: abc pdr
// task prod_new: smtbmc --unroll bitwuzla, depth 2
// task prod_old: smtbmc --unroll bitwuzla, depth 2
// task prod_zero: smtbmc --unroll bitwuzla, depth 2
// task out: smtbmc --unroll bitwuzla, depth 2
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

  // The copies hold the same state except the old sample of each lane at s2, which reset sets
  // differently, and which meets only a zero weight until the first cycle out of reset loads it.
  wire old_equal = u_gold.z_old_s2_q == u_gate.z_old_s2_q;
  wire weight_zero = u_gold.d_new_s2_q == 0;
  wire flags_equal = valid_gold == valid_gate && u_gold.z_last_q == u_gate.z_last_q &&
      u_gold.dec_last_q == u_gate.dec_last_q && u_gold.shaped_last_q == u_gate.shaped_last_q &&
      u_gold.z_new_s2_q == u_gate.z_new_s2_q && u_gold.d_old_s2_q == u_gate.d_old_s2_q &&
      u_gold.d_new_s2_q == u_gate.d_new_s2_q && u_gold.rd_s2_q == u_gate.rd_s2_q &&
      u_gold.rd_s3_q == u_gate.rd_s3_q && (old_equal || weight_zero);

  // products of the new samples (odd) and of the old ones (even)
  wire prod_new_equal = u_gold.prod_s2[1*20+:20] == u_gate.prod_s2[1*20+:20] &&
      u_gold.prod_s2[3*20+:20] == u_gate.prod_s2[3*20+:20] &&
      u_gold.prod_s2[5*20+:20] == u_gate.prod_s2[5*20+:20];
  wire prod_old_equal = u_gold.prod_s2[0*20+:20] == u_gate.prod_s2[0*20+:20] &&
      u_gold.prod_s2[2*20+:20] == u_gate.prod_s2[2*20+:20] &&
      u_gold.prod_s2[4*20+:20] == u_gate.prod_s2[4*20+:20];
  wire out_equal = u_gold.prod_s3_q == u_gate.prod_s3_q && valid_gold == valid_gate && ted_gold == ted_gate;

  // The flops ahead of the multipliers are proved first, so that each product task sees its operands
  // equal, or the weight zero, as a plain condition of the solver call. The old products follow from
  // the two cases. Each task assumes only what an earlier task proves.
`ifdef TASK_flags
  always @* assert (flags_equal);
`else
  always @* assume (flags_equal);
`endif

`ifdef TASK_prod_new
  always @* assert (prod_new_equal);
`endif

`ifdef TASK_prod_old
  always @* if (old_equal) assert (prod_old_equal);
`endif

`ifdef TASK_prod_zero
  always @* if (weight_zero) assert (prod_old_equal);
`endif

`ifdef TASK_out
  always @* assume (prod_new_equal && (!old_equal || prod_old_equal) && (!weight_zero || prod_old_equal));
  always @* if (!init) assert (out_equal);
`endif

endmodule
