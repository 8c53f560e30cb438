module als_frm_fifo_fv #(
    parameter integer IN_LANES = 2,
    parameter integer BANKS = 2,
    parameter integer BANK_SEL_W = 1,
    parameter integer BANK_AW = 1,
    parameter integer PTR_W = BANK_AW + BANK_SEL_W,
    parameter integer BYPASS = 0,
    parameter integer HEAD_BOUND = 2,
    parameter integer PAIR_BOUND = 2
) (
    input wire                clk,
    input wire                rst_n_free,
    input wire [IN_LANES-1:0] push_free,
    input wire [         1:0] pop_free,
    input wire [PTR_W+1:0]    mark_free
);

  localparam integer BANK_DEPTH = 1 << BANK_AW;
  localparam integer CAP = BANKS * BANK_DEPTH;

  // One word, chosen freely, is pushed as 1 and every other as 0. Because the fifo never looks at the
  // data, checking that the chosen word leaves exactly at its own place covers every word.
  localparam integer WIDTH = 1;
  localparam integer CNT_W = PTR_W + 2;

  // reset in the first cycle, then at any time
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  wire rst_n = rst_n_free && !init_q;

  // chosen word taken in the first cycle and held
  reg [CNT_W-1:0] mark_q;
  wire [CNT_W-1:0] mark = init_q ? mark_free : mark_q;
  always @(posedge clk) mark_q <= mark;

  reg [CNT_W-1:0] pushed_q;
  reg [CNT_W-1:0] popped_q;
  wire [CNT_W-1:0] held = pushed_q - popped_q;

  wire [1:0] head_vld;
  wire [2*WIDTH-1:0] head_data;

  // pushes fill lanes from lane 0 and never overfill the banks
  reg [IN_LANES-1:0] push;
  reg [2:0] push_num;
  reg [IN_LANES*WIDTH-1:0] push_data;
  integer lane;
  always @* begin
    push_num = 3'd0;
    for (lane = 0; lane < IN_LANES; lane = lane + 1) begin
      if (push_free[lane] && (lane == 0 || push[lane-1])) begin
        push_num = push_num + 3'd1;
      end
      push[lane] = push_free[lane] && (lane == 0 || push[lane-1]);
      push_data[lane] = pushed_q + lane[CNT_W-1:0] == mark;
    end
  end

  always @* begin
    assume ({1'b0, held} + {{(CNT_W - 2) {1'b0}}, push_num} <= CAP);
  end

  // pops take only valid head words, lane 1 only with lane 0
  wire [1:0] pop = {pop_free[1] && pop_free[0] && head_vld[1], pop_free[0] && head_vld[0]};
  wire [1:0] pop_num = {1'b0, pop[0]} + {1'b0, pop[1]};

  als_frm_fifo #(
      .WIDTH     (WIDTH),
      .IN_LANES  (IN_LANES),
      .BANKS     (BANKS),
      .BANK_SEL_W(BANK_SEL_W),
      .BANK_DEPTH(BANK_DEPTH),
      .BANK_AW   (BANK_AW),
      .BYPASS    (BYPASS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push),
      .push_data_i(push_data),
      .pop_i      (pop),
      .head_vld_o (head_vld),
      .head_data_o(head_data)
  );

  // scoreboard counts and progress counters
  reg [3:0] head_wait_q;
  reg [3:0] pair_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= {CNT_W{1'b0}};
      popped_q <= {CNT_W{1'b0}};
      head_wait_q <= 4'd0;
      pair_wait_q <= 4'd0;
    end else begin
      pushed_q <= pushed_q + {{(CNT_W - 3) {1'b0}}, push_num};
      popped_q <= popped_q + {{(CNT_W - 2) {1'b0}}, pop_num};
      if (held != 0 && !head_vld[0]) begin
        head_wait_q <= head_wait_q + (head_wait_q != 4'hf);
      end else begin
        head_wait_q <= 4'd0;
      end
      if (held > 1 && !head_vld[1] && pop == 2'b00) begin
        pair_wait_q <= pair_wait_q + (pair_wait_q != 4'hf);
      end else begin
        pair_wait_q <= 4'd0;
      end
    end
  end

  // order, nothing lost or duplicated, flags, progress
  wire next0 = popped_q == mark;
  wire next1 = popped_q + 1'b1 == mark;

  always @* begin
    if (rst_n) begin
      assert (!head_vld[0] || head_data[0] == next0);
      assert (!head_vld[1] || head_data[1] == next1);
      assert (!head_vld[0] || held != 0);
      assert (!head_vld[1] || held > 1);
      assert (!head_vld[1] || head_vld[0]);
      assert (held <= CAP);
      assert (head_wait_q <= HEAD_BOUND);
      assert (pair_wait_q <= PAIR_BOUND);
    end
  end

endmodule
