module als_frm_fifo_props #(
    parameter int WIDTH = 16,
    parameter int IN_LANES = 2,
    parameter int CAP = 512,
    parameter int HEAD_BOUND = 2,
    parameter int PAIR_BOUND = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [      IN_LANES-1:0] push_i,
    input logic [IN_LANES*WIDTH-1:0] push_data_i,
    input logic [               1:0] pop_i,
    input logic [               1:0] head_vld_o,
    input logic [       2*WIDTH-1:0] head_data_o
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reference queue of every pushed word
  logic [WIDTH-1:0] model[$];
  int held;
  int push_num;
  int head_wait;
  int pair_wait;
  logic packed_push;
  logic [WIDTH-1:0] expect0;
  logic [WIDTH-1:0] expect1;

  always_comb begin
    push_num = 0;
    packed_push = 1'b1;
    for (int lane = 0; lane < IN_LANES; lane++) begin
      push_num += int'(push_i[lane]);
      if (lane > 0 && push_i[lane] && !push_i[lane-1]) packed_push = 1'b0;
    end
    held = model.size();
    expect0 = held > 0 ? model[0] : '0;
    expect1 = held > 1 ? model[1] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      head_wait <= 0;
      pair_wait <= 0;
    end else begin
      for (int n = 0; n < int'(pop_i[0]) + int'(pop_i[1]); n++) begin
        if (model.size() > 0) void'(model.pop_front());
      end
      for (int lane = 0; lane < IN_LANES; lane++) begin
        if (push_i[lane]) model.push_back(push_data_i[lane*WIDTH+:WIDTH]);
      end
      head_wait <= (held != 0 && !head_vld_o[0]) ? head_wait + 1 : 0;
      pair_wait <= (held > 1 && !head_vld_o[1] && pop_i == 2'b00) ? pair_wait + 1 : 0;
    end
  end

  // use of the ports
  a_push_packed :
  assert property (packed_push);

  a_no_overfill :
  assert property (held + push_num <= CAP);

  a_pop_valid :
  assert property ((pop_i & ~head_vld_o) == 2'b00 && (!pop_i[1] || pop_i[0]));

  // order, nothing lost or duplicated
  a_head0_order :
  assert property (head_vld_o[0] |-> head_data_o[0+:WIDTH] == expect0);

  a_head1_order :
  assert property (head_vld_o[1] |-> head_data_o[WIDTH+:WIDTH] == expect1);

  // flags and progress
  a_head0_held :
  assert property (head_vld_o[0] |-> held > 0);

  a_head1_held :
  assert property (head_vld_o[1] |-> held > 1 && head_vld_o[0]);

  a_head_progress :
  assert property (head_wait <= HEAD_BOUND);

  a_pair_progress :
  assert property (pair_wait <= PAIR_BOUND);

endmodule

bind als_frm_fifo als_frm_fifo_props #(
    .WIDTH     (WIDTH),
    .IN_LANES  (IN_LANES),
    .CAP       (BANKS * BANK_DEPTH),
    .HEAD_BOUND(BYPASS != 0 ? 1 : 2),
    .PAIR_BOUND(BYPASS != 0 ? 1 : 2)
) u_als_frm_fifo_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_i     (push_i),
    .push_data_i(push_data_i),
    .pop_i      (pop_i),
    .head_vld_o (head_vld_o),
    .head_data_o(head_data_o)
);
