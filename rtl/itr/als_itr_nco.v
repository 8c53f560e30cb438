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
  localparam signed [XW-1:0] TWO = 2 * ONE;
  localparam [ALS_TAU_W-1:0] ONE_T = ONE[ALS_TAU_W-1:0];
  localparam [ALS_TAU_W-1:0] TWO_T = TWO[ALS_TAU_W-1:0];
  localparam signed [XW-1:0] SLIP2_AT = ONE + EIGHTH;
  localparam signed [XW-1:0] SLIP1_AT = -EIGHTH;

  // thresholds for the cycle
  wire signed [XW-1:0] w_use = eq_xsor_i ? {XW{1'b0}} : {{(XW - ALS_TAU_W) {itr_w_s2_i[ALS_TAU_W-1]}}, itr_w_s2_i};

  // offsets need only tau's own width, because they are added modulo its range
  wire [ALS_TAU_W-1:0] w_short = eq_xsor_i ? {ALS_TAU_W{1'b0}} : itr_w_s2_i;

  reg signed [XW-1:0] a1_s3;
  reg signed [XW-1:0] b1_s3;
  reg signed [XW-1:0] b2_s3;
  reg signed [XW-1:0] c1_s3;
  reg signed [XW-1:0] c2_s3;
  reg signed [XW-1:0] c3_s3;
  reg [ALS_TAU_W-1:0] e1_s3;
  reg [ALS_TAU_W-1:0] e2_s3;
  reg [ALS_TAU_W-1:0] e3_s3;
  reg [ALS_TAU_W-1:0] e4_s3;
  reg [ALS_TAU_W-1:0] f1_s3;
  reg [ALS_TAU_W-1:0] f2_s3;
  reg rd_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_s3 <= {XW{1'b0}};
      b1_s3 <= {XW{1'b0}};
      b2_s3 <= {XW{1'b0}};
      c1_s3 <= {XW{1'b0}};
      c2_s3 <= {XW{1'b0}};
      c3_s3 <= {XW{1'b0}};
      e1_s3 <= {ALS_TAU_W{1'b0}};
      e2_s3 <= {ALS_TAU_W{1'b0}};
      e3_s3 <= {ALS_TAU_W{1'b0}};
      e4_s3 <= {ALS_TAU_W{1'b0}};
      f1_s3 <= {ALS_TAU_W{1'b0}};
      f2_s3 <= {ALS_TAU_W{1'b0}};
      rd_s3 <= 1'b0;
    end else begin
      a1_s3 <= ONE - EIGHTH - w_use;
      b1_s3 <= ONE + EIGHTH - w_use;
      b2_s3 <= 2 * ONE + EIGHTH - (w_use <<< 1);
      c1_s3 <= -EIGHTH - w_use;
      c2_s3 <= ONE - EIGHTH - (w_use <<< 1);
      c3_s3 <= 2 * ONE - EIGHTH - w_use - (w_use <<< 1);
      e1_s3 <= ONE_T + w_short;
      e2_s3 <= w_short << 1;
      e3_s3 <= w_short + (w_short << 1) - ONE_T;
      e4_s3 <= (w_short << 2) - TWO_T;
      f1_s3 <= ONE_T - w_short;
      f2_s3 <= TWO_T - (w_short << 1);
      rd_s3 <= eq_xrd_i;
    end
  end

  // slip decisions, compared in parallel against every threshold
  reg         [ALS_TAU_W-1:0] tau_q;
  wire signed [       XW-1:0] tau = {{(XW - ALS_TAU_W) {tau_q[ALS_TAU_W-1]}}, tau_q};

  wire                        slip2_0 = tau >= SLIP2_AT;
  wire                        slip1_0 = slip2_0 ? tau < a1_s3 : tau < SLIP1_AT;
  wire        [          1:0] count_0 = {1'b0, slip2_0} + {1'b0, !slip1_0};

  reg                         slip2_1;
  reg                         slip1_1;
  reg         [          2:0] count;

  always @(*) begin
    case (count_0)
      2'd0: slip2_1 = tau >= EIGHTH;
      2'd1: slip2_1 = tau >= b1_s3;
      default: slip2_1 = tau >= b2_s3;
    endcase
    case ({1'b0, count_0} + {2'b00, slip2_1})
      3'd0: slip1_1 = tau < -ONE - EIGHTH;
      3'd1: slip1_1 = tau < c1_s3;
      3'd2: slip1_1 = tau < c2_s3;
      default: slip1_1 = tau < c3_s3;
    endcase
    count = {1'b0, count_0} + {2'b00, slip2_1} + {2'b00, !slip1_1};
  end

  // every candidate end phase and sample position
  wire [ALS_TAU_W-1:0] end_0 = tau_q + TWO_T;
  wire [ALS_TAU_W-1:0] end_1 = tau_q + e1_s3;
  wire [ALS_TAU_W-1:0] end_2 = tau_q + e2_s3;
  wire [ALS_TAU_W-1:0] end_3 = tau_q + e3_s3;
  wire [ALS_TAU_W-1:0] end_4 = tau_q + e4_s3;
  wire [ALS_TAU_W-1:0] pos_0 = -tau_q;
  wire [ALS_TAU_W-1:0] pos_1 = f1_s3 - tau_q;
  wire [ALS_TAU_W-1:0] pos_2 = f2_s3 - tau_q;

  reg  [ALS_TAU_W-1:0] tau_end;

  always @(*) begin
    case (count)
      3'd0: tau_end = end_0;
      3'd1: tau_end = end_1;
      3'd2: tau_end = end_2;
      3'd3: tau_end = end_3;
      default: tau_end = end_4;
    endcase
  end

  // phase register, set to one half by the start of the next read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_q <= HALF[ALS_TAU_W-1:0];
    end else if (eq_xsor_i) begin
      tau_q <= HALF[ALS_TAU_W-1:0];
    end else if (rd_s3) begin
      tau_q <= tau_end;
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
