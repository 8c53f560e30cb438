module als_top (
    input wire clk,
    input wire rst_n,

    // reader samples
    input wire        adc_valid_i,
    input wire [13:0] adc_r1_i,
    input wire [13:0] adc_r2_i,
    input wire        read_gate_i,

    // known data
    input  wire       kd1_valid_i,
    output wire       kd1_ready_o,
    input  wire [1:0] kd1_data_i,
    input  wire       kd1_first_i,
    input  wire       kd2_valid_i,
    output wire       kd2_ready_o,
    input  wire [1:0] kd2_data_i,
    input  wire       kd2_first_i,

    // apb4
    input  wire [15:0] paddr_i,
    input  wire        psel_i,
    input  wire        penable_i,
    input  wire        pwrite_i,
    input  wire [31:0] pwdata_i,
    input  wire [ 3:0] pstrb_i,
    input  wire [ 2:0] pprot_i,
    output wire        pready_o,
    output wire [31:0] prdata_o,
    output wire        pslverr_o,

    // track 1 stream
    output wire        t1_tvalid_o,
    input  wire        t1_tready_i,
    output wire [15:0] t1_tdata_o,
    output wire [ 1:0] t1_tkeep_o,
    output wire        t1_tlast_o,

    // track 2 stream
    output wire        t2_tvalid_o,
    input  wire        t2_tready_i,
    output wire [15:0] t2_tdata_o,
    output wire [ 1:0] t2_tkeep_o,
    output wire        t2_tlast_o,

    // track 1 timing error
    output wire       te_valid_o,
    output wire [9:0] te_data_o
);

  `include "als_defs.vh"

  wire rst_sync_n;

  // configuration
  wire csr_bank;
  wire csr_lms_en;
  wire csr_lms_kd;
  wire [3:0] csr_lms_mu;
  wire [6:0] csr_coef_addr;
  wire csr_coef_wr;
  wire [9:0] csr_coef_wdata;
  wire [9:0] eq_coef_rdata;
  wire [3:0] csr_acq_kp;
  wire [3:0] csr_acq_ki;
  wire [3:0] csr_trk_kp;
  wire [3:0] csr_trk_ki;
  wire [4:0] csr_trk_ki2;
  wire [9:0] csr_gear_len;
  wire csr_fhold;
  wire [9:0] csr_acq_len;
  wire [23:0] csr_preeq;
  wire [7:0] csr_lock_thr;
  wire [3:0] csr_lock_down;
  wire [5:0] csr_lock_on;
  wire [5:0] csr_lock_off;
  wire csr_tone_en;
  wire csr_tone_xacq;
  wire [5:0] csr_tone_thr;
  wire [4:0] csr_tone_len;
  wire [3:0] csr_tone_cross;
  wire csr_burst_en;
  wire [9:0] csr_burst_thr;
  wire [7:0] csr_burst_len;
  wire [7:0] csr_burst_max;
  wire [9:0] csr_pre_det;
  wire [9:0] csr_sync_win;
  wire [2:0] csr_sync_tol;
  wire [31:0] csr_sync1;
  wire [31:0] csr_sync2;
  wire [63:0] csr_tgt0;
  wire [63:0] csr_tgt1;
  wire [3:0] csr_bm_shift;
  wire [ALS_WARM_PEN_W-1:0] csr_warm_pen;
  wire [9:0] csr_latency;
  wire [7:0] csr_llr_scale;

  // equalizer to timing loop
  wire [13:0] eq_x1;
  wire [13:0] eq_x2;
  wire eq_xrd;
  wire eq_xsor;
  wire eq_xbank;
  wire [3:0] itr_kind;
  wire [7:0] itr_bin;
  wire [23:0] itr_r1;
  wire [23:0] itr_r2;
  wire itr_rd;
  wire itr_sor;
  wire itr_bank;
  wire itr_lock;
  wire itr_burst;

  // equalizer to framing
  wire [15:0] eq_y1;
  wire [23:0] eq_y2;
  wire [3:0] eq_kind;
  wire [7:0] eq_bin;
  wire eq_rd;
  wire eq_sor_next;
  wire eq_bank;
  wire [1:0] frm_dec1;
  wire frm_dec1_vld;
  wire frm_lms_vld;
  wire [8:0] frm_lms_e1;
  wire [8:0] frm_lms_e2;
  wire frm_lms_bank;
  wire frm_ted_vld;
  wire [10:0] frm_ted;
  wire frm_pre2;

  // steps and llrs
  wire [1:0] frm_step_vld;
  wire [2*ALS_SR_W-1:0] frm_step;
  wire [1:0] det_vld;
  wire [2*ALS_SR_CTL_W-1:0] det_rec;
  wire [2*ALS_LLR_W-1:0] det_llr1;
  wire [2*ALS_LLR_W-1:0] det_llr2;
  wire det_busy;

  // noise predictor and pass 2
  // the alignment fifo's read strobe equals det_vld, which the predictor takes; a bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] frm_al1_vld;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*ALS_SR_HI_W-1:0] frm_al1_y;
  wire [1:0] nnp_step_vld;
  wire [2*ALS_SR_W-1:0] nnp_step;
  wire nnp_busy;
  wire [1:0] det2_vld;
  wire [2*ALS_SR_CTL_W-1:0] det2_rec;
  wire [2*ALS_LLR_W-1:0] det2_llr1;
  wire [2*ALS_LLR_W-1:0] det2_llr2;
  wire det2_busy;

  // status and events
  wire [1:0] eq_sat1;
  wire [1:0] eq_sat2;
  wire eq_gap;
  wire [1:0] frm_fs1;
  wire [1:0] frm_fs2;
  wire frm_busy;
  wire [1:0] frm_miss1;
  wire [1:0] frm_miss2;
  wire frm_trunc1;
  wire frm_trunc2;
  wire frm_overrun;
  wire frm_under1;
  wire frm_under2;
  wire frm_lockloss;
  wire out_late1;
  wire out_late2;
  wire out_drop1;
  wire out_drop2;
  wire out_enddrop1;
  wire out_enddrop2;
  wire out_busy;

  // perceptron parameters
  wire [8*ALS_NN_NUM-1:0] csr_nn0;
  wire [8*ALS_NN_NUM-1:0] csr_nn1;
  wire [ALS_NN_SHIFT_W-1:0] csr_nns0;
  wire [ALS_NN_SHIFT_W-1:0] csr_nns1;

  // pprot_i is accepted and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] prot_unused = pprot_i;
  /* verilator lint_on UNUSEDSIGNAL */

  als_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  als_csr u_csr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .read_gate_i     (read_gate_i),
      .csr_bank_o      (csr_bank),
      .csr_lms_en_o    (csr_lms_en),
      .csr_lms_kd_o    (csr_lms_kd),
      .csr_lms_mu_o    (csr_lms_mu),
      .csr_coef_addr_o (csr_coef_addr),
      .csr_coef_wr_o   (csr_coef_wr),
      .csr_coef_wdata_o(csr_coef_wdata),
      .eq_coef_rdata_i (eq_coef_rdata),
      .csr_acq_kp_o    (csr_acq_kp),
      .csr_acq_ki_o    (csr_acq_ki),
      .csr_trk_kp_o    (csr_trk_kp),
      .csr_trk_ki_o    (csr_trk_ki),
      .csr_trk_ki2_o   (csr_trk_ki2),
      .csr_gear_len_o  (csr_gear_len),
      .csr_fhold_o     (csr_fhold),
      .csr_acq_len_o   (csr_acq_len),
      .csr_preeq_o     (csr_preeq),
      .csr_lock_thr_o  (csr_lock_thr),
      .csr_lock_down_o (csr_lock_down),
      .csr_lock_on_o   (csr_lock_on),
      .csr_lock_off_o  (csr_lock_off),
      .csr_tone_en_o   (csr_tone_en),
      .csr_tone_xacq_o (csr_tone_xacq),
      .csr_tone_thr_o  (csr_tone_thr),
      .csr_tone_len_o  (csr_tone_len),
      .csr_tone_cross_o(csr_tone_cross),
      .csr_burst_en_o  (csr_burst_en),
      .csr_burst_thr_o (csr_burst_thr),
      .csr_burst_len_o (csr_burst_len),
      .csr_burst_max_o (csr_burst_max),
      .csr_pre_det_o   (csr_pre_det),
      .csr_sync_win_o  (csr_sync_win),
      .csr_sync_tol_o  (csr_sync_tol),
      .csr_sync1_o     (csr_sync1),
      .csr_sync2_o     (csr_sync2),
      .csr_tgt0_o      (csr_tgt0),
      .csr_tgt1_o      (csr_tgt1),
      .csr_bm_shift_o  (csr_bm_shift),
      .csr_warm_pen_o  (csr_warm_pen),
      .csr_latency_o   (csr_latency),
      .csr_llr_scale_o (csr_llr_scale),
      .csr_nn0_o       (csr_nn0),
      .csr_nn1_o       (csr_nn1),
      .csr_nns0_o      (csr_nns0),
      .csr_nns1_o      (csr_nns1),
      .itr_lock_i      (itr_lock),
      .itr_burst_i     (itr_burst),
      .frm_fs1_i       (frm_fs1),
      .frm_fs2_i       (frm_fs2),
      .frm_busy_i      (frm_busy),
      .det_busy_i      (det_busy),
      .nnp_busy_i      (nnp_busy),
      .det2_busy_i     (det2_busy),
      .out_busy_i      (out_busy),
      .det2_vld_i      (det2_vld),
      .det2_bank_i     ({det2_rec[ALS_SR_CTL_W+ALS_SR_BANK], det2_rec[ALS_SR_BANK]}),
      .frm_step_vld_i  (frm_step_vld),
      .frm_step_i      (frm_step),
      .eq_sat1_i       (eq_sat1),
      .eq_sat2_i       (eq_sat2),
      .eq_gap_i        (eq_gap),
      .frm_miss1_i     (frm_miss1),
      .frm_miss2_i     (frm_miss2),
      .frm_trunc1_i    (frm_trunc1),
      .frm_trunc2_i    (frm_trunc2),
      .frm_overrun_i   (frm_overrun),
      .frm_under1_i    (frm_under1),
      .frm_under2_i    (frm_under2),
      .frm_lockloss_i  (frm_lockloss),
      .out_late1_i     (out_late1),
      .out_late2_i     (out_late2),
      .out_drop1_i     (out_drop1),
      .out_drop2_i     (out_drop2),
      .out_enddrop1_i  (out_enddrop1),
      .out_enddrop2_i  (out_enddrop2)
  );

  als_eq u_eq (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .adc_valid_i     (adc_valid_i),
      .adc_r1_i        (adc_r1_i),
      .adc_r2_i        (adc_r2_i),
      .read_gate_i     (read_gate_i),
      .csr_bank_i      (csr_bank),
      .csr_lms_en_i    (csr_lms_en),
      .csr_lms_mu_i    (csr_lms_mu),
      .csr_tgt0_i      (csr_tgt0[15:0]),
      .csr_tgt1_i      (csr_tgt1[15:0]),
      .csr_coef_addr_i (csr_coef_addr),
      .csr_coef_wr_i   (csr_coef_wr),
      .csr_coef_wdata_i(csr_coef_wdata),
      .eq_coef_rdata_o (eq_coef_rdata),
      .eq_x1_o         (eq_x1),
      .eq_x2_o         (eq_x2),
      .eq_xrd_o        (eq_xrd),
      .eq_xsor_o       (eq_xsor),
      .eq_xbank_o      (eq_xbank),
      .itr_kind_i      (itr_kind),
      .itr_bin_i       (itr_bin),
      .itr_r1_i        (itr_r1),
      .itr_r2_i        (itr_r2),
      .itr_rd_i        (itr_rd),
      .itr_sor_i       (itr_sor),
      .itr_bank_i      (itr_bank),
      .eq_y1_o         (eq_y1),
      .eq_y2_o         (eq_y2),
      .eq_kind_o       (eq_kind),
      .eq_bin_o        (eq_bin),
      .eq_rd_o         (eq_rd),
      .eq_sor_next_o   (eq_sor_next),
      .eq_bank_o       (eq_bank),
      .frm_dec1_i      (frm_dec1),
      .frm_dec1_vld_i  (frm_dec1_vld),
      .frm_lms_vld_i   (frm_lms_vld),
      .frm_lms_e1_i    (frm_lms_e1),
      .frm_lms_e2_i    (frm_lms_e2),
      .frm_lms_bank_i  (frm_lms_bank),
      .te_valid_o      (te_valid_o),
      .te_data_o       (te_data_o),
      .eq_sat1_o       (eq_sat1),
      .eq_sat2_o       (eq_sat2),
      .eq_gap_o        (eq_gap)
  );

  als_itr u_itr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .eq_x1_i         (eq_x1),
      .eq_x2_i         (eq_x2),
      .eq_xrd_i        (eq_xrd),
      .eq_xsor_i       (eq_xsor),
      .eq_xbank_i      (eq_xbank),
      .csr_acq_kp_i    (csr_acq_kp),
      .csr_acq_ki_i    (csr_acq_ki),
      .csr_trk_kp_i    (csr_trk_kp),
      .csr_trk_ki_i    (csr_trk_ki),
      .csr_trk_ki2_i   (csr_trk_ki2),
      .csr_gear_len_i  (csr_gear_len),
      .csr_fhold_i     (csr_fhold),
      .csr_acq_len_i   (csr_acq_len),
      .csr_preeq_i     (csr_preeq),
      .csr_lock_thr_i  (csr_lock_thr),
      .csr_lock_down_i (csr_lock_down),
      .csr_lock_on_i   (csr_lock_on),
      .csr_lock_off_i  (csr_lock_off),
      .csr_tone_en_i   (csr_tone_en),
      .csr_tone_xacq_i (csr_tone_xacq),
      .csr_tone_thr_i  (csr_tone_thr),
      .csr_tone_len_i  (csr_tone_len),
      .csr_tone_cross_i(csr_tone_cross),
      .csr_burst_en_i  (csr_burst_en),
      .csr_burst_thr_i (csr_burst_thr),
      .csr_burst_len_i (csr_burst_len),
      .csr_burst_max_i (csr_burst_max),
      .frm_ted_vld_i   (frm_ted_vld),
      .frm_ted_i       (frm_ted),
      .frm_pre2_i      (frm_pre2),
      .itr_kind_o      (itr_kind),
      .itr_bin_o       (itr_bin),
      .itr_r1_o        (itr_r1),
      .itr_r2_o        (itr_r2),
      .itr_rd_o        (itr_rd),
      .itr_sor_o       (itr_sor),
      .itr_bank_o      (itr_bank),
      .itr_lock_o      (itr_lock),
      .itr_burst_o     (itr_burst)
  );

  als_frm u_frm (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .eq_y1_i       (eq_y1),
      .eq_y2_i       (eq_y2),
      .eq_kind_i     (eq_kind),
      .eq_bin_i      (eq_bin),
      .eq_rd_i       (eq_rd),
      .eq_sor_next_i (eq_sor_next),
      .eq_bank_i     (eq_bank),
      .csr_pre_det_i (csr_pre_det),
      .csr_sync_win_i(csr_sync_win),
      .csr_sync_tol_i(csr_sync_tol),
      .csr_sync1_i   (csr_sync1),
      .csr_sync2_i   (csr_sync2),
      .csr_lms_en_i  (csr_lms_en),
      .csr_lms_kd_i  (csr_lms_kd),
      .csr_tgt0_i    (csr_tgt0),
      .csr_tgt1_i    (csr_tgt1),
      .itr_lock_i    (itr_lock),
      .read_gate_i   (read_gate_i),
      .kd1_valid_i   (kd1_valid_i),
      .kd1_data_i    (kd1_data_i),
      .kd1_first_i   (kd1_first_i),
      .kd1_ready_o   (kd1_ready_o),
      .kd2_valid_i   (kd2_valid_i),
      .kd2_data_i    (kd2_data_i),
      .kd2_first_i   (kd2_first_i),
      .kd2_ready_o   (kd2_ready_o),
      .frm_dec1_o    (frm_dec1),
      .frm_dec1_vld_o(frm_dec1_vld),
      .frm_lms_vld_o (frm_lms_vld),
      .frm_lms_e1_o  (frm_lms_e1),
      .frm_lms_e2_o  (frm_lms_e2),
      .frm_lms_bank_o(frm_lms_bank),
      .frm_ted_vld_o (frm_ted_vld),
      .frm_ted_o     (frm_ted),
      .frm_pre2_o    (frm_pre2),
      .frm_step_vld_o(frm_step_vld),
      .frm_step_o    (frm_step),
      .det_vld_i     (det_vld),
      .frm_al1_vld_o (frm_al1_vld),
      .frm_al1_y_o   (frm_al1_y),
      .frm_fs1_o     (frm_fs1),
      .frm_fs2_o     (frm_fs2),
      .frm_miss1_o   (frm_miss1),
      .frm_miss2_o   (frm_miss2),
      .frm_trunc1_o  (frm_trunc1),
      .frm_trunc2_o  (frm_trunc2),
      .frm_overrun_o (frm_overrun),
      .frm_under1_o  (frm_under1),
      .frm_under2_o  (frm_under2),
      .frm_lockloss_o(frm_lockloss),
      .frm_busy_o    (frm_busy)
  );

  als_det u_det1 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .step_vld_i    (frm_step_vld),
      .step_i        (frm_step),
      .csr_bm_shift_i(csr_bm_shift),
      .csr_warm_pen_i(csr_warm_pen),
      .csr_tgt0_i    (csr_tgt0),
      .csr_tgt1_i    (csr_tgt1),
      .det_vld_o     (det_vld),
      .det_rec_o     (det_rec),
      .det_llr1_o    (det_llr1),
      .det_llr2_o    (det_llr2),
      .det_busy_o    (det_busy)
  );

  als_nnp u_nnp (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .det_vld_i     (det_vld),
      .det_rec_i     (det_rec),
      .det_llr1_i    (det_llr1),
      .det_llr2_i    (det_llr2),
      .frm_al1_y_i   (frm_al1_y),
      .csr_nn0_i     (csr_nn0),
      .csr_nn1_i     (csr_nn1),
      .csr_nns0_i    (csr_nns0),
      .csr_nns1_i    (csr_nns1),
      .nnp_step_vld_o(nnp_step_vld),
      .nnp_step_o    (nnp_step),
      .nnp_busy_o    (nnp_busy)
  );

  als_det u_det2 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .step_vld_i    (nnp_step_vld),
      .step_i        (nnp_step),
      .csr_bm_shift_i(csr_bm_shift),
      .csr_warm_pen_i(csr_warm_pen),
      .csr_tgt0_i    (csr_tgt0),
      .csr_tgt1_i    (csr_tgt1),
      .det_vld_o     (det2_vld),
      .det_rec_o     (det2_rec),
      .det_llr1_o    (det2_llr1),
      .det_llr2_o    (det2_llr2),
      .det_busy_o    (det2_busy)
  );

  als_out u_out (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .det_vld_i      (det2_vld),
      .det_rec_i      (det2_rec),
      .det_llr1_i     (det2_llr1),
      .det_llr2_i     (det2_llr2),
      .csr_latency_i  (csr_latency),
      .csr_llr_scale_i(csr_llr_scale),
      .t1_tvalid_o    (t1_tvalid_o),
      .t1_tready_i    (t1_tready_i),
      .t1_tdata_o     (t1_tdata_o),
      .t1_tkeep_o     (t1_tkeep_o),
      .t1_tlast_o     (t1_tlast_o),
      .t2_tvalid_o    (t2_tvalid_o),
      .t2_tready_i    (t2_tready_i),
      .t2_tdata_o     (t2_tdata_o),
      .t2_tkeep_o     (t2_tkeep_o),
      .t2_tlast_o     (t2_tlast_o),
      .out_late1_o    (out_late1),
      .out_late2_o    (out_late2),
      .out_drop1_o    (out_drop1),
      .out_drop2_o    (out_drop2),
      .out_enddrop1_o (out_enddrop1),
      .out_enddrop2_o (out_enddrop2),
      .out_busy_o     (out_busy)
  );

endmodule
