module als_frm_form (
    input wire clk,
    input wire rst_n,

    input wire        accept_s2_i,
    input wire        sor_s2_i,
    input wire        eor_s2_i,
    input wire [ 3:0] kind_s2_i,
    input wire [ 7:0] bin_s2_i,
    input wire        bank_s2_i,
    input wire [11:0] stamp_s2_i,
    input wire [15:0] y1_s2_i,
    input wire [ 7:0] y1_prev_s2_i,
    input wire [23:0] y2_s2_i,
    input wire [ 2:0] vld2_s2_i,

    input wire [1:0] dat1_s3_i,
    input wire [1:0] first1_s3_i,
    input wire [1:0] last1_s3_i,
    input wire [2:0] dat2_s3_i,
    input wire [2:0] first2_s3_i,
    input wire [2:0] last2_s3_i,
    input wire [1:0] ed1_s3_i,
    input wire [2:0] ed2_s3_i,

    input wire [1:0] kb1_s4_i,
    input wire [1:0] kv1_s4_i,
    input wire [2:0] kb2_s4_i,
    input wire [2:0] kv2_s4_i,

    output reg  [  2:0] rec_vld_s5_o,
    output reg  [146:0] rec_s5_o,
    output wire         tail_s5_o
);

  `include "als_defs.vh"

  localparam integer ENTRY_W = ALS_Y_W + 6;
  localparam integer ENTRY_Y = 0;
  localparam integer ENTRY_DAT = ALS_Y_W;
  localparam integer ENTRY_FIRST = ALS_Y_W + 1;
  localparam integer ENTRY_LAST = ALS_Y_W + 2;
  localparam integer ENTRY_KB = ALS_Y_W + 3;
  localparam integer ENTRY_KV = ALS_Y_W + 4;
  localparam integer ENTRY_ED = ALS_Y_W + 5;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer VIEW_DEPTH = QUEUE_DEPTH + ALS_T2_LANES;

  integer i;
  integer n;
  integer m;
  integer e;
  integer v;
  integer r;
  integer q;

  // slots of the cycle in time order, a track-2 slip ahead of its lane's normal step
  reg [2:0] slot_vld;
  reg [5:0] slot_type;
  reg [2:0] slot_lane;
  reg [2:0] slot_take;
  reg [5:0] slot_t2;
  reg [2:0] slot_num;
  reg [1:0] t2_base;
  reg [1:0] kind;
  always @* begin
    slot_vld  = 3'd0;
    slot_type = 6'd0;
    slot_lane = 3'd0;
    slot_take = 3'd0;
    slot_t2   = 6'd0;
    slot_num  = 3'd0;
    t2_base   = 2'd0;
    for (i = 0; i < 2; i = i + 1) begin
      kind = kind_s2_i[2*i+:2];
      if (kind == 2'd1 && slot_num < 3) begin
        slot_vld[slot_num[1:0]] = 1'b1;
        slot_type[2*slot_num[1:0]+:2] = ALS_ST_SLIP2;
        slot_lane[slot_num[1:0]] = i[0];
        slot_take[slot_num[1:0]] = 1'b1;
        slot_t2[2*slot_num[1:0]+:2] = t2_base;
        slot_num = slot_num + 1'b1;
        t2_base = t2_base + 1'b1;
      end
      if (slot_num < 3) begin
        slot_vld[slot_num[1:0]]  = 1'b1;
        slot_lane[slot_num[1:0]] = i[0];
        if (kind == 2'd2) begin
          slot_type[2*slot_num[1:0]+:2] = ALS_ST_SLIP1;
        end else begin
          slot_type[2*slot_num[1:0]+:2] = ALS_ST_NORMAL;
          slot_take[slot_num[1:0]] = 1'b1;
          slot_t2[2*slot_num[1:0]+:2] = t2_base;
          t2_base = t2_base + 1'b1;
        end
        slot_num = slot_num + 1'b1;
      end
    end
    if (!accept_s2_i) begin
      slot_vld  = 3'd0;
      slot_take = 3'd0;
    end
  end

  reg [2:0] slot_vld_s3_q;
  reg [5:0] slot_type_s3_q;
  reg [2:0] slot_lane_s3_q;
  reg [2:0] slot_take_s3_q;
  reg [5:0] slot_t2_s3_q;
  reg sor_s3_q;
  reg eor_s3_q;
  reg close_s3_q;
  reg bank_s3_q;
  reg [7:0] bin_s3_q;
  reg [ALS_STAMP_W-1:0] stamp_s3_q;
  reg [2*ALS_Y_W-1:0] y1_s3_q;
  reg [ALS_Y_W-1:0] y1_prev_s3_q;
  reg [ALS_Y2_W-1:0] y2_s3_q;
  reg [2:0] vld2_s3_q;
  reg first_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_vld_s3_q <= 3'd0;
      slot_type_s3_q <= 6'd0;
      slot_lane_s3_q <= 3'd0;
      slot_take_s3_q <= 3'd0;
      slot_t2_s3_q <= 6'd0;
      sor_s3_q <= 1'b0;
      eor_s3_q <= 1'b0;
      close_s3_q <= 1'b0;
      bank_s3_q <= 1'b0;
      bin_s3_q <= 8'd0;
      stamp_s3_q <= {ALS_STAMP_W{1'b0}};
      y1_s3_q <= {2 * ALS_Y_W{1'b0}};
      y1_prev_s3_q <= {ALS_Y_W{1'b0}};
      y2_s3_q <= {ALS_Y2_W{1'b0}};
      vld2_s3_q <= 3'd0;
      first_s3_q <= 1'b0;
    end else begin
      slot_vld_s3_q <= slot_vld;
      slot_type_s3_q <= slot_type;
      slot_lane_s3_q <= slot_lane;
      slot_take_s3_q <= slot_take;
      slot_t2_s3_q <= slot_t2;
      sor_s3_q <= sor_s2_i && accept_s2_i;
      eor_s3_q <= eor_s2_i;
      close_s3_q <= eor_s3_q;
      bin_s3_q <= bin_s2_i;
      y1_prev_s3_q <= y1_prev_s2_i;
      y2_s3_q <= y2_s2_i;
      vld2_s3_q <= accept_s2_i ? vld2_s2_i : 3'd0;
      first_s3_q <= sor_s2_i;
      if (accept_s2_i) begin
        bank_s3_q  <= bank_s2_i;
        stamp_s3_q <= stamp_s2_i;
        y1_s3_q    <= y1_s2_i;
      end
    end
  end

  // track-1 side of the records with framing flags
  reg [3*ALS_SR_W-1:0] rec;
  reg [ALS_SR_W-1:0] one;
  reg [1:0] slot_kind;
  reg lane;
  always @* begin
    rec = {3 * ALS_SR_W{1'b0}};
    for (n = 0; n < 3; n = n + 1) begin
      slot_kind = slot_type_s3_q[2*n+:2];
      lane = slot_lane_s3_q[n];
      one = {ALS_SR_W{1'b0}};
      one[ALS_SR_TYPE_LSB+:2] = slot_kind;
      if (slot_kind == ALS_ST_NORMAL) begin
        one[ALS_SR_BIN_LSB+:ALS_BIN_W] = bin_s3_q[4*lane+:4];
      end
      one[ALS_SR_BANK] = bank_s3_q;
      one[ALS_SR_SOR]  = sor_s3_q && n == 0;
      if (slot_kind != ALS_ST_SLIP2) begin
        one[ALS_SR_DAT1] = dat1_s3_i[lane];
        one[ALS_SR_FIRST1] = first1_s3_i[lane];
        one[ALS_SR_LAST1] = last1_s3_i[lane];
        one[ALS_SR_ED1] = ed1_s3_i[lane];
        one[ALS_SR_Y1_LSB+:ALS_Y_W] = lane ? y1_s3_q[ALS_Y_W-1:0] : y1_prev_s3_q;
      end
      one[ALS_SR_STAMP_LSB+:ALS_STAMP_W] = stamp_s3_q;
      rec[n*ALS_SR_W+:ALS_SR_W] = one;
    end

    // closing track-1 slip on the last y1 sample, alone because no step is accepted after a read ends
    if (close_s3_q) begin
      one = {ALS_SR_W{1'b0}};
      one[ALS_SR_TYPE_LSB+:2] = ALS_ST_SLIP1;
      one[ALS_SR_BANK] = bank_s3_q;
      one[ALS_SR_EOR] = 1'b1;
      one[ALS_SR_STAMP_LSB+:ALS_STAMP_W] = stamp_s3_q;
      one[ALS_SR_Y1_LSB+:ALS_Y_W] = y1_s3_q[ALS_Y_W+:ALS_Y_W];
      rec[0+:ALS_SR_W] = one;
    end
  end

  reg [2:0] slot_vld_s4_q;
  reg [5:0] slot_type_s4_q;
  reg [2:0] slot_lane_s4_q;
  reg [2:0] slot_take_s4_q;
  reg [5:0] slot_t2_s4_q;
  reg close_s4_q;
  reg [3*ALS_SR_W-1:0] rec_s4_q;
  reg [ALS_Y2_W-1:0] y2_s4_q;
  reg [2:0] vld2_s4_q;
  reg [2:0] dat2_s4_q;
  reg [2:0] first2_s4_q;
  reg [2:0] last2_s4_q;
  reg [2:0] ed2_s4_q;
  reg first_s4_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_vld_s4_q <= 3'd0;
      slot_type_s4_q <= 6'd0;
      slot_lane_s4_q <= 3'd0;
      slot_take_s4_q <= 3'd0;
      slot_t2_s4_q <= 6'd0;
      close_s4_q <= 1'b0;
      rec_s4_q <= {3 * ALS_SR_W{1'b0}};
      y2_s4_q <= {ALS_Y2_W{1'b0}};
      vld2_s4_q <= 3'd0;
      dat2_s4_q <= 3'd0;
      first2_s4_q <= 3'd0;
      last2_s4_q <= 3'd0;
      ed2_s4_q <= 3'd0;
      first_s4_q <= 1'b0;
    end else begin
      slot_vld_s4_q <= slot_vld_s3_q | {2'b00, close_s3_q};
      slot_type_s4_q <= slot_type_s3_q;
      slot_lane_s4_q <= slot_lane_s3_q;
      slot_take_s4_q <= slot_take_s3_q;
      slot_t2_s4_q <= slot_t2_s3_q;
      close_s4_q <= close_s3_q;
      rec_s4_q <= rec;
      y2_s4_q <= y2_s3_q;
      vld2_s4_q <= vld2_s3_q;
      dat2_s4_q <= dat2_s3_i;
      first2_s4_q <= first2_s3_i;
      last2_s4_q <= last2_s3_i;
      ed2_s4_q <= ed2_s3_i;
      first_s4_q <= first_s3_q;
    end
  end

  // track-1 known bits, none on the closing step
  reg [3*ALS_SR_W-1:0] rec_s4;
  reg [1:0] slot_kind_s4;
  reg lane_s4;
  always @* begin
    rec_s4 = rec_s4_q;
    for (m = 0; m < 3; m = m + 1) begin
      slot_kind_s4 = slot_type_s4_q[2*m+:2];
      lane_s4 = slot_lane_s4_q[m];
      if (slot_kind_s4 != ALS_ST_SLIP2 && !close_s4_q) begin
        rec_s4[m*ALS_SR_W+ALS_SR_KB1] = kb1_s4_i[lane_s4];
        rec_s4[m*ALS_SR_W+ALS_SR_KV1] = kv1_s4_i[lane_s4];
      end
    end
  end

  // track-2 samples of the cycle with their flags and known bits
  reg [ALS_T2_LANES*ENTRY_W-1:0] entry_s4;
  always @* begin
    for (e = 0; e < ALS_T2_LANES; e = e + 1) begin
      entry_s4[e*ENTRY_W+ENTRY_Y+:ALS_Y_W] = y2_s4_q[8*e+:8];
      entry_s4[e*ENTRY_W+ENTRY_DAT] = dat2_s4_q[e];
      entry_s4[e*ENTRY_W+ENTRY_FIRST] = first2_s4_q[e];
      entry_s4[e*ENTRY_W+ENTRY_LAST] = last2_s4_q[e];
      entry_s4[e*ENTRY_W+ENTRY_KB] = kb2_s4_i[e];
      entry_s4[e*ENTRY_W+ENTRY_KV] = kv2_s4_i[e];
      entry_s4[e*ENTRY_W+ENTRY_ED] = ed2_s4_q[e];
    end
  end

  wire [1:0] in_num_s4 = {1'b0, vld2_s4_q[0]} + {1'b0, vld2_s4_q[1]} + {1'b0, vld2_s4_q[2]};

  // The track-1 side waits one cycle here. A step needs the track-2 sample five samples after its
  // partner, which after a track-1 slip arrives with the next cycle's samples.
  reg [2:0] slot_vld_s5_q;
  reg [2:0] slot_take_s5_q;
  reg [5:0] slot_t2_s5_q;
  reg close_s5_q;
  reg [3*ALS_SR_W-1:0] rec_s5_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_vld_s5_q <= 3'd0;
      slot_take_s5_q <= 3'd0;
      slot_t2_s5_q <= 6'd0;
      close_s5_q <= 1'b0;
      rec_s5_q <= {3 * ALS_SR_W{1'b0}};
    end else begin
      slot_vld_s5_q <= slot_vld_s4_q;
      slot_take_s5_q <= slot_take_s4_q;
      slot_t2_s5_q <= slot_t2_s4_q;
      close_s5_q <= close_s4_q;
      rec_s5_q <= rec_s4;
    end
  end

  // track-2 queue, oldest sample first. The samples of a new read join only after the old one closed.
  reg [QUEUE_DEPTH*ENTRY_W-1:0] queue_q;
  reg [2:0] queue_num_q;

  reg [VIEW_DEPTH*ENTRY_W-1:0] view;
  reg [3:0] view_num;
  always @* begin
    view = {VIEW_DEPTH * ENTRY_W{1'b0}};
    view[QUEUE_DEPTH*ENTRY_W-1:0] = queue_q;
    for (v = 0; v < ALS_T2_LANES; v = v + 1) begin
      if (!first_s4_q && v < in_num_s4) begin
        view[(v+{29'd0, queue_num_q})*ENTRY_W+:ENTRY_W] = entry_s4[v*ENTRY_W+:ENTRY_W];
      end
    end
    view_num = {1'b0, queue_num_q} + (first_s4_q ? 4'd0 : {2'b00, in_num_s4});
  end

  // records with their track-2 samples
  reg [2:0] rec_vld;
  reg [3*ALS_SR_W-1:0] rec_out;
  reg [ALS_SR_W-1:0] cur;
  reg [ENTRY_W-1:0] entry;
  reg [1:0] t2;
  reg [3:0] take_num;
  reg tail;
  always @* begin
    rec_vld = slot_vld_s5_q;
    rec_out = rec_s5_q;
    take_num = 4'd0;
    tail = 1'b0;
    entry = {ENTRY_W{1'b0}};
    for (r = 0; r < 3; r = r + 1) begin
      cur = rec_s5_q[r*ALS_SR_W+:ALS_SR_W];
      t2  = slot_t2_s5_q[2*r+:2];
      if (slot_take_s5_q[r]) begin
        if ({2'b00, t2} < view_num) begin
          entry = view[t2*ENTRY_W+:ENTRY_W];
          cur[ALS_SR_DAT2] = entry[ENTRY_DAT];
          cur[ALS_SR_FIRST2] = entry[ENTRY_FIRST];
          cur[ALS_SR_LAST2] = entry[ENTRY_LAST];
          cur[ALS_SR_KB2] = entry[ENTRY_KB];
          cur[ALS_SR_KV2] = entry[ENTRY_KV];
          cur[ALS_SR_ED2] = entry[ENTRY_ED];
          cur[ALS_SR_Y2_LSB+:ALS_Y_W] = entry[ENTRY_Y+:ALS_Y_W];
          take_num = take_num + 1'b1;
        end else begin
          // last step of a read without its sample: it adds the track-1 bit alone
          cur[ALS_SR_TYPE_LSB+:2] = ALS_ST_SLIP1;
          cur[ALS_SR_BIN_LSB+:ALS_BIN_W] = {ALS_BIN_W{1'b0}};
        end
      end
      rec_out[r*ALS_SR_W+:ALS_SR_W] = cur;
    end

    // a sample left at the end becomes a track-2 slip step ahead of the closing step
    if (close_s5_q && view_num != 0) begin
      cur = {ALS_SR_W{1'b0}};
      entry = view[0+:ENTRY_W];
      cur[ALS_SR_TYPE_LSB+:2] = ALS_ST_SLIP2;
      cur[ALS_SR_BANK] = rec_s5_q[ALS_SR_BANK];
      cur[ALS_SR_STAMP_LSB+:ALS_STAMP_W] = rec_s5_q[ALS_SR_STAMP_LSB+:ALS_STAMP_W];
      cur[ALS_SR_DAT2] = entry[ENTRY_DAT];
      cur[ALS_SR_FIRST2] = entry[ENTRY_FIRST];
      cur[ALS_SR_LAST2] = entry[ENTRY_LAST];
      cur[ALS_SR_KB2] = entry[ENTRY_KB];
      cur[ALS_SR_KV2] = entry[ENTRY_KV];
      cur[ALS_SR_ED2] = entry[ENTRY_ED];
      cur[ALS_SR_Y2_LSB+:ALS_Y_W] = entry[ENTRY_Y+:ALS_Y_W];
      rec_out[ALS_SR_W+:ALS_SR_W] = rec_s5_q[0+:ALS_SR_W];
      rec_out[0+:ALS_SR_W] = cur;
      rec_vld = 3'b011;
      tail = 1'b1;
    end
  end

  always @* begin
    rec_vld_s5_o = rec_vld;
    rec_s5_o = rec_out;
  end

  assign tail_s5_o = tail;

  // queue update
  reg [QUEUE_DEPTH*ENTRY_W-1:0] queue_next;
  reg [3:0] left_num;
  always @* begin
    left_num   = view_num - take_num;
    queue_next = {QUEUE_DEPTH * ENTRY_W{1'b0}};
    for (q = 0; q < QUEUE_DEPTH; q = q + 1) begin
      if (q + {28'd0, take_num} < VIEW_DEPTH) begin
        queue_next[q*ENTRY_W+:ENTRY_W] = view[(q+{28'd0, take_num})*ENTRY_W+:ENTRY_W];
      end
    end
    if (first_s4_q) begin
      queue_next = {QUEUE_DEPTH * ENTRY_W{1'b0}};
      queue_next[ALS_T2_LANES*ENTRY_W-1:0] = entry_s4;
      left_num = {2'b00, in_num_s4};
    end else if (close_s5_q) begin
      left_num = 4'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= {QUEUE_DEPTH * ENTRY_W{1'b0}};
      queue_num_q <= 3'd0;
    end else begin
      queue_q <= queue_next;
      queue_num_q <= (left_num > QUEUE_DEPTH[3:0]) ? QUEUE_DEPTH[2:0] : left_num[2:0];
    end
  end

endmodule
