module als_frm_fifo #(
    parameter integer WIDTH = 16,
    parameter integer IN_LANES = 2,
    parameter integer BANKS = 2,
    parameter integer BANK_SEL_W = 1,
    parameter integer BANK_DEPTH = 256,
    parameter integer BANK_AW = 8,
    parameter integer BYPASS = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [      IN_LANES-1:0] push_i,
    input  wire [IN_LANES*WIDTH-1:0] push_data_i,
    input  wire [               1:0] pop_i,
    output wire [               1:0] head_vld_o,
    output wire [       2*WIDTH-1:0] head_data_o
);

  localparam integer PTR_W = BANK_AW + BANK_SEL_W;
  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_AW = 3;

  integer i;
  integer n;

  reg [PTR_W:0] wr_ptr_q;
  reg [PTR_W:0] rd_ptr_q;
  reg [BANK_SEL_W-1:0] fly_bank_q;
  reg [1:0] fly_num_q;
  reg [WIDTH-1:0] queue_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_AW:0] queue_wr_q;
  reg [QUEUE_AW:0] queue_rd_q;

  // push count
  reg [2:0] push_num;
  always @* begin
    push_num = 3'd0;
    for (i = 0; i < IN_LANES; i = i + 1) begin
      push_num = push_num + {2'd0, push_i[i]};
    end
  end

  wire [1:0] pop_num = {1'b0, pop_i[0]} + {1'b0, pop_i[1]};

  // ram read request
  wire [PTR_W:0] ram_count = wr_ptr_q - rd_ptr_q;
  wire [QUEUE_AW:0] queue_count = queue_wr_q - queue_rd_q;
  wire [QUEUE_AW+1:0] queue_room = QUEUE_DEPTH[QUEUE_AW+1:0] - {1'b0, queue_count} - {{(QUEUE_AW
  ){1'b0}}, fly_num_q};
  reg [1:0] read_num;
  always @* begin
    if (ram_count >= 2 && queue_room >= 2) begin
      read_num = 2'd2;
    end else if (ram_count != 0 && queue_room != 0) begin
      read_num = 2'd1;
    end else begin
      read_num = 2'd0;
    end
  end

  // banks
  wire [WIDTH-1:0] bank_rdata[0:BANKS-1];
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      reg                   bank_wr;
      reg     [BANK_AW-1:0] bank_waddr;
      reg     [  WIDTH-1:0] bank_wdata;
      reg                   bank_rd;
      reg     [BANK_AW-1:0] bank_raddr;
      reg     [  PTR_W-1:0] entry;
      integer               lane;

      always @* begin
        bank_wr = 1'b0;
        bank_waddr = {BANK_AW{1'b0}};
        bank_wdata = {WIDTH{1'b0}};
        for (lane = 0; lane < IN_LANES; lane = lane + 1) begin
          entry = wr_ptr_q[PTR_W-1:0] + lane[PTR_W-1:0];
          if (push_i[lane] && entry[BANK_SEL_W-1:0] == b[BANK_SEL_W-1:0]) begin
            bank_wr = 1'b1;
            bank_waddr = entry[PTR_W-1:BANK_SEL_W];
            bank_wdata = push_data_i[lane*WIDTH+:WIDTH];
          end
        end
        bank_rd = 1'b0;
        bank_raddr = {BANK_AW{1'b0}};
        for (lane = 0; lane < 2; lane = lane + 1) begin
          entry = rd_ptr_q[PTR_W-1:0] + lane[PTR_W-1:0];
          if (lane < read_num && entry[BANK_SEL_W-1:0] == b[BANK_SEL_W-1:0]) begin
            bank_rd = 1'b1;
            bank_raddr = entry[PTR_W-1:BANK_SEL_W];
          end
        end
      end

      als_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_AW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (bank_wr),
          .wr_addr(bank_waddr),
          .wr_data(bank_wdata),
          .rd_en  (bank_rd),
          .rd_addr(bank_raddr),
          .rd_data(bank_rdata[b])
      );
    end
  endgenerate

  // words returning from the banks
  wire [BANK_SEL_W-1:0] fly_bank1 = fly_bank_q + 1'b1;
  wire [WIDTH-1:0] fly_data0 = bank_rdata[fly_bank_q];
  wire [WIDTH-1:0] fly_data1 = bank_rdata[fly_bank1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= {(PTR_W + 1) {1'b0}};
      rd_ptr_q   <= {(PTR_W + 1) {1'b0}};
      fly_bank_q <= {BANK_SEL_W{1'b0}};
      fly_num_q  <= 2'd0;
      queue_wr_q <= {(QUEUE_AW + 1) {1'b0}};
      queue_rd_q <= {(QUEUE_AW + 1) {1'b0}};
      for (n = 0; n < QUEUE_DEPTH; n = n + 1) begin
        queue_q[n] <= {WIDTH{1'b0}};
      end
    end else begin
      wr_ptr_q   <= wr_ptr_q + {{(PTR_W - 2) {1'b0}}, push_num};
      rd_ptr_q   <= rd_ptr_q + {{(PTR_W - 1) {1'b0}}, read_num};
      fly_bank_q <= rd_ptr_q[BANK_SEL_W-1:0];
      fly_num_q  <= read_num;
      if (fly_num_q != 0) begin
        queue_q[queue_wr_q[QUEUE_AW-1:0]] <= fly_data0;
      end
      if (fly_num_q == 2) begin
        queue_q[queue_wr_q[QUEUE_AW-1:0]+1'b1] <= fly_data1;
      end
      queue_wr_q <= queue_wr_q + {{(QUEUE_AW - 1) {1'b0}}, fly_num_q};
      queue_rd_q <= queue_rd_q + {{(QUEUE_AW - 1) {1'b0}}, pop_num};
    end
  end

  // head of queue
  wire [QUEUE_AW-1:0] head1 = queue_rd_q[QUEUE_AW-1:0] + 1'b1;

  generate
    if (BYPASS != 0) begin : g_bypass
      // Words returning from the banks can leave in the cycle they are written into the queue, which
      // saves a cycle of latency. Their queue slots are the ones a pop would read next.
      wire [QUEUE_AW:0] head_num = queue_count + {{(QUEUE_AW - 1) {1'b0}}, fly_num_q};
      wire [ WIDTH-1:0] head0 = (queue_count != 0) ? queue_q[queue_rd_q[QUEUE_AW-1:0]] : fly_data0;
      reg  [ WIDTH-1:0] head1_data;
      always @* begin
        if (queue_count > 1) begin
          head1_data = queue_q[head1];
        end else if (queue_count == 1) begin
          head1_data = fly_data0;
        end else begin
          head1_data = fly_data1;
        end
      end
      assign head_vld_o  = {head_num > 1, head_num != 0};
      assign head_data_o = {head1_data, head0};
    end else begin : g_queue
      assign head_vld_o  = {queue_count > 1, queue_count != 0};
      assign head_data_o = {queue_q[head1], queue_q[queue_rd_q[QUEUE_AW-1:0]]};
    end
  endgenerate

endmodule
