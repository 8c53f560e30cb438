module als_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  // asynchronous assertion, release after two clock edges
  als_sync #(
      .WIDTH(1)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (1'b1),
      .dout (rst_sync_n)
  );

endmodule
