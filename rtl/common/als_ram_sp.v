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

endmodule
