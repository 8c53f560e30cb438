module als_nnp_window (
    input wire clk,
    input wire rst_n,

    input wire [ 1:0] det_vld_i,
    input wire [61:0] det_rec_i,
    input wire [27:0] det_llr1_i,
    input wire [27:0] det_llr2_i,
    input wire [35:0] frm_al1_y_i,

    input wire [3:0] llr_shift0_i,
    input wire [3:0] llr_shift1_i,

    output wire [  1:0] win_vld_o,
    output wire [ 61:0] win_rec_o,
    output wire [ 35:0] win_y_o,
    output wire [319:0] win_x_o,
    output wire         win_busy_o
);

  `include "als_defs.vh"

  // place layout: valid, record, samples and early decisions, llrs
  localparam integer PL_VLD = 0;
  localparam integer PL_REC = 1;
  localparam integer PL_Y1 = PL_REC + ALS_SR_CTL_W;
  localparam integer PL_Y2 = PL_Y1 + ALS_Y_W;
  localparam integer PL_L1 = PL_Y1 + ALS_SR_HI_W;
  localparam integer PL_L2 = PL_L1 + ALS_LLR_W;
  localparam integer PL_W = PL_L2 + ALS_LLR_W;
  localparam integer X_W = ALS_NN_IN * ALS_NN_ACT_W;
  localparam integer PLACES = 4;
  localparam signed [ALS_LLR_W-1:0] ACT_HI = (1 <<< (ALS_NN_ACT_W - 1)) - 1;
  localparam signed [ALS_LLR_W-1:0] ACT_LO = -(1 <<< (ALS_NN_ACT_W - 1));

  function automatic idle;
    input [PL_W-1:0] place;
    begin
      idle = !place[PL_VLD] || (place[PL_REC+ALS_SR_TYPE_LSB+:2] == ALS_ST_PAD);
    end
  endfunction

  function automatic [ALS_NN_ACT_W-1:0] llr_in;
    input [ALS_LLR_W-1:0] llr;
    input [3:0] shift;
    reg signed [ALS_LLR_W-1:0] scaled;
    begin
      scaled = $signed(llr) >>> shift;
      if (scaled > ACT_HI) llr_in = ALS_NN_ACT_MAX;
      else if (scaled < ACT_LO) llr_in = ALS_NN_ACT_MIN;
      else llr_in = scaled[ALS_NN_ACT_W-1:0];
    end
  endfunction

  // inputs of one window, places newest first, each track zeroed outside the read or where it does not
  // advance
  function automatic [X_W-1:0] window_x;
    input [5*PL_W-1:0] win;
    input [3:0] shift;
    reg [4:0] in_read;
    reg [3:0] sor;
    reg [2:1] eor;
    reg [1:0] kind;
    reg adv1;
    reg adv2;
    integer d;
    begin
      for (d = 0; d < 4; d = d + 1) begin
        sor[d] = win[d*PL_W+PL_VLD] && win[d*PL_W+PL_REC+ALS_SR_SOR];
      end
      for (d = 1; d < 3; d = d + 1) begin
        eor[d] = win[d*PL_W+PL_VLD] && win[d*PL_W+PL_REC+ALS_SR_EOR];
      end
      in_read[2] = win[2*PL_W+PL_VLD];
      in_read[3] = win[3*PL_W+PL_VLD] && !sor[2];
      in_read[4] = win[4*PL_W+PL_VLD] && !sor[2] && !sor[3];
      in_read[1] = win[1*PL_W+PL_VLD] && !eor[2] && !sor[1];
      in_read[0] = win[0*PL_W+PL_VLD] && !eor[2] && !eor[1] && !sor[1] && !sor[0];
      window_x   = {X_W{1'b0}};
      for (d = 0; d < 5; d = d + 1) begin
        kind = win[d*PL_W+PL_REC+ALS_SR_TYPE_LSB+:2];
        adv1 = in_read[d] && ((kind == ALS_ST_NORMAL) || (kind == ALS_ST_SLIP1));
        adv2 = in_read[d] && ((kind == ALS_ST_NORMAL) || (kind == ALS_ST_SLIP2));
        // input 2 + offset, the newest place is offset +2
        if (adv1) begin
          window_x[(4-d)*ALS_NN_ACT_W+:ALS_NN_ACT_W] = win[d*PL_W+PL_Y1+:ALS_Y_W];
          window_x[(14-d)*ALS_NN_ACT_W+:ALS_NN_ACT_W] = llr_in(win[d*PL_W+PL_L1+:ALS_LLR_W], shift);
        end
        if (adv2) begin
          window_x[(9-d)*ALS_NN_ACT_W+:ALS_NN_ACT_W] = win[d*PL_W+PL_Y2+:ALS_Y_W];
          window_x[(19-d)*ALS_NN_ACT_W+:ALS_NN_ACT_W] = llr_in(win[d*PL_W+PL_L2+:ALS_LLR_W], shift);
        end
      end
    end
  endfunction

  // arriving steps
  wire vld0 = det_vld_i[0];
  wire vld1 = det_vld_i[1] && det_vld_i[0];
  wire [PL_W-1:0] arr0 = {
    det_llr2_i[0+:ALS_LLR_W],
    det_llr1_i[0+:ALS_LLR_W],
    frm_al1_y_i[0+:ALS_SR_HI_W],
    det_rec_i[0+:ALS_SR_CTL_W],
    vld0
  };
  wire [PL_W-1:0] arr1 = {
    det_llr2_i[ALS_LLR_W+:ALS_LLR_W],
    det_llr1_i[ALS_LLR_W+:ALS_LLR_W],
    frm_al1_y_i[ALS_SR_HI_W+:ALS_SR_HI_W],
    det_rec_i[ALS_SR_CTL_W+:ALS_SR_CTL_W],
    vld1
  };

  // places, newest in place 0
  reg [PLACES*PL_W-1:0] place_q;
  wire [PL_W-1:0] place0 = place_q[0*PL_W+:PL_W];
  wire [PL_W-1:0] place1 = place_q[1*PL_W+:PL_W];

  // a slot without a step moves the window only past padding or empty places
  wire move0 = vld0 || (idle(place0) && idle(place1));
  wire move1 = move0 && (vld1 || (idle(arr0) && idle(place0)));

  wire [PLACES*PL_W-1:0] place_d = move1 ? {place_q[0+:2*PL_W], arr0, arr1} :
      move0 ? {place_q[0+:3*PL_W], arr0} : place_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q <= {PLACES * PL_W{1'b0}};
    end else begin
      place_q <= place_d;
    end
  end

  // the two windows of a cycle, the move of slot 0 and the move of slot 1
  wire [5*PL_W-1:0] win0 = {place_q, arr0};
  wire [5*PL_W-1:0] win1 = {place_q[0+:3*PL_W], arr0, arr1};
  wire [PL_W-1:0] mid0 = place1;
  wire [PL_W-1:0] mid1 = place0;
  wire [3:0] shift0 = mid0[PL_REC+ALS_SR_BANK] ? llr_shift1_i : llr_shift0_i;
  wire [3:0] shift1 = mid1[PL_REC+ALS_SR_BANK] ? llr_shift1_i : llr_shift0_i;

  reg [1:0] vld_q;
  reg [2*ALS_SR_CTL_W-1:0] rec_q;
  reg [2*ALS_SR_HI_W-1:0] y_q;
  reg [2*X_W-1:0] x_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= 2'b00;
    end else begin
      vld_q <= {move1 && mid1[PL_VLD], move0 && mid0[PL_VLD]};
    end
  end

  always @(posedge clk) begin
    rec_q <= {mid1[PL_REC+:ALS_SR_CTL_W], mid0[PL_REC+:ALS_SR_CTL_W]};
    y_q   <= {mid1[PL_Y1+:ALS_SR_HI_W], mid0[PL_Y1+:ALS_SR_HI_W]};
    x_q   <= {window_x(win1, shift1), window_x(win0, shift0)};
  end

  assign win_vld_o  = vld_q;
  assign win_rec_o  = rec_q;
  assign win_y_o    = y_q;
  assign win_x_o    = x_q;
  assign win_busy_o = place0[PL_VLD] || place1[PL_VLD] || (|vld_q);

endmodule
