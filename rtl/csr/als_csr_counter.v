module als_csr_counter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clr_i,
    input  wire [ 1:0] inc_i,
    output reg  [15:0] cnt_o
);

  wire [16:0] sum = {1'b0, cnt_o} + {15'd0, inc_i};

  // a clear in the cycle of an event keeps that cycle's count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_o <= 16'd0;
    end else if (clr_i) begin
      cnt_o <= {14'd0, inc_i};
    end else begin
      cnt_o <= sum[16] ? 16'hFFFF : sum[15:0];
    end
  end

endmodule
