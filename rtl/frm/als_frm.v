module als_frm (
    input wire clk,
    input wire rst_n,

    input wire [15:0] eq_y1_i,
    input wire [23:0] eq_y2_i,
    input wire [ 3:0] eq_kind_i,
    input wire [ 7:0] eq_bin_i,
    input wire        eq_rd_i,
    input wire        eq_sor_next_i,
    input wire        eq_bank_i,

    input wire [ 9:0] csr_pre_det_i,
    input wire [ 9:0] csr_sync_win_i,
    input wire [ 2:0] csr_sync_tol_i,
    input wire [31:0] csr_sync1_i,
    input wire [31:0] csr_sync2_i,
    input wire        csr_lms_en_i,
    input wire        csr_lms_kd_i,
    input wire [63:0] csr_tgt0_i,
    input wire [63:0] csr_tgt1_i,

    input wire itr_lock_i,

    input wire read_gate_i,

    input  wire       kd1_valid_i,
    input  wire [1:0] kd1_data_i,
    input  wire       kd1_first_i,
    output wire       kd1_ready_o,
    input  wire       kd2_valid_i,
    input  wire [1:0] kd2_data_i,
    input  wire       kd2_first_i,
    output wire       kd2_ready_o,

    output reg  [ 1:0] frm_dec1_o,
    output reg         frm_dec1_vld_o,
    output wire        frm_lms_vld_o,
    output wire [ 8:0] frm_lms_e1_o,
    output wire [ 8:0] frm_lms_e2_o,
    output wire        frm_lms_bank_o,
    output wire        frm_ted_vld_o,
    output wire [10:0] frm_ted_o,
    output wire        frm_pre2_o,

    output wire [ 1:0] frm_step_vld_o,
    output wire [97:0] frm_step_o,

    input  wire [ 1:0] det_vld_i,
    output wire [ 1:0] frm_al1_vld_o,
    output wire [35:0] frm_al1_y_o,

    output wire [1:0] frm_fs1_o,
    output wire [1:0] frm_fs2_o,
    output wire [1:0] frm_miss1_o,
    output wire [1:0] frm_miss2_o,
    output wire       frm_trunc1_o,
    output wire       frm_trunc2_o,
    output reg        frm_overrun_o,
    output wire       frm_under1_o,
    output wire       frm_under2_o,
    output reg        frm_lockloss_o,
    output wire       frm_busy_o
);

  `include "als_defs.vh"

  localparam integer FILL_W = 10;
  localparam [FILL_W-1:0] FILL_LIMIT = ALS_STEP_FIFO_DEPTH[FILL_W-1:0] - 10'd6;
  localparam [1:0] KIND_PRE = 2'd0;
  localparam [3:0] BIN_PRE = 4'd8;

  // slot layout of a cycle from the lane kinds
  function automatic [1:0] kind_of;
    input [1:0] kind;
    begin
      kind_of = (kind == 2'd3) ? 2'd0 : kind;
    end
  endfunction

  function automatic [1:0] samples_of;
    input [1:0] kind;
    begin
      case (kind_of(
          kind
      ))
        2'd1: samples_of = 2'd2;
        2'd2: samples_of = 2'd0;
        default: samples_of = 2'd1;
      endcase
    end
  endfunction

  function automatic [1:0] steps_of;
    input [1:0] kind;
    begin
      steps_of = (kind_of(kind) == 2'd1) ? 2'd2 : 2'd1;
    end
  endfunction

  function automatic [2:0] prefix3;
    input [2:0] num;
    begin
      case (num)
        3'd0: prefix3 = 3'b000;
        3'd1: prefix3 = 3'b001;
        3'd2: prefix3 = 3'b011;
        default: prefix3 = 3'b111;
      endcase
    end
  endfunction

  // read start from a register of this unit, because it selects the start values ahead of the weight
  // multipliers and the candidate picks
  reg sor_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sor_q <= 1'b0;
    end else begin
      sor_q <= eq_sor_next_i;
    end
  end

  // intake and early decisions
  reg [ALS_STAMP_W-1:0] cycle_q;
  reg [ALS_Y_W-1:0] y1_last_q;
  reg [1:0] phase_q;

  wire [ALS_TGT_W-1:0] g1_in = eq_bank_i ? csr_tgt1_i[ALS_TGT_G1_LSB+:ALS_TGT_W] :
      csr_tgt0_i[ALS_TGT_G1_LSB+:ALS_TGT_W];
  wire [ALS_TGT_W-1:0] f1_in = eq_bank_i ? csr_tgt1_i[ALS_TGT_F1_LSB+:ALS_TGT_W] :
      csr_tgt0_i[ALS_TGT_F1_LSB+:ALS_TGT_W];
  wire [2:0] y2_num = {1'b0, samples_of(eq_kind_i[1:0])} + {1'b0, samples_of(eq_kind_i[3:2])};
  wire [2:0] y2_vld = prefix3(y2_num);
  wire [1:0] phase = sor_q ? 2'd0 : phase_q;
  wire [3:0] kind_in = {kind_of(eq_kind_i[3:2]), kind_of(eq_kind_i[1:0])};

  // loop decisions through the equalizer delay of five samples
  // Lane 0 takes lane 1 of three cycles back and lane 1 takes lane 0 of two cycles back. Cycles before
  // the read count as normal with the bin of the starting phase.
  reg [3:0] kind_p1_q;
  reg [3:0] kind_p2_q;
  reg [1:0] kind_p3_q;
  reg [7:0] bin_p1_q;
  reg [7:0] bin_p2_q;
  reg [3:0] bin_p3_q;
  wire [3:0] kind_p1 = sor_q ? {2{KIND_PRE}} : kind_p1_q;
  wire [3:0] kind_p2 = sor_q ? {2{KIND_PRE}} : kind_p2_q;
  wire [1:0] kind_p3 = sor_q ? KIND_PRE : kind_p3_q;
  wire [7:0] bin_p1 = sor_q ? {2{BIN_PRE}} : bin_p1_q;
  wire [7:0] bin_p2 = sor_q ? {2{BIN_PRE}} : bin_p2_q;
  wire [3:0] bin_p3 = sor_q ? BIN_PRE : bin_p3_q;
  wire [3:0] step_kind = {kind_p2[1:0], kind_p3};
  wire [7:0] step_bin = {bin_p2[3:0], bin_p3};
  wire noslip = {kind_in, kind_p1, kind_p2[3:2]} == 10'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_p1_q <= {2{KIND_PRE}};
      kind_p2_q <= {2{KIND_PRE}};
      kind_p3_q <= KIND_PRE;
      bin_p1_q  <= {2{BIN_PRE}};
      bin_p2_q  <= {2{BIN_PRE}};
      bin_p3_q  <= BIN_PRE;
    end else begin
      kind_p1_q <= kind_in;
      kind_p2_q <= kind_p1;
      kind_p3_q <= kind_p2[3:2];
      bin_p1_q  <= eq_bin_i;
      bin_p2_q  <= bin_p1;
      bin_p3_q  <= bin_p2[7:4];
    end
  end

  wire [1:0] dec1;
  wire [1:0] dec1_s1;
  wire [2:0] dec2_s1;
  wire [ALS_T2_LANES*ALS_X2_W-1:0] x2_s1;

  als_frm_dfe #(
      .LANES(2)
  ) u_dfe1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_i    (eq_rd_i),
      .sor_i   (sor_q),
      .vld_i   (2'b11),
      .y_i     (eq_y1_i),
      .tap_i   (g1_in),
      .dec_o   (dec1),
      .dec_s1_o(dec1_s1)
  );

  // track-2 decisions with the cross-track part removed
  als_frm_cross u_cross (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_i        (eq_rd_i),
      .sor_i       (sor_q),
      .bank_i      (eq_bank_i),
      .vld_i       (y2_vld),
      .y_i         (eq_y2_i),
      .dec1_i      (dec1),
      .step_kind_i (step_kind),
      .kind_ahead_i({kind_p1, kind_p2[3:2]}),
      .bin_ahead_i ({bin_p1, bin_p2}),
      .f1_i        (f1_in),
      .cross0_i    (csr_tgt0_i[ALS_TGT_D0_LSB+:ALS_TGT_PAIR_W]),
      .cross1_i    (csr_tgt1_i[ALS_TGT_D0_LSB+:ALS_TGT_PAIR_W]),
      .dec_s1_o    (dec2_s1),
      .x2_s1_o     (x2_s1)
  );

  reg rd_s1_q;
  reg sor_s1_q;
  reg bank_s1_q;
  reg [3:0] kind_s1_q;
  reg [7:0] bin_s1_q;
  reg noslip_s1_q;
  reg [ALS_Y1_W-1:0] y1_s1_q;
  reg [ALS_Y2_W-1:0] y2_s1_q;
  reg [2:0] vld2_s1_q;
  reg [ALS_Y_W-1:0] y1_prev_s1_q;
  reg [ALS_STAMP_W-1:0] stamp_s1_q;
  reg [1:0] phase_s1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= {ALS_STAMP_W{1'b0}};
      y1_last_q <= {ALS_Y_W{1'b0}};
      phase_q <= 2'd0;
      rd_s1_q <= 1'b0;
      sor_s1_q <= 1'b0;
      bank_s1_q <= 1'b0;
      kind_s1_q <= 4'd0;
      bin_s1_q <= 8'd0;
      noslip_s1_q <= 1'b0;
      y1_s1_q <= {ALS_Y1_W{1'b0}};
      y2_s1_q <= {ALS_Y2_W{1'b0}};
      vld2_s1_q <= 3'd0;
      y1_prev_s1_q <= {ALS_Y_W{1'b0}};
      stamp_s1_q <= {ALS_STAMP_W{1'b0}};
      phase_s1_q <= 2'd0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (eq_rd_i) begin
        y1_last_q <= eq_y1_i[ALS_Y_W+:ALS_Y_W];
        phase_q   <= phase + 1'b1;
      end
      rd_s1_q <= eq_rd_i;
      sor_s1_q <= sor_q && eq_rd_i;
      bank_s1_q <= eq_bank_i;
      kind_s1_q <= step_kind;
      bin_s1_q <= step_bin;
      noslip_s1_q <= noslip;
      y1_s1_q <= eq_y1_i;
      y2_s1_q <= eq_y2_i;
      vld2_s1_q <= eq_rd_i ? y2_vld : 3'd0;
      y1_prev_s1_q <= sor_q ? {ALS_Y_W{1'b0}} : y1_last_q;
      stamp_s1_q <= cycle_q - ALS_FRONT_LAT[ALS_STAMP_W-1:0];
      phase_s1_q <= phase;
    end
  end

  // track-2 timing error
  als_frm_ted u_ted (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_s1_i      (rd_s1_q),
      .sor_s1_i     (sor_s1_q),
      .bank_s1_i    (bank_s1_q),
      .own0_i       (csr_tgt0_i[ALS_TGT_F0_LSB+:ALS_TGT_PAIR_W]),
      .own1_i       (csr_tgt1_i[ALS_TGT_F0_LSB+:ALS_TGT_PAIR_W]),
      .vld_s1_i     (vld2_s1_q),
      .dec_s1_i     (dec2_s1),
      .y2_s1_i      (y2_s1_q),
      .x2_s1_i      (x2_s1),
      .frm_ted_vld_o(frm_ted_vld_o),
      .frm_ted_o    (frm_ted_o)
  );

  // framing per track
  reg end_s2;
  reg overrun_s2;
  reg drop_q;
  wire [1:0] dat1_s3;
  wire [1:0] first1_s3;
  wire [1:0] last1_s3;
  wire [2:0] dat2_s3;
  wire [2:0] first2_s3;
  wire [2:0] last2_s3;
  wire [1:0] miss1_s3;
  wire [1:0] miss2_s3;
  wire trunc1_s3;
  wire trunc2_s3;
  // the track-1 mark has no lock check
  /* verilator lint_off UNUSEDSIGNAL */
  wire found1_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire found2_s3;
  // only track 2 has a timing loop to reacquire
  /* verilator lint_off UNUSEDSIGNAL */
  wire pre1_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  als_frm_sync #(
      .LANES(2)
  ) u_sync1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_s1_i     (rd_s1_q),
      .sor_s1_i    (sor_s1_q),
      .vld_s1_i    (2'b11),
      .dec_s1_i    (dec1_s1),
      .mark_i      (csr_sync1_i),
      .pre_det_i   (csr_pre_det_i),
      .sync_win_i  (csr_sync_win_i),
      .sync_tol_i  (csr_sync_tol_i),
      .end_s2_i    (end_s2),
      .overrun_s2_i(overrun_s2),
      .halt_s2_i   (drop_q),
      .dat_s3_o    (dat1_s3),
      .first_s3_o  (first1_s3),
      .last_s3_o   (last1_s3),
      .miss_s3_o   (miss1_s3),
      .trunc_s3_o  (trunc1_s3),
      .found_s3_o  (found1_s3),
      .pre_s3_o    (pre1_s3),
      .fs_o        (frm_fs1_o)
  );

  als_frm_sync #(
      .LANES(3)
  ) u_sync2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_s1_i     (rd_s1_q),
      .sor_s1_i    (sor_s1_q),
      .vld_s1_i    (vld2_s1_q),
      .dec_s1_i    (dec2_s1),
      .mark_i      (csr_sync2_i),
      .pre_det_i   (csr_pre_det_i),
      .sync_win_i  (csr_sync_win_i),
      .sync_tol_i  (csr_sync_tol_i),
      .end_s2_i    (end_s2),
      .overrun_s2_i(overrun_s2),
      .halt_s2_i   (drop_q),
      .dat_s3_o    (dat2_s3),
      .first_s3_o  (first2_s3),
      .last_s3_o   (last2_s3),
      .miss_s3_o   (miss2_s3),
      .trunc_s3_o  (trunc2_s3),
      .found_s3_o  (found2_s3),
      .pre_s3_o    (frm_pre2_o),
      .fs_o        (frm_fs2_o)
  );

  assign frm_miss1_o  = miss1_s3;
  assign frm_miss2_o  = miss2_s3;
  assign frm_trunc1_o = trunc1_s3;
  assign frm_trunc2_o = trunc2_s3;

  reg rd_s2_q;
  reg sor_s2_q;
  reg bank_s2_q;
  reg [3:0] kind_s2_q;
  reg [7:0] bin_s2_q;
  reg noslip_s2_q;
  reg [ALS_Y1_W-1:0] y1_s2_q;
  reg [ALS_Y2_W-1:0] y2_s2_q;
  reg [2:0] vld2_s2_q;
  reg [1:0] dec1_s2_q;
  reg [2:0] dec2_s2_q;
  reg [ALS_Y_W-1:0] y1_prev_s2_q;
  reg [ALS_STAMP_W-1:0] stamp_s2_q;
  reg [1:0] phase_s2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s2_q <= 1'b0;
      sor_s2_q <= 1'b0;
      bank_s2_q <= 1'b0;
      kind_s2_q <= 4'd0;
      bin_s2_q <= 8'd0;
      noslip_s2_q <= 1'b0;
      y1_s2_q <= {ALS_Y1_W{1'b0}};
      y2_s2_q <= {ALS_Y2_W{1'b0}};
      vld2_s2_q <= 3'd0;
      dec1_s2_q <= 2'd0;
      dec2_s2_q <= 3'd0;
      y1_prev_s2_q <= {ALS_Y_W{1'b0}};
      stamp_s2_q <= {ALS_STAMP_W{1'b0}};
      phase_s2_q <= 2'd0;
      frm_dec1_o <= 2'd0;
      frm_dec1_vld_o <= 1'b0;
    end else begin
      rd_s2_q <= rd_s1_q;
      sor_s2_q <= sor_s1_q;
      bank_s2_q <= bank_s1_q;
      kind_s2_q <= kind_s1_q;
      bin_s2_q <= bin_s1_q;
      noslip_s2_q <= noslip_s1_q;
      y1_s2_q <= y1_s1_q;
      y2_s2_q <= y2_s1_q;
      vld2_s2_q <= vld2_s1_q;
      dec1_s2_q <= dec1_s1;
      dec2_s2_q <= dec2_s1;
      y1_prev_s2_q <= y1_prev_s1_q;
      stamp_s2_q <= stamp_s1_q;
      phase_s2_q <= phase_s1_q;
      frm_dec1_o <= dec1_s2_q;
      frm_dec1_vld_o <= rd_s2_q;
    end
  end

  // step fifo admission
  // A cycle overruns when it, a tail step and a closing step would leave fewer than four free records,
  // so the overrunning cycle still fits together with the steps that end its read. The tail step is
  // counted when it is formed.
  reg [FILL_W-1:0] held_q;
  wire [1:0] pop_num;
  wire tail_s5;
  wire [2:0] step_num_s2 = {1'b0, steps_of(kind_s2_q[1:0])} + {1'b0, steps_of(kind_s2_q[3:2])};
  wire accept_s2 = rd_s2_q && !drop_q;
  wire eor_s2 = accept_s2 && (end_s2 || overrun_s2);
  wire [2:0] add_num_s2 = step_num_s2 + {2'b00, eor_s2};
  wire [FILL_W-1:0] held_next = held_q + (accept_s2 ? {{(FILL_W - 3) {1'b0}}, add_num_s2} :
      {FILL_W{1'b0}}) + {{(FILL_W - 1) {1'b0}}, tail_s5} - {{(FILL_W - 2) {1'b0}}, pop_num};
  always @* begin
    end_s2 = rd_s2_q && (!rd_s1_q || sor_s1_q);
    overrun_s2 = accept_s2 && (held_q + {{(FILL_W - 3) {1'b0}}, step_num_s2} > FILL_LIMIT);
  end

  reg rd_s3_q;
  reg rd_s4_q;
  reg rd_s5_q;
  reg rd_s6_q;
  reg [1:0] dec1_s3_q;
  reg [2:0] dec2_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {FILL_W{1'b0}};
      drop_q <= 1'b0;
      frm_overrun_o <= 1'b0;
      rd_s3_q <= 1'b0;
      rd_s4_q <= 1'b0;
      rd_s5_q <= 1'b0;
      rd_s6_q <= 1'b0;
      dec1_s3_q <= 2'd0;
      dec2_s3_q <= 3'd0;
    end else begin
      held_q <= held_next;
      if (!rd_s2_q) begin
        drop_q <= 1'b0;
      end else if (overrun_s2) begin
        drop_q <= 1'b1;
      end
      frm_overrun_o <= overrun_s2;
      rd_s3_q <= rd_s2_q;
      rd_s4_q <= rd_s3_q;
      dec1_s3_q <= dec1_s2_q;
      dec2_s3_q <= dec2_s2_q;
      rd_s5_q <= rd_s4_q;
      rd_s6_q <= rd_s5_q;
    end
  end

  // lock at the track-2 mark, as seen in the cycle that finds it
  reg lock_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_s3_q <= 1'b0;
      frm_lockloss_o <= 1'b0;
    end else begin
      lock_s3_q <= itr_lock_i;
      frm_lockloss_o <= found2_s3 && !lock_s3_q;
    end
  end

  // known data, underruns reported only while lms trains on known bits
  reg end_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s3_q <= 1'b0;
    end else begin
      end_s3_q <= end_s2;
    end
  end

  wire under1;
  wire under2;
  wire [1:0] kb1_s4;
  wire [1:0] kv1_s4;
  wire [2:0] kb2_s4;
  wire [2:0] kv2_s4;

  als_frm_kd #(
      .LANES(2)
  ) u_kd1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .gate_i    (read_gate_i),
      .kd_valid_i(kd1_valid_i),
      .kd_data_i (kd1_data_i),
      .kd_first_i(kd1_first_i),
      .kd_ready_o(kd1_ready_o),
      .dat_s3_i  (dat1_s3),
      .first_s3_i(first1_s3),
      .miss_s3_i (miss1_s3),
      .trunc_s3_i(trunc1_s3),
      .end_s3_i  (end_s3_q),
      .kb_s4_o   (kb1_s4),
      .kv_s4_o   (kv1_s4),
      .under_o   (under1)
  );

  als_frm_kd #(
      .LANES(3)
  ) u_kd2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .gate_i    (read_gate_i),
      .kd_valid_i(kd2_valid_i),
      .kd_data_i (kd2_data_i),
      .kd_first_i(kd2_first_i),
      .kd_ready_o(kd2_ready_o),
      .dat_s3_i  (dat2_s3),
      .first_s3_i(first2_s3),
      .miss_s3_i (miss2_s3),
      .trunc_s3_i(trunc2_s3),
      .end_s3_i  (end_s3_q),
      .kb_s4_o   (kb2_s4),
      .kv_s4_o   (kv2_s4),
      .under_o   (under2)
  );

  assign frm_under1_o = under1 && csr_lms_en_i && csr_lms_kd_i;
  assign frm_under2_o = under2 && csr_lms_en_i && csr_lms_kd_i;

  // step records
  wire [2:0] rec_vld_s5;
  wire [3*ALS_SR_W-1:0] rec_s5;

  als_frm_form u_form (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_s2_i (accept_s2),
      .sor_s2_i    (sor_s2_q),
      .eor_s2_i    (eor_s2),
      .kind_s2_i   (kind_s2_q),
      .bin_s2_i    (bin_s2_q),
      .bank_s2_i   (bank_s2_q),
      .stamp_s2_i  (stamp_s2_q),
      .y1_s2_i     (y1_s2_q),
      .y1_prev_s2_i(y1_prev_s2_q),
      .y2_s2_i     (y2_s2_q),
      .vld2_s2_i   (vld2_s2_q),
      .dat1_s3_i   (dat1_s3),
      .first1_s3_i (first1_s3),
      .last1_s3_i  (last1_s3),
      .dat2_s3_i   (dat2_s3),
      .first2_s3_i (first2_s3),
      .last2_s3_i  (last2_s3),
      .ed1_s3_i    (dec1_s3_q),
      .ed2_s3_i    (dec2_s3_q),
      .kb1_s4_i    (kb1_s4),
      .kv1_s4_i    (kv1_s4),
      .kb2_s4_i    (kb2_s4),
      .kv2_s4_i    (kv2_s4),
      .rec_vld_s5_o(rec_vld_s5),
      .rec_s5_o    (rec_s5),
      .tail_s5_o   (tail_s5)
  );

  // lms errors
  als_frm_lms u_lms (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_lms_en_i  (csr_lms_en_i),
      .csr_lms_kd_i  (csr_lms_kd_i),
      .csr_tgt0_i    (csr_tgt0_i),
      .csr_tgt1_i    (csr_tgt1_i),
      .rd_s2_i       (rd_s2_q),
      .sor_s2_i      (sor_s2_q),
      .phase_s2_i    (phase_s2_q),
      .kind1_s2_i    (kind_s2_q[3:2]),
      .bin1_s2_i     (bin_s2_q[7:4]),
      .noslip_s2_i   (noslip_s2_q),
      .bank_s2_i     (bank_s2_q),
      .y1_s2_i       (y1_s2_q[ALS_Y_W-1:0]),
      .y2_s2_i       (y2_s2_q),
      .vld2_s2_i     (vld2_s2_q),
      .dec1_s2_i     (dec1_s2_q),
      .dec2_s2_i     (dec2_s2_q),
      .dat1_s3_i     (dat1_s3[1]),
      .dat2_s3_i     (dat2_s3),
      .kb1_s4_i      (kb1_s4),
      .kv1_s4_i      (kv1_s4),
      .kb2_s4_i      (kb2_s4),
      .kv2_s4_i      (kv2_s4),
      .frm_lms_vld_o (frm_lms_vld_o),
      .frm_lms_e1_o  (frm_lms_e1_o),
      .frm_lms_e2_o  (frm_lms_e2_o),
      .frm_lms_bank_o(frm_lms_bank_o)
  );

  // step fifo and issue
  wire pad_busy;

  als_frm_step u_step (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_vld_s5_i  (rec_vld_s5),
      .rec_s5_i      (rec_s5),
      .frm_step_vld_o(frm_step_vld_o),
      .frm_step_o    (frm_step_o),
      .pop_num_o     (pop_num),
      .pad_busy_o    (pad_busy)
  );

  // first alignment fifo
  wire [1:0] al1_head_vld;
  wire [2*ALS_SR_HI_W-1:0] al1_push = {
    frm_step_o[ALS_SR_W+ALS_SR_CTL_W+:ALS_SR_HI_W], frm_step_o[ALS_SR_CTL_W+:ALS_SR_HI_W]
  };

  als_frm_fifo #(
      .WIDTH     (ALS_SR_HI_W),
      .IN_LANES  (2),
      .BANKS     (2),
      .BANK_SEL_W(1),
      .BANK_DEPTH(ALS_ALIGN1_DEPTH / 2),
      .BANK_AW   (8)
  ) u_align1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (frm_step_vld_o),
      .push_data_i(al1_push),
      .pop_i      (frm_al1_vld_o),
      .head_vld_o (al1_head_vld),
      .head_data_o(frm_al1_y_o)
  );

  assign frm_al1_vld_o = det_vld_i & al1_head_vld;

  assign frm_busy_o = eq_rd_i || rd_s1_q || rd_s2_q || rd_s3_q || rd_s4_q || rd_s5_q || rd_s6_q ||
      held_q != 0 || pad_busy || frm_step_vld_o != 2'b00;

endmodule
