module als_det_fv #(
    parameter integer MARGIN = 0,
    parameter integer BOUND = 200
) (
    input wire       clk,
    input wire       rst_n_free,
    input wire [1:0] step_free,
    input wire [1:0] sor_free,
    input wire [1:0] eor_free,
    input wire       pick_free
);

  `include "als_defs.vh"

  localparam integer WORDS = 176;
  localparam integer DEPTH = 2 * WORDS;
  localparam integer CNT_W = 10;

  // reset in the first cycle, then at any time
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  wire rst_n = rst_n_free && !init_q;

  // step records carry only their framing flags, the rest of the record is zero
  wire [1:0] step_vld = {step_free[1] && step_free[0], step_free[0]};
  wire [ALS_SR_W-1:0] rec0 = ({{(ALS_SR_W - 1) {1'b0}}, sor_free[0]} << ALS_SR_SOR) |
      ({{(ALS_SR_W - 1) {1'b0}}, eor_free[0]} << ALS_SR_EOR);
  wire [ALS_SR_W-1:0] rec1 = ({{(ALS_SR_W - 1) {1'b0}}, sor_free[1]} << ALS_SR_SOR) |
      ({{(ALS_SR_W - 1) {1'b0}}, eor_free[1]} << ALS_SR_EOR);

  wire [1:0] det_vld;
  wire [61:0] det_rec;
  wire [27:0] det_llr1;
  wire [27:0] det_llr2;
  wire det_busy;

  als_det dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_vld_i    (step_vld),
      .step_i        ({rec1, rec0}),
      .csr_bm_shift_i(4'd0),
      .csr_warm_pen_i(6'd0),
      .csr_tgt0_i    (64'd0),
      .csr_tgt1_i    (64'd0),
      .det_vld_o     (det_vld),
      .det_rec_o     (det_rec),
      .det_llr1_o    (det_llr1),
      .det_llr2_o    (det_llr2),
      .det_busy_o    (det_busy)
  );

  // Read shape as als_frm and als_nnp deliver it, which a_read_shape asserts in every top-level test:
  // the first step after reset starts a read, and a read holds 64 W + 32 steps, where W is the number of
  // windows started, so its last step is position 31 of the first block that starts no window.
  reg started_q;
  reg tail_q;

  wire [5:0] pos0 = sor_free[0] ? 6'd0 : dut.pos_q;
  wire tail0 = !sor_free[0] && (tail_q || (dut.pos_q == 6'd0 && dut.eor_seen_q));
  wire done0 = started_q && tail_q && dut.pos_q == 6'd32;
  wire [5:0] pos1 = sor_free[1] ? 6'd0 : pos0 + 6'd1;
  wire eor_after0 = (!sor_free[0] && dut.eor_seen_q) || eor_free[0];
  wire tail1 = !sor_free[1] && (tail0 || (pos0 == 6'd63 && eor_after0));
  wire done1 = tail0 && pos0 == 6'd31;

  always @* begin
    if (!init_q && rst_n && step_vld[0]) begin
      assume (sor_free[0] == (!started_q || done0));
      assume (!eor_free[0] || sor_free[0] || !dut.eor_seen_q);
    end
    if (!init_q && rst_n && step_vld[1]) begin
      assume (sor_free[1] == done1);
      assume (!eor_free[1] || sor_free[1] || !eor_after0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      tail_q <= 1'b0;
    end else if (step_vld[0]) begin
      started_q <= 1'b1;
      tail_q <= step_vld[1] ? tail1 : tail0;
    end
  end

  // steps each reader may read, from the window of its current job: the forward warm-up s0 - 32 to
  // s0 - 1, the backward warm-up s0 + 64 to s0 + 95, and both units s0 to s0 + 63
  reg [CNT_W-1:0] low_q[0:5];
  wire [CNT_W-1:0] low[0:5];

  genvar e;
  genvar r;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_range
      wire acq_start = dut.g_engine[e].u_engine.acq_start;
      wire acq_bwd = dut.g_engine[e].u_engine.bwd_start;
      wire [CNT_W-1:0] acq_s0 = dut.g_engine[e].u_engine.acq_s0;
      wire fu_start = dut.g_engine[e].u_engine.fu_start;
      wire [2:0] fu_slot = dut.g_engine[e].u_engine.fu_slot;
      wire bu_start = dut.g_engine[e].u_engine.bu_start;
      wire [2:0] bu_slot = dut.g_engine[e].u_engine.bu_slot;
      wire [8*CNT_W-1:0] desc_s0 = dut.g_engine[e].u_engine.desc_s0_q;

      assign low[e] = acq_start ? (acq_bwd ? acq_s0 + 10'd64 : acq_s0 - 10'd32) : low_q[e];
      assign low[2+e] = fu_start ? desc_s0[fu_slot*CNT_W+:CNT_W] : low_q[2+e];
      assign low[4+e] = bu_start ? desc_s0[bu_slot*CNT_W+:CNT_W] : low_q[4+e];
    end

    for (r = 0; r < 6; r = r + 1) begin : g_reader
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q[r] <= {CNT_W{1'b0}};
        end else begin
          low_q[r] <= low[r];
        end
      end

      // Every step of the job has arrived and none has been overwritten, that is, the newest step of the
      // job is older than the arrival count and the oldest is at most DEPTH - MARGIN steps behind it.
      wire [CNT_W-1:0] behind_low = dut.arr_cnt_q - low[r];
      localparam [CNT_W-1:0] SPAN = r < 2 ? 31 : 63;
      wire [CNT_W-1:0] behind_high = dut.arr_cnt_q - low[r] - SPAN;

`ifdef CHECK_buffer
      always @* begin
        if (!init_q && rst_n && dut.u_stepbuf.rd_en_i[r]) begin
          assert (behind_high != 0 && !behind_high[CNT_W-1] && behind_low <= DEPTH - MARGIN);
        end
      end
`endif
    end
  endgenerate

`ifdef CHECK_buffer
  // each copy serves one reader a cycle
  always @* begin
    if (!init_q && rst_n) begin
      assert (!(dut.u_stepbuf.rd_en_i[0] && dut.u_stepbuf.rd_en_i[1]));
      assert (!(dut.u_stepbuf.rd_en_i[2] && dut.u_stepbuf.rd_en_i[3]));
      assert (!(dut.u_stepbuf.rd_en_i[4] && dut.u_stepbuf.rd_en_i[5]));
    end
  end
`endif

  // Progress: one freely chosen step may leave at most BOUND cycles after the last step it waits for has
  // arrived, which is step 64 w + 95 for a step of window w, and the read's last step for the 32 steps
  // after its last window.
  reg chosen_q;
  reg [CNT_W-1:0] chosen_num_q;
  reg [CNT_W-1:0] need_q;
  reg ready_q;
  reg gone_q;
  reg [8:0] wait_q;

  wire [CNT_W-1:0] arrived = dut.arr_cnt_q;
  wire [CNT_W-1:0] left = dut.out_cnt_q;
  wire pick0 = pick_free && step_vld[0] && !chosen_q;
  wire pick1 = pick_free && step_vld[1] && !chosen_q && !pick0;
  wire pick = pick0 || pick1;
  wire [CNT_W-1:0] pick_num = pick0 ? arrived : arrived + 10'd1;
  wire [5:0] pick_pos = pick0 ? pos0 : pos1;
  wire pick_tail = pick0 ? tail0 : tail1;
  wire [CNT_W-1:0] pick_need = pick_num - {4'd0, pick_pos} + (pick_tail ? 10'd31 : 10'd95);
  wire [CNT_W-1:0] need = pick ? pick_need : need_q;
  wire [CNT_W-1:0] need_ahead = need - arrived;
  wire need_in = (chosen_q || pick) && step_vld[0] &&
      (need_ahead == 10'd0 || (step_vld[1] && need_ahead == 10'd1));
  // the output register holds steps left - 2 and left - 1
  wire [CNT_W-1:0] chosen_behind = left - chosen_num_q - 10'd1;
  wire leave = chosen_q && dut.det_vld_q && chosen_behind <= 10'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_q <= 1'b0;
      chosen_num_q <= {CNT_W{1'b0}};
      need_q <= {CNT_W{1'b0}};
      ready_q <= 1'b0;
      gone_q <= 1'b0;
      wait_q <= 9'd0;
    end else begin
      if (pick) begin
        chosen_q <= 1'b1;
        chosen_num_q <= pick_num;
        need_q <= pick_need;
      end
      if (need_in) begin
        ready_q <= 1'b1;
      end
      if (leave) begin
        gone_q <= 1'b1;
      end
      if (ready_q && !gone_q && wait_q != 9'h1ff) begin
        wait_q <= wait_q + 9'd1;
      end
    end
  end

`ifdef CHECK_progress
  always @* begin
    if (!init_q && rst_n && ready_q && !gone_q) begin
      assert (wait_q < BOUND);
    end
  end
`endif

endmodule
