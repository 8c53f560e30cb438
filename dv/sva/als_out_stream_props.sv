module als_out_stream_props #(
    parameter int DEPTH = 256
) (
    input logic        clk,
    input logic        rst_n,
    input logic        beat_vld_i,
    input logic [13:0] beat_i,
    input logic        beat_first_i,
    input logic        tvalid_o,
    input logic [15:0] tdata_o,
    input logic [ 1:0] tkeep_o,
    input logic        tlast_o,
    input logic        tready_i,
    input logic        drop_o,
    input logic [11:0] now_i,
    input logic [11:0] beat_due_i,
    input logic        direct,
    input logic        busy_o
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reference queue of kept beats. A beat is known kept one cycle later from drop_o.
  logic [18:0] model[$];
  logic prev_vld;
  logic [13:0] prev_beat;
  logic prev_first;
  int prev_held;
  logic episode;
  int held;
  logic prev_kept;
  logic [18:0] expect_word;
  logic [12:0] due_model[$];
  logic prev_direct;
  logic [11:0] prev_due;
  logic [11:0] now_prev;

  always_comb begin
    prev_kept = prev_vld && !drop_o;
    held = model.size() + int'(prev_kept);
    if (model.size() > 0) expect_word = model[0];
    else expect_word = {2'b00, prev_beat[11:6], 2'b00, prev_beat[5:0], prev_beat[12], 1'b1, prev_beat[13]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      due_model.delete();
      prev_direct <= 1'b0;
      prev_due <= '0;
      prev_vld <= 1'b0;
      prev_beat <= '0;
      prev_first <= 1'b0;
      prev_held <= 0;
      episode <= 1'b0;
    end else begin
      if (prev_kept) begin
        model.push_back({2'b00, prev_beat[11:6], 2'b00, prev_beat[5:0], prev_beat[12], 1'b1, prev_beat[13]});
        due_model.push_back({prev_direct, prev_due});
      end
      if (tvalid_o && tready_i && held > 0) begin
        void'(model.pop_front());
        if (due_model.size() > 0) void'(due_model.pop_front());
      end
      prev_direct <= direct;
      prev_due <= beat_due_i;
      prev_vld <= beat_vld_i;
      prev_beat <= beat_i;
      prev_first <= beat_first_i;
      prev_held <= held;
      if (prev_kept && prev_beat[13] && prev_held >= DEPTH) episode <= 1'b1;
      else if (prev_kept && prev_first) episode <= 1'b0;
    end
  end

  // order, nothing lost or duplicated
  a_port_held :
  assert property (tvalid_o |-> held > 0);

  a_port_order :
  assert property (tvalid_o |-> {tdata_o, tkeep_o, tlast_o} == expect_word);

  a_buffer_bound :
  assert property (held <= DEPTH + 3);

  // time count
  always_ff @(posedge clk) now_prev <= now_i;

  a_now_step :
  assert property (##1 now_i == now_prev + 12'd1);

  // While a beat is held the next one is due no earlier than the one before it, and every beat arrives
  // at most a quarter of the stamp range before or after its due time.
  localparam logic [11:0] QUARTER = 12'd1024;
  logic [11:0] due_prev;
  logic [11:0] due_step;
  logic [11:0] due_ahead;
  always_ff @(posedge clk) if (beat_vld_i) due_prev <= beat_due_i;
  assign due_step  = beat_due_i - due_prev;
  assign due_ahead = beat_due_i - now_i + QUARTER;

  a_due_order :
  assert property (beat_vld_i && busy_o |-> due_step < QUARTER);

  a_due_window :
  assert property (beat_vld_i |-> due_ahead < 2 * QUARTER);

  // A beat written straight into the buffer with its due time at least the write lead ahead is on the
  // port from its due time on once every earlier beat has left.
  logic [11:0] head_wait;
  logic head_due;

  always_comb begin
    head_wait = '1;
    if (due_model.size() > 0) head_wait = now_i - due_model[0][11:0];
    head_due = due_model.size() > 0 && due_model[0][12] && !head_wait[11];
  end

  a_due_on_port :
  assert property (head_due |-> tvalid_o);

  // stall hold
  a_stall_hold :
  assert property (tvalid_o && !tready_i |=> tvalid_o && $stable(tdata_o) && $stable(tkeep_o) &&
                   $stable(tlast_o));

  // drops only on overflow
  a_drop_full :
  assert property (drop_o && prev_vld |-> prev_held >= DEPTH || episode);

endmodule

bind als_out_stream als_out_stream_props #(
    .DEPTH(ALS_OUT_BUF_DEPTH)
) u_als_out_stream_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .beat_vld_i  (beat_vld_i),
    .beat_i      (beat_i),
    .beat_first_i(beat_first_i),
    .tvalid_o    (tvalid_o),
    .tdata_o     (tdata_o),
    .tkeep_o     (tkeep_o),
    .tlast_o     (tlast_o),
    .tready_i    (tready_i),
    .drop_o      (drop_o),
    .now_i       (now_i),
    .beat_due_i  (beat_due_i),
    .direct      (accept && !hold_vld_q && !beat_slack[ALS_STAMP_W-1]),
    .busy_o      (busy_o)
);
