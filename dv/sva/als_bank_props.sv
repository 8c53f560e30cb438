module als_csr_bank_props (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] paddr_i,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [ 3:0] pstrb_i,
    input logic        pready_o,
    input logic        pslverr_o,
    input logic        read_gate_i,
    input logic        csr_bank_o,
    input logic        csr_coef_wr_o,
    input logic [ 6:0] csr_coef_addr_o,
    input logic [63:0] csr_tgt0_o,
    input logic [63:0] csr_tgt1_o,
    input logic [15:0] csr_nns0_o,
    input logic [15:0] csr_nns1_o,
    input logic [ 3:0] busy,
    input logic [ 1:0] det2_vld_i,
    input logic [ 1:0] det2_bank_i
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Bank states from the ports. The drain ends at the first step of the new bank out of pass 2, or once
  // the read gate has been low for 16 cycles and no unit up to pass 2 is busy. Beats in als_out do not
  // count, because no bank is read after pass 2.
  localparam logic [4:0] IDLE_GUARD = 5'd16;

  logic bank_prev;
  logic drain_q;
  logic [4:0] idle_q;
  logic swapped;
  logic drain;
  logic new_left;
  logic empty;
  logic [1:0] in_use;
  logic wr_ok;
  logic target_wr;

  always_comb begin
    swapped = csr_bank_o != bank_prev;
    drain = swapped || drain_q;
    new_left = (det2_vld_i[0] && det2_bank_i[0] == csr_bank_o) ||
        (det2_vld_i[1] && det2_bank_i[1] == csr_bank_o);
    empty = !read_gate_i && idle_q == IDLE_GUARD && busy == 4'd0;
    in_use[0] = csr_bank_o == 1'b0 || drain;
    in_use[1] = csr_bank_o == 1'b1 || drain;
    wr_ok = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o;
    target_wr = psel_i && penable_i && pready_o && pwrite_i && pstrb_i == 4'hF &&
        (paddr_i[11:2] == 10'h040 || paddr_i[11:2] == 10'h041);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_prev <= 1'b0;
      drain_q <= 1'b0;
      idle_q <= 5'd0;
    end else begin
      bank_prev <= csr_bank_o;
      drain_q <= drain && !new_left && !empty;
      if (read_gate_i) idle_q <= 5'd0;
      else if (idle_q != IDLE_GUARD) idle_q <= idle_q + 5'd1;
    end
  end

  // only a free bank accepts a write, and only a free bank changes
  a_apb_bank0_free :
  assert property (wr_ok && paddr_i[15:12] == 4'h1 |-> !in_use[0]);

  a_apb_bank1_free :
  assert property (wr_ok && paddr_i[15:12] == 4'h2 |-> !in_use[1]);

  a_coef_bank_free :
  assert property (csr_coef_wr_o |-> !in_use[csr_coef_addr_o[6]]);

  a_bank0_stable :
  assert property (!$stable(csr_tgt0_o) || !$stable(csr_nns0_o) |-> $past(!in_use[0]));

  a_bank1_stable :
  assert property (!$stable(csr_tgt1_o) || !$stable(csr_nns1_o) |-> $past(!in_use[1]));

  // a free bank takes a full write to a target word, whatever the output streams hold
  a_free_bank0_write :
  assert property (target_wr && paddr_i[15:12] == 4'h1 && $past(!in_use[0]) |-> !pslverr_o);

  a_free_bank1_write :
  assert property (target_wr && paddr_i[15:12] == 4'h2 && $past(!in_use[1]) |-> !pslverr_o);

  // one bank drains at most
  a_one_drain :
  assert property (swapped |-> !drain_q);

endmodule

// LMS updates only a bank in use
module als_lms_bank_props (
    input logic clk,
    input logic rst_n,
    input logic upd_vld,
    input logic upd_bank,
    input logic bank_act,
    input logic drain
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_lms_bank_in_use :
  assert property (upd_vld |-> upd_bank == bank_act || drain);

endmodule

bind als_csr als_csr_bank_props u_als_csr_bank_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .paddr_i        (paddr_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .pstrb_i        (pstrb_i),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .read_gate_i    (read_gate_i),
    .csr_bank_o     (csr_bank_o),
    .csr_coef_wr_o  (csr_coef_wr_o),
    .csr_coef_addr_o(csr_coef_addr_o),
    .csr_tgt0_o     (csr_tgt0_o),
    .csr_tgt1_o     (csr_tgt1_o),
    .csr_nns0_o     (csr_nns0_o),
    .csr_nns1_o     (csr_nns1_o),
    .busy           ({det2_busy_i, nnp_busy_i, det_busy_i, frm_busy_i}),
    .det2_vld_i     (det2_vld_i),
    .det2_bank_i    (det2_bank_i)
);

bind als_top als_lms_bank_props u_als_lms_bank_props (
    .clk     (clk),
    .rst_n   (u_csr.rst_n),
    .upd_vld (u_eq.eq_upd_vld),
    .upd_bank(u_eq.eq_upd_bank),
    .bank_act(u_csr.bank_act_q),
    .drain   (u_csr.drain_q)
);
