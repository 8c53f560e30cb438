module als_eq_lms_fv (
    input wire        clk,
    input wire        rst_n_free,
    input wire        adc_valid,
    input wire [13:0] adc_r1,
    input wire [13:0] adc_r2,
    input wire        read_gate,
    input wire        bank,
    input wire        lms_en,
    input wire [ 3:0] lms_mu,
    input wire [15:0] tgt0,
    input wire [15:0] tgt1,
    input wire [ 6:0] coef_addr,
    input wire        coef_wr,
    input wire [ 9:0] coef_wdata,
    input wire [ 3:0] itr_kind,
    input wire [ 7:0] itr_bin,
    input wire [23:0] itr_r1,
    input wire [23:0] itr_r2,
    input wire        itr_rd,
    input wire        itr_sor,
    input wire        itr_bank,
    input wire [ 1:0] dec1,
    input wire        dec1_vld,
    input wire        lms_vld,
    input wire [ 8:0] lms_e1,
    input wire [ 8:0] lms_e2,
    input wire        lms_bank
);

  `include "als_defs.vh"

  localparam integer HIST = 16;
  localparam integer ITR_DLY = 6;
  localparam integer LMS_DLY = 16;
  localparam integer TAG_DLY = ALS_FRM_LMS_LAT + ALS_FIR_LAT;
  localparam integer SLOTS = 4;

  // reset in the first cycle, then at any time
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  wire rst_n = rst_n_free && !init_q;

  wire xrd;
  wire xsor;
  wire xbank;

  als_eq dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_valid_i     (adc_valid),
      .adc_r1_i        (adc_r1),
      .adc_r2_i        (adc_r2),
      .read_gate_i     (read_gate),
      .csr_bank_i      (bank),
      .csr_lms_en_i    (lms_en),
      .csr_lms_mu_i    (lms_mu),
      .csr_tgt0_i      (tgt0),
      .csr_tgt1_i      (tgt1),
      .csr_coef_addr_i (coef_addr),
      .csr_coef_wr_i   (coef_wr),
      .csr_coef_wdata_i(coef_wdata),
      .eq_coef_rdata_o (),
      .eq_x1_o         (),
      .eq_x2_o         (),
      .eq_xrd_o        (xrd),
      .eq_xsor_o       (xsor),
      .eq_xbank_o      (xbank),
      .itr_kind_i      (itr_kind),
      .itr_bin_i       (itr_bin),
      .itr_r1_i        (itr_r1),
      .itr_r2_i        (itr_r2),
      .itr_rd_i        (itr_rd),
      .itr_sor_i       (itr_sor),
      .itr_bank_i      (itr_bank),
      .eq_y1_o         (),
      .eq_y2_o         (),
      .eq_kind_o       (),
      .eq_bin_o        (),
      .eq_rd_o         (),
      .eq_sor_next_o   (),
      .eq_bank_o       (),
      .frm_dec1_i      (dec1),
      .frm_dec1_vld_i  (dec1_vld),
      .frm_lms_vld_i   (lms_vld),
      .frm_lms_e1_i    (lms_e1),
      .frm_lms_e2_i    (lms_e2),
      .frm_lms_bank_i  (lms_bank),
      .te_valid_o      (),
      .te_data_o       (),
      .eq_sat1_o       (),
      .eq_sat2_o       (),
      .eq_gap_o        ()
  );

  // Flags of the interpolator and errors of als_frm as they arrive in als_top, which the checker of
  // als_eq asserts in every top-level test (a_itr_rd, a_itr_sor, a_itr_bank, a_lms_group, a_lms_spacing,
  // a_lms_bank). Samples, errors, kinds and register values stay free.
  reg [HIST-1:0] rd_hist_q;
  reg [HIST-1:0] sor_hist_q;
  reg [HIST-1:0] bank_hist_q;
  reg [2:0] lms_hist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hist_q   <= {HIST{1'b0}};
      sor_hist_q  <= {HIST{1'b0}};
      bank_hist_q <= {HIST{1'b0}};
      lms_hist_q  <= 3'd0;
    end else begin
      rd_hist_q   <= {rd_hist_q[HIST-2:0], xrd};
      sor_hist_q  <= {sor_hist_q[HIST-2:0], xsor};
      bank_hist_q <= {bank_hist_q[HIST-2:0], xbank};
      lms_hist_q  <= {lms_hist_q[1:0], lms_vld};
    end
  end

  wire cap_s18 = dut.u_lms.cap_s18;

  always @* begin
    if (!init_q && rst_n) begin
      assume (itr_rd == rd_hist_q[ITR_DLY-1]);
      assume (itr_sor == sor_hist_q[ITR_DLY-1]);
      assume (!itr_rd || itr_bank == bank_hist_q[ITR_DLY-1]);
      assume (!lms_vld || (cap_s18 && lms_hist_q == 3'd0 && lms_bank == bank_hist_q[LMS_DLY-1]));
    end
  end

  // window slots: the bank the filters used for the captured cycle, and the cycles since the capture
  wire cap_s8 = dut.eq_cap_s8;
  wire [1:0] cap_slot = dut.eq_phase_s8[3:2];
  wire take = dut.u_lms.take_s18;
  wire [1:0] take_slot = dut.u_lms.slot_s18;
  wire [ALS_FIR_NUM-1:0] turn = dut.u_lms.turn_q;
  wire [1:0] use_slot = dut.u_lms.slot_q;

  reg [SLOTS-1:0] slot_bank_q;
  reg [4:0] slot_age_q[0:SLOTS-1];

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_bank_q[s] <= 1'b0;
          slot_age_q[s]  <= 5'h1f;
        end else if (cap_s8 && cap_slot == s) begin
          slot_bank_q[s] <= itr_bank;
          slot_age_q[s]  <= 5'd1;
        end else if (slot_age_q[s] != 5'h1f) begin
          slot_age_q[s] <= slot_age_q[s] + 5'd1;
        end
      end
    end
  endgenerate

  reg last_bank_q;
  always @(posedge clk) begin
    if (turn[ALS_FIR_NUM-1]) begin
      last_bank_q <= slot_bank_q[use_slot];
    end
  end

`ifdef CHECK_window
  // An error meets the window of the cycle it was formed for, no later capture replaces that window
  // before the last filter has read it, and both carry the same bank.
  always @* begin
    if (!init_q && rst_n) begin
      if (take) begin
        assert (slot_age_q[take_slot] == TAG_DLY);
        assert (lms_bank == slot_bank_q[take_slot]);
        assert (!(cap_s8 && cap_slot == take_slot));
      end
      if (turn[ALS_FIR_NUM-2:0] != 0) begin
        assert (!(cap_s8 && cap_slot == use_slot));
      end
      if (turn != 0) begin
        assert (dut.u_lms.bank_q == slot_bank_q[use_slot]);
      end
      if (dut.eq_upd_vld) begin
        assert (dut.eq_upd_bank == last_bank_q);
      end
    end
  end
`endif

`ifdef CHECK_reach
  // the input rules leave an update of either bank reachable
  always @* if (!init_q && rst_n) cover (dut.eq_upd_vld && dut.eq_upd_bank);
  always @* if (!init_q && rst_n) cover (dut.eq_upd_vld && !dut.eq_upd_bank);
`endif

`ifdef CHECK_coef
  // a coefficient changes only by a register write to it or by an update of its own bank
  reg live_q;
  always @(posedge clk) live_q <= !init_q && rst_n;

  genvar n;
  generate
    for (n = 0; n < 2 * ALS_COEF_NUM; n = n + 1) begin : g_coef
      localparam integer ADDR = (n / ALS_COEF_NUM) * 64 + n % ALS_COEF_NUM;
      localparam [0:0] BANK_BIT = n / ALS_COEF_NUM;
      reg [ALS_COEF_ACC_W-1:0] acc_prev_q;
      reg written_q;
      reg updated_q;

      always @(posedge clk) begin
        acc_prev_q <= dut.u_coef.g_acc[n].acc_q;
        written_q <= coef_wr && coef_addr == ADDR[6:0];
        updated_q <= dut.eq_upd_vld && dut.eq_upd_bank == BANK_BIT;
      end

      always @* begin
        if (live_q && rst_n) begin
          assert (dut.u_coef.g_acc[n].acc_q == acc_prev_q || written_q || updated_q);
        end
      end
    end
  endgenerate
`endif

endmodule
