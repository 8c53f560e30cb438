module als_csr (
    input wire clk,
    input wire rst_n,

    // apb4
    input  wire [15:0] paddr_i,
    input  wire        psel_i,
    input  wire        penable_i,
    input  wire        pwrite_i,
    input  wire [31:0] pwdata_i,
    input  wire [ 3:0] pstrb_i,
    output wire        pready_o,
    output reg  [31:0] prdata_o,
    output reg         pslverr_o,

    input wire read_gate_i,

    // equalizer and lms
    output wire       csr_bank_o,
    output wire       csr_lms_en_o,
    output wire       csr_lms_kd_o,
    output wire [3:0] csr_lms_mu_o,
    output reg  [6:0] csr_coef_addr_o,
    output reg        csr_coef_wr_o,
    output reg  [9:0] csr_coef_wdata_o,
    input  wire [9:0] eq_coef_rdata_i,

    // timing loop
    output wire [ 3:0] csr_acq_kp_o,
    output wire [ 3:0] csr_acq_ki_o,
    output wire [ 3:0] csr_trk_kp_o,
    output wire [ 3:0] csr_trk_ki_o,
    output wire [ 4:0] csr_trk_ki2_o,
    output wire [ 9:0] csr_gear_len_o,
    output wire        csr_fhold_o,
    output wire [ 9:0] csr_acq_len_o,
    output wire [23:0] csr_preeq_o,
    output wire [ 7:0] csr_lock_thr_o,
    output wire [ 3:0] csr_lock_down_o,
    output wire [ 5:0] csr_lock_on_o,
    output wire [ 5:0] csr_lock_off_o,
    output wire        csr_tone_en_o,
    output wire        csr_tone_xacq_o,
    output wire [ 5:0] csr_tone_thr_o,
    output wire [ 4:0] csr_tone_len_o,
    output wire [ 3:0] csr_tone_cross_o,
    output wire        csr_burst_en_o,
    output wire [ 9:0] csr_burst_thr_o,
    output wire [ 7:0] csr_burst_len_o,
    output wire [ 7:0] csr_burst_max_o,

    // framing
    output wire [ 9:0] csr_pre_det_o,
    output wire [ 9:0] csr_sync_win_o,
    output wire [ 2:0] csr_sync_tol_o,
    output wire [31:0] csr_sync1_o,
    output wire [31:0] csr_sync2_o,

    // targets, detector and output
    output wire [63:0] csr_tgt0_o,
    output wire [63:0] csr_tgt1_o,
    output wire [ 3:0] csr_bm_shift_o,
    output wire [ 5:0] csr_warm_pen_o,
    output wire [ 9:0] csr_latency_o,
    output wire [ 7:0] csr_llr_scale_o,

    // perceptron weights, biases and shifts, both banks
    output wire [8*402-1:0] csr_nn0_o,
    output wire [8*402-1:0] csr_nn1_o,
    output wire [   15:0] csr_nns0_o,
    output wire [   15:0] csr_nns1_o,

    // status
    input wire       itr_lock_i,
    input wire       itr_burst_i,
    input wire [1:0] frm_fs1_i,
    input wire [1:0] frm_fs2_i,
    input wire       frm_busy_i,
    input wire       det_busy_i,
    input wire       nnp_busy_i,
    input wire       det2_busy_i,
    input wire       out_busy_i,
    input wire [1:0] det2_vld_i,
    input wire [1:0] det2_bank_i,

    // issued steps for the capture
    input wire [ 1:0] frm_step_vld_i,
    input wire [97:0] frm_step_i,

    // events
    input wire [1:0] eq_sat1_i,
    input wire [1:0] eq_sat2_i,
    input wire       eq_gap_i,
    input wire [1:0] frm_miss1_i,
    input wire [1:0] frm_miss2_i,
    input wire       frm_trunc1_i,
    input wire       frm_trunc2_i,
    input wire       frm_overrun_i,
    input wire       frm_under1_i,
    input wire       frm_under2_i,
    input wire       frm_lockloss_i,
    input wire       out_late1_i,
    input wire       out_late2_i,
    input wire       out_drop1_i,
    input wire       out_drop2_i,
    input wire       out_enddrop1_i,
    input wire       out_enddrop2_i
);

  `include "als_defs.vh"

  localparam [31:0] ID_VALUE = 32'h414C_5301;
  localparam [31:0] FRAME_RESET = 32'h1280_0040;
  localparam [31:0] SYNC_RESET = 32'h1ACF_FC1D;
  localparam [31:0] DET_RESET = 32'h003F_0408;
  localparam [31:0] LOOP_RESET = 32'h004B_294D;
  localparam [31:0] LOCK_RESET = 32'h0C28_0330;
  localparam [31:0] GEAR_RESET = 32'h13FF_0005;
  localparam [31:0] TONE_RESET = 32'h0410_0805;
  localparam [31:0] BURST_RESET = 32'h4010_0381;
  localparam [31:0] PREEQ_RESET = 32'h0000_4000;
  localparam integer NN_NUM = ALS_NN_W_NUM + ALS_NN_B_NUM;
  localparam integer STICKY_W = 15;
  localparam integer CNT_W = 16;
  localparam integer SHIFT_W = ALS_NN_SHIFT_W;
  localparam integer IDLE_GUARD = 16;

  // register offsets
  localparam [15:0] A_ID = 16'h0000;
  localparam [15:0] A_CTRL = 16'h0004;
  localparam [15:0] A_STATUS = 16'h0008;
  localparam [15:0] A_STICKY = 16'h000C;
  localparam [15:0] A_LATENCY = 16'h0010;
  localparam [15:0] A_FRAME = 16'h0014;
  localparam [15:0] A_SYNC1 = 16'h0018;
  localparam [15:0] A_SYNC2 = 16'h001C;
  localparam [15:0] A_DET = 16'h0020;
  localparam [15:0] A_LOOP = 16'h0024;
  localparam [15:0] A_PREEQ = 16'h0028;
  localparam [15:0] A_LMS = 16'h002C;
  localparam [15:0] A_LOCK = 16'h0030;
  localparam [15:0] A_GEAR = 16'h0034;
  localparam [15:0] A_TONE = 16'h0038;
  localparam [15:0] A_BURST = 16'h003C;
  localparam [15:0] A_SATCNT1 = 16'h0040;
  localparam [15:0] A_SATCNT2 = 16'h0044;
  localparam [15:0] A_MISSCNT1 = 16'h0048;
  localparam [15:0] A_MISSCNT2 = 16'h004C;
  localparam [15:0] A_DROPCNT1 = 16'h0050;
  localparam [15:0] A_DROPCNT2 = 16'h0054;
  localparam [15:0] A_ENDCNT1 = 16'h0058;
  localparam [15:0] A_ENDCNT2 = 16'h005C;
  localparam [15:0] A_CAPPOS = 16'h0060;
  localparam [15:0] A_HOLDCNT = 16'h0064;

  // control registers
  reg                 lms_en_q;
  reg                 lms_kd_q;
  reg  [         9:0] latency_q;
  reg  [        31:0] frame_q;
  reg  [        31:0] sync1_q;
  reg  [        31:0] sync2_q;
  reg  [        21:0] det_q;
  reg  [        25:0] loop_q;
  reg  [        23:0] preeq_q;
  reg  [         3:0] lms_mu_q;
  reg  [        31:0] lock_q;
  reg  [        25:0] gear_q;
  reg                 fhold_q;
  reg  [        27:0] tone_q;
  reg  [        31:0] burst_q;
  reg  [        31:0] tgt_own_q                                   [         0:1];
  reg  [        31:0] tgt_cross_q                                 [         0:1];
  reg  [         7:0] nn_q                                        [0:2*NN_NUM-1];
  reg  [ SHIFT_W-1:0] nn_shift_q                                  [         0:1];

  // bank control
  reg                 bank_act_q;
  reg                 drain_q;
  reg                 swap_pend_q;
  reg  [         4:0] idle_cnt_q;

  // status
  reg  [STICKY_W-1:0] sticky_q;
  wire [   CNT_W-1:0] sat_cnt1_q;
  wire [   CNT_W-1:0] sat_cnt2_q;
  wire [   CNT_W-1:0] miss_cnt1_q;
  wire [   CNT_W-1:0] miss_cnt2_q;
  wire [   CNT_W-1:0] drop_cnt1_q;
  wire [   CNT_W-1:0] drop_cnt2_q;
  wire [   CNT_W-1:0] end_cnt1_q;
  wire [   CNT_W-1:0] end_cnt2_q;
  wire [   CNT_W-1:0] hold_cnt_q;

  // apb access phase, one wait state
  reg                 wait_q;
  reg  [        31:0] rdata_s1;
  reg                 err_s1;

  wire                access_s0 = psel_i && penable_i;
  wire                first_s0 = access_s0 && !wait_q;
  wire                done_s0 = access_s0 && wait_q;
  wire                wr_done_s0 = done_s0 && pwrite_i && !err_s1;

  assign pready_o = done_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else if (done_s0) begin
      wait_q <= 1'b0;
    end else if (first_s0) begin
      wait_q <= 1'b1;
    end
  end

  // address decode, word aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] byte_offset = paddr_i[1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] addr_s0 = {paddr_i[15:2], 2'b00};
  wire in_bank0_s0 = addr_s0[15:12] == 4'h1;
  wire in_bank1_s0 = addr_s0[15:12] == 4'h2;
  wire in_bank_s0 = in_bank0_s0 || in_bank1_s0;
  wire addr_bank_s0 = in_bank1_s0;
  wire [11:0] bank_off_s0 = addr_s0[11:0];
  wire coef_hit_s0 = in_bank_s0 && (bank_off_s0[11:8] == 4'h0) && (bank_off_s0[7:2] < 6'd48);
  wire own_hit_s0 = in_bank_s0 && (bank_off_s0 == 12'h100);
  wire cross_hit_s0 = in_bank_s0 && (bank_off_s0 == 12'h104);
  wire [9:0] wgt_idx_s0 = bank_off_s0[11:2] - 10'h100;
  wire [9:0] bias_idx_s0 = bank_off_s0[11:2] - 10'h280;
  wire wgt_hit_s0 = in_bank_s0 && (bank_off_s0 >= 12'h400) && (wgt_idx_s0 < ALS_NN_W_NUM[9:0]);
  wire bias_hit_s0 = in_bank_s0 && (bank_off_s0 >= 12'hA00) && (bias_idx_s0 < ALS_NN_B_NUM[9:0]);
  wire [9:0] nn_index_s0 = wgt_hit_s0 ? wgt_idx_s0 : (bias_idx_s0 + ALS_NN_W_NUM[9:0]);
  wire [9:0] nn_addr_s0 = addr_bank_s0 ? (nn_index_s0 + NN_NUM[9:0]) : nn_index_s0;
  wire shift_hit_s0 = in_bank_s0 && (bank_off_s0 == 12'hB00);
  wire cap_hit_s0 = addr_s0[15];
  wire bank_hit_s0 = coef_hit_s0 || own_hit_s0 || cross_hit_s0 || wgt_hit_s0 || bias_hit_s0 ||
      shift_hit_s0;

  // capture sram
  wire cap_arm = wr_done_s0 && (addr_s0 == A_CTRL) && pwdata_i[3];
  wire cap_setup = psel_i && !penable_i && !pwrite_i && cap_hit_s0;
  wire cap_rd_ok;
  wire [31:0] cap_rdata;
  wire cap_busy;
  wire cap_done;
  wire [ALS_CAP_POS_W-1:0] cap_pos;

  als_csr_cap u_cap (
      .clk           (clk),
      .rst_n         (rst_n),
      .frm_step_vld_i(frm_step_vld_i),
      .frm_step_i    (frm_step_i),
      .arm_i         (cap_arm),
      .rd_setup_i    (cap_setup),
      .rd_addr_i     (paddr_i[14:2]),
      .rd_ok_o       (cap_rd_ok),
      .rd_data_o     (cap_rdata),
      .busy_o        (cap_busy),
      .done_o        (cap_done),
      .pos_o         (cap_pos)
  );

  reg reg_hit_s0;
  reg [31:0] reg_rdata_s0;

  wire [ 1:0] bank0_state = (bank_act_q == 1'b0) ? ALS_BK_ACTIVE :
                            (drain_q ? ALS_BK_DRAINING : ALS_BK_FREE);
  wire [ 1:0] bank1_state = (bank_act_q == 1'b1) ? ALS_BK_ACTIVE :
                            (drain_q ? ALS_BK_DRAINING : ALS_BK_FREE);
  wire bank_free_s0 = (addr_bank_s0 != bank_act_q) && !drain_q;
  wire pass_busy = frm_busy_i || det_busy_i || nnp_busy_i || det2_busy_i;
  // read status also waits for the output streams
  wire read_active = read_gate_i || pass_busy || out_busy_i;

  always @(*) begin
    reg_hit_s0   = 1'b1;
    reg_rdata_s0 = 32'd0;
    case (addr_s0)
      A_ID: reg_rdata_s0 = ID_VALUE;
      A_CTRL: reg_rdata_s0 = {30'd0, lms_kd_q, lms_en_q};
      A_STATUS:
      reg_rdata_s0 = {
        16'd0,
        2'd0,
        frm_fs2_i,
        frm_fs1_i,
        cap_done,
        cap_busy,
        bank1_state,
        bank0_state,
        swap_pend_q,
        bank_act_q,
        read_active,
        itr_lock_i
      };
      A_STICKY: reg_rdata_s0 = {{(32 - STICKY_W) {1'b0}}, sticky_q};
      A_LATENCY: reg_rdata_s0 = {22'd0, latency_q};
      A_FRAME: reg_rdata_s0 = frame_q;
      A_SYNC1: reg_rdata_s0 = sync1_q;
      A_SYNC2: reg_rdata_s0 = sync2_q;
      A_DET: reg_rdata_s0 = {10'd0, det_q};
      A_LOOP: reg_rdata_s0 = {6'd0, loop_q};
      A_PREEQ: reg_rdata_s0 = {8'd0, preeq_q};
      A_LMS: reg_rdata_s0 = {28'd0, lms_mu_q};
      A_LOCK: reg_rdata_s0 = lock_q;
      A_GEAR: reg_rdata_s0 = {3'd0, fhold_q, 2'd0, gear_q};
      A_TONE: reg_rdata_s0 = {4'd0, tone_q};
      A_BURST: reg_rdata_s0 = burst_q;
      A_SATCNT1: reg_rdata_s0 = {16'd0, sat_cnt1_q};
      A_SATCNT2: reg_rdata_s0 = {16'd0, sat_cnt2_q};
      A_MISSCNT1: reg_rdata_s0 = {16'd0, miss_cnt1_q};
      A_MISSCNT2: reg_rdata_s0 = {16'd0, miss_cnt2_q};
      A_DROPCNT1: reg_rdata_s0 = {16'd0, drop_cnt1_q};
      A_DROPCNT2: reg_rdata_s0 = {16'd0, drop_cnt2_q};
      A_ENDCNT1: reg_rdata_s0 = {16'd0, end_cnt1_q};
      A_ENDCNT2: reg_rdata_s0 = {16'd0, end_cnt2_q};
      A_CAPPOS: reg_rdata_s0 = {{(32 - ALS_CAP_POS_W) {1'b0}}, cap_pos};
      A_HOLDCNT: reg_rdata_s0 = {16'd0, hold_cnt_q};
      default: reg_hit_s0 = 1'b0;
    endcase
  end

  // bank read data
  reg [31:0] bank_rdata_s0;

  always @(*) begin
    bank_rdata_s0 = 32'd0;
    if (coef_hit_s0) begin
      bank_rdata_s0 = {{22{eq_coef_rdata_i[9]}}, eq_coef_rdata_i};
    end else if (own_hit_s0) begin
      bank_rdata_s0 = tgt_own_q[addr_bank_s0];
    end else if (cross_hit_s0) begin
      bank_rdata_s0 = tgt_cross_q[addr_bank_s0];
    end else if (wgt_hit_s0 || bias_hit_s0) begin
      bank_rdata_s0 = {{24{nn_q[nn_addr_s0][7]}}, nn_q[nn_addr_s0]};
    end else if (shift_hit_s0) begin
      bank_rdata_s0 = {{(32 - SHIFT_W) {1'b0}}, nn_shift_q[addr_bank_s0]};
    end
  end

  always @(*) begin
    csr_coef_addr_o = {addr_bank_s0, bank_off_s0[7:2]};
  end

  // error and read data, first access cycle
  // a write with any strobe low is refused, because every word has fields that a byte lane would split
  wire partial_s0 = pwrite_i && (pstrb_i != 4'hF);
  // a capture read is decided by the setup cycle, in which the macro was read
  wire cap_err_s0 = cap_hit_s0 && (pwrite_i || !cap_rd_ok);
  wire err_s0 = !(reg_hit_s0 || bank_hit_s0 || cap_hit_s0) ||
      (pwrite_i && bank_hit_s0 && !bank_free_s0) || cap_err_s0 || partial_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_s1 <= 32'd0;
      err_s1   <= 1'b0;
    end else if (first_s0) begin
      err_s1 <= err_s0;
      if (err_s0 || pwrite_i) begin
        rdata_s1 <= 32'd0;
      end else if (cap_hit_s0) begin
        rdata_s1 <= cap_rdata;
      end else if (bank_hit_s0) begin
        rdata_s1 <= bank_rdata_s0;
      end else begin
        rdata_s1 <= reg_rdata_s0;
      end
    end
  end

  always @(*) begin
    prdata_o  = done_s0 ? rdata_s1 : 32'd0;
    pslverr_o = done_s0 && err_s1;
  end

  // coefficient writes
  always @(*) begin
    csr_coef_wr_o    = wr_done_s0 && coef_hit_s0;
    csr_coef_wdata_o = pwdata_i[9:0];
  end

  // control registers
  wire wr_reg = wr_done_s0 && reg_hit_s0;

  // loop gains saturate on write
  function automatic [3:0] gain_limit;
    input [3:0] value;
    input [3:0] low;
    input [3:0] high;
    begin
      if (value < low) gain_limit = low;
      else if (value > high) gain_limit = high;
      else gain_limit = value;
    end
  endfunction

  wire [3:0] acq_kp_s0 = gain_limit(
      pwdata_i[3:0], ALS_LOOP_ACQ_KP_MIN[3:0], ALS_LOOP_ACQ_KP_MAX[3:0]
  );
  wire [3:0] acq_ki_s0 = gain_limit(pwdata_i[7:4], 4'd0, ALS_LOOP_ACQ_KI_MAX[3:0]);
  wire [3:0] trk_kp_s0 = gain_limit(
      pwdata_i[11:8], ALS_LOOP_TRK_KP_MIN[3:0], ALS_LOOP_TRK_KP_MAX[3:0]
  );
  wire [3:0] trk_ki_s0 = gain_limit(
      pwdata_i[15:12], ALS_LOOP_TRK_KI_MIN[3:0], ALS_LOOP_TRK_KI_MAX[3:0]
  );
  wire [4:0] trk_ki2_s0 = (pwdata_i[4:0] > ALS_LOOP_TRK_KI2_MAX[4:0]) ? ALS_LOOP_TRK_KI2_MAX[4:0] :
      pwdata_i[4:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_en_q  <= 1'b0;
      lms_kd_q  <= 1'b0;
      latency_q <= ALS_LATENCY_DEFAULT[9:0];
      frame_q   <= FRAME_RESET;
      sync1_q   <= SYNC_RESET;
      sync2_q   <= SYNC_RESET;
      det_q     <= DET_RESET[21:0];
      loop_q    <= LOOP_RESET[25:0];
      preeq_q   <= PREEQ_RESET[23:0];
      lms_mu_q  <= 4'd10;
      lock_q    <= LOCK_RESET;
      gear_q    <= GEAR_RESET[25:0];
      tone_q    <= TONE_RESET[27:0];
    end else if (wr_reg) begin
      case (addr_s0)
        A_CTRL: begin
          lms_en_q <= pwdata_i[0];
          lms_kd_q <= pwdata_i[1];
        end
        A_LATENCY: latency_q <= pwdata_i[9:0];
        A_FRAME: frame_q <= {1'b0, pwdata_i[30:28], 2'd0, pwdata_i[25:16], 6'd0, pwdata_i[9:0]};
        A_SYNC1: sync1_q <= pwdata_i;
        A_SYNC2: sync2_q <= pwdata_i;
        A_DET: det_q <= {pwdata_i[21:16], 4'd0, pwdata_i[11:0]};
        A_LOOP: loop_q <= {pwdata_i[25:16], trk_ki_s0, trk_kp_s0, acq_ki_s0, acq_kp_s0};
        A_PREEQ: preeq_q <= pwdata_i[23:0];
        A_LMS: lms_mu_q <= pwdata_i[3:0];
        A_LOCK: lock_q <= {2'd0, pwdata_i[29:24], 2'd0, pwdata_i[21:16], 4'd0, pwdata_i[11:0]};
        A_GEAR: gear_q <= {pwdata_i[25:16], 11'd0, trk_ki2_s0};
        A_TONE:
        tone_q <= {
          pwdata_i[27:24],
          3'd0,
          pwdata_i[20:16],
          2'd0,
          pwdata_i[13:8],
          5'd0,
          pwdata_i[2],
          1'b0,
          pwdata_i[0]
        };
        default: ;
      endcase
    end
  end

  // burst hold fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= BURST_RESET;
    end else if (wr_reg && addr_s0 == A_BURST) begin
      burst_q <= {pwdata_i[31:16], 2'd0, pwdata_i[13:4], 3'd0, pwdata_i[0]};
    end
  end

  // frequency hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fhold_q <= GEAR_RESET[28];
    end else if (wr_reg && addr_s0 == A_GEAR) begin
      fhold_q <= pwdata_i[28];
    end
  end

  // targets and perceptron parameters
  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_own_q[0]   <= 32'd0;
      tgt_own_q[1]   <= 32'd0;
      tgt_cross_q[0] <= 32'd0;
      tgt_cross_q[1] <= 32'd0;
    end else if (wr_done_s0 && own_hit_s0) begin
      tgt_own_q[addr_bank_s0] <= pwdata_i;
    end else if (wr_done_s0 && cross_hit_s0) begin
      tgt_cross_q[addr_bank_s0] <= pwdata_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < 2 * NN_NUM; n = n + 1) begin
        nn_q[n] <= 8'd0;
      end
    end else if (wr_done_s0 && (wgt_hit_s0 || bias_hit_s0)) begin
      nn_q[nn_addr_s0] <= pwdata_i[7:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nn_shift_q[0] <= {SHIFT_W{1'b0}};
      nn_shift_q[1] <= {SHIFT_W{1'b0}};
    end else if (wr_done_s0 && shift_hit_s0) begin
      nn_shift_q[addr_bank_s0] <= pwdata_i[SHIFT_W-1:0];
    end
  end

  assign csr_nns0_o = nn_shift_q[0];
  assign csr_nns1_o = nn_shift_q[1];

  genvar g;
  generate
    for (g = 0; g < NN_NUM; g = g + 1) begin : g_nn
      assign csr_nn0_o[8*g+:8] = nn_q[g];
      assign csr_nn1_o[8*g+:8] = nn_q[g+NN_NUM];
    end
  endgenerate

  // bank swap
  wire swap_wr = wr_done_s0 && (addr_s0 == A_CTRL) && pwdata_i[2];
  wire other_wr = access_s0 && pwrite_i && in_bank_s0 && (addr_bank_s0 != bank_act_q);
  wire gap_both = (frm_fs1_i == ALS_FS_IDLE || frm_fs1_i == ALS_FS_PRE) &&
                  (frm_fs2_i == ALS_FS_IDLE || frm_fs2_i == ALS_FS_PRE);
  wire swap_now = swap_pend_q && !drain_q && !other_wr && (!read_gate_i || gap_both);
  // beats that a stalled sink holds in als_out do not hold the drain, because no bank is read after pass 2
  wire pipe_idle = !read_gate_i && (idle_cnt_q == IDLE_GUARD[4:0]) && !pass_busy;
  wire new_left = (det2_vld_i[0] && (det2_bank_i[0] == bank_act_q)) ||
                  (det2_vld_i[1] && (det2_bank_i[1] == bank_act_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cnt_q <= 5'd0;
    end else if (read_gate_i) begin
      idle_cnt_q <= 5'd0;
    end else if (idle_cnt_q != IDLE_GUARD[4:0]) begin
      idle_cnt_q <= idle_cnt_q + 5'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_act_q  <= 1'b0;
      drain_q     <= 1'b0;
      swap_pend_q <= 1'b0;
    end else begin
      if (swap_now) begin
        bank_act_q  <= ~bank_act_q;
        drain_q     <= 1'b1;
        swap_pend_q <= 1'b0;
      end else begin
        if (swap_wr) begin
          swap_pend_q <= 1'b1;
        end
        if (drain_q && (pipe_idle || new_left)) begin
          drain_q <= 1'b0;
        end
      end
    end
  end

  assign csr_bank_o = bank_act_q;

  // sticky bits
  wire [STICKY_W-1:0] events = {
    frm_lockloss_i,
    frm_under2_i,
    frm_under1_i,
    out_drop2_i,
    out_drop1_i,
    frm_overrun_i,
    out_late2_i,
    out_late1_i,
    frm_trunc2_i,
    frm_trunc1_i,
    |frm_miss2_i,
    |frm_miss1_i,
    eq_gap_i,
    |eq_sat2_i,
    |eq_sat1_i
  };
  wire [STICKY_W-1:0] sticky_clr = (wr_done_s0 && (addr_s0 == A_STICKY)) ? pwdata_i[STICKY_W-1:0] :
                                   {STICKY_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= {STICKY_W{1'b0}};
    end else begin
      sticky_q <= (sticky_q & ~sticky_clr) | events;
    end
  end

  // counters
  wire clr_sat1 = wr_done_s0 && (addr_s0 == A_SATCNT1);
  wire clr_sat2 = wr_done_s0 && (addr_s0 == A_SATCNT2);
  wire clr_miss1 = wr_done_s0 && (addr_s0 == A_MISSCNT1);
  wire clr_miss2 = wr_done_s0 && (addr_s0 == A_MISSCNT2);
  wire clr_drop1 = wr_done_s0 && (addr_s0 == A_DROPCNT1);
  wire clr_drop2 = wr_done_s0 && (addr_s0 == A_DROPCNT2);
  wire clr_end1 = wr_done_s0 && (addr_s0 == A_ENDCNT1);
  wire clr_end2 = wr_done_s0 && (addr_s0 == A_ENDCNT2);
  wire clr_hold = wr_done_s0 && (addr_s0 == A_HOLDCNT);

  als_csr_counter u_sat_cnt1 (
      .clk  (clk),
      .rst_n(rst_n),
      .clr_i(clr_sat1),
      .inc_i(eq_sat1_i),
      .cnt_o(sat_cnt1_q)
  );

  als_csr_counter u_sat_cnt2 (
      .clk  (clk),
      .rst_n(rst_n),
      .clr_i(clr_sat2),
      .inc_i(eq_sat2_i),
      .cnt_o(sat_cnt2_q)
  );

  als_csr_counter u_miss_cnt1 (
      .clk  (clk),
      .rst_n(rst_n),
      .clr_i(clr_miss1),
      .inc_i(frm_miss1_i),
      .cnt_o(miss_cnt1_q)
  );

  als_csr_counter u_miss_cnt2 (
      .clk  (clk),
      .rst_n(rst_n),
      .clr_i(clr_miss2),
      .inc_i(frm_miss2_i),
      .cnt_o(miss_cnt2_q)
  );

  als_csr_counter u_drop_cnt1 (
      .clk  (clk),
      .rst_n(rst_n),
      .clr_i(clr_drop1),
      .inc_i({1'b0, out_drop1_i}),
      .cnt_o(drop_cnt1_q)
  );

  als_csr_counter u_drop_cnt2 (
      .clk  (clk),
      .rst_n(rst_n),
      .clr_i(clr_drop2),
      .inc_i({1'b0, out_drop2_i}),
      .cnt_o(drop_cnt2_q)
  );

  als_csr_counter u_end_cnt1 (
      .clk  (clk),
      .rst_n(rst_n),
      .clr_i(clr_end1),
      .inc_i({1'b0, out_enddrop1_i}),
      .cnt_o(end_cnt1_q)
  );

  als_csr_counter u_end_cnt2 (
      .clk  (clk),
      .rst_n(rst_n),
      .clr_i(clr_end2),
      .inc_i({1'b0, out_enddrop2_i}),
      .cnt_o(end_cnt2_q)
  );

  als_csr_counter u_hold_cnt (
      .clk  (clk),
      .rst_n(rst_n),
      .clr_i(clr_hold),
      .inc_i({1'b0, itr_burst_i}),
      .cnt_o(hold_cnt_q)
  );

  // configuration outputs
  assign csr_lms_en_o = lms_en_q;
  assign csr_lms_kd_o = lms_kd_q;
  assign csr_lms_mu_o = lms_mu_q;
  assign csr_acq_kp_o = loop_q[3:0];
  assign csr_acq_ki_o = loop_q[7:4];
  assign csr_trk_kp_o = loop_q[11:8];
  assign csr_trk_ki_o = loop_q[15:12];
  assign csr_trk_ki2_o = gear_q[4:0];
  assign csr_gear_len_o = gear_q[25:16];
  assign csr_fhold_o = fhold_q;
  assign csr_acq_len_o = loop_q[25:16];
  assign csr_preeq_o = preeq_q;
  assign csr_lock_thr_o = lock_q[7:0];
  assign csr_lock_down_o = lock_q[11:8];
  assign csr_lock_on_o = lock_q[21:16];
  assign csr_lock_off_o = lock_q[29:24];
  assign csr_tone_en_o = tone_q[0];
  assign csr_tone_xacq_o = tone_q[2];
  assign csr_tone_thr_o = tone_q[13:8];
  assign csr_tone_len_o = tone_q[20:16];
  assign csr_tone_cross_o = tone_q[27:24];
  assign csr_burst_en_o = burst_q[0];
  assign csr_burst_thr_o = burst_q[13:4];
  assign csr_burst_len_o = burst_q[23:16];
  assign csr_burst_max_o = burst_q[31:24];
  assign csr_pre_det_o = frame_q[9:0];
  assign csr_sync_win_o = frame_q[25:16];
  assign csr_sync_tol_o = frame_q[30:28];
  assign csr_sync1_o = sync1_q;
  assign csr_sync2_o = sync2_q;
  assign csr_tgt0_o = {tgt_cross_q[0], tgt_own_q[0]};
  assign csr_tgt1_o = {tgt_cross_q[1], tgt_own_q[1]};
  assign csr_bm_shift_o = det_q[11:8];
  assign csr_warm_pen_o = det_q[21:16];
  assign csr_llr_scale_o = det_q[7:0];
  assign csr_latency_o = latency_q;

endmodule
