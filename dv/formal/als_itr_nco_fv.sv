module als_itr_nco_fv (
    input wire        clk,
    input wire        rst_n_free,
    input wire        xrd,
    input wire        xsor,
    input wire [27:0] w
);

  `include "als_defs.vh"

  localparam integer GAP_W = 8;
  localparam [GAP_W-1:0] GAP = ALS_SLIP_GAP;
  localparam integer PW = ALS_TAU_W + 2;
  localparam signed [PW-1:0] ONE = 1 <<< ALS_TAU_FRAC;
  localparam signed [PW-1:0] W_MAX = ALS_LOOP_W_MAX;
  localparam signed [PW-1:0] TAU_LO = -(3 <<< (ALS_TAU_FRAC - 3));
  localparam signed [PW-1:0] TAU_HI = (11 <<< (ALS_TAU_FRAC - 3)) - 1;

  // reset in the first cycle, then at any time
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  wire rst_n = rst_n_free && !init_q;

  // the loop word never leaves its clamp
  always @* begin
    assume ($signed(w) >= -ALS_LOOP_W_MAX && $signed(w) <= ALS_LOOP_W_MAX);
  end

  wire [3:0] kind;
  wire [2:0] count;
  wire [3:0] pick;
  wire [3*ALS_TAU_W-1:0] pos;

  als_itr_nco dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .eq_xrd_i      (xrd),
      .eq_xsor_i     (xsor),
      .itr_w_s2_i    (w),
      .itr_kind_s4_o (kind),
      .itr_count_s4_o(count),
      .itr_pick_s4_o (pick),
      .itr_pos_s4_o  (pos)
  );

  // read flags and loop word aligned to the decisions
  wire rd_s3 = dut.rd_s3;
  reg rd_s4_q;
  reg sor_s3_q;
  reg sor_s4_q;
  reg signed [PW-1:0] w_s3_q;
  reg signed [PW-1:0] w_s4_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s4_q  <= 1'b0;
      sor_s3_q <= 1'b0;
      sor_s4_q <= 1'b0;
      w_s3_q   <= {PW{1'b0}};
      w_s4_q   <= {PW{1'b0}};
    end else begin
      rd_s4_q  <= rd_s3;
      sor_s3_q <= xsor;
      sor_s4_q <= sor_s3_q;
      w_s3_q   <= xsor ? {PW{1'b0}} : {{(PW - ALS_TAU_W) {w[ALS_TAU_W-1]}}, w};
      w_s4_q   <= w_s3_q;
    end
  end

  // samples of each lane and their positions
  wire [1:0] kind0 = kind[1:0];
  wire [1:0] kind1 = kind[3:2];
  wire slip0 = kind0 != ALS_ST_NORMAL;
  wire slip1 = kind1 != ALS_ST_NORMAL;
  wire [2:0] samples0 = kind0 == ALS_ST_NORMAL ? 3'd1 : (kind0 == ALS_ST_SLIP2 ? 3'd2 : 3'd0);
  wire [2:0] samples1 = kind1 == ALS_ST_NORMAL ? 3'd1 : (kind1 == ALS_ST_SLIP2 ? 3'd2 : 3'd0);

  wire signed [PW-1:0] pos0 = $signed(pos[0+:ALS_TAU_W]);
  wire signed [PW-1:0] pos1 = $signed(pos[ALS_TAU_W+:ALS_TAU_W]);
  wire signed [PW-1:0] pos2 = $signed(pos[2*ALS_TAU_W+:ALS_TAU_W]);
  wire signed [PW-1:0] pos_last = count == 3'd3 ? pos2 : (count == 3'd2 ? pos1 : pos0);

  // one word apart, give or take the clamp of the guard
  function automatic step_ok(input signed [PW-1:0] step, input signed [PW-1:0] word);
    step_ok = step >= ONE - (word > 0 ? word : 0) && step <= ONE - (word < 0 ? word : 0);
  endfunction

  // track-1 bits from the last slip to lane 0 of the cycle, held at the gap
  reg [GAP_W-1:0] since_q;

  wire [GAP_W-1:0] base = sor_s4_q ? GAP : since_q;
  wire [GAP_W-1:0] gap1 = slip0 ? 8'd1 : base + 8'd1;
  wire [GAP_W-1:0] ahead = base > GAP - 8'd2 ? GAP : base + 8'd2;
  wire [GAP_W-1:0] since_d = !rd_s4_q ? base : (slip1 ? 8'd1 : (slip0 ? 8'd2 : ahead));

  // last sample of the read so far, relative to lane 0 of the next read cycle
  reg has_q;
  reg signed [PW-1:0] last_q;
  reg signed [PW-1:0] last_w_q;

  wire has = !sor_s4_q && has_q;
  wire has_d = rd_s4_q || has;
  wire signed [PW-1:0] last_d = rd_s4_q ? pos_last - 2 * ONE : last_q;
  wire signed [PW-1:0] last_w_d = rd_s4_q ? w_s4_q : last_w_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q  <= GAP;
      has_q    <= 1'b0;
      last_q   <= {PW{1'b0}};
      last_w_q <= {PW{1'b0}};
    end else begin
      since_q  <= since_d;
      has_q    <= has_d;
      last_q   <= last_d;
      last_w_q <= last_w_d;
    end
  end

  // guard count and phase that the next decisions start from
  wire [GAP_W-1:0] guard = dut.guard_q;
  wire signed [PW-1:0] tau = $signed(dut.tau_q);
  wire [GAP_W-1:0] guard_expect = since_d >= GAP ? 8'd0 : GAP - since_d;

  always @* begin
    if (rst_n) begin
      // spacing and one slip a cycle
      assert (!(slip0 && slip1));
      assert (!slip0 || base >= GAP);
      assert (!slip1 || gap1 >= GAP);

      // kinds, counts and picks
      assert (rd_s4_q || kind == 4'd0);
      assert (kind0 != ALS_ST_PAD && kind1 != ALS_ST_PAD);
      assert (!rd_s4_q || count == samples0 + samples1);
      assert (!rd_s4_q || (count >= 3'd1 && count <= 3'd3));
      assert (!rd_s4_q || kind0 == ALS_ST_SLIP1 || pick[1:0] == samples0 - 3'd1);
      assert (!rd_s4_q || kind1 == ALS_ST_SLIP1 || pick[3:2] == samples0 + samples1 - 3'd1);

      // every sample one word after the one before it, within the cycle and across cycles
      assert (!rd_s4_q || count < 3'd2 || step_ok(pos1 - pos0, w_s4_q));
      assert (!rd_s4_q || count < 3'd3 || step_ok(pos2 - pos1, w_s4_q));
      assert (!rd_s4_q || !has || step_ok(pos0 - last_q, last_w_q));

      // phase range
      assert (tau >= TAU_LO && tau <= TAU_HI);

      // inductive strengthening: the guard and the next first sample follow the history
      assert (since_q <= GAP);
      assert (sor_s3_q ? guard == 8'd0 : guard == guard_expect);
      assert (sor_s3_q || !has_d || step_ok(-tau - last_d, last_w_d));
    end
  end

`ifdef CHECK_reach
  // slips exactly at the gap and both bounds of the guard range are reachable
  reg  [GAP_W-1:0] distance_q;
  wire [GAP_W-1:0] distance = sor_s4_q ? 8'd255 : distance_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      distance_q <= 8'd255;
    end else if (rd_s4_q) begin
      distance_q <= slip1 ? 8'd1 : (slip0 ? 8'd2 : (distance > 8'd252 ? 8'd255 : distance + 8'd2));
    end else begin
      distance_q <= distance;
    end
  end

  always @* if (rst_n) cover (slip0 && distance == GAP);
  always @* if (rst_n) cover (slip1 && !slip0 && distance + 8'd1 == GAP);
  always @* if (rst_n) cover (guard != 8'd0 && tau == TAU_LO);
  always @* if (rst_n) cover (guard != 8'd0 && tau == TAU_HI);
`endif

endmodule
