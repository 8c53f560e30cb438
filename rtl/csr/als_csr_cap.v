module als_csr_cap (
    input wire clk,
    input wire rst_n,

    // issued steps
    input wire [ 1:0] frm_step_vld_i,
    input wire [97:0] frm_step_i,

    // apb side
    input  wire        arm_i,
    input  wire        rd_setup_i,
    input  wire [12:0] rd_addr_i,
    output wire        rd_ok_o,
    output reg  [31:0] rd_data_o,
    output wire        busy_o,
    output wire        done_o,
    output reg  [ 5:0] pos_o
);

  `include "als_defs.vh"

  localparam integer WORD_W = 11;
  localparam integer INDEX_W = WORD_W + 1;
  localparam integer LAST_STEP = ALS_CAP_STEPS - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_STEP[INDEX_W-1:0];
  localparam integer HIGH_W = ALS_CAP_W - 32;

  localparam [1:0] CAP_IDLE = 2'd0;
  localparam [1:0] CAP_ARMED = 2'd1;
  localparam [1:0] CAP_FILL = 2'd2;
  localparam [1:0] CAP_DONE = 2'd3;

  // step intake
  reg     [          1:0] vld_s1;
  reg     [          1:0] sor_s1;
  reg     [          1:0] first_s1;
  reg     [ALS_CAP_W-1:0] rec_s1   [0:1];

  integer                 lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 2'b00;
    end else begin
      vld_s1 <= frm_step_vld_i;
    end
  end

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_lane
      always @(posedge clk) begin
        sor_s1[g] <= frm_step_i[g*ALS_SR_W+ALS_SR_SOR];
        first_s1[g] <= frm_step_i[g*ALS_SR_W+ALS_SR_FIRST1];
        rec_s1[g] <= {
          frm_step_i[g*ALS_SR_W+ALS_SR_STAMP_LSB+:ALS_STAMP_W],
          frm_step_i[g*ALS_SR_W+ALS_SR_BANK],
          frm_step_i[g*ALS_SR_W+ALS_SR_TYPE_LSB+:2],
          frm_step_i[g*ALS_SR_W+ALS_SR_BIN_LSB+:ALS_BIN_W],
          frm_step_i[g*ALS_SR_W+ALS_SR_KB1+:4],
          frm_step_i[g*ALS_SR_W+ALS_SR_Y2_LSB+:ALS_Y_W],
          frm_step_i[g*ALS_SR_W+ALS_SR_Y1_LSB+:ALS_Y_W]
        };
      end
    end
  endgenerate

  // capture state
  reg [        1:0] state_q;
  reg [INDEX_W-1:0] count_q;
  reg               last_s2;

  // read step number modulo the window, of the next step and of capture step 0
  localparam [ALS_CAP_POS_W-1:0] POS_ONE = {{(ALS_CAP_POS_W - 1) {1'b0}}, 1'b1};
  reg [ALS_CAP_POS_W-1:0] step_pos_q;

  assign busy_o = (state_q == CAP_ARMED) || (state_q == CAP_FILL) || last_s2;
  assign done_o = (state_q == CAP_DONE) && !last_s2;

  // both lanes in issue order
  reg [              1:0] state_nx;
  reg [      INDEX_W-1:0] count_nx;
  reg [              1:0] lane_wr;
  reg [      INDEX_W-1:0] lane_index  [0:1];
  reg                     last_nx;
  reg [ALS_CAP_POS_W-1:0] lane_pos;
  reg [ALS_CAP_POS_W-1:0] step_pos_nx;
  reg [ALS_CAP_POS_W-1:0] pos_nx;

  always @(*) begin
    state_nx = state_q;
    count_nx = count_q;
    last_nx = 1'b0;
    step_pos_nx = step_pos_q;
    pos_nx = pos_o;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      lane_wr[lane] = 1'b0;
      lane_index[lane] = (state_nx == CAP_FILL) ? count_nx : {INDEX_W{1'b0}};
      lane_pos = sor_s1[lane] ? {ALS_CAP_POS_W{1'b0}} : step_pos_nx;
      if (vld_s1[lane]) begin
        step_pos_nx = lane_pos + POS_ONE;
      end
      if (vld_s1[lane] && state_nx == CAP_ARMED && !sor_s1[lane] && first_s1[lane]) begin
        pos_nx = lane_pos;
      end
      if (vld_s1[lane] && (state_nx == CAP_ARMED || state_nx == CAP_FILL)) begin
        if (sor_s1[lane]) begin
          state_nx = CAP_ARMED;
        end else if (state_nx == CAP_FILL || first_s1[lane]) begin
          lane_wr[lane] = 1'b1;
          count_nx = lane_index[lane] + 1'b1;
          if (lane_index[lane] == LAST_INDEX) begin
            state_nx = CAP_DONE;
            last_nx  = 1'b1;
          end else begin
            state_nx = CAP_FILL;
          end
        end
      end
    end

    // arm is taken only while idle or done, when no lane can move the state
    if (arm_i && !busy_o) begin
      state_nx = CAP_ARMED;
      count_nx = {INDEX_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CAP_IDLE;
      count_q <= {INDEX_W{1'b0}};
      step_pos_q <= {ALS_CAP_POS_W{1'b0}};
      pos_o <= {ALS_CAP_POS_W{1'b0}};
    end else begin
      state_q <= state_nx;
      count_q <= count_nx;
      step_pos_q <= step_pos_nx;
      pos_o <= pos_nx;
    end
  end

  // step i goes to macro i mod 2, word i / 2
  reg  [          1:0] wr_s2;
  reg  [   WORD_W-1:0] wr_word_s2                                          [0:1];
  reg  [ALS_CAP_W-1:0] wr_rec_s2                                           [0:1];

  wire [          1:0] lane0_macro = {lane_index[0][0], !lane_index[0][0]};
  wire [          1:0] lane1_macro = {lane_index[1][0], !lane_index[1][0]};
  wire [          1:0] use_lane0 = {2{lane_wr[0]}} & lane0_macro;
  wire [          1:0] use_lane1 = {2{lane_wr[1]}} & lane1_macro;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_s2   <= 2'b00;
      last_s2 <= 1'b0;
    end else begin
      wr_s2   <= use_lane0 | use_lane1;
      last_s2 <= last_nx;
    end
  end

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_write
      always @(posedge clk) begin
        if (use_lane0[g]) begin
          wr_word_s2[g] <= lane_index[0][INDEX_W-1:1];
          wr_rec_s2[g]  <= rec_s1[0];
        end else if (use_lane1[g]) begin
          wr_word_s2[g] <= lane_index[1][INDEX_W-1:1];
          wr_rec_s2[g]  <= rec_s1[1];
        end
      end
    end
  endgenerate

  // apb read in the setup cycle, only once the capture is done
  wire rd_en = rd_setup_i && done_o;
  wire [1:0] rd_macro = {rd_addr_i[1], !rd_addr_i[1]};
  reg rd_ok_q;
  reg [1:0] rd_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ok_q  <= 1'b0;
      rd_sel_q <= 2'b00;
    end else begin
      rd_ok_q <= rd_en;
      if (rd_en) begin
        rd_sel_q <= rd_addr_i[1:0];
      end
    end
  end

  assign rd_ok_o = rd_ok_q;

  // macros
  wire [ALS_CAP_W-1:0] ram_rd_data[0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ram
      wire ram_en = wr_s2[g] || (rd_en && rd_macro[g]);

      als_ram_sp #(
          .WIDTH (ALS_CAP_W),
          .DEPTH (ALS_CAP_STEPS / 2),
          .ADDR_W(WORD_W)
      ) u_ram (
          .clk    (clk),
          .en     (ram_en),
          .wr_en  (wr_s2[g]),
          .addr   (wr_s2[g] ? wr_word_s2[g] : rd_addr_i[12:2]),
          .wr_data(wr_rec_s2[g]),
          .rd_data(ram_rd_data[g])
      );
    end
  endgenerate

  // word select
  wire [ALS_CAP_W-1:0] rd_rec = ram_rd_data[rd_sel_q[1]];

  always @(*) begin
    rd_data_o = rd_sel_q[0] ? {{(32 - HIGH_W) {1'b0}}, rd_rec[ALS_CAP_W-1:32]} : rd_rec[31:0];
  end

endmodule
