module als_det_stepbuf (
    input wire clk,

    input wire        wr0_en_i,
    input wire [ 7:0] wr0_addr_i,
    input wire [46:0] wr0_data_i,
    input wire        wr1_en_i,
    input wire [ 7:0] wr1_addr_i,
    input wire [46:0] wr1_data_i,

    input  wire [  5:0] rd_en_i,
    input  wire [ 47:0] rd_addr_i,
    output wire [281:0] rd_data_o
);

  `include "als_defs.vh"

  localparam integer COPIES = 3;
  localparam integer WORDS = 176;

  // three copies, each read by one unit of either engine on alternate cycles
  genvar c;
  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      wire rd_en0 = rd_en_i[2*c];
      wire rd_en1 = rd_en_i[2*c+1];
      wire [7:0] rd_addr = rd_en1 ? rd_addr_i[(2*c+1)*8+:8] : rd_addr_i[2*c*8+:8];

      als_ram_1r1w #(
          .WIDTH (ALS_SR_BUF_W),
          .DEPTH (WORDS),
          .ADDR_W(8)
      ) u_even (
          .clk    (clk),
          .wr_en  (wr0_en_i),
          .wr_addr(wr0_addr_i),
          .wr_data(wr0_data_i),
          .rd_en  (rd_en0 || rd_en1),
          .rd_addr(rd_addr),
          .rd_data(rd_data_o[c*2*ALS_SR_BUF_W+:ALS_SR_BUF_W])
      );

      als_ram_1r1w #(
          .WIDTH (ALS_SR_BUF_W),
          .DEPTH (WORDS),
          .ADDR_W(8)
      ) u_odd (
          .clk    (clk),
          .wr_en  (wr1_en_i),
          .wr_addr(wr1_addr_i),
          .wr_data(wr1_data_i),
          .rd_en  (rd_en0 || rd_en1),
          .rd_addr(rd_addr),
          .rd_data(rd_data_o[(c*2+1)*ALS_SR_BUF_W+:ALS_SR_BUF_W])
      );
    end
  endgenerate

endmodule
