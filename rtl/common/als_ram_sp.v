module als_ram_sp #(
    parameter integer WIDTH  = 39,
    parameter integer DEPTH  = 2048,
    parameter integer ADDR_W = 11
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output reg  [ WIDTH-1:0] rd_data
);

  // Arrays over 4,096 bits go to one-port RAM macros when ALS_MACRO_RAM is defined, because the
  // synthesis flow refuses larger memories. Simulation and lint see the plain array otherwise.
  localparam integer MACRO_W = DEPTH <= 256 ? 32 : 39;
  localparam integer MACRO_D = DEPTH <= 256 ? 256 : 2048;
  localparam integer MACRO_AW = DEPTH <= 256 ? 8 : 11;
  localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer PAD_AW = (ADDR_W > MACRO_AW ? ADDR_W : MACRO_AW) + 1;
  localparam integer ROW_W = PAD_AW - MACRO_AW;
  localparam integer TILES_W = COLS * MACRO_W;
`ifdef ALS_MACRO_RAM
  localparam integer MACRO_LIMIT = 4096;
  localparam integer MAPPED = WIDTH * DEPTH > MACRO_LIMIT ? 1 : 0;
`else
  localparam integer MAPPED = 0;
`endif

  generate
    if (MAPPED != 0) begin : g_macro
      wire [      PAD_AW-1:0] addr_pad = {{(PAD_AW - ADDR_W) {1'b0}}, addr};
      wire [TILES_W*ROWS-1:0] rd_all;
      reg  [       ROW_W-1:0] rd_row_q;

      // tiles in depth and width
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en && addr_pad[PAD_AW-1:MACRO_AW] == row;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          localparam integer COL_W = WIDTH - col * MACRO_W < MACRO_W ? WIDTH - col * MACRO_W : MACRO_W;
          wire [MACRO_W-1:0] col_data;

          if (COL_W < MACRO_W) begin : g_pad
            assign col_data = {{(MACRO_W - COL_W) {1'b0}}, wr_data[col*MACRO_W+:COL_W]};
          end else begin : g_full
            assign col_data = wr_data[col*MACRO_W+:MACRO_W];
          end

          if (MACRO_D == 256) begin : g_256
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (wr_en),
                .addr_in(addr_pad[MACRO_AW-1:0]),
                .wd_in  (col_data),
                .rd_out (rd_all[row*TILES_W+col*MACRO_W+:MACRO_W])
            );
          end else begin : g_2048
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (wr_en),
                .addr_in(addr_pad[MACRO_AW-1:0]),
                .wd_in  (col_data),
                .rd_out (rd_all[row*TILES_W+col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // row select follows the macro read latency of one cycle
      always @(posedge clk) begin
        if (en && !wr_en) begin
          rd_row_q <= addr_pad[PAD_AW-1:MACRO_AW];
        end
      end

      always @(*) begin
        rd_data = rd_all[rd_row_q*TILES_W+:WIDTH];
      end
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (en) begin
          if (wr_en) begin
            mem[addr] <= wr_data;
          end else begin
            rd_data <= mem[addr];
          end
        end
      end
    end
  endgenerate

endmodule
