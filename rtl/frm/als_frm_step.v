module als_frm_step (
    input wire clk,
    input wire rst_n,

    input wire [  2:0] rec_vld_s5_i,
    input wire [146:0] rec_s5_i,

    output reg  [ 1:0] frm_step_vld_o,
    output reg  [97:0] frm_step_o,
    output wire [ 1:0] pop_num_o,
    output wire        pad_busy_o
);

  `include "als_defs.vh"

  localparam integer PAD_W = 7;
  localparam integer POS_W = 6;

  // step fifo, four banks of 128 records so that three writes and two reads never share a bank
  wire [1:0] head_vld;
  wire [2*ALS_SR_W-1:0] head;
  reg [1:0] pop;

  als_frm_fifo #(
      .WIDTH     (ALS_SR_W),
      .IN_LANES  (3),
      .BANKS     (4),
      .BANK_SEL_W(2),
      .BANK_DEPTH(ALS_STEP_FIFO_DEPTH / 4),
      .BANK_AW   (7),
      .BYPASS    (1)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (rec_vld_s5_i),
      .push_data_i(rec_s5_i),
      .pop_i      (pop),
      .head_vld_o (head_vld),
      .head_data_o(head)
  );

  reg [PAD_W-1:0] pad_left_q;
  reg [POS_W-1:0] pos_q;
  reg pad_bank_q;
  reg [ALS_STAMP_W-1:0] pad_stamp_q;

  // issue two slots, padding after the end-of-read step until the read holds 64 W + 32 steps
  reg [PAD_W-1:0] pad_left;
  reg [POS_W-1:0] pos;
  reg pad_bank;
  reg [ALS_STAMP_W-1:0] pad_stamp;
  reg [1:0] slot_vld;
  reg [2*ALS_SR_W-1:0] slot;
  reg [ALS_SR_W-1:0] rec;
  reg [ALS_SR_W-1:0] pad_rec;
  reg used;
  integer s;
  always @* begin
    pad_left = pad_left_q;
    pos = pos_q;
    pad_bank = pad_bank_q;
    pad_stamp = pad_stamp_q;
    pop = 2'b00;
    used = 1'b0;
    slot_vld = 2'b00;
    slot = {2 * ALS_SR_W{1'b0}};
    pad_rec = {ALS_SR_W{1'b0}};
    for (s = 0; s < 2; s = s + 1) begin
      rec = used ? head[ALS_SR_W+:ALS_SR_W] : head[0+:ALS_SR_W];
      if (pad_left != 0) begin
        pad_rec = {ALS_SR_W{1'b0}};
        pad_rec[ALS_SR_TYPE_LSB+:2] = ALS_ST_PAD;
        pad_rec[ALS_SR_BANK] = pad_bank;
        pad_rec[ALS_SR_STAMP_LSB+:ALS_STAMP_W] = pad_stamp;
        slot[s*ALS_SR_W+:ALS_SR_W] = pad_rec;
        slot_vld[s] = 1'b1;
        pad_left = pad_left - 1'b1;
        if (pad_left == 0) begin
          pos = {POS_W{1'b0}};
        end
      end else if (head_vld[used]) begin
        slot[s*ALS_SR_W+:ALS_SR_W] = rec;
        slot_vld[s] = 1'b1;
        pop[used] = 1'b1;
        used = 1'b1;
        pos = pos + 1'b1;
        if (rec[ALS_SR_EOR]) begin
          pad_left  = (pos == 0) ? 7'd32 : 7'd96 - {1'b0, pos};
          pad_bank  = rec[ALS_SR_BANK];
          pad_stamp = rec[ALS_SR_STAMP_LSB+:ALS_STAMP_W];
        end
      end
    end
  end

  assign pop_num_o  = {1'b0, pop[0]} + {1'b0, pop[1]};
  assign pad_busy_o = pad_left_q != 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_left_q <= {PAD_W{1'b0}};
      pos_q <= {POS_W{1'b0}};
      pad_bank_q <= 1'b0;
      pad_stamp_q <= {ALS_STAMP_W{1'b0}};
      frm_step_vld_o <= 2'b00;
      frm_step_o <= {2 * ALS_SR_W{1'b0}};
    end else begin
      pad_left_q <= pad_left;
      pos_q <= pos;
      pad_bank_q <= pad_bank;
      pad_stamp_q <= pad_stamp;
      frm_step_vld_o <= slot_vld;
      frm_step_o <= slot;
    end
  end

endmodule
