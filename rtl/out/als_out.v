module als_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] det_vld_i,
    input  wire [61:0] det_rec_i,
    input  wire [27:0] det_llr1_i,
    input  wire [27:0] det_llr2_i,
    input  wire [ 9:0] csr_latency_i,
    input  wire [ 7:0] csr_llr_scale_i,
    output wire        t1_tvalid_o,
    input  wire        t1_tready_i,
    output wire [15:0] t1_tdata_o,
    output wire [ 1:0] t1_tkeep_o,
    output wire        t1_tlast_o,
    output wire        t2_tvalid_o,
    input  wire        t2_tready_i,
    output wire [15:0] t2_tdata_o,
    output wire [ 1:0] t2_tkeep_o,
    output wire        t2_tlast_o,
    output wire        out_late1_o,
    output wire        out_late2_o,
    output wire        out_drop1_o,
    output wire        out_drop2_o,
    output wire        out_enddrop1_o,
    output wire        out_enddrop2_o,
    output wire        out_busy_o
);

  `include "als_defs.vh"

  localparam integer RW = ALS_SR_CTL_W;
  localparam integer LW = ALS_OUT_LLR_W;
  localparam integer DW = ALS_STAMP_W;
  localparam [1:0] TYPE_NORMAL = ALS_ST_NORMAL;
  localparam [1:0] TYPE_SLIP2 = ALS_ST_SLIP2;
  localparam [1:0] TYPE_SLIP1 = ALS_ST_SLIP1;

  reg [DW-1:0] now_q;

  // cycle count, same as every other unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {DW{1'b0}};
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // bits of each track in each lane
  wire [1:0] bit1_s0;
  wire [1:0] bit2_s0;
  wire [1:0] first1_s0;
  wire [1:0] first2_s0;
  wire [1:0] last1_s0;
  wire [1:0] last2_s0;
  wire [2*DW-1:0] due_s0;
  wire [2*LW-1:0] llr1_s1;
  wire [2*LW-1:0] llr2_s1;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [RW-1:0] rec = det_rec_i[lane*RW+:RW];
      wire [1:0] kind = rec[ALS_SR_TYPE_LSB+:2];
      wire adv1 = (kind == TYPE_NORMAL) || (kind == TYPE_SLIP1);
      wire adv2 = (kind == TYPE_NORMAL) || (kind == TYPE_SLIP2);
      wire [DW-1:0] stamp = rec[ALS_SR_STAMP_LSB+:DW];

      assign bit1_s0[lane] = det_vld_i[lane] && adv1 && rec[ALS_SR_DAT1];
      assign bit2_s0[lane] = det_vld_i[lane] && adv2 && rec[ALS_SR_DAT2];
      assign first1_s0[lane] = rec[ALS_SR_FIRST1];
      assign first2_s0[lane] = rec[ALS_SR_FIRST2];
      assign last1_s0[lane] = rec[ALS_SR_LAST1];
      assign last2_s0[lane] = rec[ALS_SR_LAST2];
      assign due_s0[lane*DW+:DW] = stamp + {{(DW - ALS_LATENCY_W) {1'b0}}, csr_latency_i};

      als_out_scale u_scale1 (
          .clk    (clk),
          .llr_i  (det_llr1_i[lane*ALS_LLR_W+:ALS_LLR_W]),
          .scale_i(csr_llr_scale_i),
          .llr_o  (llr1_s1[lane*LW+:LW])
      );

      als_out_scale u_scale2 (
          .clk    (clk),
          .llr_i  (det_llr2_i[lane*ALS_LLR_W+:ALS_LLR_W]),
          .scale_i(csr_llr_scale_i),
          .llr_o  (llr2_s1[lane*LW+:LW])
      );
    end
  endgenerate

  // flags beside the product register
  reg [1:0] bit1_s1;
  reg [1:0] bit2_s1;
  reg [3:0] mark1_s1;
  reg [3:0] mark2_s1;
  reg [2*DW-1:0] due_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit1_s1  <= 2'b00;
      bit2_s1  <= 2'b00;
      mark1_s1 <= 4'd0;
      mark2_s1 <= 4'd0;
    end else begin
      bit1_s1  <= bit1_s0;
      bit2_s1  <= bit2_s0;
      mark1_s1 <= {last1_s0, first1_s0};
      mark2_s1 <= {last2_s0, first2_s0};
    end
  end

  always @(posedge clk) begin
    due_s1 <= due_s0;
  end

  // track 1
  wire beat1_vld;
  wire [2*LW+1:0] beat1;
  wire beat1_first;
  wire [DW-1:0] beat1_due;
  wire beat1_spill;
  wire pack1_busy;
  wire stream1_busy;

  als_out_pack u_pack1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .bit_vld_i   (bit1_s1),
      .llr_i       (llr1_s1),
      .first_i     (mark1_s1[1:0]),
      .last_i      (mark1_s1[3:2]),
      .due_i       (due_s1),
      .beat_vld_o  (beat1_vld),
      .beat_o      (beat1),
      .beat_first_o(beat1_first),
      .beat_due_o  (beat1_due),
      .beat_spill_o(beat1_spill),
      .busy_o      (pack1_busy)
  );

  als_out_stream u_stream1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_i       (now_q),
      .beat_vld_i  (beat1_vld),
      .beat_i      (beat1),
      .beat_first_i(beat1_first),
      .beat_due_i  (beat1_due),
      .beat_spill_i(beat1_spill),
      .tvalid_o    (t1_tvalid_o),
      .tdata_o     (t1_tdata_o),
      .tkeep_o     (t1_tkeep_o),
      .tlast_o     (t1_tlast_o),
      .tready_i    (t1_tready_i),
      .late_o      (out_late1_o),
      .drop_o      (out_drop1_o),
      .enddrop_o   (out_enddrop1_o),
      .busy_o      (stream1_busy)
  );

  // track 2
  wire beat2_vld;
  wire [2*LW+1:0] beat2;
  wire beat2_first;
  wire [DW-1:0] beat2_due;
  wire beat2_spill;
  wire pack2_busy;
  wire stream2_busy;

  als_out_pack u_pack2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .bit_vld_i   (bit2_s1),
      .llr_i       (llr2_s1),
      .first_i     (mark2_s1[1:0]),
      .last_i      (mark2_s1[3:2]),
      .due_i       (due_s1),
      .beat_vld_o  (beat2_vld),
      .beat_o      (beat2),
      .beat_first_o(beat2_first),
      .beat_due_o  (beat2_due),
      .beat_spill_o(beat2_spill),
      .busy_o      (pack2_busy)
  );

  als_out_stream u_stream2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_i       (now_q),
      .beat_vld_i  (beat2_vld),
      .beat_i      (beat2),
      .beat_first_i(beat2_first),
      .beat_due_i  (beat2_due),
      .beat_spill_i(beat2_spill),
      .tvalid_o    (t2_tvalid_o),
      .tdata_o     (t2_tdata_o),
      .tkeep_o     (t2_tkeep_o),
      .tlast_o     (t2_tlast_o),
      .tready_i    (t2_tready_i),
      .late_o      (out_late2_o),
      .drop_o      (out_drop2_o),
      .enddrop_o   (out_enddrop2_o),
      .busy_o      (stream2_busy)
  );

  assign out_busy_o = (|bit1_s1) || (|bit2_s1) || pack1_busy || pack2_busy || stream1_busy ||
      stream2_busy;

endmodule
