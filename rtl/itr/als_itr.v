module als_itr (
    input wire clk,
    input wire rst_n,

    input wire [13:0] eq_x1_i,
    input wire [13:0] eq_x2_i,
    input wire        eq_xrd_i,
    input wire        eq_xsor_i,
    input wire        eq_xbank_i,

    input wire [ 3:0] csr_acq_kp_i,
    input wire [ 3:0] csr_acq_ki_i,
    input wire [ 3:0] csr_trk_kp_i,
    input wire [ 3:0] csr_trk_ki_i,
    input wire [ 4:0] csr_trk_ki2_i,
    input wire [ 9:0] csr_gear_len_i,
    input wire        csr_fhold_i,
    input wire [ 9:0] csr_acq_len_i,
    input wire [23:0] csr_preeq_i,
    input wire [ 7:0] csr_lock_thr_i,
    input wire [ 3:0] csr_lock_down_i,
    input wire [ 5:0] csr_lock_on_i,
    input wire [ 5:0] csr_lock_off_i,
    input wire        csr_tone_en_i,
    input wire        csr_tone_xacq_i,
    input wire [ 5:0] csr_tone_thr_i,
    input wire [ 4:0] csr_tone_len_i,
    input wire [ 3:0] csr_tone_cross_i,
    input wire        csr_burst_en_i,
    input wire [ 9:0] csr_burst_thr_i,
    input wire [ 7:0] csr_burst_len_i,
    input wire [ 7:0] csr_burst_max_i,

    input wire        frm_ted_vld_i,
    input wire [10:0] frm_ted_i,
    input wire        frm_pre2_i,

    output wire [ 3:0] itr_kind_o,
    output wire [ 7:0] itr_bin_o,
    output wire [23:0] itr_r1_o,
    output wire [23:0] itr_r2_o,
    output wire        itr_rd_o,
    output wire        itr_sor_o,
    output wire        itr_bank_o,
    output wire        itr_lock_o,
    output wire        itr_burst_o
);

  `include "als_defs.vh"

  localparam integer FLAG_DLY = ALS_ITR_LAT;
  localparam integer BIN_INT_W = ALS_TAU_W - ALS_TAU_FRAC + ALS_BIN_W;
  localparam integer BIN_CALC_W = BIN_INT_W + 2;
  localparam signed [BIN_CALC_W-1:0] BIN_TOP = (1 <<< ALS_BIN_W) - 1;
  localparam signed [BIN_CALC_W-1:0] LANE0_BASE = 0;
  localparam signed [BIN_CALC_W-1:0] LANE1_BASE = 1 <<< ALS_BIN_W;
  localparam integer SLOT_DLY = 4;
  localparam integer LOCK_DLY = 5;

  localparam integer POS_W = ALS_TAU_W - ALS_TAU_FRAC + ALS_MU_W;

  integer i;
  integer j;
  genvar lane;

  // read flags travel with the samples
  reg [FLAG_DLY-1:0] rd_pipe;
  reg [FLAG_DLY-1:0] sor_pipe;
  reg [FLAG_DLY-1:0] bank_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pipe   <= {FLAG_DLY{1'b0}};
      sor_pipe  <= {FLAG_DLY{1'b0}};
      bank_pipe <= {FLAG_DLY{1'b0}};
    end else begin
      rd_pipe   <= {rd_pipe[FLAG_DLY-2:0], eq_xrd_i};
      sor_pipe  <= {sor_pipe[FLAG_DLY-2:0], eq_xsor_i && eq_xrd_i};
      bank_pipe <= {bank_pipe[FLAG_DLY-2:0], eq_xbank_i};
    end
  end

  assign itr_rd_o   = rd_pipe[FLAG_DLY-1];
  assign itr_sor_o  = sor_pipe[FLAG_DLY-1];
  assign itr_bank_o = bank_pipe[FLAG_DLY-1];

  // loop filter and phase accumulator
  wire [ALS_TED_W-1:0] ted_acq_s10;
  wire                 tone_hold_s10;
  wire                 burst_hold_s10;
  wire                 trk_s10;
  wire                 hold_s10 = tone_hold_s10 || burst_hold_s10;
  wire                 kick_s13;
  wire [          5:0] kick_est_s13;
  wire [ALS_TAU_W-1:0] w_s2;
  wire                 lock_s3;

  als_itr_loop u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .eq_xrd_i          (eq_xrd_i),
      .eq_xsor_i         (eq_xsor_i),
      .csr_acq_kp_i      (csr_acq_kp_i),
      .csr_acq_ki_i      (csr_acq_ki_i),
      .csr_trk_kp_i      (csr_trk_kp_i),
      .csr_trk_ki_i      (csr_trk_ki_i),
      .csr_trk_ki2_i     (csr_trk_ki2_i),
      .csr_gear_len_i    (csr_gear_len_i),
      .csr_fhold_i       (csr_fhold_i),
      .csr_acq_len_i     (csr_acq_len_i),
      .csr_lock_thr_i    (csr_lock_thr_i),
      .csr_lock_down_i   (csr_lock_down_i),
      .csr_lock_on_i     (csr_lock_on_i),
      .csr_lock_off_i    (csr_lock_off_i),
      .frm_ted_vld_i     (frm_ted_vld_i),
      .frm_ted_i         (frm_ted_i),
      .frm_pre2_i        (frm_pre2_i),
      .ted_acq_s10_i     (ted_acq_s10),
      .itr_hold_s10_i    (hold_s10),
      .itr_burst_s10_i   (burst_hold_s10),
      .itr_kick_s13_i    (kick_s13),
      .itr_kick_est_s13_i(kick_est_s13),
      .itr_w_s2_o        (w_s2),
      .itr_lock_s3_o     (lock_s3),
      .itr_trk_s10_o     (trk_s10)
  );

  // burst hold, on tracking cycles only
  als_itr_burst u_burst (
      .clk                  (clk),
      .rst_n                (rst_n),
      .eq_xrd_i             (eq_xrd_i),
      .eq_xsor_i            (eq_xsor_i),
      .csr_burst_en_i       (csr_burst_en_i),
      .csr_burst_thr_i      (csr_burst_thr_i),
      .csr_burst_len_i      (csr_burst_len_i),
      .csr_burst_max_i      (csr_burst_max_i),
      .itr_trk_s10_i        (trk_s10),
      .frm_ted_i            (frm_ted_i),
      .itr_burst_hold_s10_o (burst_hold_s10),
      .itr_burst_start_s11_o(itr_burst_o)
  );

  wire [            3:0] kind_s4;
  wire [            2:0] count_s4;
  wire [            3:0] pick_s4;
  wire [3*ALS_TAU_W-1:0] pos_s4;

  als_itr_nco u_nco (
      .clk           (clk),
      .rst_n         (rst_n),
      .eq_xrd_i      (eq_xrd_i),
      .eq_xsor_i     (eq_xsor_i),
      .itr_w_s2_i    (w_s2),
      .itr_kind_s4_o (kind_s4),
      .itr_count_s4_o(count_s4),
      .itr_pick_s4_o (pick_s4),
      .itr_pos_s4_o  (pos_s4)
  );

  // phase bins from the position of each normal sample
  wire rd_s4 = rd_pipe[1];
  reg [ALS_BIN_W-1:0] bin_s4[0:ALS_LANES-1];
  reg [ALS_TAU_W-1:0] pick_pos;
  reg signed [BIN_CALC_W-1:0] bin_raw;

  always @(*) begin
    for (i = 0; i < ALS_LANES; i = i + 1) begin
      case (pick_s4[2*i+:2])
        2'd0: pick_pos = pos_s4[0+:ALS_TAU_W];
        2'd1: pick_pos = pos_s4[ALS_TAU_W+:ALS_TAU_W];
        default: pick_pos = pos_s4[2*ALS_TAU_W+:ALS_TAU_W];
      endcase
      bin_raw = (i == 0 ? LANE0_BASE : LANE1_BASE) -
          $signed({{2{pick_pos[ALS_TAU_W-1]}}, pick_pos[ALS_TAU_W-1:ALS_TAU_FRAC-ALS_BIN_W]}) -
          {{(BIN_CALC_W - 1) {1'b0}}, |pick_pos[ALS_TAU_FRAC-ALS_BIN_W-1:0]};
      if (!rd_s4 || kind_s4[2*i+:2] == ALS_ST_SLIP1[1:0] || bin_raw < 0) begin
        bin_s4[i] = {ALS_BIN_W{1'b0}};
      end else if (bin_raw > BIN_TOP) begin
        bin_s4[i] = BIN_TOP[ALS_BIN_W-1:0];
      end else begin
        bin_s4[i] = bin_raw[ALS_BIN_W-1:0];
      end
    end
  end

  wire [ALS_T2_LANES-1:0] lane_s4 = count_s4 == 3'd0 ? 3'b000 :
                                    count_s4 == 3'd1 ? 3'b001 :
                                    count_s4 == 3'd2 ? 3'b011 : 3'b111;
  wire [1:0] lanes_used_s4 = count_s4 > 3'd3 ? 2'd3 : count_s4[1:0];

  // slot information, aligned to the interpolated samples
  reg [3:0] kind_pipe[0:SLOT_DLY-1];
  reg [7:0] bin_pipe[0:SLOT_DLY-1];
  reg [1:0] count_pipe[0:SLOT_DLY-1];
  reg [LOCK_DLY-1:0] lock_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < SLOT_DLY; j = j + 1) begin
        kind_pipe[j]  <= 4'd0;
        bin_pipe[j]   <= 8'd0;
        count_pipe[j] <= 2'd0;
      end
      lock_pipe <= {LOCK_DLY{1'b0}};
    end else begin
      kind_pipe[0]  <= kind_s4;
      bin_pipe[0]   <= {bin_s4[1], bin_s4[0]};
      count_pipe[0] <= lanes_used_s4;
      for (j = 1; j < SLOT_DLY; j = j + 1) begin
        kind_pipe[j]  <= kind_pipe[j-1];
        bin_pipe[j]   <= bin_pipe[j-1];
        count_pipe[j] <= count_pipe[j-1];
      end
      lock_pipe <= {lock_pipe[LOCK_DLY-2:0], lock_s3};
    end
  end

  assign itr_kind_o = kind_pipe[SLOT_DLY-1];
  assign itr_bin_o  = bin_pipe[SLOT_DLY-1];
  assign itr_lock_o = lock_pipe[LOCK_DLY-1];

  // base sample and fraction of each lane
  wire [3*POS_W-1:0] base_s4;

  generate
    for (lane = 0; lane < ALS_T2_LANES; lane = lane + 1) begin : g_base
      assign base_s4[lane*POS_W+:POS_W] = pos_s4[lane*ALS_TAU_W+ALS_TAU_FRAC-ALS_MU_W+:POS_W];
    end
  endgenerate

  // interpolators
  als_itr_farrow u_farrow1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .eq_x_i       (eq_x1_i),
      .itr_pos_s4_i (base_s4),
      .itr_lane_s4_i(lane_s4),
      .itr_r_s8_o   (itr_r1_o)
  );

  als_itr_farrow u_farrow2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .eq_x_i       (eq_x2_i),
      .itr_pos_s4_i (base_s4),
      .itr_lane_s4_i(lane_s4),
      .itr_r_s8_o   (itr_r2_o)
  );

  // acquisition timing error
  als_itr_ted u_ted (
      .clk              (clk),
      .rst_n            (rst_n),
      .itr_r1_s8_i      (itr_r1_o),
      .itr_r2_s8_i      (itr_r2_o),
      .itr_count_s8_i   (count_pipe[SLOT_DLY-1]),
      .itr_sor_s8_i     (itr_sor_o),
      .csr_preeq_i      (csr_preeq_i),
      .csr_tone_xacq_i  (csr_tone_xacq_i),
      .csr_tone_cross_i (csr_tone_cross_i),
      .itr_ted_acq_s10_o(ted_acq_s10)
  );

  // preamble tone estimate, hold and kick
  als_itr_tone u_tone (
      .clk               (clk),
      .rst_n             (rst_n),
      .eq_xrd_i          (eq_xrd_i),
      .eq_xsor_i         (eq_xsor_i),
      .itr_r1_s8_i       (itr_r1_o),
      .itr_r2_s8_i       (itr_r2_o),
      .itr_count_s8_i    (count_pipe[SLOT_DLY-1]),
      .itr_rd_s8_i       (itr_rd_o),
      .itr_sor_s8_i      (itr_sor_o),
      .frm_pre2_i        (frm_pre2_i),
      .csr_tone_en_i     (csr_tone_en_i),
      .csr_tone_thr_i    (csr_tone_thr_i),
      .csr_tone_len_i    (csr_tone_len_i),
      .csr_tone_cross_i  (csr_tone_cross_i),
      .csr_acq_len_i     (csr_acq_len_i),
      .itr_hold_s10_o    (tone_hold_s10),
      .itr_kick_s13_o    (kick_s13),
      .itr_kick_est_s13_o(kick_est_s13)
  );

endmodule
