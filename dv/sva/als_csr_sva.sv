module als_csr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [ 3:0] pstrb_i,
    input logic        pready_o,
    input logic        pslverr_o,
    input logic [31:0] prdata_o,
    input logic        bank_act_q,
    input logic        drain_q,
    input logic        swap_pend_q,
    input logic        csr_coef_wr_o,
    input logic        coef_bank,
    input logic [15:0] csr_nns0_o,
    input logic [15:0] csr_nns1_o,
    input logic        new_left,
    input logic        pipe_idle
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // apb responses only in the access phase
  a_ready_in_access :
  assert property (pready_o |-> psel_i && penable_i);

  a_error_with_ready :
  assert property (pslverr_o |-> pready_o);

  // one wait state on every access
  a_one_wait :
  assert property (psel_i && penable_i && !pready_o |=> pready_o || !(psel_i && penable_i));

  a_setup_no_ready :
  assert property (psel_i && !penable_i |-> !pready_o);

  // an errored read returns zero
  a_error_read_zero :
  assert property (pslverr_o && !pwrite_i |-> prdata_o == 32'd0);

  // a partial write is refused and changes nothing
  a_partial_refused :
  assert property (pready_o && pwrite_i && (pstrb_i != 4'hF) |-> pslverr_o);

  a_coef_write_whole :
  assert property (csr_coef_wr_o |-> pstrb_i == 4'hF);

  // shift words change only by a clean whole-word write to a free bank
  wire clean_write = pready_o && pwrite_i && !pslverr_o && (pstrb_i == 4'hF);

  a_shift0_write :
  assert property ($changed(csr_nns0_o) |-> $past(clean_write && bank_act_q && !drain_q));

  a_shift1_write :
  assert property ($changed(csr_nns1_o) |-> $past(clean_write && !bank_act_q && !drain_q));

  // draining ends on a new-bank step out of pass 2 or an empty pipeline
  a_drain_end :
  assert property ($fell(drain_q) |-> $past(new_left || pipe_idle));

  // coefficient writes reach only a free bank
  a_coef_write_free :
  assert property (csr_coef_wr_o |-> coef_bank != bank_act_q && !drain_q);

  // a swap never starts while the other bank drains
  a_swap_after_drain :
  assert property ($changed(bank_act_q) |-> $past(!drain_q) && $past(swap_pend_q));

endmodule

bind als_csr als_csr_sva u_als_csr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .pstrb_i        (pstrb_i),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .prdata_o       (prdata_o),
    .bank_act_q     (bank_act_q),
    .drain_q        (drain_q),
    .swap_pend_q    (swap_pend_q),
    .csr_coef_wr_o  (csr_coef_wr_o),
    .coef_bank      (csr_coef_addr_o[6]),
    .csr_nns0_o     (csr_nns0_o),
    .csr_nns1_o     (csr_nns1_o),
    .new_left       (new_left),
    .pipe_idle      (pipe_idle)
);
