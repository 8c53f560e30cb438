module als_det (
    input wire clk,
    input wire rst_n,

    input wire [ 1:0] step_vld_i,
    input wire [97:0] step_i,

    input wire [ 3:0] csr_bm_shift_i,
    input wire [ 5:0] csr_warm_pen_i,
    input wire [63:0] csr_tgt0_i,
    input wire [63:0] csr_tgt1_i,

    output wire [ 1:0] det_vld_o,
    output wire [61:0] det_rec_o,
    output wire [27:0] det_llr1_o,
    output wire [27:0] det_llr2_o,
    output wire        det_busy_o
);

  `include "als_defs.vh"

  localparam integer CNT_W = 10;
  localparam integer REC_DEPTH = 256;
  localparam [5:0] GAP_MAX = 6'd63;

  function automatic [7:0] word_next;
    input [7:0] word;
    begin
      word_next = (word == 8'd175) ? 8'd0 : word + 8'd1;
    end
  endfunction

  // intake lanes
  wire vld0 = step_vld_i[0];
  wire vld1 = step_vld_i[1] && step_vld_i[0];
  wire [ALS_SR_W-1:0] rec0 = step_i[0+:ALS_SR_W];
  wire [ALS_SR_W-1:0] rec1 = step_i[ALS_SR_W+:ALS_SR_W];
  wire sor0 = rec0[ALS_SR_SOR];
  wire sor1 = rec1[ALS_SR_SOR];
  wire eor0 = rec0[ALS_SR_EOR];
  wire eor1 = rec1[ALS_SR_EOR];

  reg [CNT_W-1:0] arr_cnt_q;
  reg [7:0] sb_word_q;
  wire odd_start = arr_cnt_q[0];
  wire [7:0] sb_word_up = word_next(sb_word_q);
  wire [CNT_W-1:0] arr_cnt_up = arr_cnt_q + 1'b1;

  // step buffer and record queue, even steps in one half and odd steps in the other
  // at full arrival the backward unit reads a window's first word at most one cycle before it is
  // overwritten, so no start condition may gain a cycle of delay.
  // the early decisions are used at intake only, so the buffers hold the rest of the record
  wire [ALS_SR_BUF_W-1:0] buf0 = rec0[ALS_SR_BUF_W-1:0];
  wire [ALS_SR_BUF_W-1:0] buf1 = rec1[ALS_SR_BUF_W-1:0];
  wire sb_even_en = odd_start ? vld1 : vld0;
  wire [7:0] sb_even_addr = odd_start ? sb_word_up : sb_word_q;
  wire [ALS_SR_BUF_W-1:0] sb_even_data = odd_start ? buf1 : buf0;
  wire sb_odd_en = odd_start ? vld0 : vld1;
  wire [ALS_SR_BUF_W-1:0] sb_odd_data = odd_start ? buf0 : buf1;
  wire [7:0] rq_even_addr = odd_start ? arr_cnt_up[8:1] : arr_cnt_q[8:1];
  wire [7:0] rq_odd_addr = arr_cnt_q[8:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_cnt_q <= {CNT_W{1'b0}};
      sb_word_q <= 8'd0;
    end else if (vld0) begin
      arr_cnt_q <= arr_cnt_q + (vld1 ? 10'd2 : 10'd1);
      if (vld1 || odd_start) begin
        sb_word_q <= sb_word_up;
      end
    end
  end

  // window starts, every 64 steps of a read until the step with the end-of-read flag
  reg [5:0] pos_q;
  reg eor_seen_q;
  reg next_engine_q;
  reg last_engine_q;

  wire [5:0] pos0 = sor0 ? 6'd0 : pos_q;
  wire eor_before0 = !sor0 && eor_seen_q;
  wire window0 = vld0 && (pos0 == 6'd0) && !eor_before0;
  wire eor_after0 = eor_before0 || eor0;
  wire [5:0] pos1 = sor1 ? 6'd0 : pos0 + 6'd1;
  wire eor_before1 = !sor1 && eor_after0;
  wire window1 = vld1 && (pos1 == 6'd0) && !eor_before1;
  wire eor_after1 = eor_before1 || eor1;

  wire push = window0 || window1;
  wire [CNT_W-1:0] push_s0 = window0 ? arr_cnt_q : arr_cnt_up;
  wire [7:0] push_word = (window0 || !odd_start) ? sb_word_q : sb_word_up;
  wire push_first = window0 ? sor0 : sor1;
  wire push_last = window0 ? (eor0 || (vld1 && eor1 && !sor1)) : eor1;
  wire mark_last = (vld0 && eor0 && !window0) || (vld1 && eor1 && !window1 && !window0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= 6'd0;
      eor_seen_q <= 1'b0;
      next_engine_q <= 1'b0;
      last_engine_q <= 1'b0;
    end else begin
      if (vld1) begin
        pos_q <= pos1 + 6'd1;
        eor_seen_q <= eor_after1;
      end else if (vld0) begin
        pos_q <= pos0 + 6'd1;
        eor_seen_q <= eor_after0;
      end
      if (push) begin
        next_engine_q <= !next_engine_q;
        last_engine_q <= next_engine_q;
      end
    end
  end

  // early-decision state before each step, padding counted as a normal step
  function automatic [3:0] ed_next;
    input [3:0] state;
    input [ALS_SR_W-1:0] rec;
    reg a;
    reg b;
    begin
      a = rec[ALS_SR_ED1];
      b = rec[ALS_SR_ED2];
      case (rec[ALS_SR_TYPE_LSB+:2])
        ALS_ST_SLIP2: ed_next = {state[3], state[2], b, state[1]};
        ALS_ST_SLIP1: ed_next = {a, state[3], state[1], state[0]};
        default: ed_next = {a, state[3], b, state[1]};
      endcase
    end
  endfunction

  reg [3:0] ed_state_q;
  wire [3:0] ed_before0 = sor0 ? 4'd0 : ed_state_q;
  wire [3:0] ed_after0 = ed_next(ed_before0, rec0);
  wire [3:0] ed_before1 = sor1 ? 4'd0 : ed_after0;
  wire [3:0] ed_after1 = ed_next(ed_before1, rec1);

  // state after position 31 of every block of 64 steps, which starts the forward warm-up of the next
  // window and the backward warm-up of the previous one
  reg [3:0] ed_block_q;
  reg block_first_q;
  reg block_ahead_q;
  wire block0 = vld0 && (pos0 == 6'd0);
  wire block1 = vld1 && (pos1 == 6'd0);
  wire keep0 = vld0 && (pos0 == 6'd31);
  wire keep1 = vld1 && (pos1 == 6'd31);
  wire [3:0] ed_keep = keep1 ? ed_after1 : ed_after0;
  wire warm_bwd_wr = (keep0 || keep1) && !block_first_q;
  wire warm_bwd_engine = block_ahead_q ? last_engine_q : !last_engine_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ed_state_q <= 4'd0;
      ed_block_q <= 4'd0;
      block_first_q <= 1'b0;
      block_ahead_q <= 1'b0;
    end else begin
      if (vld1) begin
        ed_state_q <= ed_after1;
      end else if (vld0) begin
        ed_state_q <= ed_after0;
      end
      if (keep0 || keep1) begin
        ed_block_q <= ed_keep;
      end
      if (block1) begin
        block_first_q <= sor1;
        block_ahead_q <= eor_before1;
      end else if (block0) begin
        block_first_q <= sor0;
        block_ahead_q <= eor_before0;
      end
    end
  end

  // start penalty, held here next to the engines
  reg [ALS_WARM_PEN_W-1:0] warm_pen_q;
  reg [ALS_WARM_PEN_W+1:0] warm_pen3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_pen_q  <= {ALS_WARM_PEN_W{1'b0}};
      warm_pen3_q <= {(ALS_WARM_PEN_W + 2) {1'b0}};
    end else begin
      warm_pen_q  <= csr_warm_pen_i;
      warm_pen3_q <= {2'b00, csr_warm_pen_i} + {1'b0, csr_warm_pen_i, 1'b0};
    end
  end

  // cycle parity, engine 0 starts its units on even cycles and engine 1 on odd ones
  reg phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // backward units start in window order, spaced so that the drains never overlap
  // engine 0 drains one cycle later than engine 1, so the spacing is 33 cycles after an engine-0
  // start and 31 after an engine-1 start, 16 more after a read's last window.
  reg bu_turn_q;
  reg [5:0] bu_gap_q;
  reg bu_prev_last_q;
  wire [1:0] bu_start;
  wire [1:0] bu_last;
  wire [5:0] need0 = bu_prev_last_q ? 6'd47 : 6'd31;
  wire [5:0] need1 = bu_prev_last_q ? 6'd49 : 6'd33;
  wire [1:0] bu_gap_ok = {bu_gap_q >= need1, bu_gap_q >= need0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bu_turn_q <= 1'b0;
      bu_gap_q <= GAP_MAX;
      bu_prev_last_q <= 1'b0;
    end else if (bu_start != 2'b00) begin
      bu_turn_q <= !bu_turn_q;
      bu_gap_q <= 6'd1;
      bu_prev_last_q <= bu_start[1] ? bu_last[1] : bu_last[0];
    end else if (bu_gap_q != GAP_MAX) begin
      bu_gap_q <= bu_gap_q + 6'd1;
    end
  end

  // engines
  wire [  5:0] rd_en;
  wire [ 47:0] rd_addr;
  wire [281:0] rd_data;
  wire [  1:0] out_vld;
  wire [ 55:0] out_llr1;
  wire [ 55:0] out_llr2;

  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_engine
      als_det_engine #(
          .ENGINE(e)
      ) u_engine (
          .clk               (clk),
          .rst_n             (rst_n),
          .phase_i           (phase_q),
          .desc_push_i       (push && (next_engine_q == e[0])),
          .desc_s0_i         (push_s0),
          .desc_word_i       (push_word),
          .desc_first_i      (push_first),
          .desc_last_i       (push_last),
          .desc_mark_last_i  (mark_last && (last_engine_q == e[0])),
          .desc_warm_fwd_i   (ed_block_q),
          .desc_warm_bwd_wr_i(warm_bwd_wr && (warm_bwd_engine == e[0])),
          .desc_warm_bwd_i   (ed_keep),
          .arrived_i         (arr_cnt_q),
          .bu_turn_i         (bu_turn_q == e[0]),
          .bu_gap_ok_i       (bu_gap_ok[e]),
          .bu_start_o        (bu_start[e]),
          .bu_last_o         (bu_last[e]),
          .acq_rd_en_o       (rd_en[e]),
          .acq_rd_addr_o     (rd_addr[e*8+:8]),
          .acq_rd_data_i     (rd_data[0+:94]),
          .fu_rd_en_o        (rd_en[2+e]),
          .fu_rd_addr_o      (rd_addr[(2+e)*8+:8]),
          .fu_rd_data_i      (rd_data[94+:94]),
          .bu_rd_en_o        (rd_en[4+e]),
          .bu_rd_addr_o      (rd_addr[(4+e)*8+:8]),
          .bu_rd_data_i      (rd_data[188+:94]),
          .csr_bm_shift_i    (csr_bm_shift_i),
          .csr_tgt0_i        (csr_tgt0_i),
          .csr_tgt1_i        (csr_tgt1_i),
          .warm_pen_i        (warm_pen_q),
          .warm_pen3_i       (warm_pen3_q),
          .out_vld_o         (out_vld[e]),
          .out_llr1_o        (out_llr1[e*28+:28]),
          .out_llr2_o        (out_llr2[e*28+:28])
      );
    end
  endgenerate

  als_det_stepbuf u_stepbuf (
      .clk       (clk),
      .wr0_en_i  (sb_even_en),
      .wr0_addr_i(sb_even_addr),
      .wr0_data_i(sb_even_data),
      .wr1_en_i  (sb_odd_en),
      .wr1_addr_i(sb_word_q),
      .wr1_data_i(sb_odd_data),
      .rd_en_i   (rd_en),
      .rd_addr_i (rd_addr),
      .rd_data_o (rd_data)
  );

  // record queue read ahead, so that the head pair is ready when the drain reaches it
  reg [7:0] rq_ptr_q;
  wire drain = out_vld[0] || out_vld[1];
  wire [7:0] rq_rd_addr = drain ? rq_ptr_q + 8'd1 : rq_ptr_q;
  wire [ALS_SR_CTL_W-1:0] rq_even;
  wire [ALS_SR_CTL_W-1:0] rq_odd;

  als_ram_1r1w #(
      .WIDTH (ALS_SR_CTL_W),
      .DEPTH (REC_DEPTH),
      .ADDR_W(8)
  ) u_rq_even (
      .clk    (clk),
      .wr_en  (sb_even_en),
      .wr_addr(rq_even_addr),
      .wr_data(sb_even_data[ALS_SR_CTL_W-1:0]),
      .rd_en  (1'b1),
      .rd_addr(rq_rd_addr),
      .rd_data(rq_even)
  );

  als_ram_1r1w #(
      .WIDTH (ALS_SR_CTL_W),
      .DEPTH (REC_DEPTH),
      .ADDR_W(8)
  ) u_rq_odd (
      .clk    (clk),
      .wr_en  (sb_odd_en),
      .wr_addr(rq_odd_addr),
      .wr_data(sb_odd_data[ALS_SR_CTL_W-1:0]),
      .rd_en  (1'b1),
      .rd_addr(rq_rd_addr),
      .rd_data(rq_odd)
  );

  // output register
  reg [CNT_W-1:0] out_cnt_q;
  reg det_vld_q;
  reg [2*ALS_SR_CTL_W-1:0] det_rec_q;
  reg [55:0] det_llr_q;

  wire [27:0] llr1 = out_vld[1] ? out_llr1[28+:28] : out_llr1[0+:28];
  wire [27:0] llr2 = out_vld[1] ? out_llr2[28+:28] : out_llr2[0+:28];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ptr_q  <= 8'd0;
      out_cnt_q <= {CNT_W{1'b0}};
      det_vld_q <= 1'b0;
      det_rec_q <= {2 * ALS_SR_CTL_W{1'b0}};
      det_llr_q <= 56'd0;
    end else begin
      det_vld_q <= drain;
      if (drain) begin
        rq_ptr_q  <= rq_ptr_q + 8'd1;
        out_cnt_q <= out_cnt_q + 10'd2;
        det_rec_q <= {rq_odd, rq_even};
        det_llr_q <= {llr2, llr1};
      end
    end
  end

  assign det_vld_o  = {2{det_vld_q}};
  assign det_rec_o  = det_rec_q;
  assign det_llr1_o = det_llr_q[0+:28];
  assign det_llr2_o = det_llr_q[28+:28];
  assign det_busy_o = (arr_cnt_q != out_cnt_q) || det_vld_q;

endmodule
