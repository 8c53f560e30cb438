module als_out_stream_fv #(
    parameter integer DEPTH = 4
) (
    input wire        clk,
    input wire        rst_n_free,
    input wire        beat_vld,
    input wire        beat_keep,
    input wire        beat_last,
    input wire        beat_first,
    input wire        beat_spill,
    input wire [11:0] now,
    input wire [11:0] due,
    input wire        tready,
    input wire [ 3:0] mark_free,
    input wire        pick_free
);

  // reset in the first cycle, then at any time
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  wire rst_n = rst_n_free && !init_q;

  localparam integer CNT_W = 4;

  // One kept beat, chosen freely, carries 1 in its earlier LLR and every other beat 0. Because the
  // stream never looks at the LLRs, checking that the chosen beat leaves exactly at its own place, with
  // its own keep and last bits, covers every beat.
  reg [CNT_W-1:0] mark_q;
  wire [CNT_W-1:0] mark = init_q ? mark_free : mark_q;
  always @(posedge clk) mark_q <= mark;

  reg [CNT_W-1:0] kept_q;
  reg [CNT_W-1:0] sent_q;
  reg prev_vld_q;
  reg prev_last_q;
  reg prev_first_q;
  reg [1:0] mark_bits_q;
  reg stall_q;
  reg [15:0] stall_data_q;
  reg [1:0] stall_keep_q;
  reg stall_last_q;
  reg episode_q;
  reg [CNT_W-1:0] prev_held_q;

  wire tvalid;
  wire [15:0] tdata;
  wire [1:0] tkeep;
  wire tlast;
  wire late;
  wire drop;
  wire enddrop;
  wire busy;

  // The beat of the previous cycle is known kept or dropped from drop_o, so a beat's place is the count
  // of kept beats before it, and a dropped beat shares its place with the next one.
  wire prev_kept = prev_vld_q && !drop;
  wire [CNT_W-1:0] kept = kept_q + {{(CNT_W - 1) {1'b0}}, prev_kept};
  wire [CNT_W-1:0] held = kept - sent_q;
  wire marked = kept == mark;
  wire [13:0] beat = {beat_last, beat_keep, 11'd0, marked};
  wire send = tvalid && tready;

  als_out_stream dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_i       (now),
      .beat_vld_i  (beat_vld),
      .beat_i      (beat),
      .beat_first_i(beat_first),
      .beat_due_i  (due),
      .beat_spill_i(beat_spill),
      .tvalid_o    (tvalid),
      .tdata_o     (tdata),
      .tkeep_o     (tkeep),
      .tlast_o     (tlast),
      .tready_i    (tready),
      .late_o      (late),
      .drop_o      (drop),
      .enddrop_o   (enddrop),
      .busy_o      (busy)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q <= {CNT_W{1'b0}};
      sent_q <= {CNT_W{1'b0}};
      prev_vld_q <= 1'b0;
      prev_last_q <= 1'b0;
      prev_first_q <= 1'b0;
      prev_held_q <= {CNT_W{1'b0}};
      stall_q <= 1'b0;
      stall_data_q <= 16'd0;
      stall_keep_q <= 2'd0;
      stall_last_q <= 1'b0;
      episode_q <= 1'b0;
      mark_bits_q <= 2'd0;
    end else begin
      kept_q <= kept;
      sent_q <= sent_q + {{(CNT_W - 1) {1'b0}}, send};
      prev_vld_q <= beat_vld;
      prev_last_q <= beat_last;
      prev_first_q <= beat_first;
      prev_held_q <= held;
      if (beat_vld && marked) begin
        mark_bits_q <= {beat_last, beat_keep};
      end
      stall_q <= tvalid && !tready;
      stall_data_q <= tdata;
      stall_keep_q <= tkeep;
      stall_last_q <= tlast;
      // a sector end kept while the buffer is full starts an overflow episode, a kept first beat ends it
      if (prev_kept && prev_last_q && prev_held_q >= DEPTH) begin
        episode_q <= 1'b1;
      end else if (prev_kept && prev_first_q) begin
        episode_q <= 1'b0;
      end
    end
  end

  wire sent_marked = sent_q == mark;

  // order, nothing lost or duplicated, stall hold, drops only on overflow
  wire stream_ok = held <= DEPTH + 3 && (!tvalid || held != 0) &&
      (!tvalid || (tdata == {15'd0, sent_marked} && tkeep[0])) &&
      (!(tvalid && sent_marked) || {tlast, tkeep[1]} == mark_bits_q) &&
      (!stall_q || (tvalid && tdata == stall_data_q && tkeep == stall_keep_q && tlast == stall_last_q)) &&
      (!(drop && prev_vld_q) || prev_held_q >= DEPTH || episode_q);

`ifndef CHECK_due
  always @* if (rst_n) assert (stream_ok);
`endif

`ifdef CHECK_due
  `include "als_defs.vh"
  localparam integer DW = ALS_STAMP_W;

  // The time count advances by one a cycle, as als_out drives it. While the stream holds a beat the next
  // one is due no earlier than the one before it, as stamps rise along a track, and a beat arrives at most
  // a quarter of the stamp range before or after its due time. a_now_step, a_due_order and a_due_window
  // assert these in every top-level test. Due times are otherwise free.
  localparam [11:0] QUARTER = 12'd1 << (DW - 2);
  reg [11:0] now_prev_q;
  reg [11:0] due_prev_q;
  wire [11:0] due_step = due - due_prev_q;
  wire [11:0] due_ahead = due - now + QUARTER;
  always @(posedge clk) now_prev_q <= now;
  always @(posedge clk) if (beat_vld) due_prev_q <= due;
  always @* if (!init_q) assume (now == now_prev_q + 12'd1);
  always @* if (rst_n && beat_vld && busy) assume (due_step < QUARTER);
  always @* if (rst_n && beat_vld) assume (due_ahead < 2 * QUARTER);

  // A beat picked freely among those written straight into the buffer with their due time at least the
  // write lead ahead is on the port from its due time on as soon as every earlier beat has left. It so
  // leaves at the later of its due time and one cycle after the previous beat while the sink is ready.
  reg picked_q;
  reg [CNT_W-1:0] pick_place_q;
  reg [11:0] pick_due_q;
  reg due_reached_q;
  reg pick_sent_q;
  wire pick = pick_free && !picked_q && dut.accept && !dut.hold_vld_q && !dut.beat_slack[DW-1];
  wire pick_next = picked_q && sent_q == pick_place_q;
  wire due_reached = due_reached_q || (picked_q && now[DW-1:0] == pick_due_q[DW-1:0]);
  wire pick_sent = pick_sent_q || (send && pick_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q <= 1'b0;
      pick_place_q <= {CNT_W{1'b0}};
      pick_due_q <= 12'd0;
      due_reached_q <= 1'b0;
      pick_sent_q <= 1'b0;
    end else begin
      if (pick) begin
        picked_q <= 1'b1;
        pick_place_q <= kept;
        pick_due_q <= due;
      end
      due_reached_q <= due_reached;
      pick_sent_q <= pick_sent;
    end
  end

  always @* begin
    if (rst_n && due_reached && pick_next && !pick_sent_q) begin
      assert (tvalid);
    end
  end
`endif

endmodule
