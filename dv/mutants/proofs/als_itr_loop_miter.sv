module als_itr_loop_miter (
    input wire        clk,
    input wire        rst_n,
    input wire        eq_xrd_i,
    input wire        eq_xsor_i,
    input wire [ 3:0] acq_kp,
    input wire [ 3:0] acq_ki,
    input wire [ 3:0] trk_kp,
    input wire [ 3:0] trk_ki,
    input wire [ 4:0] trk_ki2,
    input wire [ 9:0] gear_len,
    input wire [ 9:0] acq_len,
    input wire [ 7:0] lock_thr,
    input wire        ted_vld,
    input wire [10:0] ted,
    input wire [10:0] ted_acq
);

  // both copies leave reset together in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  wire [27:0] w_gold;
  wire [27:0] w_gate;
  wire lock_gold;
  wire lock_gate;

  gold_als_itr_loop u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .eq_xrd_i      (eq_xrd_i),
      .eq_xsor_i     (eq_xsor_i),
      .csr_acq_kp_i  (acq_kp),
      .csr_acq_ki_i  (acq_ki),
      .csr_trk_kp_i  (trk_kp),
      .csr_trk_ki_i  (trk_ki),
      .csr_trk_ki2_i (trk_ki2),
      .csr_gear_len_i(gear_len),
      .csr_acq_len_i (acq_len),
      .csr_lock_thr_i(lock_thr),
      .frm_ted_vld_i (ted_vld),
      .frm_ted_i     (ted),
      .ted_acq_s10_i (ted_acq),
      .itr_w_s2_o    (w_gold),
      .itr_lock_s3_o (lock_gold)
  );

  gate_als_itr_loop u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .eq_xrd_i      (eq_xrd_i),
      .eq_xsor_i     (eq_xsor_i),
      .csr_acq_kp_i  (acq_kp),
      .csr_acq_ki_i  (acq_ki),
      .csr_trk_kp_i  (trk_kp),
      .csr_trk_ki_i  (trk_ki),
      .csr_trk_ki2_i (trk_ki2),
      .csr_gear_len_i(gear_len),
      .csr_acq_len_i (acq_len),
      .csr_lock_thr_i(lock_thr),
      .frm_ted_vld_i (ted_vld),
      .frm_ted_i     (ted),
      .ted_acq_s10_i (ted_acq),
      .itr_w_s2_o    (w_gate),
      .itr_lock_s3_o (lock_gate)
  );

  always @* if (!init) assert (w_gold == w_gate && lock_gold == lock_gate);

endmodule
