module als_out_pack (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] bit_vld_i,
    input  wire [11:0] llr_i,
    input  wire [ 1:0] first_i,
    input  wire [ 1:0] last_i,
    input  wire [23:0] due_i,
    output wire        beat_vld_o,
    output wire [13:0] beat_o,
    output wire        beat_first_o,
    output wire [11:0] beat_due_o,
    output wire        beat_spill_o,
    output wire        busy_o
);

  `include "als_defs.vh"

  localparam integer LW = ALS_OUT_LLR_W;
  localparam integer BEAT_W = 2 * LW + 2;
  localparam integer DW = ALS_STAMP_W;

  reg half_vld_q;
  reg [LW-1:0] half_llr_q;
  reg half_first_q;
  reg [DW-1:0] half_due_q;

  reg spill_vld_q;
  reg [BEAT_W-1:0] spill_q;
  reg spill_first_q;
  reg [DW-1:0] spill_due_q;

  reg beat_vld_q;
  reg [BEAT_W-1:0] beat_q;
  reg beat_first_q;
  reg [DW-1:0] beat_due_q;
  reg beat_spill_q;

  wire [LW-1:0] llr0 = llr_i[0+:LW];
  wire [LW-1:0] llr1 = llr_i[LW+:LW];
  wire [DW-1:0] due0 = due_i[0+:DW];
  wire [DW-1:0] due1 = due_i[DW+:DW];

  // lane 0 against the pending half beat
  wire start0 = first_i[0] || !half_vld_q;
  wire pair0 = bit_vld_i[0] && !start0;
  wire single0 = bit_vld_i[0] && start0 && last_i[0];
  wire beat0_vld = pair0 || single0;
  wire [BEAT_W-1:0] beat0 = pair0 ? {last_i[0], 1'b1, llr0, half_llr_q} :
      {1'b1, 1'b0, {LW{1'b0}}, llr0};
  wire beat0_first = pair0 ? half_first_q : first_i[0];
  wire [DW-1:0] beat0_due = pair0 ? half_due_q : due0;
  wire half0_vld = bit_vld_i[0] ? (start0 && !last_i[0]) : half_vld_q;
  wire [LW-1:0] half0_llr = bit_vld_i[0] ? llr0 : half_llr_q;
  wire half0_first = bit_vld_i[0] ? first_i[0] : half_first_q;
  wire [DW-1:0] half0_due = bit_vld_i[0] ? due0 : half_due_q;

  // lane 1 against what lane 0 left
  wire start1 = first_i[1] || !half0_vld;
  wire pair1 = bit_vld_i[1] && !start1;
  wire single1 = bit_vld_i[1] && start1 && last_i[1];
  wire beat1_vld = pair1 || single1;
  wire [BEAT_W-1:0] beat1 = pair1 ? {last_i[1], 1'b1, llr1, half0_llr} :
      {1'b1, 1'b0, {LW{1'b0}}, llr1};
  wire beat1_first = pair1 ? half0_first : first_i[1];
  wire [DW-1:0] beat1_due = pair1 ? half0_due : due1;
  wire half1_vld = bit_vld_i[1] ? (start1 && !last_i[1]) : half0_vld;
  wire [LW-1:0] half1_llr = bit_vld_i[1] ? llr1 : half0_llr;
  wire half1_first = bit_vld_i[1] ? first_i[1] : half0_first;
  wire [DW-1:0] half1_due = bit_vld_i[1] ? due1 : half0_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_vld_q   <= 1'b0;
      half_llr_q   <= {LW{1'b0}};
      half_first_q <= 1'b0;
      half_due_q   <= {DW{1'b0}};
    end else begin
      half_vld_q   <= half1_vld;
      half_llr_q   <= half1_llr;
      half_first_q <= half1_first;
      half_due_q   <= half1_due;
    end
  end

  // two beats in one cycle come only from an odd truncated sector end, so the
  // second waits one cycle in the spill register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_vld_q <= 1'b0;
      beat_q <= {BEAT_W{1'b0}};
      beat_first_q <= 1'b0;
      beat_due_q <= {DW{1'b0}};
      beat_spill_q <= 1'b0;
    end else begin
      beat_vld_q   <= spill_vld_q || beat0_vld || beat1_vld;
      beat_spill_q <= spill_vld_q;
      if (spill_vld_q) begin
        beat_q <= spill_q;
        beat_first_q <= spill_first_q;
        beat_due_q <= spill_due_q;
      end else if (beat0_vld) begin
        beat_q <= beat0;
        beat_first_q <= beat0_first;
        beat_due_q <= beat0_due;
      end else begin
        beat_q <= beat1;
        beat_first_q <= beat1_first;
        beat_due_q <= beat1_due;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_vld_q <= 1'b0;
      spill_q <= {BEAT_W{1'b0}};
      spill_first_q <= 1'b0;
      spill_due_q <= {DW{1'b0}};
    end else begin
      spill_vld_q <= spill_vld_q ? (beat0_vld || beat1_vld) : (beat0_vld && beat1_vld);
      if (spill_vld_q && beat0_vld) begin
        spill_q <= beat0;
        spill_first_q <= beat0_first;
        spill_due_q <= beat0_due;
      end else begin
        spill_q <= beat1;
        spill_first_q <= beat1_first;
        spill_due_q <= beat1_due;
      end
    end
  end

  assign beat_vld_o = beat_vld_q;
  assign beat_o = beat_q;
  assign beat_first_o = beat_first_q;
  assign beat_due_o = beat_due_q;
  assign beat_spill_o = beat_spill_q;
  assign busy_o = half_vld_q || spill_vld_q || beat_vld_q;

endmodule
