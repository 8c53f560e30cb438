module als_itr_nco (
    input wire clk,
    input wire rst_n,

    input wire        eq_xrd_i,
    input wire        eq_xsor_i,
    input wire [27:0] itr_w_s2_i,

    output reg [ 3:0] itr_kind_s4_o,
    output reg [ 2:0] itr_count_s4_o,
    output reg [ 3:0] itr_pick_s4_o,
    output reg [83:0] itr_pos_s4_o
);

  `include "als_defs.vh"

  // Thresholds are kept three bits wider than tau so that no loop word can wrap a comparison.
  localparam integer XW = ALS_TAU_W + 3;
  localparam signed [XW-1:0] ONE = 1 <<< ALS_TAU_FRAC;
  localparam signed [XW-1:0] EIGHTH = 1 <<< (ALS_TAU_FRAC - 3);
  localparam signed [XW-1:0] HALF = 1 <<< (ALS_TAU_FRAC - 1);
  localparam signed [XW-1:0] SLIP2_AT = ONE + EIGHTH;
  localparam signed [XW-1:0] SLIP1_AT = -EIGHTH;
  localparam signed [XW-1:0] TAU_LO = -3 * EIGHTH;
  localparam signed [XW-1:0] TAU_HI = ONE + 3 * EIGHTH - 1;
  localparam [ALS_TAU_W-1:0] ONE_T = ONE[ALS_TAU_W-1:0];
  localparam [ALS_TAU_W-1:0] TWO_T = 2 * ONE_T;
  localparam [ALS_TAU_W-1:0] LO_T = TAU_LO[ALS_TAU_W-1:0];
  localparam [ALS_TAU_W-1:0] HI_T = TAU_HI[ALS_TAU_W-1:0];
  localparam [ALS_TAU_W-1:0] LO_SLIP_T = LO_T + ONE_T;
  localparam [ALS_TAU_W-1:0] POS_LO_T = ONE_T - LO_T;
  localparam [ALS_TAU_W-1:0] POS_HI_T = ONE_T - HI_T;

  localparam integer GUARD_W = $clog2(ALS_SLIP_GAP);
  localparam [GUARD_W-1:0] GUARD_TWO = 2;
  localparam integer GAP_LESS_ONE = ALS_SLIP_GAP - 1;
  localparam integer GAP_LESS_TWO = ALS_SLIP_GAP - 2;
  localparam [GUARD_W-1:0] GUARD_SET = GAP_LESS_ONE[GUARD_W-1:0];
  localparam [GUARD_W-1:0] GUARD_SET_LANE0 = GAP_LESS_TWO[GUARD_W-1:0];

  // thresholds for the cycle
  wire signed [XW-1:0] w_use = eq_xsor_i ? {XW{1'b0}} : {{(XW - ALS_TAU_W) {itr_w_s2_i[ALS_TAU_W-1]}}, itr_w_s2_i};

  // offsets need only tau's own width, because they are added modulo its range
  wire [ALS_TAU_W-1:0] w_short = eq_xsor_i ? {ALS_TAU_W{1'b0}} : itr_w_s2_i;

  reg signed [XW-1:0] b1_s3;
  reg signed [XW-1:0] c1_s3;
  reg signed [XW-1:0] lo1_s3;
  reg signed [XW-1:0] hi1_s3;
  reg signed [XW-1:0] lo2_s3;
  reg signed [XW-1:0] hi2_s3;
  reg signed [XW-1:0] lo3_s3;
  reg [ALS_TAU_W-1:0] e1_s3;
  reg [ALS_TAU_W-1:0] e2_s3;
  reg [ALS_TAU_W-1:0] e3_s3;
  reg [ALS_TAU_W-1:0] f1_s3;
  reg [ALS_TAU_W-1:0] f2_s3;
  reg [ALS_TAU_W-1:0] lo_hold_s3;
  reg [ALS_TAU_W-1:0] hi_hold_s3;
  reg [ALS_TAU_W-1:0] hi_slip_s3;
  reg [ALS_TAU_W-1:0] hi_pos_s3;
  reg rd_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_s3 <= {XW{1'b0}};
      c1_s3 <= {XW{1'b0}};
      lo1_s3 <= {XW{1'b0}};
      hi1_s3 <= {XW{1'b0}};
      lo2_s3 <= {XW{1'b0}};
      hi2_s3 <= {XW{1'b0}};
      lo3_s3 <= {XW{1'b0}};
      e1_s3 <= {ALS_TAU_W{1'b0}};
      e2_s3 <= {ALS_TAU_W{1'b0}};
      e3_s3 <= {ALS_TAU_W{1'b0}};
      f1_s3 <= {ALS_TAU_W{1'b0}};
      f2_s3 <= {ALS_TAU_W{1'b0}};
      lo_hold_s3 <= {ALS_TAU_W{1'b0}};
      hi_hold_s3 <= {ALS_TAU_W{1'b0}};
      hi_slip_s3 <= {ALS_TAU_W{1'b0}};
      hi_pos_s3 <= {ALS_TAU_W{1'b0}};
      rd_s3 <= 1'b0;
    end else begin
      b1_s3 <= ONE + EIGHTH - w_use;
      c1_s3 <= -EIGHTH - w_use;
      lo1_s3 <= TAU_LO - w_use;
      hi1_s3 <= TAU_HI - w_use;
      lo2_s3 <= TAU_LO - (w_use <<< 1);
      hi2_s3 <= TAU_HI - (w_use <<< 1);
      lo3_s3 <= TAU_LO + ONE - w_use - (w_use <<< 1);
      e1_s3 <= ONE_T + w_short;
      e2_s3 <= w_short << 1;
      e3_s3 <= w_short + (w_short << 1) - ONE_T;
      f1_s3 <= ONE_T - w_short;
      f2_s3 <= TWO_T - (w_short << 1);
      lo_hold_s3 <= w_use < 0 ? LO_T : LO_T + w_short;
      hi_hold_s3 <= w_use > 0 ? HI_T : HI_T + w_short;
      hi_slip_s3 <= HI_T - ONE_T + (w_short << 1);
      hi_pos_s3 <= TWO_T - HI_T - w_short;
      rd_s3 <= eq_xrd_i;
    end
  end

  // Slip decisions, compared in parallel against every threshold. The guard count holds off every wrap
  // for 63 bits after a slip, and tau is clamped to its range meanwhile instead.
  reg         [ALS_TAU_W-1:0] tau_q;
  reg         [  GUARD_W-1:0] guard_q;
  wire signed [       XW-1:0] tau = {{(XW - ALS_TAU_W) {tau_q[ALS_TAU_W-1]}}, tau_q};

  wire                        guard_0 = guard_q != {GUARD_W{1'b0}};
  wire                        guard_more = guard_q >= GUARD_TWO;
  wire                        slip2_0 = !guard_0 && tau >= SLIP2_AT;
  wire                        slip1_0 = !guard_0 && tau < SLIP1_AT;
  wire                        slip_0 = slip2_0 || slip1_0;
  wire                        guard_1 = guard_more || slip_0;
  wire                        slip2_1 = !guard_1 && tau >= b1_s3;
  wire                        slip1_1 = !guard_1 && tau < c1_s3;
  wire                        slip_1 = slip2_1 || slip1_1;

  // lane 0 held at a bound of the guard range
  wire                        low_0 = guard_0 && tau < lo1_s3;
  wire                        high_0 = guard_0 && tau > hi1_s3;

  wire        [          1:0] count_0 = slip2_0 ? 2'd2 : (slip1_0 ? 2'd0 : 2'd1);
  wire        [          1:0] count_1 = slip2_1 ? 2'd2 : (slip1_1 ? 2'd0 : 2'd1);
  wire        [          2:0] count = {1'b0, count_0} + {1'b0, count_1};

  // every candidate end phase and sample position
  wire        [ALS_TAU_W-1:0] end_1 = tau_q + e1_s3;
  wire        [ALS_TAU_W-1:0] end_2 = tau_q + e2_s3;
  wire        [ALS_TAU_W-1:0] end_3 = tau_q + e3_s3;
  wire        [ALS_TAU_W-1:0] pos_0 = -tau_q;
  wire        [ALS_TAU_W-1:0] pos_1 = low_0 ? POS_LO_T : (high_0 ? POS_HI_T : f1_s3 - tau_q);
  wire        [ALS_TAU_W-1:0] pos_2 = high_0 ? hi_pos_s3 : f2_s3 - tau_q;

  reg         [ALS_TAU_W-1:0] tau_end;
  reg         [  GUARD_W-1:0] guard_end;

  always @(*) begin
    if (slip2_0) begin
      tau_end = tau < lo3_s3 ? LO_T : end_3;
    end else if (slip1_0) begin
      tau_end = end_1;
    end else if (slip2_1) begin
      tau_end = high_0 ? hi_slip_s3 : end_3;
    end else if (slip1_1) begin
      tau_end = low_0 ? LO_SLIP_T : end_1;
    end else if (low_0) begin
      tau_end = lo_hold_s3;
    end else if (high_0) begin
      tau_end = hi_hold_s3;
    end else if (tau < lo2_s3) begin
      tau_end = LO_T;
    end else if (tau > hi2_s3) begin
      tau_end = HI_T;
    end else begin
      tau_end = end_2;
    end
    if (guard_more) begin
      guard_end = guard_q - GUARD_TWO;
    end else if (slip_0) begin
      guard_end = GUARD_SET_LANE0;
    end else if (slip_1) begin
      guard_end = GUARD_SET;
    end else begin
      guard_end = {GUARD_W{1'b0}};
    end
  end

  // phase register and guard count, set up by the start of the next read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_q   <= HALF[ALS_TAU_W-1:0];
      guard_q <= {GUARD_W{1'b0}};
    end else if (eq_xsor_i) begin
      tau_q   <= HALF[ALS_TAU_W-1:0];
      guard_q <= {GUARD_W{1'b0}};
    end else if (rd_s3) begin
      tau_q   <= tau_end;
      guard_q <= guard_end;
    end
  end

  // decisions of the cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_kind_s4_o  <= 4'd0;
      itr_count_s4_o <= 3'd0;
      itr_pick_s4_o  <= 4'd0;
      itr_pos_s4_o   <= {3 * ALS_TAU_W{1'b0}};
    end else begin
      if (rd_s3) begin
        itr_kind_s4_o[1:0] <= slip1_0 ? ALS_ST_SLIP1[1:0] : (slip2_0 ? ALS_ST_SLIP2[1:0] : ALS_ST_NORMAL[1:0]);
        itr_kind_s4_o[3:2] <= slip1_1 ? ALS_ST_SLIP1[1:0] : (slip2_1 ? ALS_ST_SLIP2[1:0] : ALS_ST_NORMAL[1:0]);
        itr_count_s4_o <= count;
      end else begin
        itr_kind_s4_o  <= 4'd0;
        itr_count_s4_o <= 3'd0;
      end
      itr_pick_s4_o[1:0] <= {1'b0, slip2_0};
      itr_pick_s4_o[3:2] <= count_0 + {1'b0, slip2_1};
      itr_pos_s4_o <= {pos_2, pos_1, pos_0};
    end
  end

endmodule
