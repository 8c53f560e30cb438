module als_ram_2r1w #(
    parameter integer WIDTH  = 16,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input wire              clk,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,

    input  wire              rd0_en,
    input  wire [ADDR_W-1:0] rd0_addr,
    output wire [ WIDTH-1:0] rd0_data,
    input  wire              rd1_en,
    input  wire [ADDR_W-1:0] rd1_addr,
    output wire [ WIDTH-1:0] rd1_data
);

  // A register-file macro has one read port, so an array over the macro limit is kept twice.
`ifdef ALS_MACRO_RAM
  localparam integer COPIES = WIDTH * DEPTH > 4096 ? 2 : 1;
`else
  localparam integer COPIES = 1;
`endif

  generate
    if (COPIES == 2) begin : g_copies
      als_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_port0 (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd0_en),
          .rd_addr(rd0_addr),
          .rd_data(rd0_data)
      );

      als_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_port1 (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd1_en),
          .rd_addr(rd1_addr),
          .rd_data(rd1_data)
      );
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd0_q;
      reg [WIDTH-1:0] rd1_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // read before write on the same address returns the old word
      always @(posedge clk) begin
        if (rd0_en) begin
          rd0_q <= mem[rd0_addr];
        end
        if (rd1_en) begin
          rd1_q <= mem[rd1_addr];
        end
      end

      assign rd0_data = rd0_q;
      assign rd1_data = rd1_q;
    end
  endgenerate

endmodule
