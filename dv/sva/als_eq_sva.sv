module als_eq_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         eq_xrd_o,
    input logic         eq_xsor_o,
    input logic         eq_xbank_o,
    input logic [  3:0] itr_kind_i,
    input logic         itr_rd_i,
    input logic         itr_sor_i,
    input logic         itr_bank_i,
    input logic [ 23:0] eq_y2_o,
    input logic [  3:0] eq_kind_o,
    input logic         eq_rd_o,
    input logic         eq_sor_next_o,
    input logic         eq_bank_o,
    input logic         frm_dec1_vld_i,
    input logic         frm_lms_vld_i,
    input logic         frm_lms_bank_i,
    input logic         te_valid_o,
    input logic [  9:0] te_data_o,
    input logic [  6:0] csr_coef_addr_i,
    input logic         csr_coef_wr_i,
    input logic         cap_s18,
    input logic         upd_vld,
    input logic         upd_bank,
    input logic [143:0] frozen_acc,
    input logic         cap_s8,
    input logic [  1:0] cap_slot,
    input logic         take,
    input logic [  1:0] take_slot,
    input logic [  3:0] turn,
    input logic [  1:0] use_slot,
    input logic         use_bank
);

  localparam int ITR_DLY = 6;
  localparam int FRONT_DLY = 10;
  localparam int DEC_DLY = 3;
  localparam int LMS_DLY = 16;
  localparam int TE_DLY = 16;

  localparam int HIST = 16;

  // addresses of taps 5 and 6 of F11 and F22, bank 0 then bank 1
  localparam logic [55:0] FROZEN_ADDR = {7'd106, 7'd105, 7'd70, 7'd69, 7'd42, 7'd41, 7'd6, 7'd5};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int lane_samples(logic [1:0] kind);
    return kind == 2'd0 ? 1 : (kind == 2'd1 ? 2 : 0);
  endfunction

  function automatic int cycle_samples(logic [3:0] kind);
    return lane_samples(kind[1:0]) + lane_samples(kind[3:2]);
  endfunction

  // intake flags of the last cycles, index d holds cycle p - 1 - d
  logic [HIST-1:0] rd_hist;
  logic [HIST-1:0] sor_hist;
  logic [HIST-1:0] bank_hist;
  logic [     2:0] lms_hist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hist   <= '0;
      sor_hist  <= '0;
      bank_hist <= '0;
      lms_hist  <= '0;
    end else begin
      rd_hist   <= {rd_hist[HIST-2:0], eq_xrd_o};
      sor_hist  <= {sor_hist[HIST-2:0], eq_xsor_o};
      bank_hist <= {bank_hist[HIST-2:0], eq_xbank_o};
      lms_hist  <= {lms_hist[1:0], frm_lms_vld_i};
    end
  end

  // samples per cycle
  a_kind_code :
  assert property (itr_rd_i |-> itr_kind_i[1:0] != 2'd3 && itr_kind_i[3:2] != 2'd3);

  a_count_range :
  assert property (itr_rd_i |-> cycle_samples(itr_kind_i) >= 1 && cycle_samples(itr_kind_i) <= 3);

  a_unused_lanes_zero :
  assert property (eq_rd_o |-> (cycle_samples(
      eq_kind_o
  ) > 0 || eq_y2_o[7:0] == 8'd0) && (cycle_samples(
      eq_kind_o
  ) > 1 || eq_y2_o[15:8] == 8'd0) && (cycle_samples(
      eq_kind_o
  ) > 2 || eq_y2_o[23:16] == 8'd0));

  // read flags and bank travel with their samples
  a_sor_first :
  assert property (eq_xsor_o == (eq_xrd_o && !rd_hist[0]));

  a_itr_rd :
  assert property (itr_rd_i == rd_hist[ITR_DLY-1]);

  a_itr_sor :
  assert property (itr_sor_i == sor_hist[ITR_DLY-1]);

  a_itr_bank :
  assert property (itr_rd_i |-> itr_bank_i == bank_hist[ITR_DLY-1]);

  a_front_flags :
  assert property (eq_rd_o == rd_hist[FRONT_DLY-1] && eq_sor_next_o == sor_hist[FRONT_DLY-2] &&
                   (!eq_rd_o || eq_bank_o == bank_hist[FRONT_DLY-1]));

  // start of a read one cycle ahead of the timing-error stage
  a_te_inputs :
  assert property (eq_sor_next_o == (rd_hist[FRONT_DLY-2] && !eq_rd_o));

  a_dec_valid :
  assert property (frm_dec1_vld_i == rd_hist[FRONT_DLY+DEC_DLY-1]);

  a_te_valid :
  assert property (te_valid_o == rd_hist[TE_DLY-1]);

  a_te_quiet :
  assert property (!te_valid_o |-> te_data_o == 10'd0);

  // lms steps
  a_lms_group :
  assert property (frm_lms_vld_i |-> cap_s18);

  a_lms_spacing :
  assert property (frm_lms_vld_i |-> lms_hist == 3'd0);

  a_lms_bank :
  assert property (frm_lms_vld_i |-> frm_lms_bank_i == bank_hist[LMS_DLY-1]);

  a_lms_apb_apart :
  assert property (!(upd_vld && csr_coef_wr_i && csr_coef_addr_i[6] == upd_bank));

  // Each error meets the window of the cycle it was formed for, which no later capture replaces before
  // the last filter has read it, and the update takes the bank that the filters used for that window.
  logic [3:0] slot_bank;
  int slot_age[4];
  logic last_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bank <= '0;
      for (int n = 0; n < 4; n++) slot_age[n] <= 1000;
    end else begin
      for (int n = 0; n < 4; n++) begin
        if (cap_s8 && cap_slot == 2'(n)) begin
          slot_bank[n] <= itr_bank_i;
          slot_age[n]  <= 1;
        end else if (slot_age[n] < 1000) begin
          slot_age[n] <= slot_age[n] + 1;
        end
      end
    end
  end

  always_ff @(posedge clk) if (turn[3]) last_bank <= slot_bank[use_slot];

  a_lms_window :
  assert property (take |-> slot_age[take_slot] == LMS_DLY - ITR_DLY && frm_lms_bank_i == slot_bank[take_slot] &&
                   !(cap_s8 && cap_slot == take_slot));

  a_lms_window_kept :
  assert property (turn[2:0] != 0 |-> !(cap_s8 && cap_slot == use_slot));

  a_lms_window_bank :
  assert property (turn != 0 |-> use_bank == slot_bank[use_slot]);

  a_lms_update_bank :
  assert property (upd_vld |-> upd_bank == last_bank);

  // frozen taps change only by a register write
  for (genvar n = 0; n < 8; n++) begin : g_frozen
    a_frozen :
    assert property ($changed(
        frozen_acc[18*n+:18]
    ) |-> $past(
        csr_coef_wr_i && csr_coef_addr_i == FROZEN_ADDR[7*n+:7]
    ));
  end

  c_lms_step :
  cover property (upd_vld);

  c_three_samples :
  cover property (itr_rd_i && cycle_samples(itr_kind_i) == 3);

  c_one_sample :
  cover property (itr_rd_i && cycle_samples(itr_kind_i) == 1);

endmodule

bind als_eq als_eq_sva u_als_eq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .eq_xrd_o(eq_xrd_o),
    .eq_xsor_o(eq_xsor_o),
    .eq_xbank_o(eq_xbank_o),
    .itr_kind_i(itr_kind_i),
    .itr_rd_i(itr_rd_i),
    .itr_sor_i(itr_sor_i),
    .itr_bank_i(itr_bank_i),
    .eq_y2_o(eq_y2_o),
    .eq_kind_o(eq_kind_o),
    .eq_rd_o(eq_rd_o),
    .eq_sor_next_o(eq_sor_next_o),
    .eq_bank_o(eq_bank_o),
    .frm_dec1_vld_i(frm_dec1_vld_i),
    .frm_lms_vld_i(frm_lms_vld_i),
    .frm_lms_bank_i(frm_lms_bank_i),
    .te_valid_o(te_valid_o),
    .te_data_o(te_data_o),
    .csr_coef_addr_i(csr_coef_addr_i),
    .csr_coef_wr_i(csr_coef_wr_i),
    .cap_s18(u_lms.cap_s18),
    .upd_vld(eq_upd_vld),
    .upd_bank(eq_upd_bank),
    .cap_s8(eq_cap_s8),
    .cap_slot(eq_phase_s8[3:2]),
    .take(u_lms.take_s18),
    .take_slot(u_lms.slot_s18),
    .turn(u_lms.turn_q),
    .use_slot(u_lms.slot_q),
    .use_bank(u_lms.bank_q),
    .frozen_acc({
      u_coef.g_acc[90].acc_q,
      u_coef.g_acc[89].acc_q,
      u_coef.g_acc[54].acc_q,
      u_coef.g_acc[53].acc_q,
      u_coef.g_acc[42].acc_q,
      u_coef.g_acc[41].acc_q,
      u_coef.g_acc[6].acc_q,
      u_coef.g_acc[5].acc_q
    })
);
