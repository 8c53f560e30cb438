module als_eq_lms (
    input wire clk,
    input wire rst_n,

    input wire        cap_s8_i,
    input wire [ 1:0] cap_slot_s8_i,
    input wire [83:0] win_x1_s8_i,
    input wire [83:0] win_x2_s8_i,
    input wire [95:0] win_r1_s8_i,
    input wire [95:0] win_r2_s8_i,

    input wire       frm_lms_vld_i,
    input wire [8:0] frm_lms_e1_i,
    input wire [8:0] frm_lms_e2_i,
    input wire       frm_lms_bank_i,
    input wire [3:0] csr_lms_mu_i,

    output reg         upd_vld_o,
    output reg         upd_bank_o,
    output reg [863:0] upd_delta_o
);

  `include "als_defs.vh"

  localparam integer DELTA_W = ALS_LMS_E_W + ALS_RI_W;
  localparam integer RAW_WIN_W = ALS_TAPS * ALS_ADC_W;
  localparam integer ITR_WIN_W = ALS_TAPS * ALS_RI_W;
  localparam integer WIN_W = 2 * RAW_WIN_W + 2 * ITR_WIN_W;
  localparam integer SLOTS = 4;
  localparam integer TAG_DLY = ALS_FRM_LMS_LAT + ALS_FIR_LAT;
  localparam integer STEP_W = DELTA_W + 1;
  localparam integer FILTER_STEP_W = ALS_TAPS * STEP_W;

  // slot of each intake cycle, up to the error
  reg [  TAG_DLY-1:0] cap_line_q;
  reg [2*TAG_DLY-1:0] slot_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_line_q  <= {TAG_DLY{1'b0}};
      slot_line_q <= {(2 * TAG_DLY) {1'b0}};
    end else begin
      cap_line_q  <= {cap_line_q[TAG_DLY-2:0], cap_s8_i};
      slot_line_q <= {slot_line_q[2*TAG_DLY-3:0], cap_slot_s8_i};
    end
  end

  wire cap_s18 = cap_line_q[TAG_DLY-1];
  wire [1:0] slot_s18 = slot_line_q[2*TAG_DLY-1-:2];
  wire take_s18 = frm_lms_vld_i && cap_s18;

  // one filter is stepped per cycle, F11 first. Errors are at least ALS_LMS_PERIOD cycles apart,
  // so the held error stays put until the last filter is done.
  reg [ALS_FIR_NUM-1:0] turn_q;
  reg bank_q;
  reg [1:0] slot_q;
  reg [ALS_LMS_E_W-1:0] e1_q;
  reg [ALS_LMS_E_W-1:0] e2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= {ALS_FIR_NUM{1'b0}};
      bank_q <= 1'b0;
      slot_q <= 2'd0;
    end else begin
      turn_q <= {turn_q[ALS_FIR_NUM-2:0], take_s18};
      if (take_s18) begin
        bank_q <= frm_lms_bank_i;
        slot_q <= slot_s18;
      end
    end
  end

  always @(posedge clk) begin
    if (take_s18) begin
      e1_q <= frm_lms_e1_i;
      e2_q <= frm_lms_e2_i;
    end
  end

  // window capture, one slot per lms group in flight
  wire [WIN_W-1:0] win_s8 = {win_r2_s8_i, win_r1_s8_i, win_x2_s8_i, win_x1_s8_i};
  wire [SLOTS*WIN_W-1:0] slot_win;

  genvar n;
  generate
    for (n = 0; n < SLOTS; n = n + 1) begin : g_slot
      reg [WIN_W-1:0] win_q;

      always @(posedge clk) begin
        if (cap_s8_i && (cap_slot_s8_i == n)) begin
          win_q <= win_s8;
        end
      end

      assign slot_win[n*WIN_W+:WIN_W] = win_q;
    end
  endgenerate

  wire [WIN_W-1:0] win = slot_win[slot_q*WIN_W+:WIN_W];
  wire [RAW_WIN_W-1:0] x1 = win[0+:RAW_WIN_W];
  wire [RAW_WIN_W-1:0] x2 = win[RAW_WIN_W+:RAW_WIN_W];
  wire [ITR_WIN_W-1:0] r1 = win[2*RAW_WIN_W+:ITR_WIN_W];
  wire [ITR_WIN_W-1:0] r2 = win[2*RAW_WIN_W+ITR_WIN_W+:ITR_WIN_W];

  // operands of this cycle's filter
  wire use_e2 = turn_q[ALS_FIR_F12] || turn_q[ALS_FIR_F22];
  wire [ALS_LMS_E_W-1:0] e_raw = use_e2 ? e2_q : e1_q;
  wire signed [DELTA_W-1:0] e = {{ALS_RI_W{e_raw[ALS_LMS_E_W-1]}}, e_raw};
  wire [FILTER_STEP_W-1:0] step;

  generate
    for (n = 0; n < ALS_TAPS; n = n + 1) begin : g_tap
      wire [ALS_ADC_W-1:0] raw1 = x1[n*ALS_ADC_W+:ALS_ADC_W];
      wire [ALS_ADC_W-1:0] raw2 = x2[n*ALS_ADC_W+:ALS_ADC_W];
      reg  [ ALS_RI_W-1:0] sample;

      always @(*) begin
        case (1'b1)
          turn_q[ALS_FIR_F21]: sample = {raw2[ALS_ADC_W-1], raw2};
          turn_q[ALS_FIR_F12]: sample = r1[n*ALS_RI_W+:ALS_RI_W];
          turn_q[ALS_FIR_F22]: sample = r2[n*ALS_RI_W+:ALS_RI_W];
          default: sample = {raw1[ALS_ADC_W-1], raw1};
        endcase
      end

      wire signed [DELTA_W-1:0] x = {{ALS_LMS_E_W{sample[ALS_RI_W-1]}}, sample};
      wire signed [DELTA_W-1:0] prod = e * x;

      wire signed [ STEP_W-1:0] twice = {prod, 1'b0};

      // one extra fraction bit is kept, the store rounds with it
      assign step[n*STEP_W+:STEP_W] = twice >>> csr_lms_mu_i;
    end

    // steps shifted by mu, one filter per cycle
    for (n = 0; n < ALS_FIR_NUM; n = n + 1) begin : g_filter
      always @(posedge clk) begin
        if (turn_q[n]) begin
          upd_delta_o[n*FILTER_STEP_W+:FILTER_STEP_W] <= step;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_vld_o  <= 1'b0;
      upd_bank_o <= 1'b0;
    end else begin
      upd_vld_o  <= turn_q[ALS_FIR_NUM-1];
      upd_bank_o <= bank_q;
    end
  end

endmodule
