module als_frm_cross (
    input wire clk,
    input wire rst_n,

    input wire        rd_i,
    input wire        sor_i,
    input wire        bank_i,
    input wire [ 2:0] vld_i,
    input wire [23:0] y_i,
    input wire [ 1:0] dec1_i,
    input wire [ 3:0] step_kind_i,
    input wire [ 5:0] kind_ahead_i,
    input wire [15:0] bin_ahead_i,
    input wire [ 7:0] f1_i,
    input wire [15:0] cross0_i,
    input wire [15:0] cross1_i,

    output reg [ 2:0] dec_s1_o,
    output reg [29:0] x2_s1_o
);

  `include "als_defs.vh"

  localparam integer SLOTS = ALS_T2_LANES;
  localparam integer WGT_W = ALS_TGT_W + 6;
  localparam integer SET_W = 3 * WGT_W;
  localparam integer SUM_W = WGT_W + 1;
  localparam integer CMP_W = SUM_W + 2;
  localparam integer PLACE_W = 3;
  localparam integer CANDS = SLOTS + 2;
  localparam [1:0] KIND_SLIP2 = 2'd1;
  localparam [1:0] KIND_SLIP1 = 2'd2;
  localparam [ALS_BIN_W+1:0] T_START = 6'd17;
  localparam [ALS_BIN_W+1:0] T_SLIP = 6'd32;
  localparam signed [CMP_W-1:0] ROUND = 15;
  localparam signed [SUM_W-1:0] HALF = 16;

  // samples a bit's steps take: one for a normal bit, two for a track-2 slip, none for a track-1 slip
  function automatic signed [2:0] need_of;
    input [1:0] kind;
    begin
      case (kind)
        KIND_SLIP2: need_of = 3'sd2;
        KIND_SLIP1: need_of = 3'sd0;
        default: need_of = 3'sd1;
      endcase
    end
  endfunction

  // weights of A[k+5], A[k+4], A[k+3] scaled by 32, the newest dropped where its decision comes later
  function automatic [SET_W-1:0] weights;
    input [ALS_BIN_W+1:0] t;
    input [ALS_TGT_W-1:0] d0;
    input [ALS_TGT_W-1:0] d1;
    input early;
    reg signed [WGT_W-1:0] d0_x;
    reg signed [WGT_W-1:0] d1_x;
    reg signed [WGT_W-1:0] td0;
    reg signed [WGT_W-1:0] td1;
    reg signed [WGT_W-1:0] newest;
    begin
      d0_x = {{(WGT_W - ALS_TGT_W) {d0[ALS_TGT_W-1]}}, d0};
      d1_x = {{(WGT_W - ALS_TGT_W) {d1[ALS_TGT_W-1]}}, d1};
      td0 = $signed({{(WGT_W - ALS_BIN_W - 2) {1'b0}}, t}) * d0_x;
      td1 = $signed({{(WGT_W - ALS_BIN_W - 2) {1'b0}}, t}) * d1_x;
      newest = early ? {WGT_W{1'b0}} : (d0_x <<< 5) - td0;
      weights = {td1, td0 + (d1_x <<< 5) - td1, newest};
    end
  endfunction

  wire [ALS_TGT_W-1:0] d0_bank0 = cross0_i[0+:ALS_TGT_W];
  wire [ALS_TGT_W-1:0] d1_bank0 = cross0_i[ALS_TGT_W+:ALS_TGT_W];
  wire [ALS_TGT_W-1:0] d0_bank1 = cross1_i[0+:ALS_TGT_W];
  wire [ALS_TGT_W-1:0] d1_bank1 = cross1_i[ALS_TGT_W+:ALS_TGT_W];

  // lead of the track-2 samples over the places of bits n-5 on
  reg signed [1:0] lead_q;
  wire signed [1:0] lead = sor_i ? 2'sd0 : lead_q;
  wire [1:0] num = {1'b0, vld_i[0]} + {1'b0, vld_i[1]} + {1'b0, vld_i[2]};
  // the lead stays within -1 to 1, so the top bit of the sum is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2:0] lead_sum = {lead[1], lead} + $signed(
      {1'b0, num}
  ) - need_of(
      step_kind_i[1:0]
  ) - need_of(
      step_kind_i[3:2]
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [1:0] lead_next = lead_sum[1:0];

  // places of the next cycle from its bit n-5 on, offsets from its bit n-6, with the late place of bit n-6
  // ahead of them as candidate zero
  // The places and their weights do not wait for this cycle's sample count. The count only picks each
  // slot's candidate, which keeps the multipliers off the path from the lane kinds.
  reg [CANDS*PLACE_W-1:0] cand;
  always @* begin : p_places
    integer offset;
    integer count;
    reg [1:0] kind;
    cand  = {CANDS * PLACE_W{1'b0}};
    count = 1;
    for (offset = 1; offset < 4; offset = offset + 1) begin
      kind = kind_ahead_i[2*(offset-1)+:2];
      if (kind == KIND_SLIP2 && count < CANDS) begin
        cand[count*PLACE_W+:PLACE_W] = {1'b1, offset[1:0]};
        count = count + 1;
      end
      if (kind != KIND_SLIP1 && count < CANDS) begin
        cand[count*PLACE_W+:PLACE_W] = {1'b0, offset[1:0]};
        count = count + 1;
      end
    end
  end

  // weights of the candidates, both banks
  reg [CANDS*SET_W-1:0] cand0;
  reg [CANDS*SET_W-1:0] cand1;
  reg [SLOTS*SET_W-1:0] start0;
  reg [SLOTS*SET_W-1:0] start1;
  always @* begin : p_weights
    integer index;
    integer slot;
    reg [1:0] offset;
    reg slip;
    reg [ALS_BIN_W+1:0] t;
    for (index = 0; index < CANDS; index = index + 1) begin
      offset = cand[index*PLACE_W+:2];
      slip = cand[index*PLACE_W+2];
      t = slip ? T_SLIP : {1'b0, bin_ahead_i[ALS_BIN_W*offset+:ALS_BIN_W], 1'b1};
      cand0[index*SET_W+:SET_W] = weights(t, d0_bank0, d1_bank0, offset == 2'd3);
      cand1[index*SET_W+:SET_W] = weights(t, d0_bank1, d1_bank1, offset == 2'd3);
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      start0[slot*SET_W+:SET_W] = weights(T_START, d0_bank0, d1_bank0, slot == SLOTS - 1);
      start1[slot*SET_W+:SET_W] = weights(T_START, d0_bank1, d1_bank1, slot == SLOTS - 1);
    end
  end

  // slot s takes candidate s, s + 1 or s + 2 for a lead of -1, 0 or 1
  reg [SLOTS*PLACE_W-1:0] place_next;
  reg [  SLOTS*SET_W-1:0] set0_next;
  reg [  SLOTS*SET_W-1:0] set1_next;
  always @* begin : p_pick
    integer slot;
    integer index;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      index = (lead_next == -2'sd1) ? slot : (lead_next == 2'sd1) ? slot + 2 : slot + 1;
      place_next[slot*PLACE_W+:PLACE_W] = cand[index*PLACE_W+:PLACE_W];
      set0_next[slot*SET_W+:SET_W] = cand0[index*SET_W+:SET_W];
      set1_next[slot*SET_W+:SET_W] = cand1[index*SET_W+:SET_W];
    end
  end

  reg [SLOTS*PLACE_W-1:0] place_q;
  reg [SLOTS*SET_W-1:0] set0_q;
  reg [SLOTS*SET_W-1:0] set1_q;
  reg [SLOTS*SET_W-1:0] start0_q;
  reg [SLOTS*SET_W-1:0] start1_q;
  reg [2:0] hist_q;
  reg prev_q;

  // places of a read's first cycle are those of bits -5, -4 and -3
  wire [SLOTS*PLACE_W-1:0] place = sor_i ? {3'd3, 3'd2, 3'd1} : place_q;
  wire [SLOTS*SET_W-1:0] set = sor_i ? (bank_i ? start1_q : start0_q) : (bank_i ? set1_q : set0_q);
  wire signed [CMP_W-1:0] f1_x = {{(CMP_W - ALS_TGT_W - 5) {f1_i[ALS_TGT_W-1]}}, f1_i, 5'd0};

  // track-1 decisions of bits n-8 to n-3, newest unknown
  wire [2:0] hist = sor_i ? 3'b000 : hist_q;

  // slicer outcomes for every pair of this cycle's track-1 decisions and both previous track-2 decisions
  reg [4*SLOTS-1:0] up;
  reg [4*SLOTS-1:0] down;
  reg [4*SLOTS*SUM_W-1:0] part;
  always @* begin : p_slicer
    integer slot;
    integer pair;
    reg [5:0] bits;
    reg [1:0] offset;
    reg signed [WGT_W-1:0] u;
    reg signed [WGT_W-1:0] v;
    reg signed [WGT_W-1:0] w;
    reg signed [SUM_W-1:0] sum;
    reg signed [CMP_W-1:0] base;
    reg signed [CMP_W-1:0] diff_up;
    reg signed [CMP_W-1:0] diff_down;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      offset = place[slot*PLACE_W+:2];
      u = set[slot*SET_W+:WGT_W];
      v = set[slot*SET_W+WGT_W+:WGT_W];
      w = set[slot*SET_W+2*WGT_W+:WGT_W];
      base = ($signed({{(CMP_W - ALS_Y_W - 5) {y_i[slot*ALS_Y_W+ALS_Y_W-1]}},
                       y_i[slot*ALS_Y_W+:ALS_Y_W], 5'd0})) + ROUND;
      for (pair = 0; pair < 4; pair = pair + 1) begin
        bits = {1'b0, pair[1:0], hist};
        sum = (bits[offset+2] ? {u[WGT_W-1], u} : -{u[WGT_W-1], u}) +
            (bits[offset+1] ? {v[WGT_W-1], v} : -{v[WGT_W-1], v}) +
            (bits[{1'b0, offset}] ? {w[WGT_W-1], w} : -{w[WGT_W-1], w});
        diff_up = base - f1_x - {{(CMP_W - SUM_W) {sum[SUM_W-1]}}, sum};
        diff_down = base + f1_x - {{(CMP_W - SUM_W) {sum[SUM_W-1]}}, sum};
        up[4*slot+pair] = ~diff_up[CMP_W-1];
        down[4*slot+pair] = ~diff_down[CMP_W-1];
        part[(4*slot+pair)*SUM_W+:SUM_W] = sum;
      end
    end
  end

  // decision chains over the cycle's samples, one for each pair of this cycle's track-1 decisions
  // The track-1 decisions only pick a finished chain at the end, because they come late in the cycle.
  reg [4*SLOTS-1:0] chain_dec;
  reg [4*SLOTS*ALS_X2_W-1:0] chain_x2;
  always @* begin : p_chains
    integer pair;
    integer slot;
    reg chain;
    reg signed [SUM_W-1:0] sum;
    // the rounded cross part stays within plus or minus 256
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SUM_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    chain_dec = {4 * SLOTS{1'b0}};
    for (pair = 0; pair < 4; pair = pair + 1) begin
      chain = sor_i ? 1'b0 : prev_q;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        sum = part[(4*slot+pair)*SUM_W+:SUM_W];
        rounded = (sum + HALF) >>> 5;
        chain_x2[(SLOTS*pair+slot)*ALS_X2_W+:ALS_X2_W] = rounded[ALS_X2_W-1:0];
        if (vld_i[slot]) begin
          chain_dec[SLOTS*pair+slot] = chain ? up[4*slot+pair] : down[4*slot+pair];
          chain = chain_dec[SLOTS*pair+slot];
        end
      end
    end
  end

  reg [SLOTS-1:0] dec;
  reg [SLOTS*ALS_X2_W-1:0] x2;
  reg last;
  always @* begin : p_pick_chain
    integer pair;
    integer slot;
    dec  = {SLOTS{1'b0}};
    x2   = {SLOTS * ALS_X2_W{1'b0}};
    last = sor_i ? 1'b0 : prev_q;
    for (pair = 0; pair < 4; pair = pair + 1) begin
      if (pair[1:0] == dec1_i) begin
        dec = chain_dec[SLOTS*pair+:SLOTS];
        x2  = chain_x2[SLOTS*pair*ALS_X2_W+:SLOTS*ALS_X2_W];
      end
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (vld_i[slot]) begin
        last = dec[slot];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q   <= 2'sd0;
      place_q  <= {SLOTS * PLACE_W{1'b0}};
      set0_q   <= {SLOTS * SET_W{1'b0}};
      set1_q   <= {SLOTS * SET_W{1'b0}};
      start0_q <= {SLOTS * SET_W{1'b0}};
      start1_q <= {SLOTS * SET_W{1'b0}};
      hist_q   <= 3'b000;
      prev_q   <= 1'b0;
      dec_s1_o <= {SLOTS{1'b0}};
      x2_s1_o  <= {SLOTS * ALS_X2_W{1'b0}};
    end else begin
      if (rd_i) begin
        lead_q <= lead_next;
        hist_q <= {dec1_i, hist[2]};
        prev_q <= last;
      end
      place_q  <= place_next;
      set0_q   <= set0_next;
      set1_q   <= set1_next;
      start0_q <= start0;
      start1_q <= start1;
      dec_s1_o <= dec;
      x2_s1_o  <= x2;
    end
  end

endmodule
