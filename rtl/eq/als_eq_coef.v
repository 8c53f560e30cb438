module als_eq_coef (
    input wire clk,
    input wire rst_n,

    input  wire [6:0] csr_coef_addr_i,
    input  wire       csr_coef_wr_i,
    input  wire [9:0] csr_coef_wdata_i,
    output reg  [9:0] eq_coef_rdata_o,

    input  wire         fir_bank_i,
    output wire [479:0] fir_coef_o,

    input wire         upd_vld_i,
    input wire         upd_bank_i,
    input wire [863:0] upd_delta_i
);

  `include "als_defs.vh"

  localparam integer STEP_W = ALS_LMS_E_W + ALS_RI_W + 1;
  localparam integer ENTRIES = 2 * ALS_COEF_NUM;
  localparam [ALS_COEF_ACC_W-1:0] ACC_MAX = {1'b0, {(ALS_COEF_ACC_W - 1) {1'b1}}};
  localparam [ALS_COEF_ACC_W-1:0] ACC_MIN = {1'b1, {(ALS_COEF_ACC_W - 1) {1'b0}}};

  wire [ALS_COEF_W-1:0] coef_w[0:ENTRIES-1];

  genvar n;
  generate
    for (n = 0; n < ENTRIES; n = n + 1) begin : g_acc
      localparam integer BANK = n / ALS_COEF_NUM;
      localparam integer INDEX = n % ALS_COEF_NUM;
      localparam integer FILTER = INDEX / ALS_TAPS;
      localparam integer TAP = INDEX % ALS_TAPS;
      localparam integer ADDR_INT = BANK * 64 + INDEX;
      localparam [6:0] ADDR = ADDR_INT[6:0];
      localparam [0:0] BANK_BIT = BANK[0];
      // taps 5 and 6 of F11 and F22 fix the equalizer delay
      localparam FROZEN = ((FILTER == ALS_FIR_F11) || (FILTER == ALS_FIR_F22)) &&
          ((TAP == ALS_MAIN_TAP) || (TAP == ALS_MAIN_TAP + 1));

      reg [ALS_COEF_ACC_W-1:0] acc_q;

      // lms step rounded half up, with saturation
      wire [STEP_W-1:0] step = upd_delta_i[INDEX*STEP_W+:STEP_W];
      wire [ALS_COEF_ACC_W:0] half_inv = ~{{(ALS_COEF_ACC_W + 2 - STEP_W) {step[STEP_W-1]}}, step[STEP_W-1:1]};
      wire [ALS_COEF_ACC_W:0] diff = {acc_q[ALS_COEF_ACC_W-1], acc_q} + half_inv +
          {{ALS_COEF_ACC_W{1'b0}}, !step[0]};
      wire [ALS_COEF_ACC_W-1:0] stepped = (diff[ALS_COEF_ACC_W] == diff[ALS_COEF_ACC_W-1]) ?
          diff[ALS_COEF_ACC_W-1:0] : (diff[ALS_COEF_ACC_W] ? ACC_MIN : ACC_MAX);

      wire apb_hit = csr_coef_wr_i && (csr_coef_addr_i == ADDR);
      wire lms_hit = upd_vld_i && (upd_bank_i == BANK_BIT) && !FROZEN;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_q <= {ALS_COEF_ACC_W{1'b0}};
        end else if (apb_hit) begin
          acc_q <= {csr_coef_wdata_i, {ALS_COEF_FRAC{1'b0}}};
        end else if (lms_hit) begin
          acc_q <= stepped;
        end
      end

      assign coef_w[n] = acc_q[ALS_COEF_ACC_W-1-:ALS_COEF_W];
    end

    // coefficients of the bank in use
    for (n = 0; n < ALS_COEF_NUM; n = n + 1) begin : g_fir
      assign fir_coef_o[n*ALS_COEF_W+:ALS_COEF_W] = fir_bank_i ? coef_w[ALS_COEF_NUM+n] : coef_w[n];
    end
  endgenerate

  // apb read
  wire [5:0] rd_index = csr_coef_addr_i[5:0];
  wire [6:0] rd_entry = csr_coef_addr_i[6] ? ({1'b0, rd_index} + ALS_COEF_NUM[6:0]) : {1'b0, rd_index};

  always @(*) begin
    if (rd_index < ALS_COEF_NUM[5:0]) begin
      eq_coef_rdata_o = coef_w[rd_entry];
    end else begin
      eq_coef_rdata_o = {ALS_COEF_W{1'b0}};
    end
  end

endmodule
