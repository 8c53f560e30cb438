// engine: sby tasks
// task flags: abc pdr
// task prod0: smtbmc --unroll bitwuzla, depth 2
// task prod1: smtbmc --unroll bitwuzla, depth 2, bmc
// task out: smtbmc --unroll bitwuzla, depth 2
module als_eq_te_miter (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] y1,
    input wire        rd,
    input wire        bank,
    input wire [15:0] tgt0,
    input wire [15:0] tgt1,
    input wire [ 1:0] dec1
);

  // both copies leave reset together in the first cycle
  reg init = 1'b1;
  reg second = 1'b0;
  always @(posedge clk) init <= 1'b0;
  always @(posedge clk) second <= init;
`ifndef TASK_prod1
  always @* if (init) assume (!rst_n);
`endif

  // Read flags as als_top drives them, which a_te_inputs asserts in every top-level test: the start of a
  // read is the rising edge of the read flag, and the decision strobe of als_frm is the read flag three
  // reset flops later.
  reg       rd_prev;
  reg [2:0] dec_vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_prev   <= 1'b0;
      dec_vld_q <= 3'd0;
    end else begin
      rd_prev   <= rd;
      dec_vld_q <= {dec_vld_q[1:0], rd};
    end
  end

  wire       sor = rd && !rd_prev;

  wire       valid_gold;
  wire       valid_gate;
  wire [9:0] te_gold;
  wire [9:0] te_gate;

  gold_als_eq_te u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .y1_s12_i      (y1),
      .rd_s12_i      (rd),
      .sor_s12_i     (sor),
      .bank_s12_i    (bank),
      .csr_tgt0_i    (tgt0),
      .csr_tgt1_i    (tgt1),
      .frm_dec1_i    (dec1),
      .frm_dec1_vld_i(dec_vld_q[2]),
      .te_valid_o    (valid_gold),
      .te_data_o     (te_gold)
  );

  gate_als_eq_te u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .y1_s12_i      (y1),
      .rd_s12_i      (rd),
      .sor_s12_i     (sor),
      .bank_s12_i    (bank),
      .csr_tgt0_i    (tgt0),
      .csr_tgt1_i    (tgt1),
      .frm_dec1_i    (dec1),
      .frm_dec1_vld_i(dec_vld_q[2]),
      .te_valid_o    (valid_gate),
      .te_data_o     (te_gate)
  );

  // a read flag has reached s15 since reset, so both copies have loaded the last sample
  reg seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (dec_vld_q[2]) begin
      seen <= 1'b1;
    end
  end

  // both copies power up with the same datapath contents
`ifndef TASK_prod1
  always @*
    if (init)
      assume (u_gold.y1_q == u_gate.y1_q && u_gold.y0_s16 == u_gate.y0_s16 &&
              u_gold.s0_s16 == u_gate.s0_s16 && u_gold.ds_s16 == u_gate.ds_s16 &&
              u_gold.dy_s16 == u_gate.dy_s16 && u_gold.p0_s17 == u_gate.p0_s17 &&
              u_gold.p1_s17 == u_gate.p1_s17);
`endif

  // The copies differ only in the last sample until the first read cycle loads it, and that cycle takes
  // zero in its place because it starts the read. The difference reaches dy_s16 only in cycles without
  // a read flag.
  wire flags_equal = valid_gold == valid_gate && u_gold.rd_q == u_gate.rd_q &&
      u_gold.sor_q == u_gate.sor_q && u_gold.bank_q == u_gate.bank_q && u_gold.y1_q == u_gate.y1_q &&
      u_gold.last_a_q == u_gate.last_a_q && u_gold.last_s_q == u_gate.last_s_q &&
      u_gold.rd_s16 == u_gate.rd_s16 && u_gold.rd_s17 == u_gate.rd_s17 &&
      u_gold.y0_s16 == u_gate.y0_s16 && u_gold.s0_s16 == u_gate.s0_s16 &&
      u_gold.ds_s16 == u_gate.ds_s16 && (u_gold.dy_s16 == u_gate.dy_s16 || !u_gold.rd_s16) &&
      (u_gold.last_y_q == u_gate.last_y_q || !seen) && dec_vld_q == u_gold.rd_q &&
      rd_prev == u_gold.rd_q[0] && u_gold.sor_q[0] == (u_gold.rd_q[0] && !u_gold.rd_q[1]) &&
      u_gold.sor_q[1] == (u_gold.rd_q[1] && !u_gold.rd_q[2]) && (!u_gold.sor_q[2] || u_gold.rd_q[2]) &&
      (u_gold.sor_q[2] || !u_gold.rd_q[2] || seen);
  wire prod0_equal = u_gold.p0_s17 == u_gate.p0_s17;
  wire prod1_equal = u_gold.p1_s17 == u_gate.p1_s17 || !u_gold.rd_s17;
  wire out_equal = valid_gold == valid_gate && te_gold == te_gate;

  // The products are split from the flags so that each solver call sees the equal multiplier operands
  // as plain equalities. Each task assumes only what an earlier task proves.
`ifdef TASK_flags
  always @* if (!init) assert (flags_equal);
`elsif TASK_prod1
`else
  always @* if (!init) assume (flags_equal);
`endif

`ifdef TASK_prod0
  always @* if (!init) assert (prod0_equal);
`endif

  // The second product is checked for one cycle from every state that the first task allows with a read
  // flag at s16, where the condition on dy_s16 becomes an equality. Without that flag the next cycle has
  // none at s17, so this is the induction step of prod1_equal, and every reset clears rd_s17.
`ifdef TASK_prod1
  always @* if (init) assume (rst_n && flags_equal && u_gold.rd_s16 && u_gold.dy_s16 == u_gate.dy_s16);
  always @* if (second) assert (u_gold.p1_s17 == u_gate.p1_s17);
`endif

`ifdef TASK_out
  always @* if (!init) assume (prod0_equal && prod1_equal);
  always @* if (!init) assert (out_equal);
`endif

endmodule
