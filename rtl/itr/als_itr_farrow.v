module als_itr_farrow (
    input wire clk,
    input wire rst_n,

    input wire [13:0] eq_x_i,

    input wire [29:0] itr_pos_s4_i,
    input wire [ 2:0] itr_lane_s4_i,

    output reg [23:0] itr_r_s8_o
);

  `include "als_defs.vh"

  localparam integer LANES = ALS_T2_LANES;
  localparam integer SPAN = 5;
  localparam integer WIN = 2 * ALS_LANES * 2;
  localparam integer DW = 12;
  localparam integer PW = DW + ALS_MU_W + 1;
  localparam integer AW = 24;
  localparam integer SHIFT = 9;
  localparam signed [AW-1:0] ROUND = 1 <<< (SHIFT - 1);
  localparam signed [AW-1:0] SIXTH = 171;
  localparam signed [AW-1:0] R_MAX = (1 <<< (ALS_RI_W - 1)) - 1;
  localparam signed [AW-1:0] R_MIN = -(1 <<< (ALS_RI_W - 1));
  localparam integer FLOOR_W = ALS_TAU_W - ALS_TAU_FRAC;
  localparam integer POS_W = FLOOR_W + ALS_MU_W;
  localparam signed [FLOOR_W-1:0] FLOOR_LOW = -3;
  localparam signed [FLOOR_W-1:0] FLOOR_HIGH = 1;

  integer i;
  genvar slot;
  genvar lane;

  // raw history, zero outside reads from the intake
  reg [13:0] x_d1;
  reg [13:0] x_d2;
  reg [13:0] x_d3;

  always @(posedge clk) begin
    x_d1 <= eq_x_i;
    x_d2 <= x_d1;
    x_d3 <= x_d2;
  end

  wire [ALS_ADC_W*WIN-1:0] window = {eq_x_i, x_d1, x_d2, x_d3};

  wire signed [DW-1:0] x_win[0:WIN-1];

  generate
    for (slot = 0; slot < WIN; slot = slot + 1) begin : g_win
      assign x_win[slot] = {
        {(DW - ALS_ADC_W) {window[slot*ALS_ADC_W+ALS_ADC_W-1]}}, window[slot*ALS_ADC_W+:ALS_ADC_W]
      };
    end
  endgenerate

  // differences for every base sample the positions can reach
  reg signed [DW-1:0] d3_s4[0:SPAN-1];
  reg signed [DW-1:0] d2_s4[0:SPAN-1];
  reg signed [DW-1:0] d1_s4[0:SPAN-1];
  reg signed [DW-1:0] x0_s4[0:SPAN-1];

  always @(posedge clk) begin
    for (i = 0; i < SPAN; i = i + 1) begin
      d3_s4[i] <= -x_win[i] + 3 * x_win[i+1] - 3 * x_win[i+2] + x_win[i+3];
      d2_s4[i] <= 3 * x_win[i] - 6 * x_win[i+1] + 3 * x_win[i+2];
      d1_s4[i] <= -2 * x_win[i] - 3 * x_win[i+1] + 6 * x_win[i+2] - x_win[i+3];
      x0_s4[i] <= x_win[i+1];
    end
  end

  // lane valid pipeline
  reg [LANES-1:0] lane_s5;
  reg [LANES-1:0] lane_s6;
  reg [LANES-1:0] lane_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_s5 <= {LANES{1'b0}};
      lane_s6 <= {LANES{1'b0}};
      lane_s7 <= {LANES{1'b0}};
    end else begin
      lane_s5 <= itr_lane_s4_i;
      lane_s6 <= lane_s5;
      lane_s7 <= lane_s6;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [FLOOR_W-1:0] floor_s4 = itr_pos_s4_i[lane*POS_W+ALS_MU_W+:FLOOR_W];
      wire [ALS_MU_W-1:0] mu_s4 = itr_pos_s4_i[lane*POS_W+:ALS_MU_W];
      reg [2:0] base_s4;

      // positions outside the window are clamped to its edge
      always @(*) begin
        if (floor_s4 < FLOOR_LOW) begin
          base_s4 = 3'd0;
        end else if (floor_s4 > FLOOR_HIGH) begin
          base_s4 = 3'd4;
        end else begin
          base_s4 = floor_s4[2:0] + 3'd3;
        end
      end

      // base sample select and cubic term
      reg signed [PW-1:0] prod3_s5;
      reg signed [DW-1:0] d2_s5;
      reg signed [DW-1:0] d1_s5;
      reg signed [DW-1:0] x0_s5;
      reg [ALS_MU_W-1:0] mu_s5;

      always @(posedge clk) begin
        prod3_s5 <= d3_s4[base_s4] * $signed({1'b0, mu_s4});
        d2_s5    <= d2_s4[base_s4];
        d1_s5    <= d1_s4[base_s4];
        x0_s5    <= x0_s4[base_s4];
        mu_s5    <= mu_s4;
      end

      // Each sum is multiplied term by term, (h + d) mu = h mu + d mu, so that both products
      // share one carry-save tree and no carry-propagate add sits in front of the multiplier.
      wire signed [PW-1:0] mu5 = {{(PW - ALS_MU_W) {1'b0}}, mu_s5};
      wire signed [PW-1:0] h3_s5 = prod3_s5 >>> ALS_MU_W;
      wire signed [PW-1:0] d2w_s5 = {{(PW - DW) {d2_s5[DW-1]}}, d2_s5};
      reg signed [PW-1:0] prod2_s6;
      reg signed [DW-1:0] d1_s6;
      reg signed [DW-1:0] x0_s6;
      reg [ALS_MU_W-1:0] mu_s6;

      always @(posedge clk) begin
        prod2_s6 <= h3_s5 * mu5 + d2w_s5 * mu5;
        d1_s6    <= d1_s5;
        x0_s6    <= x0_s5;
        mu_s6    <= mu_s5;
      end

      // linear term
      wire signed [PW-1:0] mu6 = {{(PW - ALS_MU_W) {1'b0}}, mu_s6};
      wire signed [PW-1:0] h2_s6 = prod2_s6 >>> ALS_MU_W;
      wire signed [PW-1:0] d1w_s6 = {{(PW - DW) {d1_s6[DW-1]}}, d1_s6};
      reg signed  [PW-1:0] prod1_s7;
      reg signed  [DW-1:0] x0_s7;

      always @(posedge clk) begin
        prod1_s7 <= h2_s6 * mu6 + d1w_s6 * mu6;
        x0_s7    <= x0_s6;
      end

      // scale by one sixth, add the base sample and saturate
      wire signed [AW-1:0] h1_s7 = $signed({{(AW - PW) {prod1_s7[PW-1]}}, prod1_s7}) >>> ALS_MU_W;
      wire signed [AW-1:0] total_s7 = SIXTH * h1_s7 + ROUND + ({{(AW - DW) {x0_s7[DW-1]}}, x0_s7} <<< (SHIFT + 1));
      wire signed [AW-1:0] value_s7 = total_s7 >>> SHIFT;

      always @(posedge clk) begin
        if (!lane_s7[lane]) begin
          itr_r_s8_o[lane*ALS_RI_W+:ALS_RI_W] <= {ALS_RI_W{1'b0}};
        end else if (value_s7 > R_MAX) begin
          itr_r_s8_o[lane*ALS_RI_W+:ALS_RI_W] <= R_MAX[ALS_RI_W-1:0];
        end else if (value_s7 < R_MIN) begin
          itr_r_s8_o[lane*ALS_RI_W+:ALS_RI_W] <= R_MIN[ALS_RI_W-1:0];
        end else begin
          itr_r_s8_o[lane*ALS_RI_W+:ALS_RI_W] <= value_s7[ALS_RI_W-1:0];
        end
      end
    end
  endgenerate

endmodule
