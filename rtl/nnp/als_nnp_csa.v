module als_nnp_csa #(
    parameter integer ROWS = 9,
    parameter integer W = 24
) (
    input  wire [ROWS*W-1:0] rows_i,
    output wire [     W-1:0] sum_o,
    output wire [     W-1:0] carry_o
);

  function integer rows_at;
    input integer level;
    integer n;
    integer l;
    begin
      n = ROWS;
      for (l = 0; l < level; l = l + 1) begin
        n = (n / 3) * 2 + n % 3;
      end
      rows_at = n;
    end
  endfunction

  function integer levels;
    input integer rows;
    integer n;
    integer l;
    begin
      n = rows;
      l = 0;
      while (n > 2) begin
        n = (n / 3) * 2 + n % 3;
        l = l + 1;
      end
      levels = l;
    end
  endfunction

  function integer offset_at;
    input integer level;
    integer l;
    integer total;
    begin
      total = 0;
      for (l = 0; l < level; l = l + 1) begin
        total = total + rows_at(l) * W;
      end
      offset_at = total;
    end
  endfunction

  localparam integer LEVELS = levels(ROWS);
  localparam integer TOTAL = offset_at(LEVELS + 1);

  wire [TOTAL-1:0] tree;
  assign tree[0+:ROWS*W] = rows_i;

  // three rows into two per level, leftover rows pass through
  genvar l;
  genvar g;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      localparam integer IN_BASE = offset_at(l);
      localparam integer OUT_BASE = offset_at(l + 1);
      localparam integer GROUPS = rows_at(l) / 3;
      localparam integer REST = rows_at(l) % 3;
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        wire [W-1:0] a = tree[IN_BASE+(3*g)*W+:W];
        wire [W-1:0] b = tree[IN_BASE+(3*g+1)*W+:W];
        wire [W-1:0] c = tree[IN_BASE+(3*g+2)*W+:W];
        assign tree[OUT_BASE+(2*g)*W+:W] = a ^ b ^ c;
        assign tree[OUT_BASE+(2*g+1)*W+:W] = {
          (a[W-2:0] & b[W-2:0]) | (a[W-2:0] & c[W-2:0]) | (b[W-2:0] & c[W-2:0]), 1'b0
        };
      end
      for (g = 0; g < REST; g = g + 1) begin : g_rest
        assign tree[OUT_BASE+(2*GROUPS+g)*W+:W] = tree[IN_BASE+(3*GROUPS+g)*W+:W];
      end
    end
  endgenerate

  assign sum_o   = tree[offset_at(LEVELS)+:W];
  assign carry_o = tree[offset_at(LEVELS)+W+:W];

endmodule
