module als_ram_1r1w #(
    parameter integer WIDTH  = 16,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  // Arrays over 4,096 bits go to register-file macros when ALS_MACRO_RAM is defined, because the
  // synthesis flow refuses larger memories. Simulation and lint see the plain array otherwise.
  localparam integer MACRO_W = 64;
  localparam integer MACRO_D = DEPTH <= 64 ? 64 : 128;
  localparam integer MACRO_AW = DEPTH <= 64 ? 6 : 7;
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
      wire [PAD_AW-1:0] wr_pad = {{(PAD_AW - ADDR_W) {1'b0}}, wr_addr};
      wire [PAD_AW-1:0] rd_pad = {{(PAD_AW - ADDR_W) {1'b0}}, rd_addr};
      wire [TILES_W*ROWS-1:0] rd_all;
      reg [ROW_W-1:0] rd_row_q;

      // tiles in depth and width
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr = wr_en && wr_pad[PAD_AW-1:MACRO_AW] == row;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          localparam integer COL_W = WIDTH - col * MACRO_W < MACRO_W ? WIDTH - col * MACRO_W : MACRO_W;
          wire [MACRO_W-1:0] col_data;

          if (COL_W < MACRO_W) begin : g_pad
            assign col_data = {{(MACRO_W - COL_W) {1'b0}}, wr_data[col*MACRO_W+:COL_W]};
          end else begin : g_full
            assign col_data = wr_data[col*MACRO_W+:MACRO_W];
          end

          if (MACRO_D == 64) begin : g_64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (rd_en),
                .wen_in   (row_wr),
                .raddr_in (rd_pad[MACRO_AW-1:0]),
                .waddr_in (wr_pad[MACRO_AW-1:0]),
                .wdata_in (col_data),
                .wmask_in ({MACRO_W{1'b1}}),
                .rdata_out(rd_all[row*TILES_W+col*MACRO_W+:MACRO_W])
            );
          end else begin : g_128
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (rd_en),
                .wen_in   (row_wr),
                .raddr_in (rd_pad[MACRO_AW-1:0]),
                .waddr_in (wr_pad[MACRO_AW-1:0]),
                .wdata_in (col_data),
                .wmask_in ({MACRO_W{1'b1}}),
                .rdata_out(rd_all[row*TILES_W+col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // row select follows the macro read latency of one cycle
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_pad[PAD_AW-1:MACRO_AW];
        end
      end

      always @(*) begin
        rd_data = rd_all[rd_row_q*TILES_W+:WIDTH];
      end
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // read before write on the same address returns the old word
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
      end
    end
  endgenerate

endmodule
