module als_frm_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         eq_rd_i,
    input logic [  3:0] eq_kind_i,
    input logic [  7:0] eq_bin_i,
    input logic         eq_sor_i,
    input logic [ 15:0] eq_y1_i,
    input logic         kd1_valid_i,
    input logic         kd1_ready_o,
    input logic [  1:0] kd1_data_i,
    input logic         kd1_first_i,
    input logic         kd2_valid_i,
    input logic         kd2_ready_o,
    input logic [  1:0] kd2_data_i,
    input logic         kd2_first_i,
    input logic [  6:0] kd1_level,
    input logic [  6:0] kd2_level,
    input logic [  3:0] kd1_drop,
    input logic [  3:0] kd2_drop,
    input logic [  1:0] miss1_s3,
    input logic [  1:0] miss2_s3,
    input logic [  1:0] last1_s3,
    input logic [  2:0] last2_s3,
    input logic [  2:0] sync2_vld_s2,
    input logic         read_gate_i,
    input logic         kd_end_s3,
    input logic         accept_s2,
    input logic [  2:0] step_num_s2,
    input logic [  9:0] held_q,
    input logic         frm_overrun_o,
    input logic         eor_s2,
    input logic [  2:0] vld2_s3,
    input logic [ 23:0] y2_s3,
    input logic         sor_s3,
    input logic [  2:0] rec_vld_s5,
    input logic [146:0] rec_s5,
    input logic         close_s5,
    input logic [  2:0] take_s5,
    input logic [  5:0] t2_s5,
    input logic [  3:0] view_num,
    input logic [  3:0] left_num,
    input logic [  9:0] step_wr_ptr,
    input logic [  9:0] step_rd_ptr,
    input logic [  3:0] step_queue_wr,
    input logic [  3:0] step_queue_rd,
    input logic [  1:0] step_fly_num,
    input logic [  1:0] frm_step_vld_o,
    input logic [ 97:0] frm_step_o,
    input logic [  1:0] det_vld_i,
    input logic [  1:0] al1_head_vld,
    input logic [  9:0] al1_wr_ptr,
    input logic [  9:0] al1_rd_ptr,
    input logic [  3:0] al1_queue_wr,
    input logic [  3:0] al1_queue_rd,
    input logic [  1:0] al1_fly_num,
    input logic [  1:0] cross_lead
);

  localparam int SR_W = 49;
  localparam int FIFO_DEPTH = 512;
  localparam int FILL_LIMIT = FIFO_DEPTH - 6;
  localparam int T2_QUEUE_DEPTH = 4;
  localparam int EQ_DLY = 5;
  localparam int FORM_LAT = 5;
  localparam int KD_BITS = 64;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // occupancy of both fifos, ram plus returning reads plus queue
  int step_fill;
  int al1_fill;
  int al1_push;
  always_comb begin
    step_fill = int'(10'(step_wr_ptr - step_rd_ptr)) + int'(step_fly_num) +
        int'(4'(step_queue_wr - step_queue_rd));
    al1_fill = int'(10'(al1_wr_ptr - al1_rd_ptr)) + int'(al1_fly_num) +
        int'(4'(al1_queue_wr - al1_queue_rd));
    al1_push = int'(frm_step_vld_o[0]) + int'(frm_step_vld_o[1]);
  end

  // the local read start is the first cycle of the read flag
  a_sor_first_cycle :
  assert property (eq_sor_i == (eq_rd_i && !$past(eq_rd_i)));

  // track-2 samples stay within one place of the steps of bits n-5 on, because slips are 64 bits apart
  a_cross_lead_range :
  assert property (cross_lead != 2'b10);

  // step forming and the step fifo
  a_kind_legal :
  assert property (eq_rd_i |-> eq_kind_i[1:0] != 2'd3 && eq_kind_i[3:2] != 2'd3);

  a_three_steps_max :
  assert property (eq_rd_i |-> !(eq_kind_i[1:0] == 2'd1 && eq_kind_i[3:2] == 2'd1));

  a_formed_max :
  assert property (accept_s2 |-> step_num_s2 <= 3 && step_num_s2 >= 2);

  a_held_bound :
  assert property (int'(held_q) <= FIFO_DEPTH);

  a_step_fifo_bound :
  assert property (step_fill <= int'(held_q));

  a_overrun_when_full :
  assert property (accept_s2 && int'(held_q) + int'(step_num_s2) > FILL_LIMIT |=> frm_overrun_o);

  a_overrun_only_when_full :
  assert property (frm_overrun_o |-> $past(
      accept_s2 && int'(held_q) + int'(step_num_s2) > FILL_LIMIT
  ));

  // closing step of a read, after at most one tail step, carrying the last y1 sample
  logic [2:0] rec_eor;
  always_comb begin
    for (int lane = 0; lane < 3; lane++) begin
      rec_eor[lane] = rec_vld_s5[lane] && rec_s5[lane*SR_W+8];
    end
  end

  a_close_formed :
  assert property (eor_s2 |-> ##4 close_s5 && (rec_vld_s5 == 3'b001 && rec_eor == 3'b001 ||
                                               rec_vld_s5 == 3'b011 && rec_eor == 3'b010));

  a_close_only_after_end :
  assert property (rec_eor != 3'b000 |-> $past(eor_s2, 4));

  a_close_sample :
  assert property (close_s5 |-> $past(
      eq_rd_i, 6
  ) && rec_s5[(rec_vld_s5[1]?SR_W : 0)+31+:8] == $past(
      eq_y1_i[15:8], 6
  ));

  // track-2 queue: no overflow, and a step lacks its sample only at the end of a read
  logic t2_short;
  always_comb begin
    t2_short = 1'b0;
    for (int n = 0; n < 3; n++) begin
      t2_short |= take_s5[n] && 4'(t2_s5[2*n+:2]) >= view_num;
    end
  end

  a_t2_queue_no_overflow :
  assert property (int'(left_num) <= T2_QUEUE_DEPTH);

  a_t2_queue_settled :
  assert property (int'(left_num) <= 3 || close_s5);

  a_t2_short_only_at_end :
  assert property (t2_short |-> $past(eor_s2, 3));

  a_t2_tail_max :
  assert property (close_s5 |-> view_num <= 1);

  // Step kinds and bins against the loop decisions delayed by five samples, counted in samples.
  // Expected record types of a cycle, packed per slot, are formed at the input and delayed to s5.
  logic [1:0] dly_kind[EQ_DLY+2];
  logic [3:0] dly_bin[EQ_DLY+2];
  logic [5:0] exp_type;
  logic [11:0] exp_bin;
  logic [2:0] exp_vld;
  logic [1:0] exp_num;
  logic [1:0] lane_kind;
  logic [3:0] lane_bin;
  always_comb begin
    logic [1:0] hist_kind[EQ_DLY+2];
    logic [3:0] hist_bin [EQ_DLY+2];
    for (int i = 0; i < EQ_DLY + 2; i++) begin
      hist_kind[i] = eq_sor_i ? 2'd0 : dly_kind[i];
      hist_bin[i]  = eq_sor_i ? 4'd8 : dly_bin[i];
    end
    exp_type = '0;
    exp_bin  = '0;
    exp_vld  = '0;
    exp_num  = '0;
    for (int lane = 0; lane < 2; lane++) begin
      // sample 2c + lane looks back five samples
      lane_kind = hist_kind[EQ_DLY-1-lane];
      lane_bin  = hist_bin[EQ_DLY-1-lane];
      if (lane_kind == 2'd1) begin
        exp_type[2*exp_num+:2] = 2'd1;
        exp_vld[exp_num] = 1'b1;
        exp_num++;
      end
      exp_type[2*exp_num+:2] = lane_kind == 2'd2 ? 2'd2 : 2'd0;
      exp_bin[4*exp_num+:4] = lane_kind == 2'd2 ? 4'd0 : lane_bin;
      exp_vld[exp_num] = 1'b1;
      exp_num++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < EQ_DLY + 2; i++) begin
        dly_kind[i] <= 2'd0;
        dly_bin[i]  <= 4'd8;
      end
    end else begin
      // newest sample at index 0, two samples per cycle
      for (int i = 2; i < EQ_DLY + 2; i++) begin
        dly_kind[i] <= eq_sor_i ? 2'd0 : dly_kind[i-2];
        dly_bin[i]  <= eq_sor_i ? 4'd8 : dly_bin[i-2];
      end
      dly_kind[0] <= eq_kind_i[3:2];
      dly_kind[1] <= eq_kind_i[1:0];
      dly_bin[0]  <= eq_bin_i[7:4];
      dly_bin[1]  <= eq_bin_i[3:0];
    end
  end

  logic [ 5:0] got_type;
  logic [11:0] got_bin;
  always_comb begin
    for (int n = 0; n < 3; n++) begin
      got_type[2*n+:2] = rec_vld_s5[n] ? rec_s5[n*SR_W+:2] : 2'd0;
      got_bin[4*n+:4]  = rec_vld_s5[n] ? rec_s5[n*SR_W+2+:4] : 4'd0;
    end
  end

  // the last step of a read may turn into a track-1 slip when its sample does not exist
  a_step_kind_delayed :
  assert property (rec_vld_s5 != 3'b000 && !close_s5 |-> rec_vld_s5 == $past(
      exp_vld, FORM_LAT
  ) && (got_type == $past(
      exp_type, FORM_LAT
  ) && got_bin == $past(
      exp_bin, FORM_LAT
  ) || t2_short))
  else
    $error(
        "step kinds: got vld %b type %h bin %h, expected vld %b type %h bin %h",
        rec_vld_s5,
        got_type,
        got_bin,
        $past(
            exp_vld, FORM_LAT
        ),
        $past(
            exp_type, FORM_LAT
        ),
        $past(
            exp_bin, FORM_LAT
        )
    );

  // track-2 samples leave the queue in order, every one of them exactly once
  logic [8:0] y2_fifo[$];
  logic read_tag;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y2_fifo.delete();
      read_tag <= 1'b0;
    end else begin
      logic tag;
      logic empty;
      logic [8:0] head;
      tag = sor_s3 ? !read_tag : read_tag;
      read_tag <= tag;
      for (int n = 0; n < 3; n++) begin
        if (rec_vld_s5[n] && rec_s5[n*SR_W+:2] inside {2'd0, 2'd1}) begin
          empty = y2_fifo.size() == 0;
          head  = 9'd0;
          if (!empty) head = y2_fifo.pop_front();
          a_t2_sample_order :
          assert (!empty && head[7:0] == rec_s5[n*SR_W+39+:8])
          else
            $error(
                "track-2 sample of slot %0d: got %h, expected %h%s",
                n,
                rec_s5[n*SR_W+39+:8],
                head[7:0],
                empty ? " (none left)" : ""
            );
        end
      end
      if (close_s5) begin
        while (y2_fifo.size() != 0 && y2_fifo[0][8] != tag) begin
          void'(y2_fifo.pop_front());
          a_t2_sample_lost : assert (1'b0);
        end
      end
      for (int n = 0; n < 3; n++) begin
        if (vld2_s3[n]) y2_fifo.push_back({tag, y2_s3[8*n+:8]});
      end
    end
  end

  // sectors in the records written to the step fifo, lanes in time order
  logic [1:0] sector_open;
  logic [1:0] open_next;
  logic sector_reopened;
  logic data_outside;
  logic open_at_end;
  always_comb begin
    logic [SR_W-1:0] rec;
    open_next = sector_open;
    sector_reopened = 1'b0;
    data_outside = 1'b0;
    open_at_end = 1'b0;
    for (int n = 0; n < 3; n++) begin
      rec = rec_s5[n*SR_W+:SR_W];
      if (rec_vld_s5[n]) begin
        for (int track = 0; track < 2; track++) begin
          if (rec[9+3*track]) begin
            if (rec[10+3*track]) begin
              sector_reopened |= open_next[track];
              open_next[track] = 1'b1;
            end else begin
              data_outside |= !open_next[track];
            end
            if (rec[11+3*track]) open_next[track] = 1'b0;
          end
        end
        if (rec[8]) open_at_end |= open_next != 2'b00;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sector_open <= 2'b00;
    else sector_open <= open_next;
  end

  a_sector_first_after_last :
  assert property (!sector_reopened);

  a_sector_data_in_sector :
  assert property (!data_outside);

  // a read ended by its gate or by an overrun leaves no sector without its last bit
  a_sector_closed_at_end :
  assert property (!open_at_end)
  else $error("read closes with sectors open on tracks %b", open_next);

  // the records of earlier reads have left the step fifo when a read's first record is written
  a_step_fifo_empty_at_read :
  assert property (rec_vld_s5[0] && rec_s5[7] |-> step_fill == 0)
  else $error("first record of a read written with %0d records of an earlier read waiting", step_fill);

  // issue lanes
  a_step_lane_order :
  assert property (frm_step_vld_o[1] |-> frm_step_vld_o[0]);

  // first alignment fifo
  a_det_lane_order :
  assert property (det_vld_i[1] |-> det_vld_i[0]);

  a_al1_no_underflow :
  assert property ((det_vld_i & ~al1_head_vld) == 2'b00);

  a_al1_no_overflow :
  assert property (al1_fill + al1_push <= FIFO_DEPTH);

  // known-data handshakes, a waiting beat may be withdrawn once the read gate is low
  a_kd1_hold :
  assert property (kd1_valid_i && !kd1_ready_o |=> !read_gate_i || kd1_valid_i && $stable(
      {kd1_data_i, kd1_first_i}
  ));

  a_kd2_hold :
  assert property (kd2_valid_i && !kd2_ready_o |=> !read_gate_i || kd2_valid_i && $stable(
      {kd2_data_i, kd2_first_i}
  ));

  a_kd_ready_gate :
  assert property (!read_gate_i |=> !kd1_ready_o && !kd2_ready_o);

  a_kd_flush :
  assert property (kd_end_s3 |=> kd1_level == 0 && kd2_level == 0);

  a_kd1_level :
  assert property (int'(kd1_level) <= KD_BITS);

  a_kd2_level :
  assert property (int'(kd2_level) <= KD_BITS);

  a_kd_ready_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !kd1_ready_o && !kd2_ready_o);

  // framing events per cycle. A miss leaves the track in preamble, which takes at least one bit before
  // the next sync bit, so two track-1 bits hold one miss and three track-2 bits two.
  a_miss1_max :
  assert property (miss1_s3 <= 2'd1);

  a_miss2_max :
  assert property (miss2_s3 <= 2'd2);

  a_miss2_bits :
  assert property (##1 int'(miss2_s3) <= (int'($countones($past(sync2_vld_s2))) + 1) / 2);

  a_sector_end1_max :
  assert property ($countones(last1_s3) <= 1);

  a_sector_end2_max :
  assert property ($countones(last2_s3) <= 1);

  // first beats to discard: cleared at a read's end, down one a cycle, up by the cycle's misses or by
  // one for a data bit 0, and held at 15
  a_kd_drop_clear :
  assert property (kd_end_s3 |=> kd1_drop == 4'd0 && kd2_drop == 4'd0);

  a_kd1_drop_step :
  assert property (!kd_end_s3 |=> int'(kd1_drop) - int'($past(kd1_drop)) inside {-1, 0, 1});

  int kd2_rise_max;
  always_comb kd2_rise_max = miss2_s3 == 2'd2 ? 2 : 1;

  a_kd2_drop_step :
  assert property (!kd_end_s3 |=> int'(kd2_drop) - int'($past(kd2_drop)) >= -1 &&
                   int'(kd2_drop) - int'($past(kd2_drop)) <= $past(kd2_rise_max));

  a_kd1_drop_held :
  assert property (kd1_drop == 4'd15 && !kd_end_s3 |=> kd1_drop == 4'd15);

  a_kd2_drop_held :
  assert property (kd2_drop == 4'd15 && !kd_end_s3 |=> kd2_drop == 4'd15);

  // issued stream: stamps within a read and the padding count
  logic [11:0] last_stamp;
  logic last_bank;
  logic in_read;
  logic in_pad;
  int real_count;
  int pad_count;
  int pad_expect;

  logic [11:0] stamp_next;
  logic bank_next;
  logic in_read_next;
  logic in_pad_next;
  int real_next;
  int pad_next;
  int expect_next;
  logic pad_orphan;
  logic pad_stamp_bad;
  logic pad_excess;
  logic pad_short;
  logic read_reopened;
  logic step_outside;
  logic stamp_backward;
  logic close_bad;

  always_comb begin
    logic [1:0] kind;
    logic [11:0] stamp;
    logic sor;
    logic eor;
    logic bank;
    logic [SR_W-1:0] rec;
    stamp_next = last_stamp;
    bank_next = last_bank;
    in_read_next = in_read;
    in_pad_next = in_pad;
    real_next = real_count;
    pad_next = pad_count;
    expect_next = pad_expect;
    pad_orphan = 1'b0;
    pad_stamp_bad = 1'b0;
    pad_excess = 1'b0;
    pad_short = 1'b0;
    read_reopened = 1'b0;
    step_outside = 1'b0;
    stamp_backward = 1'b0;
    close_bad = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      rec   = frm_step_o[lane*SR_W+:SR_W];
      kind  = rec[1:0];
      bank  = rec[6];
      sor   = rec[7];
      eor   = rec[8];
      stamp = rec[19+:12];
      if (frm_step_vld_o[lane]) begin
        if (kind == 2'd3) begin
          pad_orphan |= !in_pad_next;
          pad_stamp_bad |= stamp != stamp_next;
          pad_next++;
          pad_excess |= pad_next > expect_next;
        end else begin
          if (in_pad_next) begin
            pad_short |= pad_next != expect_next;
            in_pad_next = 1'b0;
          end
          if (sor) begin
            read_reopened |= in_read_next;
            in_read_next = 1'b1;
            real_next = 0;
          end else begin
            step_outside |= !in_read_next;
            stamp_backward |= 12'(stamp - stamp_next) > 12'd1;
          end
          if (eor) begin
            close_bad |= kind != 2'd2 || rec[5:2] != 4'd0 || sor || rec[18:9] != 10'd0 ||
                rec[39+:8] != 8'd0 || stamp != stamp_next || bank != bank_next;
          end
          stamp_next = stamp;
          bank_next  = bank;
          real_next++;
          if (eor) begin
            in_read_next = 1'b0;
            in_pad_next = 1'b1;
            pad_next = 0;
            expect_next = (real_next % 64 == 0) ? 32 : 96 - real_next % 64;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_stamp <= '0;
      last_bank <= 1'b0;
      in_read <= 1'b0;
      in_pad <= 1'b0;
      real_count <= 0;
      pad_count <= 0;
      pad_expect <= 0;
    end else begin
      last_stamp <= stamp_next;
      last_bank <= bank_next;
      in_read <= in_read_next;
      in_pad <= in_pad_next;
      real_count <= real_next;
      pad_count <= pad_next;
      pad_expect <= expect_next;
    end
  end

  a_pad_after_end :
  assert property (!pad_orphan);

  a_pad_stamp :
  assert property (!pad_stamp_bad);

  a_pad_count_max :
  assert property (!pad_excess);

  a_pad_count :
  assert property (!pad_short);

  a_read_closed :
  assert property (!read_reopened);

  a_step_in_read :
  assert property (!step_outside);

  a_stamp_order :
  assert property (!stamp_backward);

  a_close_step :
  assert property (!close_bad);

  // early decisions only for the bits a step adds, and none for the bit of the closing step
  function automatic logic ed_legal(logic [SR_W-1:0] rec);
    logic [1:0] kind = rec[1:0];
    logic ed1_none = kind == 2'd1 || kind == 2'd3 || rec[8];
    logic ed2_none = kind == 2'd2 || kind == 2'd3;
    return !(ed1_none && rec[47]) && !(ed2_none && rec[48]);
  endfunction

  a_step_early_decisions :
  assert property (frm_step_vld_o[0] |-> ed_legal(
      frm_step_o[0+:SR_W]
  ) && (!frm_step_vld_o[1] || ed_legal(
      frm_step_o[SR_W+:SR_W]
  )));

endmodule

bind als_frm als_frm_sva u_als_frm_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .eq_rd_i       (eq_rd_i),
    .eq_kind_i     (eq_kind_i),
    .eq_bin_i      (eq_bin_i),
    .eq_sor_i      (sor_q),
    .eq_y1_i       (eq_y1_i),
    .kd1_valid_i   (kd1_valid_i),
    .kd1_ready_o   (kd1_ready_o),
    .kd1_data_i    (kd1_data_i),
    .kd1_first_i   (kd1_first_i),
    .kd2_valid_i   (kd2_valid_i),
    .kd2_ready_o   (kd2_ready_o),
    .kd2_data_i    (kd2_data_i),
    .kd2_first_i   (kd2_first_i),
    .kd1_level     (u_kd1.level_q),
    .kd2_level     (u_kd2.level_q),
    .kd1_drop      (u_kd1.drop_q),
    .kd2_drop      (u_kd2.drop_q),
    .miss1_s3      (miss1_s3),
    .miss2_s3      (miss2_s3),
    .last1_s3      (last1_s3),
    .last2_s3      (last2_s3),
    .sync2_vld_s2  (u_sync2.vld_s2_q),
    .read_gate_i   (read_gate_i),
    .kd_end_s3     (end_s3_q),
    .accept_s2     (accept_s2),
    .step_num_s2   (step_num_s2),
    .held_q        (held_q),
    .frm_overrun_o (frm_overrun_o),
    .eor_s2        (eor_s2),
    .vld2_s3       (u_form.vld2_s3_q),
    .y2_s3         (u_form.y2_s3_q),
    .sor_s3        (u_form.first_s3_q),
    .rec_vld_s5    (rec_vld_s5),
    .rec_s5        (rec_s5),
    .close_s5      (u_form.close_s5_q),
    .take_s5       (u_form.slot_take_s5_q),
    .t2_s5         (u_form.slot_t2_s5_q),
    .view_num      (u_form.view_num),
    .left_num      (u_form.left_num),
    .step_wr_ptr   (u_step.u_fifo.wr_ptr_q),
    .step_rd_ptr   (u_step.u_fifo.rd_ptr_q),
    .step_queue_wr (u_step.u_fifo.queue_wr_q),
    .step_queue_rd (u_step.u_fifo.queue_rd_q),
    .step_fly_num  (u_step.u_fifo.fly_num_q),
    .frm_step_vld_o(frm_step_vld_o),
    .frm_step_o    (frm_step_o),
    .det_vld_i     (det_vld_i),
    .al1_head_vld  (al1_head_vld),
    .al1_wr_ptr    (u_align1.wr_ptr_q),
    .al1_rd_ptr    (u_align1.rd_ptr_q),
    .al1_queue_wr  (u_align1.queue_wr_q),
    .al1_queue_rd  (u_align1.queue_rd_q),
    .al1_fly_num   (u_align1.fly_num_q),
    .cross_lead    (u_cross.lead_q)
);

module als_frm_align_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] step_vld,
    input logic [97:0] step,
    input logic [ 1:0] det_vld,
    input logic [61:0] det_rec,
    input logic [ 1:0] al1_pop
);

  localparam int SR_W = 49;
  localparam int REC_W = 31;
  localparam int SOR = 7;

  default clocking cb @(posedge clk);
  endclocking

  // A read's first step must read the entry written with it. An entry of an earlier read still waiting
  // in the alignment fifo then, such as one of a look-ahead step that never left pass 1 or one that was
  // not read, shows up here.
  longint pushed;
  longint popped;
  longint first_entry[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= 0;
      popped <= 0;
      first_entry.delete();
    end else begin
      longint entry;
      entry = popped;
      for (int n = 0; n < 2; n++) begin
        if (det_vld[n] && det_rec[n*REC_W+SOR]) begin
          a_al1_empty_at_read :
          assert (al1_pop[n] && first_entry.size() != 0 && first_entry[0] == entry)
          else
            $error(
                "first step of a read leaves pass 1 at alignment entry %0d, its own entry is %0d",
                entry,
                first_entry.size() != 0 ? first_entry[0] : -1
            );
          if (first_entry.size() != 0) void'(first_entry.pop_front());
        end
        if (al1_pop[n]) entry++;
      end
      popped <= entry;
      entry = pushed;
      for (int n = 0; n < 2; n++) begin
        if (step_vld[n]) begin
          if (step[n*SR_W+SOR]) first_entry.push_back(entry);
          entry++;
        end
      end
      pushed <= entry;
    end
  end

endmodule

bind als_top als_frm_align_sva u_als_frm_align_sva (
    .clk     (clk),
    .rst_n   (rst_sync_n),
    .step_vld(u_frm.frm_step_vld_o),
    .step    (u_frm.frm_step_o),
    .det_vld (det_vld),
    .det_rec (det_rec),
    .al1_pop (u_frm.frm_al1_vld_o)
);
