module als_det_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] step_vld_i,
    input logic [97:0] step_i,
    input logic [ 5:0] pos0,
    input logic [ 5:0] pos1
);

  localparam int RecW = 49;
  localparam int SorBit = 7;
  localparam int Last1Bit = 11;
  localparam int Last2Bit = 14;
  localparam int WarmSteps = 32;
  localparam logic [1:0] Slip2 = 2'd1;
  localparam logic [1:0] Slip1 = 2'd2;

  logic [RecW-1:0] rec[2];
  logic vld[2];
  logic [5:0] pos[2];
  logic later[2];
  logic later_q;

  // window after the first of its read, per lane
  always_comb begin
    rec[0]   = step_i[0+:RecW];
    rec[1]   = step_i[RecW+:RecW];
    vld[0]   = step_vld_i[0];
    vld[1]   = step_vld_i[1] && step_vld_i[0];
    pos[0]   = pos0;
    pos[1]   = pos1;
    later[0] = rec[0][SorBit] ? 1'b0 : (pos0 == 6'd0 ? 1'b1 : later_q);
    later[1] = rec[1][SorBit] ? 1'b0 : (pos1 == 6'd0 ? 1'b1 : later[0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) later_q <= 1'b0;
    else if (vld[1]) later_q <= later[1];
    else if (vld[0]) later_q <= later[0];
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    wire slip2 = vld[lane] && rec[lane][1:0] == Slip2;
    wire slip1 = vld[lane] && rec[lane][1:0] == Slip1;
    wire mid = pos[lane] != 6'd0 && pos[lane] != 6'd63;
    wire edge_step = !mid;
    wire warm = later[lane] && pos[lane] < 6'(WarmSteps);

    slip2_mid_window :
    cover property (@(posedge clk) disable iff (!rst_n) slip2 && mid);

    slip1_mid_window :
    cover property (@(posedge clk) disable iff (!rst_n) slip1 && mid);

    slip2_window_edge :
    cover property (@(posedge clk) disable iff (!rst_n) slip2 && edge_step);

    slip1_window_edge :
    cover property (@(posedge clk) disable iff (!rst_n) slip1 && edge_step);

    slip2_last_bit :
    cover property (@(posedge clk) disable iff (!rst_n) slip2 && rec[lane][Last2Bit]);

    slip1_last_bit :
    cover property (@(posedge clk) disable iff (!rst_n) slip1 && rec[lane][Last1Bit]);

    slip2_warm_up :
    cover property (@(posedge clk) disable iff (!rst_n) slip2 && warm);

    slip1_warm_up :
    cover property (@(posedge clk) disable iff (!rst_n) slip1 && warm);
  end

endmodule

module als_frm_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rec_vld_s5,
    input logic [9:0] held_q,
    input logic       frm_overrun_o,
    input logic [1:0] frm_miss1_o,
    input logic [1:0] frm_miss2_o,
    input logic       frm_trunc1_o,
    input logic       frm_trunc2_o,
    input logic       frm_under1_o,
    input logic       frm_under2_o,
    input logic       frm_lockloss_o,
    input logic [2:0] cross_vld,
    input logic [8:0] cross_place
);

  // places of the track-2 samples that take one, from the late place to a normal place whose newest
  // track-1 decision comes a cycle later
  logic [2:0] place_late;
  logic [2:0] place_slip;
  logic [2:0] place_early;
  always_comb begin
    for (int slot = 0; slot < 3; slot++) begin
      place_late[slot] = cross_vld[slot] && cross_place[3*slot+:3] == 3'b000;
      place_slip[slot] = cross_vld[slot] && cross_place[3*slot+2];
      place_early[slot] = cross_vld[slot] && cross_place[3*slot+:3] == 3'b011;
    end
  end

  cross_place_late :
  cover property (@(posedge clk) disable iff (!rst_n) place_late != 3'b000);

  cross_place_slip :
  cover property (@(posedge clk) disable iff (!rst_n) place_slip != 3'b000);

  cross_place_early :
  cover property (@(posedge clk) disable iff (!rst_n) place_early != 3'b000);

  // surplus steps allowed by the read-length limit
  localparam logic [9:0] HighWater = 10'd320;

  three_steps_formed :
  cover property (@(posedge clk) disable iff (!rst_n) rec_vld_s5 == 3'b111);

  step_fifo_high_water :
  cover property (@(posedge clk) disable iff (!rst_n) held_q >= HighWater);

  step_fifo_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) frm_overrun_o);

  sync_miss_track1 :
  cover property (@(posedge clk) disable iff (!rst_n) frm_miss1_o != 2'd0);

  sync_miss_track2 :
  cover property (@(posedge clk) disable iff (!rst_n) frm_miss2_o != 2'd0);

  truncated_track1 :
  cover property (@(posedge clk) disable iff (!rst_n) frm_trunc1_o);

  truncated_track2 :
  cover property (@(posedge clk) disable iff (!rst_n) frm_trunc2_o);

  kd_underrun_track1 :
  cover property (@(posedge clk) disable iff (!rst_n) frm_under1_o);

  kd_underrun_track2 :
  cover property (@(posedge clk) disable iff (!rst_n) frm_under2_o);

  lock_loss :
  cover property (@(posedge clk) disable iff (!rst_n) frm_lockloss_o);

endmodule

module als_out_cover (
    input logic clk,
    input logic rst_n,
    input logic t1_tvalid_o,
    input logic t1_tready_i,
    input logic t1_tlast_o,
    input logic t2_tvalid_o,
    input logic t2_tready_i,
    input logic t2_tlast_o,
    input logic out_late1_o,
    input logic out_late2_o,
    input logic out_drop1_o,
    input logic out_drop2_o,
    input logic out_enddrop1_o,
    input logic out_enddrop2_o
);

  stall_track1 :
  cover property (@(posedge clk) disable iff (!rst_n) t1_tvalid_o && !t1_tready_i);

  stall_track2 :
  cover property (@(posedge clk) disable iff (!rst_n) t2_tvalid_o && !t2_tready_i);

  stall_tlast_track1 :
  cover property (@(posedge clk) disable iff (!rst_n) t1_tvalid_o && t1_tlast_o && !t1_tready_i);

  stall_tlast_track2 :
  cover property (@(posedge clk) disable iff (!rst_n) t2_tvalid_o && t2_tlast_o && !t2_tready_i);

  late_track1 :
  cover property (@(posedge clk) disable iff (!rst_n) out_late1_o);

  late_track2 :
  cover property (@(posedge clk) disable iff (!rst_n) out_late2_o);

  drop_track1 :
  cover property (@(posedge clk) disable iff (!rst_n) out_drop1_o);

  drop_track2 :
  cover property (@(posedge clk) disable iff (!rst_n) out_drop2_o);

  end_drop_track1 :
  cover property (@(posedge clk) disable iff (!rst_n) out_enddrop1_o);

  end_drop_track2 :
  cover property (@(posedge clk) disable iff (!rst_n) out_enddrop2_o);

endmodule

module als_csr_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        first_s0,
    input logic        pwrite_i,
    input logic [15:0] addr_s0,
    input logic        reg_hit_s0,
    input logic        bank_hit_s0,
    input logic        addr_bank_s0,
    input logic        partial_s0,
    input logic        bank_act_q,
    input logic        drain_q,
    input logic        swap_pend_q,
    input logic        swap_wr,
    input logic        swap_now,
    input logic        other_wr,
    input logic        gap_both,
    input logic        read_gate_i,
    input logic        pipe_idle,
    input logic        new_left,
    input logic        pslverr_o
);

  wire capture = addr_s0[15];
  wire unmapped = !(reg_hit_s0 || bank_hit_s0) && !capture;
  wire full_write = first_s0 && pwrite_i && !partial_s0;
  wire bank_write = full_write && bank_hit_s0;

  // pslverr kinds
  error_unmapped_read :
  cover property (@(posedge clk) disable iff (!rst_n) first_s0 && !pwrite_i && unmapped);

  error_unmapped_write :
  cover property (@(posedge clk) disable iff (!rst_n) full_write && unmapped);

  error_partial_write :
  cover property (@(posedge clk) disable iff (!rst_n) first_s0 && partial_s0);

  error_write_active_bank :
  cover property (@(posedge clk) disable iff (!rst_n) bank_write && addr_bank_s0 == bank_act_q);

  error_write_draining_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      bank_write && addr_bank_s0 != bank_act_q && drain_q);

  error_capture_write :
  cover property (@(posedge clk) disable iff (!rst_n) full_write && capture);

  error_capture_read :
  cover property (@(posedge clk) disable iff (!rst_n) first_s0 && !pwrite_i && capture);

  error_returned :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr_o);

  // bank swap
  swap_between_reads :
  cover property (@(posedge clk) disable iff (!rst_n) swap_now && !read_gate_i);

  swap_in_read :
  cover property (@(posedge clk) disable iff (!rst_n) swap_now && read_gate_i);

  swap_written_while_pending :
  cover property (@(posedge clk) disable iff (!rst_n) swap_wr && swap_pend_q);

  swap_waits_for_drain :
  cover property (@(posedge clk) disable iff (!rst_n) swap_pend_q && drain_q);

  swap_held_by_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      swap_pend_q && !drain_q && other_wr && (!read_gate_i || gap_both));

  drain_ends_new_bank :
  cover property (@(posedge clk) disable iff (!rst_n) drain_q && new_left && !swap_now);

  drain_ends_idle :
  cover property (@(posedge clk) disable iff (!rst_n) drain_q && pipe_idle && !new_left && !swap_now);

endmodule

module als_eq_cover (
    input logic clk,
    input logic rst_n,
    input logic upd_vld,
    input logic upd_bank
);

  lms_update_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n) upd_vld && !upd_bank);

  lms_update_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) upd_vld && upd_bank);

endmodule

module als_top_cover (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,
    input logic read_gate_i,
    input logic psel_i,
    input logic kd1_valid_i,
    input logic kd2_valid_i,
    input logic adc_valid_i
);

  logic rst_sync_q;

  always_ff @(posedge clk) rst_sync_q <= rst_sync_n;

  wire released = rst_sync_n && !rst_sync_q;

  // reset is asynchronous, so these are sampled without a disable
  reset_in_read :
  cover property (@(posedge clk) !rst_n && read_gate_i);

  apb_first_cycle_after_reset :
  cover property (@(posedge clk) released && psel_i);

  kd_first_cycle_after_reset :
  cover property (@(posedge clk) released && (kd1_valid_i || kd2_valid_i));

  samples_first_cycle_after_reset :
  cover property (@(posedge clk) released && adc_valid_i);

endmodule

bind als_det als_det_cover u_als_det_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .step_vld_i(step_vld_i),
    .step_i    (step_i),
    .pos0      (pos0),
    .pos1      (pos1)
);

bind als_frm als_frm_cover u_als_frm_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .rec_vld_s5    (rec_vld_s5),
    .held_q        (held_q),
    .frm_overrun_o (frm_overrun_o),
    .frm_miss1_o   (frm_miss1_o),
    .frm_miss2_o   (frm_miss2_o),
    .frm_trunc1_o  (frm_trunc1_o),
    .frm_trunc2_o  (frm_trunc2_o),
    .frm_under1_o  (frm_under1_o),
    .frm_under2_o  (frm_under2_o),
    .frm_lockloss_o(frm_lockloss_o),
    .cross_vld     (u_cross.vld_i & {3{u_cross.rd_i}}),
    .cross_place   (u_cross.place)
);

bind als_out als_out_cover u_als_out_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .t1_tvalid_o   (t1_tvalid_o),
    .t1_tready_i   (t1_tready_i),
    .t1_tlast_o    (t1_tlast_o),
    .t2_tvalid_o   (t2_tvalid_o),
    .t2_tready_i   (t2_tready_i),
    .t2_tlast_o    (t2_tlast_o),
    .out_late1_o   (out_late1_o),
    .out_late2_o   (out_late2_o),
    .out_drop1_o   (out_drop1_o),
    .out_drop2_o   (out_drop2_o),
    .out_enddrop1_o(out_enddrop1_o),
    .out_enddrop2_o(out_enddrop2_o)
);

bind als_csr als_csr_cover u_als_csr_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_s0    (first_s0),
    .pwrite_i    (pwrite_i),
    .addr_s0     (addr_s0),
    .reg_hit_s0  (reg_hit_s0),
    .bank_hit_s0 (bank_hit_s0),
    .addr_bank_s0(addr_bank_s0),
    .partial_s0  (partial_s0),
    .bank_act_q  (bank_act_q),
    .drain_q     (drain_q),
    .swap_pend_q (swap_pend_q),
    .swap_wr     (swap_wr),
    .swap_now    (swap_now),
    .other_wr    (other_wr),
    .gap_both    (gap_both),
    .read_gate_i (read_gate_i),
    .pipe_idle   (pipe_idle),
    .new_left    (new_left),
    .pslverr_o   (pslverr_o)
);

bind als_eq als_eq_cover u_als_eq_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .upd_vld (eq_upd_vld),
    .upd_bank(eq_upd_bank)
);

bind als_top als_top_cover u_als_top_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_sync_n (rst_sync_n),
    .read_gate_i(read_gate_i),
    .psel_i     (psel_i),
    .kd1_valid_i(kd1_valid_i),
    .kd2_valid_i(kd2_valid_i),
    .adc_valid_i(adc_valid_i)
);
