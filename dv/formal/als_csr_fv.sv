module als_csr_fv (
    input wire        clk,
    input wire        rst_n_free,
    input wire [15:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire        read_gate,
    input wire [ 9:0] coef_rdata,
    input wire        itr_lock,
    input wire [ 1:0] fs1,
    input wire [ 1:0] fs2,
    input wire [ 4:0] busy,
    input wire [ 1:0] det2_vld,
    input wire [ 1:0] det2_bank,
    input wire [25:0] events
);

  `include "als_defs.vh"

  localparam integer NN_LAST = ALS_NN_NUM - 1;

  // reset in the first cycle, then at any time
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  wire rst_n = rst_n_free && !init_q;

  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire bank;
  wire [6:0] coef_addr;
  wire coef_wr;
  wire [63:0] tgt0;
  wire [63:0] tgt1;
  wire [8*ALS_NN_NUM-1:0] nn0;
  wire [8*ALS_NN_NUM-1:0] nn1;
  wire [15:0] nns0;
  wire [15:0] nns1;

  // apb requester keeps the access stable until pready
  reg setup_q;
  reg [15:0] addr_q;
  reg write_q;
  reg [31:0] wdata_q;
  reg [3:0] strb_q;
  always @* begin
    if (rst_n && setup_q) begin
      assume (psel && penable && paddr == addr_q && pwrite == write_q && pwdata == wdata_q && pstrb == strb_q);
    end
    if (rst_n && psel && penable) begin
      assume (setup_q);
    end
  end

  als_csr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr_i         (paddr),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .read_gate_i     (read_gate),
      .csr_bank_o      (bank),
      .csr_lms_en_o    (),
      .csr_lms_kd_o    (),
      .csr_lms_mu_o    (),
      .csr_coef_addr_o (coef_addr),
      .csr_coef_wr_o   (coef_wr),
      .csr_coef_wdata_o(),
      .eq_coef_rdata_i (coef_rdata),
      .csr_acq_kp_o    (),
      .csr_acq_ki_o    (),
      .csr_trk_kp_o    (),
      .csr_trk_ki_o    (),
      .csr_acq_len_o   (),
      .csr_preeq_o     (),
      .csr_lock_thr_o  (),
      .csr_pre_det_o   (),
      .csr_sync_win_o  (),
      .csr_sync_tol_o  (),
      .csr_sync1_o     (),
      .csr_sync2_o     (),
      .csr_tgt0_o      (tgt0),
      .csr_tgt1_o      (tgt1),
      .csr_bm_shift_o  (),
      .csr_latency_o   (),
      .csr_llr_scale_o (),
      .csr_nn0_o       (nn0),
      .csr_nn1_o       (nn1),
      .csr_nns0_o      (nns0),
      .csr_nns1_o      (nns1),
      .itr_lock_i      (itr_lock),
      .frm_fs1_i       (fs1),
      .frm_fs2_i       (fs2),
      .frm_busy_i      (busy[0]),
      .det_busy_i      (busy[1]),
      .nnp_busy_i      (busy[2]),
      .det2_busy_i     (busy[3]),
      .out_busy_i      (busy[4]),
      .det2_vld_i      (det2_vld),
      .det2_bank_i     (det2_bank),
      .eq_sat1_i       (events[1:0]),
      .eq_sat2_i       (events[3:2]),
      .eq_gap_i        (events[4]),
      .frm_miss1_i     ({1'b0, events[5]}),
      .frm_miss2_i     ({1'b0, events[6]}),
      .frm_trunc1_i    (events[7]),
      .frm_trunc2_i    (events[8]),
      .frm_overrun_i   (events[9]),
      .frm_under1_i    (events[10]),
      .frm_under2_i    (events[11]),
      .frm_lockloss_i  (events[12]),
      .out_late1_i     (events[13]),
      .out_late2_i     (events[14]),
      .out_drop1_i     (events[15]),
      .out_drop2_i     (events[16]),
      .out_enddrop1_i  (events[17]),
      .out_enddrop2_i  (events[18])
  );

  // Bank states from the ports. The old bank drains from the swap until a step of the new bank leaves
  // pass 2, or until the read gate has been low for 16 cycles and no unit up to pass 2 is busy. The
  // output streams (busy[4]) stay free, because no bank is read after pass 2.
  localparam [4:0] IDLE_GUARD = 5'd16;

  reg bank_prev_q;
  reg drain_q;
  reg [4:0] idle_q;
  reg [ 63:0] tgt_q         [0:1];
  reg [ 15:0] nns_q         [0:1];
  reg [ 15:0] nn_ends_q     [0:1];

  wire swapped = bank != bank_prev_q;
  wire drain = swapped || drain_q;
  wire new_left = (det2_vld[0] && det2_bank[0] == bank) || (det2_vld[1] && det2_bank[1] == bank);
  wire empty = !read_gate && idle_q == IDLE_GUARD && busy[3:0] == 4'd0;
  wire [15:0] nn0_ends = {nn0[8*NN_LAST+:8], nn0[7:0]};
  wire [15:0] nn1_ends = {nn1[8*NN_LAST+:8], nn1[7:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
      addr_q <= 16'd0;
      write_q <= 1'b0;
      wdata_q <= 32'd0;
      strb_q <= 4'd0;
      bank_prev_q <= 1'b0;
      drain_q <= 1'b0;
      idle_q <= 5'd0;
      tgt_q[0] <= 64'd0;
      tgt_q[1] <= 64'd0;
      nns_q[0] <= 16'd0;
      nns_q[1] <= 16'd0;
      nn_ends_q[0] <= 16'd0;
      nn_ends_q[1] <= 16'd0;
    end else begin
      setup_q <= psel && !pready;
      addr_q <= paddr;
      write_q <= pwrite;
      wdata_q <= pwdata;
      strb_q <= pstrb;
      bank_prev_q <= bank;
      drain_q <= drain && !new_left && !empty;
      if (read_gate) idle_q <= 5'd0;
      else if (idle_q != IDLE_GUARD) idle_q <= idle_q + 5'd1;
      tgt_q[0] <= tgt0;
      tgt_q[1] <= tgt1;
      nns_q[0] <= nns0;
      nns_q[1] <= nns1;
      nn_ends_q[0] <= nn0_ends;
      nn_ends_q[1] <= nn1_ends;
    end
  end

  // a write lands in the bank of the cycle before, so the bank must have been free there
  reg free0_q;
  reg free1_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free0_q <= 1'b0;
      free1_q <= 1'b1;
    end else begin
      free0_q <= bank != 1'b0 && !drain;
      free1_q <= bank != 1'b1 && !drain;
    end
  end

  wire in_bank0 = paddr[15:12] == 4'h1;
  wire in_bank1 = paddr[15:12] == 4'h2;
  wire wr_ok = psel && penable && pready && pwrite && !pslverr;
  wire target_wr = psel && penable && pready && pwrite && pstrb == 4'hF &&
      (paddr[11:2] == 10'h040 || paddr[11:2] == 10'h041);

  always @* begin
    if (rst_n) begin
      // only a free bank accepts a write, and only a free bank changes
      assert (!(wr_ok && in_bank0) || (bank != 1'b0 && !drain));
      assert (!(wr_ok && in_bank1) || (bank != 1'b1 && !drain));
      assert (!(coef_wr && !coef_addr[6]) || (bank != 1'b0 && !drain));
      assert (!(coef_wr && coef_addr[6]) || (bank != 1'b1 && !drain));
      assert ((tgt0 == tgt_q[0] && nns0 == nns_q[0] && nn0_ends == nn_ends_q[0]) || free0_q);
      assert ((tgt1 == tgt_q[1] && nns1 == nns_q[1] && nn1_ends == nn_ends_q[1]) || free1_q);
      // a free bank takes a full write to a target word
      assert (!(target_wr && in_bank0 && free0_q) || !pslverr);
      assert (!(target_wr && in_bank1 && free1_q) || !pslverr);
      // one bank drains at most, so a swap never starts while the other bank drains
      assert (!swapped || !drain_q);
    end
  end

endmodule
