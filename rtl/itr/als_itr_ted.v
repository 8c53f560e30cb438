module als_itr_ted (
    input wire clk,
    input wire rst_n,

    input wire [23:0] itr_r2_s8_i,
    input wire [ 1:0] itr_count_s8_i,
    input wire        itr_sor_s8_i,
    input wire [23:0] csr_preeq_i,

    output reg [10:0] itr_ted_acq_s10_o
);

  `include "als_defs.vh"

  localparam integer LANES = ALS_T2_LANES;
  localparam integer RW = ALS_RI_W;
  localparam integer SUM_W = 2 * RW + 2;
  localparam integer TERM_W = ALS_TED_W + 1;
  localparam signed [SUM_W-1:0] ROUND = 64;
  localparam signed [SUM_W-1:0] Z_MAX = (1 <<< (RW - 1)) - 1;
  localparam signed [SUM_W-1:0] Z_MIN = -(1 <<< (RW - 1));
  localparam signed [TERM_W-1:0] TED_MAX = (1 <<< (ALS_TED_W - 1)) - 1;
  localparam signed [TERM_W-1:0] TED_MIN = -(1 <<< (ALS_TED_W - 1));

  integer i;
  integer j;
  integer k;

  // sample history, cleared at the start of a read
  reg [RW-1:0] hist1_q;
  reg [RW-1:0] hist2_q;

  wire [RW-1:0] hist1 = itr_sor_s8_i ? {RW{1'b0}} : hist1_q;
  wire [RW-1:0] hist2 = itr_sor_s8_i ? {RW{1'b0}} : hist2_q;
  wire [RW*(LANES+2)-1:0] seq = {itr_r2_s8_i, hist1, hist2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist1_q <= {RW{1'b0}};
      hist2_q <= {RW{1'b0}};
    end else begin
      case (itr_count_s8_i)
        2'd0: begin
          hist1_q <= hist1;
          hist2_q <= hist2;
        end
        2'd1: begin
          hist1_q <= itr_r2_s8_i[0+:RW];
          hist2_q <= hist1;
        end
        2'd2: begin
          hist1_q <= itr_r2_s8_i[RW+:RW];
          hist2_q <= itr_r2_s8_i[0+:RW];
        end
        default: begin
          hist1_q <= itr_r2_s8_i[2*RW+:RW];
          hist2_q <= itr_r2_s8_i[RW+:RW];
        end
      endcase
    end
  end

  // pre-equalizer
  // Taps are registered here so that the three-product sum starts at a local flop.
  reg [3*RW-1:0] taps_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q <= {3 * RW{1'b0}};
    end else begin
      taps_q <= csr_preeq_i;
    end
  end

  wire signed [RW-1:0] tap0 = taps_q[0+:RW];
  wire signed [RW-1:0] tap1 = taps_q[RW+:RW];
  wire signed [RW-1:0] tap2 = taps_q[2*RW+:RW];

  reg signed [SUM_W-1:0] zsum[0:LANES-1];
  reg signed [SUM_W-1:0] zshift[0:LANES-1];
  reg [RW-1:0] znext[0:LANES-1];
  reg [RW-1:0] z_s9[0:LANES-1];
  reg [1:0] count_s9;
  reg sor_s9;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      zsum[i] = tap0 * $signed(seq[(i+2)*RW+:RW]) + tap1 * $signed(seq[(i+1)*RW+:RW]) +
          tap2 * $signed(seq[i*RW+:RW]) + ROUND;
      zshift[i] = zsum[i] >>> 7;
      if (zshift[i] > Z_MAX) begin
        znext[i] = Z_MAX[RW-1:0];
      end else if (zshift[i] < Z_MIN) begin
        znext[i] = Z_MIN[RW-1:0];
      end else begin
        znext[i] = zshift[i][RW-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < LANES; j = j + 1) begin
        z_s9[j] <= {RW{1'b0}};
      end
      count_s9 <= 2'd0;
      sor_s9   <= 1'b0;
    end else begin
      for (j = 0; j < LANES; j = j + 1) begin
        z_s9[j] <= znext[j];
      end
      count_s9 <= itr_count_s8_i;
      sor_s9   <= itr_sor_s8_i;
    end
  end

  // sign decisions and the timing error of the cycle
  reg        [    RW-1:0] zlast_q;
  reg                     dlast_q;

  reg signed [TERM_W-1:0] zseq    [0:LANES];
  reg        [   LANES:0] dseq;
  reg signed [TERM_W-1:0] ted;

  always @(*) begin
    zseq[0] = sor_s9 ? {TERM_W{1'b0}} : {{(TERM_W - RW) {zlast_q[RW-1]}}, zlast_q};
    dseq[0] = sor_s9 ? 1'b0 : dlast_q;
    for (k = 0; k < LANES; k = k + 1) begin
      zseq[k+1] = {{(TERM_W - RW) {z_s9[k][RW-1]}}, z_s9[k]};
      dseq[k+1] = !z_s9[k][RW-1];
    end
    ted = {TERM_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (k < {30'd0, count_s9}) begin
        ted = ted + (dseq[k+1] ? zseq[k] : -zseq[k]) - (dseq[k] ? zseq[k+1] : -zseq[k+1]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zlast_q           <= {RW{1'b0}};
      dlast_q           <= 1'b0;
      itr_ted_acq_s10_o <= {ALS_TED_W{1'b0}};
    end else begin
      zlast_q <= zseq[count_s9][RW-1:0];
      dlast_q <= dseq[count_s9];
      if (ted > TED_MAX) begin
        itr_ted_acq_s10_o <= TED_MAX[ALS_TED_W-1:0];
      end else if (ted < TED_MIN) begin
        itr_ted_acq_s10_o <= TED_MIN[ALS_TED_W-1:0];
      end else begin
        itr_ted_acq_s10_o <= ted[ALS_TED_W-1:0];
      end
    end
  end

endmodule
