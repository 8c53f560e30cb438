module als_nnp_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] det_vld_i,
    input logic [61:0] det_rec_i,
    input logic [ 1:0] nnp_step_vld_o,
    input logic [97:0] nnp_step_o,
    input logic        nnp_busy_o
);

  `include "als_defs.vh"

  localparam int LAT = ALS_NNP_LAT;
  localparam int REC_W = 31;
  localparam int STEP_W = 49;
  localparam logic [1:0] PAD = 2'd3;

  typedef struct {
    logic [REC_W-1:0] rec;
    longint due;
  } entry_t;

  typedef struct {
    logic vld;
    logic pad;
    logic [REC_W-1:0] rec;
  } place_t;

  // reference of the window moves and of the steps in flight
  entry_t flight[$];
  place_t place[2];
  longint cycle;
  longint arrived;
  longint left;

  logic [1:0] out_vld;
  logic [REC_W-1:0] out_rec[2];
  logic order_ok;
  logic due_ok;
  logic idle_empty;

  function automatic logic idle(place_t p);
    return !p.vld || p.pad;
  endfunction

  function automatic logic has_y1(logic [REC_W-1:0] rec);
    return (rec[ALS_SR_TYPE_LSB+:2] == ALS_ST_NORMAL || rec[ALS_SR_TYPE_LSB+:2] == ALS_ST_SLIP1) && !rec[ALS_SR_SOR];
  endfunction

  function automatic logic has_y2(logic [REC_W-1:0] rec);
    return rec[ALS_SR_TYPE_LSB+:2] == ALS_ST_NORMAL || rec[ALS_SR_TYPE_LSB+:2] == ALS_ST_SLIP2;
  endfunction

  function automatic logic [ALS_Y_W-1:0] out_y1(int n);
    return nnp_step_o[n*STEP_W+ALS_SR_Y1_LSB+:ALS_Y_W];
  endfunction

  function automatic logic [ALS_Y_W-1:0] out_y2(int n);
    return nnp_step_o[n*STEP_W+ALS_SR_Y2_LSB+:ALS_Y_W];
  endfunction

  always_comb begin
    out_vld = nnp_step_vld_o;
    out_rec[0] = nnp_step_o[0+:REC_W];
    out_rec[1] = nnp_step_o[STEP_W+:REC_W];
    order_ok = 1'b1;
    due_ok = 1'b1;
    for (int n = 0; n < 2; n++) begin
      if (out_vld[n]) begin
        if (flight.size() <= n) begin
          order_ok = 1'b0;
        end else begin
          if (flight[n].rec != out_rec[n]) order_ok = 1'b0;
          if (flight[n].due != cycle) due_ok = 1'b0;
        end
      end
    end
    idle_empty = flight.size() == 0 && !place[0].vld && !place[1].vld;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight.delete();
      place[0] <= '{vld: 1'b0, pad: 1'b0, rec: '0};
      place[1] <= '{vld: 1'b0, pad: 1'b0, rec: '0};
      cycle <= 0;
      arrived <= 0;
      left <= 0;
    end else begin
      place_t newest;
      place_t older;
      logic   moved;
      logic   step;
      newest = place[0];
      older  = place[1];
      cycle <= cycle + 1;

      // leaving steps
      for (int n = 0; n < 2; n++) begin
        if (out_vld[n] && flight.size() != 0) void'(flight.pop_front());
      end
      left <= left + longint'(out_vld[0]) + longint'(out_vld[1]);

      // slots, lane 0 first
      moved = 1'b1;
      for (int n = 0; n < 2; n++) begin
        step = det_vld_i[n] && det_vld_i[0];
        if (moved && (step || (idle(newest) && idle(older)))) begin
          if (older.vld) flight.push_back('{rec: older.rec, due: cycle + longint'(LAT)});
          older = newest;
          newest.vld = step;
          newest.rec = det_rec_i[n*REC_W+:REC_W];
          newest.pad = det_rec_i[n*REC_W+:2] == PAD;
        end else begin
          moved = 1'b0;
        end
      end
      place[0] <= newest;
      place[1] <= older;
      arrived  <= arrived + longint'(det_vld_i[0]) + longint'(det_vld_i[1] && det_vld_i[0]);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // lane 1 only with lane 0, on both sides
  a_in_lane1_with_lane0 :
  assert property (det_vld_i[1] |-> det_vld_i[0]);

  a_out_lane1_with_lane0 :
  assert property (nnp_step_vld_o[1] |-> nnp_step_vld_o[0]);

  // every step leaves once, in arrival order, the fixed depth after its move
  a_in_order :
  assert property (order_ok);

  a_fixed_depth :
  assert property (due_ok);

  // nothing inside while not busy
  a_idle_empty :
  assert property (!nnp_busy_o |-> idle_empty && arrived == left);

  // no cleaned sample where the step has none
  a_lane0_y1_zero :
  assert property (nnp_step_vld_o[0] && !has_y1(out_rec[0]) |-> out_y1(0) == '0);

  a_lane1_y1_zero :
  assert property (nnp_step_vld_o[1] && !has_y1(out_rec[1]) |-> out_y1(1) == '0);

  a_lane0_y2_zero :
  assert property (nnp_step_vld_o[0] && !has_y2(out_rec[0]) |-> out_y2(0) == '0);

  a_lane1_y2_zero :
  assert property (nnp_step_vld_o[1] && !has_y2(out_rec[1]) |-> out_y2(1) == '0);

  // known outputs, checked only by a four-state simulator
  a_vld_known :
  assert property (!$isunknown(nnp_step_vld_o));

  a_lane0_known :
  assert property (nnp_step_vld_o[0] |-> !$isunknown(nnp_step_o[0+:STEP_W]));

  a_lane1_known :
  assert property (nnp_step_vld_o[1] |-> !$isunknown(nnp_step_o[STEP_W+:STEP_W]));

endmodule

bind als_nnp als_nnp_sva u_als_nnp_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .det_vld_i     (det_vld_i),
    .det_rec_i     (det_rec_i),
    .nnp_step_vld_o(nnp_step_vld_o),
    .nnp_step_o    (nnp_step_o),
    .nnp_busy_o    (nnp_busy_o)
);
