module als_nnp_add #(
    parameter integer W = 24
) (
    input  wire [W-1:0] a_i,
    input  wire [W-1:0] b_i,
    output wire [W-1:0] sum_o
);

  function integer log2_ceil;
    input integer value;
    integer n;
    begin
      n = 0;
      while ((1 << n) < value) begin
        n = n + 1;
      end
      log2_ceil = n;
    end
  endfunction

  localparam integer LEVELS = log2_ceil(W);

  // parallel prefix of generate and propagate, carries into every bit
  wire [(LEVELS+1)*W-1:0] gen;
  wire [(LEVELS+1)*W-1:0] prop;
  assign gen[0+:W]  = a_i & b_i;
  assign prop[0+:W] = a_i ^ b_i;

  genvar l;
  genvar i;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      for (i = 0; i < W; i = i + 1) begin : g_bit
        if (i >= (1 << l)) begin : g_merge
          assign gen[(l+1)*W+i]  = gen[l*W+i] | (prop[l*W+i] & gen[l*W+i-(1<<l)]);
          assign prop[(l+1)*W+i] = prop[l*W+i] & prop[l*W+i-(1<<l)];
        end else begin : g_pass
          assign gen[(l+1)*W+i]  = gen[l*W+i];
          assign prop[(l+1)*W+i] = prop[l*W+i];
        end
      end
    end
  endgenerate

  wire [W-2:0] carry = gen[LEVELS*W+:W-1];
  assign sum_o = prop[0+:W] ^ {carry, 1'b0};

endmodule
