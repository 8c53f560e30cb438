module als_nnp_tanh (
    input  wire [7:0] u_i,
    output wire [7:0] h_o
);

  wire [7:0] base;
  wire [4:0] slope;

  als_nnp_tanh_table u_table (
      .seg_i  (u_i[7:3]),
      .base_o (base),
      .slope_o(slope)
  );

  // interpolate within the segment, offset in eighths, the bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] step = {3'b000, slope} * {5'b00000, u_i[2:0]} + 8'd4;
  /* verilator lint_on UNUSEDSIGNAL */
  assign h_o = base + {3'b000, step[7:3]};

endmodule
