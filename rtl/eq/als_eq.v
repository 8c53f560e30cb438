module als_eq (
    input wire clk,
    input wire rst_n,

    // reader intake
    input wire        adc_valid_i,
    input wire [13:0] adc_r1_i,
    input wire [13:0] adc_r2_i,
    input wire        read_gate_i,
    input wire        csr_bank_i,

    // the LMS_EN bit is applied in als_frm where the error is formed. Sampling it again here would
    // let one change of the bit act in two different cycles, so the port is left unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire csr_lms_en_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // configuration and coefficient access
    input  wire [ 3:0] csr_lms_mu_i,
    input  wire [15:0] csr_tgt0_i,
    input  wire [15:0] csr_tgt1_i,
    input  wire [ 6:0] csr_coef_addr_i,
    input  wire        csr_coef_wr_i,
    input  wire [ 9:0] csr_coef_wdata_i,
    output wire [ 9:0] eq_coef_rdata_o,

    // intake samples to the timing loop
    output wire [13:0] eq_x1_o,
    output wire [13:0] eq_x2_o,
    output wire        eq_xrd_o,
    output wire        eq_xsor_o,
    output wire        eq_xbank_o,

    // interpolated samples
    input wire [ 3:0] itr_kind_i,
    input wire [ 7:0] itr_bin_i,
    input wire [23:0] itr_r1_i,
    input wire [23:0] itr_r2_i,
    input wire        itr_rd_i,
    input wire        itr_sor_i,
    input wire        itr_bank_i,

    // equalized samples
    output wire [15:0] eq_y1_o,
    output wire [23:0] eq_y2_o,
    output wire [ 3:0] eq_kind_o,
    output wire [ 7:0] eq_bin_o,
    output wire        eq_rd_o,
    output wire        eq_sor_next_o,
    output wire        eq_bank_o,

    // decisions and lms errors
    input wire [1:0] frm_dec1_i,
    input wire       frm_dec1_vld_i,
    input wire       frm_lms_vld_i,
    input wire [8:0] frm_lms_e1_i,
    input wire [8:0] frm_lms_e2_i,
    input wire       frm_lms_bank_i,

    // track-1 timing error
    output wire       te_valid_o,
    output wire [9:0] te_data_o,

    // status events
    output wire [1:0] eq_sat1_o,
    output wire [1:0] eq_sat2_o,
    output wire       eq_gap_o
);

  `include "als_defs.vh"

  localparam integer PAIR_W = ALS_LANES * ALS_ADC_W;
  localparam integer RAW_HIST = ALS_TAPS - 1;
  localparam integer RAW_HIST_W = RAW_HIST * ALS_ADC_W;
  localparam integer RAW_WIN_W = ALS_TAPS * ALS_ADC_W;
  localparam integer ITR_HIST_W = RAW_HIST * ALS_RI_W;
  localparam integer ITR_WIN_W = ALS_TAPS * ALS_RI_W;
  localparam integer RAW_DLY = ALS_ITR_LAT;
  localparam integer FLAG_W = 2 * ALS_LANES + ALS_LANES * ALS_BIN_W + 3;
  localparam integer FIR_COEF_W = ALS_TAPS * ALS_COEF_W;

  // intake
  als_eq_intake u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid_i(adc_valid_i),
      .adc_r1_i   (adc_r1_i),
      .adc_r2_i   (adc_r2_i),
      .read_gate_i(read_gate_i),
      .csr_bank_i (csr_bank_i),
      .eq_x1_o    (eq_x1_o),
      .eq_x2_o    (eq_x2_o),
      .eq_xrd_o   (eq_xrd_o),
      .eq_xsor_o  (eq_xsor_o),
      .eq_xbank_o (eq_xbank_o),
      .eq_sat1_o  (eq_sat1_o),
      .eq_sat2_o  (eq_sat2_o),
      .eq_gap_o   (eq_gap_o)
  );

  // raw samples wait for the interpolator
  reg [RAW_DLY*PAIR_W-1:0] eq_raw1_q;
  reg [RAW_DLY*PAIR_W-1:0] eq_raw2_q;

  always @(posedge clk) begin
    eq_raw1_q <= {eq_raw1_q[(RAW_DLY-1)*PAIR_W-1:0], eq_x1_o};
    eq_raw2_q <= {eq_raw2_q[(RAW_DLY-1)*PAIR_W-1:0], eq_x2_o};
  end

  wire [PAIR_W-1:0] eq_x1_s8 = eq_raw1_q[(RAW_DLY-1)*PAIR_W+:PAIR_W];
  wire [PAIR_W-1:0] eq_x2_s8 = eq_raw2_q[(RAW_DLY-1)*PAIR_W+:PAIR_W];

  // raw history, newest sample in the low bits
  reg [RAW_HIST_W-1:0] eq_xh1_q;
  reg [RAW_HIST_W-1:0] eq_xh2_q;
  wire [RAW_HIST_W-1:0] eq_xh1_s8 = itr_sor_i ? {RAW_HIST_W{1'b0}} : eq_xh1_q;
  wire [RAW_HIST_W-1:0] eq_xh2_s8 = itr_sor_i ? {RAW_HIST_W{1'b0}} : eq_xh2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_xh1_q <= {RAW_HIST_W{1'b0}};
      eq_xh2_q <= {RAW_HIST_W{1'b0}};
    end else begin
      eq_xh1_q <= {
        eq_xh1_s8[RAW_HIST_W-PAIR_W-1:0], eq_x1_s8[ALS_ADC_W-1:0], eq_x1_s8[PAIR_W-1:ALS_ADC_W]
      };
      eq_xh2_q <= {
        eq_xh2_s8[RAW_HIST_W-PAIR_W-1:0], eq_x2_s8[ALS_ADC_W-1:0], eq_x2_s8[PAIR_W-1:ALS_ADC_W]
      };
    end
  end

  // raw windows, tap i in bits i*7
  wire [RAW_WIN_W-1:0] eq_w1_l0_s8 = {eq_xh1_s8, eq_x1_s8[ALS_ADC_W-1:0]};
  wire [RAW_WIN_W-1:0] eq_w2_l0_s8 = {eq_xh2_s8, eq_x2_s8[ALS_ADC_W-1:0]};
  wire [RAW_WIN_W-1:0] eq_w1_l1_s8 = {
    eq_xh1_s8[RAW_HIST_W-ALS_ADC_W-1:0], eq_x1_s8[ALS_ADC_W-1:0], eq_x1_s8[PAIR_W-1:ALS_ADC_W]
  };
  wire [RAW_WIN_W-1:0] eq_w2_l1_s8 = {
    eq_xh2_s8[RAW_HIST_W-ALS_ADC_W-1:0], eq_x2_s8[ALS_ADC_W-1:0], eq_x2_s8[PAIR_W-1:ALS_ADC_W]
  };

  // track-2 samples of the cycle
  function [1:0] kind_count;
    input [1:0] kind;
    begin
      case (kind)
        2'd0: kind_count = 2'd1;
        2'd1: kind_count = 2'd2;
        default: kind_count = 2'd0;
      endcase
    end
  endfunction

  wire [1:0] eq_count0_s8 = kind_count(itr_kind_i[1:0]);
  wire [1:0] eq_count1_s8 = kind_count(itr_kind_i[3:2]);
  wire [2:0] eq_count_s8 = {1'b0, eq_count0_s8} + {1'b0, eq_count1_s8};

  // interpolated history, newest sample in the low bits
  reg [ITR_HIST_W-1:0] eq_rh1_q;
  reg [ITR_HIST_W-1:0] eq_rh2_q;
  wire [ITR_HIST_W-1:0] eq_rh1_s8 = itr_sor_i ? {ITR_HIST_W{1'b0}} : eq_rh1_q;
  wire [ITR_HIST_W-1:0] eq_rh2_s8 = itr_sor_i ? {ITR_HIST_W{1'b0}} : eq_rh2_q;

  // interpolated windows, lane m ends at sample m of the cycle
  wire [ITR_WIN_W-1:0] eq_v1_l0_s8 = {eq_rh1_s8, itr_r1_i[7:0]};
  wire [ITR_WIN_W-1:0] eq_v2_l0_s8 = {eq_rh2_s8, itr_r2_i[7:0]};
  wire [ITR_WIN_W-1:0] eq_v1_l1_s8 = {eq_rh1_s8[ITR_HIST_W-9:0], itr_r1_i[7:0], itr_r1_i[15:8]};
  wire [ITR_WIN_W-1:0] eq_v2_l1_s8 = {eq_rh2_s8[ITR_HIST_W-9:0], itr_r2_i[7:0], itr_r2_i[15:8]};
  wire [ITR_WIN_W-1:0] eq_v1_l2_s8 = {
    eq_rh1_s8[ITR_HIST_W-17:0], itr_r1_i[7:0], itr_r1_i[15:8], itr_r1_i[23:16]
  };
  wire [ITR_WIN_W-1:0] eq_v2_l2_s8 = {
    eq_rh2_s8[ITR_HIST_W-17:0], itr_r2_i[7:0], itr_r2_i[15:8], itr_r2_i[23:16]
  };

  // window of the last sample, which is the partner of lane 1
  reg [ITR_WIN_W-1:0] eq_v1_last_s8;
  reg [ITR_WIN_W-1:0] eq_v2_last_s8;

  always @(*) begin
    case (eq_count_s8)
      3'd1: begin
        eq_v1_last_s8 = eq_v1_l0_s8;
        eq_v2_last_s8 = eq_v2_l0_s8;
      end
      3'd2: begin
        eq_v1_last_s8 = eq_v1_l1_s8;
        eq_v2_last_s8 = eq_v2_l1_s8;
      end
      3'd3: begin
        eq_v1_last_s8 = eq_v1_l2_s8;
        eq_v2_last_s8 = eq_v2_l2_s8;
      end
      default: begin
        eq_v1_last_s8 = {{ALS_RI_W{1'b0}}, eq_rh1_s8};
        eq_v2_last_s8 = {{ALS_RI_W{1'b0}}, eq_rh2_s8};
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_rh1_q <= {ITR_HIST_W{1'b0}};
      eq_rh2_q <= {ITR_HIST_W{1'b0}};
    end else begin
      eq_rh1_q <= eq_v1_last_s8[ITR_HIST_W-1:0];
      eq_rh2_q <= eq_v2_last_s8[ITR_HIST_W-1:0];
    end
  end

  // lms groups of four cycles from the start of the read
  reg        eq_warm_q;
  reg  [3:0] eq_phase_q;
  wire [3:0] eq_phase_s8 = itr_sor_i ? 4'd0 : eq_phase_q;
  wire       eq_warm_s8 = !itr_sor_i && eq_warm_q;

  // windows are kept only from the fifth group of a read on. No data bit, and so no lms step, can
  // fall earlier, and this keeps the four slots free of collisions when reads follow closely.
  wire       eq_cap_s8 = itr_rd_i && eq_warm_s8 && (eq_phase_s8[1:0] == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_phase_q <= 4'd0;
      eq_warm_q  <= 1'b0;
    end else begin
      eq_phase_q <= eq_phase_s8 + 4'd1;
      eq_warm_q  <= eq_warm_s8 || (eq_phase_s8 == 4'd15);
    end
  end

  // coefficients
  wire [ALS_COEF_NUM*ALS_COEF_W-1:0] eq_coef_s8;
  wire                               eq_upd_vld;
  wire                               eq_upd_bank;
  wire [                      863:0] eq_upd_delta;

  als_eq_coef u_coef (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_coef_addr_i (csr_coef_addr_i),
      .csr_coef_wr_i   (csr_coef_wr_i),
      .csr_coef_wdata_i(csr_coef_wdata_i),
      .eq_coef_rdata_o (eq_coef_rdata_o),
      .fir_bank_i      (itr_bank_i),
      .fir_coef_o      (eq_coef_s8),
      .upd_vld_i       (eq_upd_vld),
      .upd_bank_i      (eq_upd_bank),
      .upd_delta_i     (eq_upd_delta)
  );

  als_eq_lms u_lms (
      .clk           (clk),
      .rst_n         (rst_n),
      .cap_s8_i      (eq_cap_s8),
      .cap_slot_s8_i (eq_phase_s8[3:2]),
      .win_x1_s8_i   (eq_w1_l0_s8),
      .win_x2_s8_i   (eq_w2_l0_s8),
      .win_r1_s8_i   (eq_v1_last_s8),
      .win_r2_s8_i   (eq_v2_last_s8),
      .frm_lms_vld_i (frm_lms_vld_i),
      .frm_lms_e1_i  (frm_lms_e1_i),
      .frm_lms_e2_i  (frm_lms_e2_i),
      .frm_lms_bank_i(frm_lms_bank_i),
      .csr_lms_mu_i  (csr_lms_mu_i),
      .upd_vld_o     (eq_upd_vld),
      .upd_bank_o    (eq_upd_bank),
      .upd_delta_o   (eq_upd_delta)
  );

  // slot information, matched to the filters
  reg [ALS_FIR_LAT*FLAG_W-1:0] eq_flag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_flag_q <= {(ALS_FIR_LAT * FLAG_W) {1'b0}};
    end else begin
      eq_flag_q <= {
        eq_flag_q[(ALS_FIR_LAT-1)*FLAG_W-1:0],
        itr_bank_i,
        itr_sor_i,
        itr_rd_i,
        itr_bin_i,
        itr_kind_i
      };
    end
  end

  wire [FLAG_W-1:0] eq_flag_s12 = eq_flag_q[(ALS_FIR_LAT-1)*FLAG_W+:FLAG_W];
  wire [3:0] eq_kind_s11 = eq_flag_q[(ALS_FIR_LAT-2)*FLAG_W+:4];
  wire [1:0] eq_count0_s11 = kind_count(eq_kind_s11[1:0]);
  wire [1:0] eq_count1_s11 = kind_count(eq_kind_s11[3:2]);
  wire [2:0] eq_count_s11 = {1'b0, eq_count0_s11} + {1'b0, eq_count1_s11};

  assign eq_kind_o = eq_flag_s12[3:0];
  assign eq_bin_o = eq_flag_s12[11:4];
  assign eq_rd_o = eq_flag_s12[12];
  assign eq_sor_next_o = eq_flag_q[(ALS_FIR_LAT-2)*FLAG_W+13];
  assign eq_bank_o = eq_flag_s12[14];

  // y1 from the raw streams
  wire [FIR_COEF_W-1:0] eq_c11_s8 = eq_coef_s8[ALS_FIR_F11*FIR_COEF_W+:FIR_COEF_W];
  wire [FIR_COEF_W-1:0] eq_c21_s8 = eq_coef_s8[ALS_FIR_F21*FIR_COEF_W+:FIR_COEF_W];
  wire [FIR_COEF_W-1:0] eq_c12_s8 = eq_coef_s8[ALS_FIR_F12*FIR_COEF_W+:FIR_COEF_W];
  wire [FIR_COEF_W-1:0] eq_c22_s8 = eq_coef_s8[ALS_FIR_F22*FIR_COEF_W+:FIR_COEF_W];

  als_eq_fir #(
      .SAMPLE_W(ALS_ADC_W),
      .SHIFT   (7)
  ) u_fir_y1_l0 (
      .clk      (clk),
      .coef_a_i (eq_c11_s8),
      .coef_b_i (eq_c21_s8),
      .win_a_i  (eq_w1_l0_s8),
      .win_b_i  (eq_w2_l0_s8),
      .keep_s3_i(1'b1),
      .y_o      (eq_y1_o[7:0])
  );

  als_eq_fir #(
      .SAMPLE_W(ALS_ADC_W),
      .SHIFT   (7)
  ) u_fir_y1_l1 (
      .clk      (clk),
      .coef_a_i (eq_c11_s8),
      .coef_b_i (eq_c21_s8),
      .win_a_i  (eq_w1_l1_s8),
      .win_b_i  (eq_w2_l1_s8),
      .keep_s3_i(1'b1),
      .y_o      (eq_y1_o[15:8])
  );

  // y2 from the interpolated streams, unused lanes zero
  als_eq_fir #(
      .SAMPLE_W(ALS_RI_W),
      .SHIFT   (8)
  ) u_fir_y2_l0 (
      .clk      (clk),
      .coef_a_i (eq_c12_s8),
      .coef_b_i (eq_c22_s8),
      .win_a_i  (eq_v1_l0_s8),
      .win_b_i  (eq_v2_l0_s8),
      .keep_s3_i(eq_count_s11 > 3'd0),
      .y_o      (eq_y2_o[7:0])
  );

  als_eq_fir #(
      .SAMPLE_W(ALS_RI_W),
      .SHIFT   (8)
  ) u_fir_y2_l1 (
      .clk      (clk),
      .coef_a_i (eq_c12_s8),
      .coef_b_i (eq_c22_s8),
      .win_a_i  (eq_v1_l1_s8),
      .win_b_i  (eq_v2_l1_s8),
      .keep_s3_i(eq_count_s11 > 3'd1),
      .y_o      (eq_y2_o[15:8])
  );

  als_eq_fir #(
      .SAMPLE_W(ALS_RI_W),
      .SHIFT   (8)
  ) u_fir_y2_l2 (
      .clk      (clk),
      .coef_a_i (eq_c12_s8),
      .coef_b_i (eq_c22_s8),
      .win_a_i  (eq_v1_l2_s8),
      .win_b_i  (eq_v2_l2_s8),
      .keep_s3_i(eq_count_s11 > 3'd2),
      .y_o      (eq_y2_o[23:16])
  );

  // track-1 timing error
  als_eq_te u_te (
      .clk           (clk),
      .rst_n         (rst_n),
      .y1_s12_i      (eq_y1_o),
      .rd_s12_i      (eq_rd_o),
      .sor_s12_i     (eq_flag_s12[13]),
      .bank_s12_i    (eq_bank_o),
      .csr_tgt0_i    (csr_tgt0_i),
      .csr_tgt1_i    (csr_tgt1_i),
      .frm_dec1_i    (frm_dec1_i),
      .frm_dec1_vld_i(frm_dec1_vld_i),
      .te_valid_o    (te_valid_o),
      .te_data_o     (te_data_o)
  );

endmodule
