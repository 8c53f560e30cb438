module als_eq_intake_miter (
    input wire        clk,
    input wire        rst_n,
    input wire        adc_valid,
    input wire [13:0] adc_r1,
    input wire [13:0] adc_r2,
    input wire        read_gate,
    input wire        bank
);

  // both copies leave reset together in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  wire [13:0] x1_gold;
  wire [13:0] x1_gate;
  wire [13:0] x2_gold;
  wire [13:0] x2_gate;
  wire [ 1:0] sat1_gold;
  wire [ 1:0] sat1_gate;
  wire [ 1:0] sat2_gold;
  wire [ 1:0] sat2_gate;
  wire [ 3:0] flags_gold;
  wire [ 3:0] flags_gate;

  gold_als_eq_intake u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid_i(adc_valid),
      .adc_r1_i   (adc_r1),
      .adc_r2_i   (adc_r2),
      .read_gate_i(read_gate),
      .csr_bank_i (bank),
      .eq_x1_o    (x1_gold),
      .eq_x2_o    (x2_gold),
      .eq_xrd_o   (flags_gold[0]),
      .eq_xsor_o  (flags_gold[1]),
      .eq_xbank_o (flags_gold[2]),
      .eq_sat1_o  (sat1_gold),
      .eq_sat2_o  (sat2_gold),
      .eq_gap_o   (flags_gold[3])
  );

  gate_als_eq_intake u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid_i(adc_valid),
      .adc_r1_i   (adc_r1),
      .adc_r2_i   (adc_r2),
      .read_gate_i(read_gate),
      .csr_bank_i (bank),
      .eq_x1_o    (x1_gate),
      .eq_x2_o    (x2_gate),
      .eq_xrd_o   (flags_gate[0]),
      .eq_xsor_o  (flags_gate[1]),
      .eq_xbank_o (flags_gate[2]),
      .eq_sat1_o  (sat1_gate),
      .eq_sat2_o  (sat2_gate),
      .eq_gap_o   (flags_gate[3])
  );

  always @*
    if (!init)
      assert (x1_gold == x1_gate && x2_gold == x2_gate && sat1_gold == sat1_gate &&
              sat2_gold == sat2_gate && flags_gold == flags_gate);

endmodule
