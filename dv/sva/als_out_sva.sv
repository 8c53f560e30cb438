module als_out_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] now,
    input logic [ 1:0] bit_vld,
    input logic [ 1:0] bit_first,
    input logic [23:0] bit_due,
    input logic        half_vld,
    input logic        half0_vld,
    input logic        spill_vld,
    input logic        beat0_vld,
    input logic        beat1_vld,
    input logic        beat_vld,
    input logic        beat_first,
    input logic        beat_last,
    input logic        beat_keep,
    input logic [11:0] beat_due,
    input logic        to_hold,
    input logic        hold_vld,
    input logic        full,
    input logic        drop,
    input logic        enddrop,
    input logic        wr_en,
    input logic [13:0] wr_beat,
    input logic [11:0] wr_due,
    input logic        late,
    input logic        tvalid,
    input logic        tready,
    input logic [15:0] tdata,
    input logic [ 1:0] tkeep,
    input logic        tlast
);

  localparam logic [5:0] LLR_NONE = 6'h00;
  localparam logic [5:0] LLR_FLOOR = 6'h20;
  localparam longint OUT_PATH = 7;

  typedef struct {
    logic [13:0] beat;
    logic first;
    longint due;
    longint earliest;
  } entry_t;

  entry_t queue[$];
  longint cycle;
  longint last_leave;
  logic shown_q;
  logic last_was_tlast;
  logic held_first;
  longint held_due;
  logic resync;
  logic [11:0] bit_dues[$];
  longint bit_exits[$];
  int beat_bits;
  longint beat_exit;
  logic beat_late;
  logic held_late;

  logic present;
  logic [18:0] port_word;
  logic pending;
  longint head_due;
  longint head_expect;

  // port reference
  // A beat is expected on the port at the latest of its due time, OUT_PATH
  // cycles after its later bit left pass 2 (five cycles after the write of a
  // held beat) and one cycle after the previous beat left.
  always_comb begin
    port_word = {tdata, tkeep, tlast};
    present = tvalid && !shown_q;
    pending = queue.size() != 0;
    head_due = pending ? queue[0].due : 64'sd0;
    head_expect = head_due;
    if (pending && queue[0].earliest > head_expect) head_expect = queue[0].earliest;
    if (pending && last_leave + 1 > head_expect) head_expect = last_leave + 1;
  end

  // every beat is due with its earlier bit, one or two bits of the packer input per beat in order
  assign beat_bits = beat_vld && beat_keep ? 2 : 1;

  // A beat is late exactly when its later bit left pass 2 fewer than OUT_PATH cycles before its due
  // time, whatever cycle the packer hands it on in.
  always_comb begin
    beat_exit = bit_exits.size() >= beat_bits ? bit_exits[beat_bits-1] : cycle;
    beat_late = beat_exit + OUT_PATH > cycle + longint'($signed(beat_due - now));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_dues.delete();
      bit_exits.delete();
    end else begin
      if (beat_vld) begin
        a_due_earlier_bit :
        assert (bit_dues.size() >= beat_bits && beat_due == bit_dues[0])
        else
          $error(
              "beat due %0d, its earlier bit due %0d",
              beat_due,
              bit_dues.size() != 0 ? bit_dues[0] : 12'd0
          );
        for (int n = 0; n < beat_bits && bit_dues.size() != 0; n++) void'(bit_dues.pop_front());
        for (int n = 0; n < beat_bits && bit_exits.size() != 0; n++) void'(bit_exits.pop_front());
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (bit_vld[lane]) begin
          bit_dues.push_back(bit_due[12*lane+:12]);
          bit_exits.push_back(cycle - 1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
      cycle <= 0;
      last_leave <= -64'sd1000;
      shown_q <= 1'b0;
      last_was_tlast <= 1'b1;
      held_first <= 1'b0;
      held_due <= 0;
      held_late <= 1'b0;
      resync <= 1'b0;
    end else begin
      cycle   <= cycle + 1;
      shown_q <= tvalid && !tready;
      if (wr_en && hold_vld) resync <= 1'b1;
      else if (beat_vld && !hold_vld && beat_first) resync <= 1'b0;

      if (to_hold) begin
        held_first <= beat_first;
        held_due   <= cycle + longint'($signed(beat_due - now));
        held_late  <= beat_late;
      end

      a_late_from_exit :
      assert (late == (wr_en && (hold_vld ? held_late : beat_late)))
      else $error("late event %0b, the beat's later bit left pass 2 in %0d", late, beat_exit);

      if (present) begin
        a_beat_expected :
        assert (pending)
        else $error("beat on the port that was never written");
        if (pending) begin
          a_beat_data :
          assert (tdata == {2'b00, queue[0].beat[11:6], 2'b00, queue[0].beat[5:0]} &&
                  tkeep == {queue[0].beat[12], 1'b1} && tlast == queue[0].beat[13])
          else $error("beat content differs from the written beat");
        end
      end

      if (tvalid && tready && pending) begin
        a_sector_framing :
        assert (!queue[0].first || last_was_tlast)
        else $error("sector start delivered without the previous sector end");
        last_was_tlast <= tlast;
        last_leave <= cycle;
        void'(queue.pop_front());
      end

      if (wr_en) begin
        queue.push_back('{beat: wr_beat, first: hold_vld ? held_first : beat_first,
                        due: hold_vld ? held_due : cycle + longint'($signed(wr_due - now)),
                        earliest: hold_vld ? cycle + 5 : beat_exit + OUT_PATH});
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // axi4-stream
  a_reset_idle :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !tvalid);

  a_stable :
  assert property (tvalid && !tready |=> tvalid && $stable(port_word));

  a_zero_pad :
  assert property (tvalid |-> tkeep[0] && tdata[15:14] == 2'b00 && tdata[7:6] == 2'b00);

  // llr range, never zero
  a_llr_early :
  assert property (tvalid |-> tdata[5:0] != LLR_NONE && tdata[5:0] != LLR_FLOOR);

  a_llr_late :
  assert property (tvalid && tkeep[1] |-> tdata[13:8] != LLR_NONE && tdata[13:8] != LLR_FLOOR);

  a_short_beat :
  assert property (tvalid && !tkeep[1] |-> tlast && tdata[13:8] == LLR_NONE);

  // due time
  a_not_early :
  assert property (tvalid && pending |-> cycle >= head_due);

  a_on_time :
  assert property (present && pending |-> cycle == head_expect);

  a_not_stuck :
  assert property (!tvalid && pending |-> cycle < head_expect);

  // buffer and overflow rule
  a_no_write_full :
  assert property (wr_en |-> !full);

  a_held_drops :
  assert property (beat_vld && hold_vld |-> drop);

  // after a held sector end, writing resumes at a sector start
  a_resync :
  assert property (wr_en && !hold_vld && resync |-> beat_first);

  a_enddrop_is_drop :
  assert property (enddrop |-> drop && beat_last);

  // framing from the steps
  a_no_lost_half :
  assert property (!(half_vld && bit_vld[0] && bit_first[0]) &&
                   !(half0_vld && bit_vld[1] && bit_first[1]));

  a_no_lost_spill :
  assert property (!(spill_vld && beat0_vld && beat1_vld));

endmodule

bind als_out als_out_sva u_als_out_sva1 (
    .clk       (clk),
    .rst_n     (rst_n),
    .now       (now_q),
    .bit_vld   (u_pack1.bit_vld_i),
    .bit_first (u_pack1.first_i),
    .bit_due   (u_pack1.due_i),
    .half_vld  (u_pack1.half_vld_q),
    .half0_vld (u_pack1.half0_vld),
    .spill_vld (u_pack1.spill_vld_q),
    .beat0_vld (u_pack1.beat0_vld),
    .beat1_vld (u_pack1.beat1_vld),
    .beat_vld  (u_stream1.beat_vld_i),
    .beat_first(u_stream1.beat_first_i),
    .beat_last (u_stream1.beat_i[13]),
    .beat_keep (u_stream1.beat_i[12]),
    .beat_due  (u_stream1.beat_due_i),
    .to_hold   (u_stream1.to_hold),
    .hold_vld  (u_stream1.hold_vld_q),
    .full      (u_stream1.full),
    .drop      (u_stream1.drop),
    .enddrop   (u_stream1.enddrop),
    .wr_en     (u_stream1.wr_en),
    .wr_beat   (u_stream1.wr_beat),
    .wr_due    (u_stream1.wr_due),
    .late      (u_stream1.late),
    .tvalid    (t1_tvalid_o),
    .tready    (t1_tready_i),
    .tdata     (t1_tdata_o),
    .tkeep     (t1_tkeep_o),
    .tlast     (t1_tlast_o)
);

bind als_out als_out_sva u_als_out_sva2 (
    .clk       (clk),
    .rst_n     (rst_n),
    .now       (now_q),
    .bit_vld   (u_pack2.bit_vld_i),
    .bit_first (u_pack2.first_i),
    .bit_due   (u_pack2.due_i),
    .half_vld  (u_pack2.half_vld_q),
    .half0_vld (u_pack2.half0_vld),
    .spill_vld (u_pack2.spill_vld_q),
    .beat0_vld (u_pack2.beat0_vld),
    .beat1_vld (u_pack2.beat1_vld),
    .beat_vld  (u_stream2.beat_vld_i),
    .beat_first(u_stream2.beat_first_i),
    .beat_last (u_stream2.beat_i[13]),
    .beat_keep (u_stream2.beat_i[12]),
    .beat_due  (u_stream2.beat_due_i),
    .to_hold   (u_stream2.to_hold),
    .hold_vld  (u_stream2.hold_vld_q),
    .full      (u_stream2.full),
    .drop      (u_stream2.drop),
    .enddrop   (u_stream2.enddrop),
    .wr_en     (u_stream2.wr_en),
    .wr_beat   (u_stream2.wr_beat),
    .wr_due    (u_stream2.wr_due),
    .late      (u_stream2.late),
    .tvalid    (t2_tvalid_o),
    .tready    (t2_tready_i),
    .tdata     (t2_tdata_o),
    .tkeep     (t2_tkeep_o),
    .tlast     (t2_tlast_o)
);

// two-pass top level
module als_top_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] det_vld,
    input logic [61:0] det_rec,
    input logic [ 1:0] frm_al1_vld,
    input logic [ 1:0] nnp_step_vld,
    input logic [ 1:0] det2_vld,
    input logic [61:0] det2_rec
);

  logic [30:0] pass1[$];

  // every step of pass 1 leaves pass 2 once, in order and with its record unchanged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass1.delete();
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (det2_vld[l]) begin
          if (pass1.size() == 0) begin
            $error("step leaves pass 2 that never left pass 1");
          end else begin
            if (det2_rec[31*l+:31] != pass1[0]) $error("pass 2 record differs from pass 1");
            void'(pass1.pop_front());
          end
        end
      end
      if (det_vld[0]) pass1.push_back(det_rec[30:0]);
      if (det_vld[0] && det_vld[1]) pass1.push_back(det_rec[61:31]);
    end
  end

  // the alignment fifo is read exactly with the steps that leave pass 1
  alignment_read_with_pass1 :
  assert property (@(posedge clk) disable iff (!rst_n) frm_al1_vld == det_vld);

  predictor_lane1_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) nnp_step_vld[1] |-> nnp_step_vld[0]);

endmodule

bind als_top als_top_sva u_als_top_sva (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .det_vld     (det_vld),
    .det_rec     (det_rec),
    .frm_al1_vld (frm_al1_vld),
    .nnp_step_vld(nnp_step_vld),
    .det2_vld    (det2_vld),
    .det2_rec    (det2_rec)
);
