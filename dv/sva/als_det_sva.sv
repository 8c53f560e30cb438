// metric spread of one recursion unit
module als_det_acs_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         load_i,
    input logic         step_vld_i,
    input logic [191:0] metric_q
);

  localparam int STATES = 16;
  localparam int PM_W = 12;
  localparam int SPREAD_LIMIT = 2048;

  logic loaded;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded <= 1'b0;
    else if (load_i) loaded <= 1'b1;
  end

  function automatic int spread(logic [191:0] metric);
    int low = 0;
    int high = 0;
    for (int s = 1; s < STATES; s++) begin
      logic [PM_W-1:0] diff = metric[s*PM_W+:PM_W] - metric[0+:PM_W];
      int rel = int'(signed'(diff));
      if (rel < low) low = rel;
      if (rel > high) high = rel;
    end
    return high - low;
  endfunction

  // metrics compare by the sign of their difference, exact only below 2^11
  spread_below_half_range :
  assert property (@(posedge clk) disable iff (!rst_n) loaded && $past(
      step_vld_i
  ) |-> spread(
      metric_q
  ) < SPREAD_LIMIT);

endmodule

// forward-metric store and reorder buffer of one engine
module als_det_engine_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       fm_wr_en,
    input logic [5:0] fm_wr_addr,
    input logic       fm_rd_en,
    input logic [5:0] fm_rd_addr,
    input logic       fm_bypass,
    input logic       ro_wr_en,
    input logic [5:0] ro_wr_addr,
    input logic       ro_rd_en,
    input logic [5:0] ro_rd_addr0,
    input logic [5:0] ro_rd_addr1,
    input logic       ro_bypass,
    input logic [3:0] wr_ptr,
    input logic [3:0] out_ptr
);

  logic [63:0] fm_pending;
  logic [63:0] ro_pending;
  logic        fm_bypass_q;
  logic [ 5:0] fm_bypass_addr_q;

  // a bypassed word is consumed as it is written, so it never becomes pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fm_pending <= '0;
      ro_pending <= '0;
      fm_bypass_q <= 1'b0;
      fm_bypass_addr_q <= '0;
    end else begin
      automatic logic [63:0] fm_next = fm_pending;
      automatic logic [63:0] ro_next = ro_pending;
      if (fm_rd_en && !fm_bypass) fm_next[fm_rd_addr] = 1'b0;
      if (fm_wr_en && !(fm_bypass_q && fm_wr_addr == fm_bypass_addr_q)) fm_next[fm_wr_addr] = 1'b1;
      if (ro_rd_en) begin
        if (!ro_bypass) ro_next[ro_rd_addr0] = 1'b0;
        ro_next[ro_rd_addr1] = 1'b0;
      end
      if (ro_wr_en && !(ro_bypass && ro_wr_addr == ro_rd_addr0)) ro_next[ro_wr_addr] = 1'b1;
      fm_pending <= fm_next;
      ro_pending <= ro_next;
      fm_bypass_q <= fm_bypass;
      fm_bypass_addr_q <= fm_rd_addr;
    end
  end

  // a write may only replace an entry that has been read, or is read in the same cycle
  fm_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_wr_en |-> !fm_pending[fm_wr_addr] || (fm_rd_en && fm_rd_addr == fm_wr_addr));

  fm_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_rd_en && !fm_bypass |-> fm_pending[fm_rd_addr]);

  // the bypassed alpha is the word written in the next cycle
  fm_bypass_written_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_bypass |=> fm_wr_en && fm_wr_addr == $past(fm_rd_addr));

  reorder_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      ro_wr_en |-> !ro_pending[ro_wr_addr]
      || (ro_rd_en && (ro_rd_addr0 == ro_wr_addr || ro_rd_addr1 == ro_wr_addr)));

  reorder_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ro_rd_en && !ro_bypass |-> ro_pending[ro_rd_addr0] && ro_pending[ro_rd_addr1]);

  // the first pair of a drain takes its first step from the write port
  reorder_bypass_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ro_rd_en && ro_bypass |-> ro_wr_en && ro_wr_addr == ro_rd_addr0 && ro_pending[ro_rd_addr1]);

  descriptor_slots :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(wr_ptr - out_ptr) <= 4'd8);

endmodule

// step buffer, order and completeness of the pass
module als_det_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] step_vld_i,
    input logic [97:0] step_i,
    input logic [ 1:0] det_vld_o,
    input logic [61:0] det_rec_o,
    input logic        det_busy_o,
    input logic [ 9:0] arr_cnt,
    input logic        push,
    input logic [ 9:0] push_s0,
    input logic [ 5:0] pos,
    input logic        eor_seen,
    input logic [ 1:0] bu_busy,
    input logic [11:0] bu_index,
    input logic [ 7:0] bu_ptr,
    input logic [ 7:0] wr_ptr,
    input logic [ 7:0] acq_ptr,
    input logic [ 3:0] acq_state,
    input logic [ 7:0] desc_first,
    input logic [ 7:0] desc_first1,
    input logic [79:0] desc_s0,
    input logic [79:0] desc_s01
);

  localparam int SR_SOR = 7;
  localparam int DEPTH = 352;

  // records in arrival order, each must leave once and in this order
  logic [30:0] expected[$];
  logic read_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      read_seen <= 1'b0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (det_vld_o[l]) begin
          if (expected.size() == 0) begin
            $error("step leaves the pass that never entered it");
          end else begin
            if (det_rec_o[31*l+:31] != expected[0]) $error("step leaves out of order");
            void'(expected.pop_front());
          end
        end
      end
      if (step_vld_i[0]) expected.push_back(step_i[30:0]);
      if (step_vld_i[0] && step_vld_i[1]) expected.push_back(step_i[79:49]);
      if (step_vld_i[0]) read_seen <= 1'b1;
    end
  end

  lane1_with_lane0_out :
  assert property (@(posedge clk) disable iff (!rst_n) det_vld_o[1] |-> det_vld_o[0]);

  idle_means_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !det_busy_o |-> expected.size() == 0);

  // a read starts only after the previous one holds 64 W + 32 steps
  read_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_vld_i[0] && step_i[SR_SOR] && read_seen |-> eor_seen && pos == 6'd32);

  window_on_even_step :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !push_s0[0]);

  // lowest step that an engine will still read: the oldest window not yet past its backward
  // unit, less the forward warm-up when that has not run
  function automatic logic [10:0] oldest(input bit engine);
    logic [3:0] bu = engine ? bu_ptr[7:4] : bu_ptr[3:0];
    logic [3:0] wr = engine ? wr_ptr[7:4] : wr_ptr[3:0];
    logic [3:0] acq = engine ? acq_ptr[7:4] : acq_ptr[3:0];
    logic [1:0] state = engine ? acq_state[3:2] : acq_state[1:0];
    logic busy = bu_busy[engine];
    logic [5:0] index = engine ? bu_index[11:6] : bu_index[5:0];
    logic [3:0] slot;
    logic [9:0] s0;
    logic first;
    logic fwd_pending;
    if (busy && index < 6'd62) slot = bu - 4'd1;
    else if (bu != wr) slot = bu;
    else return 11'h400;
    s0 = engine ? desc_s01[slot[2:0]*10+:10] : desc_s0[slot[2:0]*10+:10];
    first = engine ? desc_first1[slot[2:0]] : desc_first[slot[2:0]];
    fwd_pending = (slot == acq) && (state == 2'd0 || state == 2'd1) && !first;
    return {1'b0, fwd_pending ? s0 - 10'd32 : s0};
  endfunction

  function automatic logic overwrites(input logic [9:0] step, input logic [10:0] low);
    logic [9:0] distance = step - low[9:0];
    return !low[10] && distance >= 10'(DEPTH);
  endfunction

  step_buffer_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) step_vld_i[0] |-> !overwrites(
      arr_cnt, oldest(0)
  ) && !overwrites(
      arr_cnt, oldest(1)
  ) && !(step_vld_i[1] && (overwrites(
      arr_cnt + 10'd1, oldest(0)
  ) || overwrites(
      arr_cnt + 10'd1, oldest(1)
  ))));

endmodule

bind als_det_unit als_det_acs_sva u_acs_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .load_i    (start_dly_q[5]),
    .step_vld_i(bm_vld),
    .metric_q  (u_acs.metric_q)
);

bind als_det_engine als_det_engine_sva u_engine_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .fm_wr_en   (fu_acs_vld),
    .fm_wr_addr (fm_wr_addr),
    .fm_rd_en   (bu_acs_vld),
    .fm_rd_addr (fm_rd_addr),
    .fm_bypass  (bu_acs_vld && bu_acs_index == 6'd0 && fu_acs_vld && fu_acs_index == 6'd62),
    .ro_wr_en   (llr_vld),
    .ro_wr_addr (llr_tag[5:0]),
    .ro_rd_en   (out_run && !out_zero),
    .ro_rd_addr0(addr0),
    .ro_rd_addr1(addr1),
    .ro_bypass  (out_go),
    .wr_ptr     (wr_ptr_q),
    .out_ptr    (out_ptr_q)
);

bind als_det als_det_sva u_det_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .step_vld_i ({step_vld_i[1] && step_vld_i[0], step_vld_i[0]}),
    .step_i     (step_i),
    .det_vld_o  (det_vld_o),
    .det_rec_o  (det_rec_o),
    .det_busy_o (det_busy_o),
    .arr_cnt    (arr_cnt_q),
    .push       (push),
    .push_s0    (push_s0),
    .pos        (pos_q),
    .eor_seen   (eor_seen_q),
    .bu_busy    ({g_engine[1].u_engine.bu_busy, g_engine[0].u_engine.bu_busy}),
    .bu_index   ({g_engine[1].u_engine.u_bu.index_q, g_engine[0].u_engine.u_bu.index_q}),
    .bu_ptr     ({g_engine[1].u_engine.bu_ptr_q, g_engine[0].u_engine.bu_ptr_q}),
    .wr_ptr     ({g_engine[1].u_engine.wr_ptr_q, g_engine[0].u_engine.wr_ptr_q}),
    .acq_ptr    ({g_engine[1].u_engine.acq_ptr_q, g_engine[0].u_engine.acq_ptr_q}),
    .acq_state  ({g_engine[1].u_engine.acq_state_q, g_engine[0].u_engine.acq_state_q}),
    .desc_first (g_engine[0].u_engine.desc_first_q),
    .desc_first1(g_engine[1].u_engine.desc_first_q),
    .desc_s0    (g_engine[0].u_engine.desc_s0_q),
    .desc_s01   (g_engine[1].u_engine.desc_s0_q)
);

// read shape, step-buffer reads and progress of the pass, as proved by als_det_buffer and
// als_det_progress
module als_det_pass_sva #(
    parameter int BOUND = 200
) (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] step_vld_i,
    input logic [ 97:0] step_i,
    input logic [  5:0] pos,
    input logic         eor_seen,
    input logic [  9:0] arr_cnt,
    input logic         det_vld,
    input logic         sb_even_en,
    input logic [  7:0] sb_even_addr,
    input logic         sb_odd_en,
    input logic [  7:0] sb_odd_addr,
    input logic [  5:0] rd_en,
    input logic [ 47:0] rd_addr,
    input logic [  1:0] acq_start,
    input logic [  1:0] acq_bwd,
    input logic [ 19:0] acq_s0,
    input logic [  1:0] fu_start,
    input logic [  5:0] fu_slot,
    input logic [  1:0] bu_start,
    input logic [  5:0] bu_slot,
    input logic [159:0] desc_s0
);

  localparam int SR_SOR = 7;
  localparam int SR_EOR = 8;
  localparam int WORDS = 176;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The first step after reset starts a read, and a read ends with position 31 of the first block after
  // its end-of-read step that starts no window, so it holds 64 W + 32 steps.
  logic started;
  logic tail;
  logic sor0, sor1, eor0, eor1;
  logic [5:0] pos0, pos1;
  logic tail0, tail1, done0, done1, eor_after0;

  always_comb begin
    sor0 = step_i[SR_SOR];
    eor0 = step_i[SR_EOR];
    sor1 = step_i[49+SR_SOR];
    eor1 = step_i[49+SR_EOR];
    pos0 = sor0 ? 6'd0 : pos;
    tail0 = !sor0 && (tail || (pos == 6'd0 && eor_seen));
    done0 = started && tail && pos == 6'd32;
    pos1 = sor1 ? 6'd0 : pos0 + 6'd1;
    eor_after0 = (!sor0 && eor_seen) || eor0;
    tail1 = !sor1 && (tail0 || (pos0 == 6'd63 && eor_after0));
    done1 = tail0 && pos0 == 6'd31;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      tail <= 1'b0;
    end else if (step_vld_i[0]) begin
      started <= 1'b1;
      tail <= step_vld_i[1] ? tail1 : tail0;
    end
  end

  a_read_shape0 :
  assert property (step_vld_i[0] |-> sor0 == (!started || done0) && (!eor0 || sor0 || !eor_seen));

  a_read_shape1 :
  assert property (step_vld_i[1] |-> sor1 == done1 && (!eor1 || sor1 || !eor_after0));

  // step numbers held in each half of every step-buffer word
  logic [9:0] tag[2][WORDS];
  logic [WORDS-1:0] written[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written[0] <= '0;
      written[1] <= '0;
    end else begin
      if (sb_even_en) begin
        written[0][sb_even_addr] <= 1'b1;
        tag[0][sb_even_addr] <= arr_cnt[0] ? arr_cnt + 10'd1 : arr_cnt;
      end
      if (sb_odd_en) begin
        written[1][sb_odd_addr] <= 1'b1;
        tag[1][sb_odd_addr] <= arr_cnt[0] ? arr_cnt : arr_cnt + 10'd1;
      end
    end
  end

  // each reader reads only steps of its current job: the forward warm-up s0 - 32 to s0 - 1, the
  // backward warm-up s0 + 64 to s0 + 95, and the forward and backward units s0 to s0 + 63
  logic [9:0] low_q[6];
  logic [9:0] low[6];
  logic [6:0] span[6];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      low[e] = acq_start[e] ? (acq_bwd[e] ? acq_s0[e*10+:10] + 10'd64 : acq_s0[e*10+:10] - 10'd32) : low_q[e];
      low[2+e] = fu_start[e] ? desc_s0[e*80+fu_slot[e*3+:3]*10+:10] : low_q[2+e];
      low[4+e] = bu_start[e] ? desc_s0[e*80+bu_slot[e*3+:3]*10+:10] : low_q[4+e];
      span[e] = 7'd31;
      span[2+e] = 7'd63;
      span[4+e] = 7'd63;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < 6; r++) low_q[r] <= '0;
    end else begin
      for (int r = 0; r < 6; r++) low_q[r] <= low[r];
    end
  end

  for (genvar r = 0; r < 6; r++) begin : g_reader
    wire [7:0] addr = rd_addr[r*8+:8];
    a_step_buffer_word :
    assert property (rd_en[r] |-> addr < 8'(WORDS) && written[0][addr] && written[1][addr] &&
                     10'(tag[0][addr] - low[r]) <= {3'd0, span[r]} &&
                     10'(tag[1][addr] - low[r]) <= {3'd0, span[r]});
  end

  // least margin of any read to the overwrite of its job's oldest step, reported at the end of a run
  int least_margin = 1000;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      automatic int least = least_margin;
      for (int r = 0; r < 6; r++) begin
        if (rd_en[r] && WORDS * 2 - int'(10'(arr_cnt - low[r])) < least) begin
          least = WORDS * 2 - int'(10'(arr_cnt - low[r]));
        end
      end
      least_margin <= least;
    end
  end

  final if (least_margin < 1000) $display("step buffer: least margin %0d steps", least_margin);

  for (genvar c = 0; c < 3; c++) begin : g_copy
    a_step_buffer_one_reader :
    assert property (!(rd_en[2*c] && rd_en[2*c+1]));
  end

  // Every step leaves within BOUND cycles after the last step it waits for has arrived: step 64 w + 95
  // for a step of window w, and the read's last step for the 32 steps after its last window.
  typedef struct packed {
    logic [9:0] need;
    logic ready;
    logic [31:0] since;
  } wait_t;

  wait_t waiting[$];
  logic [31:0] cycle;

  function automatic logic [9:0] need_of(logic [9:0] num, logic [5:0] place, logic in_tail);
    return num - {4'd0, place} + (in_tail ? 10'd31 : 10'd95);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (det_vld) begin
        for (int l = 0; l < 2; l++) if (waiting.size() > 0) void'(waiting.pop_front());
      end
      if (step_vld_i[0]) begin
        waiting.push_back('{need_of(arr_cnt, pos0, tail0), 1'b0, 0});
        if (step_vld_i[1]) waiting.push_back('{need_of(arr_cnt + 10'd1, pos1, tail1), 1'b0, 0});
      end
      foreach (waiting[i]) begin
        if (!waiting[i].ready && step_vld_i[0] && (waiting[i].need == arr_cnt ||
            (step_vld_i[1] && waiting[i].need == arr_cnt + 10'd1))) begin
          waiting[i].ready = 1'b1;
          waiting[i].since = cycle;
        end
      end
    end
  end

  a_pass_progress :
  assert property (waiting.size() > 0 && waiting[0].ready |-> cycle - waiting[0].since < BOUND);

endmodule

bind als_det als_det_pass_sva u_det_pass_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .step_vld_i  ({step_vld_i[1] && step_vld_i[0], step_vld_i[0]}),
    .step_i      (step_i),
    .pos         (pos_q),
    .eor_seen    (eor_seen_q),
    .arr_cnt     (arr_cnt_q),
    .det_vld     (det_vld_q),
    .sb_even_en  (sb_even_en),
    .sb_even_addr(sb_even_addr),
    .sb_odd_en   (sb_odd_en),
    .sb_odd_addr (sb_word_q),
    .rd_en       (u_stepbuf.rd_en_i),
    .rd_addr     (u_stepbuf.rd_addr_i),
    .acq_start   ({g_engine[1].u_engine.acq_start, g_engine[0].u_engine.acq_start}),
    .acq_bwd     ({g_engine[1].u_engine.bwd_start, g_engine[0].u_engine.bwd_start}),
    .acq_s0      ({g_engine[1].u_engine.acq_s0, g_engine[0].u_engine.acq_s0}),
    .fu_start    ({g_engine[1].u_engine.fu_start, g_engine[0].u_engine.fu_start}),
    .fu_slot     ({g_engine[1].u_engine.fu_slot, g_engine[0].u_engine.fu_slot}),
    .bu_start    ({g_engine[1].u_engine.bu_start, g_engine[0].u_engine.bu_start}),
    .bu_slot     ({g_engine[1].u_engine.bu_slot, g_engine[0].u_engine.bu_slot}),
    .desc_s0     ({g_engine[1].u_engine.desc_s0_q, g_engine[0].u_engine.desc_s0_q})
);

// start metrics of every warm-up, from an early-decision state followed here over the arriving steps
module als_det_warm_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] step_vld_i,
    input logic [ 97:0] step_i,
    input logic [  5:0] warm_pen,
    input logic [  1:0] fwd_start,
    input logic [  1:0] bwd_start,
    input logic [  5:0] acq_slot,
    input logic [159:0] desc_s0,
    input logic [  1:0] load,
    input logic [383:0] metric
);

  localparam int SR_W = 49;
  localparam int SR_SOR = 7;
  localparam int SR_ED1 = 47;
  localparam int SR_ED2 = 48;
  localparam int STATES = 16;
  localparam int PM_W = 12;

  // state after each arriving step, by arrival count modulo 1024 as the window descriptors count
  logic [3:0] after_step[1024];
  logic [3:0] state;
  logic [9:0] count;

  function automatic logic [3:0] advance(logic [3:0] d, logic [SR_W-1:0] rec);
    logic a = rec[SR_ED1];
    logic b = rec[SR_ED2];
    case (rec[1:0])
      2'd1: return {d[3], d[2], b, d[1]};
      2'd2: return {a, d[3], d[1], d[0]};
      default: return {a, d[3], b, d[1]};
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
      count <= '0;
    end else begin
      automatic logic [3:0] d = state;
      automatic logic [9:0] n = count;
      for (int l = 0; l < 2; l++) begin
        if (step_vld_i[l]) begin
          automatic logic [SR_W-1:0] rec = step_i[l*SR_W+:SR_W];
          if (rec[SR_SOR]) d = '0;
          d = advance(d, rec);
          after_step[n] <= d;
          n++;
        end
      end
      state <= d;
      count <= n;
    end
  end

  // the forward warm-up of the window at s0 starts from the state after step s0 - 33, the backward one
  // from the state after step s0 + 95
  logic [3:0] expected[2];
  logic [1:0] check;

  function automatic logic [PM_W-1:0] start_metric(int s, logic [3:0] d, logic [5:0] pen);
    return PM_W'($countones(4'(s) ^ d) * int'(pen));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        automatic logic [9:0] s0 = desc_s0[e*80+acq_slot[e*3+:3]*10+:10];
        if (fwd_start[e]) expected[e] <= after_step[10'(s0-10'd33)];
        if (bwd_start[e]) expected[e] <= after_step[10'(s0+10'd95)];
        check[e] <= load[e];
        if (check[e]) begin
          for (int s = 0; s < STATES; s++) begin
            a_warm_start :
            assert (metric[e*192+s*PM_W+:PM_W] == start_metric(s, expected[e], warm_pen))
            else
              $error(
                  "engine %0d warm-up starts state %0d at %0d, early-decision state %h gives %0d",
                  e,
                  s,
                  metric[e*192+s*PM_W+:PM_W],
                  expected[e],
                  start_metric(
                      s, expected[e], warm_pen
                  )
              );
          end
        end
      end
    end
  end

endmodule

bind als_det als_det_warm_sva u_det_warm_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .step_vld_i({step_vld_i[1] && step_vld_i[0], step_vld_i[0]}),
    .step_i    (step_i),
    .warm_pen  (csr_warm_pen_i),
    .fwd_start ({g_engine[1].u_engine.fwd_start, g_engine[0].u_engine.fwd_start}),
    .bwd_start ({g_engine[1].u_engine.bwd_start, g_engine[0].u_engine.bwd_start}),
    .acq_slot  ({g_engine[1].u_engine.acq_slot, g_engine[0].u_engine.acq_slot}),
    .desc_s0   ({g_engine[1].u_engine.desc_s0_q, g_engine[0].u_engine.desc_s0_q}),
    .load      ({g_engine[1].u_engine.u_acq.start_dly_q[5], g_engine[0].u_engine.u_acq.start_dly_q[5]}),
    .metric    ({g_engine[1].u_engine.u_acq.u_acs.metric_q, g_engine[0].u_engine.u_acq.u_acs.metric_q})
);
