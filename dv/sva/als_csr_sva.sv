module als_csr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [ 3:0] pstrb_i,
    input logic        pready_o,
    input logic        pslverr_o,
    input logic [31:0] prdata_o,
    input logic        bank_act_q,
    input logic        drain_q,
    input logic        swap_pend_q,
    input logic        csr_coef_wr_o,
    input logic        coef_bank,
    input logic [15:0] csr_nns0_o,
    input logic [15:0] csr_nns1_o,
    input logic        new_left,
    input logic        pipe_idle,
    input logic [15:0] paddr_i,
    input logic        cap_arm,
    input logic        cap_busy,
    input logic        cap_done,
    input logic        cap_rd_en,
    input logic [ 1:0] cap_state,
    input logic [ 1:0] cap_vld_s1,
    input logic [11:0] cap_count,
    input logic [ 1:0] cap_use_lane0,
    input logic [ 1:0] cap_use_lane1,
    input logic [ 1:0] cap_wr_s2,
    input logic [10:0] cap_word0_s2,
    input logic [10:0] cap_word1_s2,
    input logic [ 1:0] cap_sor_s1,
    input logic [ 1:0] cap_first_s1,
    input logic [ 5:0] cap_pos,
    input logic [ 3:0] acq_kp,
    input logic [ 3:0] acq_ki,
    input logic [ 3:0] trk_kp,
    input logic [ 3:0] trk_ki,
    input logic [ 4:0] trk_ki2
);

  `include "als_defs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // apb responses only in the access phase
  a_ready_in_access :
  assert property (pready_o |-> psel_i && penable_i);

  a_error_with_ready :
  assert property (pslverr_o |-> pready_o);

  // one wait state on every access
  a_one_wait :
  assert property (psel_i && penable_i && !pready_o |=> pready_o || !(psel_i && penable_i));

  a_setup_no_ready :
  assert property (psel_i && !penable_i |-> !pready_o);

  // an errored read returns zero
  a_error_read_zero :
  assert property (pslverr_o && !pwrite_i |-> prdata_o == 32'd0);

  // a partial write is refused and changes nothing
  a_partial_refused :
  assert property (pready_o && pwrite_i && (pstrb_i != 4'hF) |-> pslverr_o);

  a_coef_write_whole :
  assert property (csr_coef_wr_o |-> pstrb_i == 4'hF);

  // shift words change only by a clean whole-word write to a free bank
  wire clean_write = pready_o && pwrite_i && !pslverr_o && (pstrb_i == 4'hF);

  a_shift0_write :
  assert property ($changed(csr_nns0_o) |-> $past(clean_write && bank_act_q && !drain_q));

  a_shift1_write :
  assert property ($changed(csr_nns1_o) |-> $past(clean_write && !bank_act_q && !drain_q));

  // draining ends on a new-bank step out of pass 2 or an empty pipeline up to pass 2, and then at once
  a_drain_end :
  assert property ($fell(drain_q) |-> $past(new_left || pipe_idle));

  a_drain_prompt :
  assert property (drain_q && (new_left || pipe_idle) |=> !drain_q);

  // coefficient writes reach only a free bank
  a_coef_write_free :
  assert property (csr_coef_wr_o |-> coef_bank != bank_act_q && !drain_q);

  // a swap never starts while the other bank drains
  a_swap_after_drain :
  assert property ($changed(bank_act_q) |-> $past(!drain_q) && $past(swap_pend_q));

  // capture macros, one access each per cycle
  a_cap_lanes_apart :
  assert property ((cap_use_lane0 & cap_use_lane1) == 2'b00);

  a_cap_read_no_write :
  assert property (cap_rd_en |-> cap_wr_s2 == 2'b00);

  a_cap_write_busy :
  assert property (cap_wr_s2 != 2'b00 |-> cap_busy);

  a_cap_busy_done :
  assert property (!(cap_busy && cap_done));

  // capture writes in step order, at most 4,096 from step 0
  logic        cap_swapped;
  logic [12:0] cap_first;
  logic [12:0] cap_last;
  logic [ 1:0] cap_count_now;
  logic [12:0] cap_written;
  logic [12:0] cap_next;

  always_comb begin
    cap_swapped = cap_wr_s2 == 2'b11 && cap_word1_s2 < cap_word0_s2;
    cap_first = (cap_wr_s2[0] && !cap_swapped) ? {1'b0, cap_word0_s2, 1'b0} : {1'b0, cap_word1_s2, 1'b1};
    cap_last = (cap_wr_s2[1] && !cap_swapped) ? {1'b0, cap_word1_s2, 1'b1} : {1'b0, cap_word0_s2, 1'b0};
    cap_count_now = {1'b0, cap_wr_s2[0]} + {1'b0, cap_wr_s2[1]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_written <= 13'd0;
      cap_next <= 13'd0;
    end else if (cap_wr_s2 != 2'b00) begin
      cap_written <= (cap_first == 13'd0 ? 13'd0 : cap_written) + {11'd0, cap_count_now};
      cap_next <= cap_last + 13'd1;
    end
  end

  a_cap_order :
  assert property (cap_wr_s2 != 2'b00 |-> cap_first == 13'd0 || cap_first == cap_next);

  a_cap_pair :
  assert property (cap_wr_s2 == 2'b11 |-> cap_last == cap_first + 13'd1);

  a_cap_limit :
  assert property (cap_written <= 13'd4096);

  a_cap_done_full :
  assert property ($rose(cap_done) |-> cap_written == 13'd4096);

  // arming
  a_cap_arm_taken :
  assert property (cap_arm && !cap_busy |=> cap_state == 2'd1 && !cap_done);

  a_cap_arm_ignored :
  assert property (cap_arm && cap_busy && cap_vld_s1 == 2'b00 |=> $stable(cap_state));

  a_cap_arm_count :
  assert property (cap_arm && cap_busy && cap_vld_s1 == 2'b00 |=> $stable(cap_count));

  a_cap_done_holds :
  assert property (cap_done && !cap_arm |=> cap_done);

  // capture reads return data only when the setup cycle found the capture done
  a_cap_read_done :
  assert property (pready_o && !pwrite_i && paddr_i[15] && !pslverr_o |-> $past(cap_done, 2));

  a_cap_read_refused :
  assert property (pready_o && paddr_i[15] && ($past(!cap_done, 2) || pwrite_i) |-> pslverr_o);

  // CAPPOS: the read position of capture step 0, counted here on its own from the steps at the capture
  logic [5:0] pos_next;
  logic [5:0] pos_lane0;
  logic [5:0] pos_lane1;
  logic [5:0] pos_after;
  logic       step0_lane0;
  logic       step0_lane1;

  always_comb begin
    pos_lane0 = cap_sor_s1[0] ? 6'd0 : pos_next;
    pos_lane1 = cap_sor_s1[1] ? 6'd0 : (cap_vld_s1[0] ? pos_lane0 + 6'd1 : pos_next);
    pos_after = cap_vld_s1[1] ? pos_lane1 + 6'd1 : (cap_vld_s1[0] ? pos_lane0 + 6'd1 : pos_next);
    step0_lane0 = cap_vld_s1[0] && !cap_sor_s1[0] && cap_first_s1[0] && cap_state == 2'd1;
    step0_lane1 = cap_vld_s1[1] && !cap_sor_s1[1] && cap_first_s1[1] && !step0_lane0 &&
        (cap_state == 2'd1 || cap_vld_s1[0] && cap_sor_s1[0] && cap_state == 2'd2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pos_next <= 6'd0;
    else pos_next <= pos_after;
  end

  a_cap_pos_lane0 :
  assert property (step0_lane0 |=> cap_pos == $past(pos_lane0));

  a_cap_pos_lane1 :
  assert property (step0_lane1 |=> cap_pos == $past(pos_lane1));

  a_cap_pos_held :
  assert property (!step0_lane0 && !step0_lane1 |=> $stable(cap_pos));

  // loop gains within their ranges whatever was written
  a_loop_gain_range :
  assert property (int'(acq_kp) >= ALS_LOOP_ACQ_KP_MIN && int'(acq_kp) <= ALS_LOOP_ACQ_KP_MAX &&
                   int'(acq_ki) <= ALS_LOOP_ACQ_KI_MAX && int'(trk_kp) >= ALS_LOOP_TRK_KP_MIN &&
                   int'(trk_kp) <= ALS_LOOP_TRK_KP_MAX && int'(trk_ki) >= ALS_LOOP_TRK_KI_MIN &&
                   int'(trk_ki) <= ALS_LOOP_TRK_KI_MAX && int'(trk_ki2) <= ALS_LOOP_TRK_KI2_MAX);

endmodule

bind als_csr als_csr_sva u_als_csr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .pstrb_i      (pstrb_i),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .prdata_o     (prdata_o),
    .bank_act_q   (bank_act_q),
    .drain_q      (drain_q),
    .swap_pend_q  (swap_pend_q),
    .csr_coef_wr_o(csr_coef_wr_o),
    .coef_bank    (csr_coef_addr_o[6]),
    .csr_nns0_o   (csr_nns0_o),
    .csr_nns1_o   (csr_nns1_o),
    .new_left     (new_left),
    .pipe_idle    (pipe_idle),
    .paddr_i      (paddr_i),
    .cap_arm      (cap_arm),
    .cap_busy     (cap_busy),
    .cap_done     (cap_done),
    .cap_rd_en    (u_cap.rd_en),
    .cap_state    (u_cap.state_q),
    .cap_vld_s1   (u_cap.vld_s1),
    .cap_count    (u_cap.count_q),
    .cap_use_lane0(u_cap.use_lane0),
    .cap_use_lane1(u_cap.use_lane1),
    .cap_wr_s2    (u_cap.wr_s2),
    .cap_word0_s2 (u_cap.wr_word_s2[0]),
    .cap_word1_s2 (u_cap.wr_word_s2[1]),
    .cap_sor_s1   (u_cap.sor_s1),
    .cap_first_s1 (u_cap.first_s1),
    .cap_pos      (u_cap.pos_o),
    .acq_kp       (csr_acq_kp_o),
    .acq_ki       (csr_acq_ki_o),
    .trk_kp       (csr_trk_kp_o),
    .trk_ki       (csr_trk_ki_o),
    .trk_ki2      (csr_trk_ki2_o)
);
