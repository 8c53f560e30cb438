module als_frm_kd #(
    parameter integer LANES = 2
) (
    input wire clk,
    input wire rst_n,

    input wire gate_i,

    input  wire       kd_valid_i,
    input  wire [1:0] kd_data_i,
    input  wire       kd_first_i,
    output wire       kd_ready_o,

    input wire [LANES-1:0] dat_s3_i,
    input wire [LANES-1:0] first_s3_i,
    input wire [      1:0] miss_s3_i,
    input wire             trunc_s3_i,
    input wire             end_s3_i,

    output reg [LANES-1:0] kb_s4_o,
    output reg [LANES-1:0] kv_s4_o,
    output reg             under_o
);

  `include "als_defs.vh"

  localparam integer BEATS = ALS_KD_FIFO_BITS / 2;
  localparam integer BEAT_AW = 5;
  localparam integer BIT_AW = BEAT_AW + 1;
  localparam [BIT_AW:0] LEVEL_MAX = ALS_KD_FIFO_BITS[BIT_AW:0] - 7'd2;

  integer i;
  integer u;

  reg gate_q;
  reg [ALS_KD_FIFO_BITS-1:0] bits_q;
  reg [BEATS-1:0] heads_q;
  reg [BEAT_AW:0] wr_beat_q;
  reg [BIT_AW:0] rd_bit_q;
  reg live_q;
  reg discard_q;
  reg [ALS_KD_DROP_W-1:0] drop_q;

  // Beats enter the fifo two cycles after they are accepted. The framing sees a bit three cycles after
  // its sample reaches als_frm, so only beats accepted up to ALS_FRONT_LAT cycles after the sample's
  // intake cycle can serve it.
  localparam integer LAG = 2;

  reg [LAG-1:0] pipe_vld_q;
  reg [2*LAG-1:0] pipe_data_q;
  reg [LAG-1:0] pipe_first_q;
  wire [BIT_AW:0] pipe_bits = {{(BIT_AW - 1) {1'b0}}, pipe_vld_q[0], 1'b0} +
      {{(BIT_AW - 1) {1'b0}}, pipe_vld_q[1], 1'b0};

  // fill level in bits, kept as its own counter
  // Ready follows the read gate one cycle late. A beat taken in the first cycle with the gate low still
  // belongs to the ending read and is flushed with it.
  reg [BIT_AW:0] level_q;
  assign kd_ready_o = gate_q && level_q + pipe_bits <= LEVEL_MAX;
  wire accept = kd_valid_i && kd_ready_o;
  wire push = pipe_vld_q[LAG-1];
  wire [1:0] push_data = pipe_data_q[2*LAG-1-:2];
  wire push_first = pipe_first_q[LAG-1];

  // head bits, pointer and level for every amount taken, all from registers
  reg [BIT_AW:0] rd_next[0:3];
  reg [BIT_AW:0] level_next[0:3];
  reg [BIT_AW-1:0] pos;
  reg [2:0] cand_bit;
  reg [2:0] cand_head;
  reg [2:0] have;
  always @* begin
    for (u = 0; u < 3; u = u + 1) begin
      pos = rd_bit_q[BIT_AW-1:0] + u[BIT_AW-1:0];
      cand_bit[u] = bits_q[pos[BIT_AW-1:0]];
      cand_head[u] = heads_q[pos[BIT_AW-1:1]] && !pos[0];
      have[u] = level_q > u[BIT_AW:0];
    end
    for (u = 0; u < 4; u = u + 1) begin
      rd_next[u] = rd_bit_q + u[BIT_AW:0];
      level_next[u] = level_q + {{(BIT_AW - 1) {1'b0}}, push, 1'b0} - u[BIT_AW:0];
    end
  end

  // first beats still to be discarded, one per sector that never consumed its own
  localparam [ALS_KD_DROP_W-1:0] DROP_ZERO = {ALS_KD_DROP_W{1'b0}};
  localparam [ALS_KD_DROP_W-1:0] DROP_ONE = {{(ALS_KD_DROP_W - 1) {1'b0}}, 1'b1};
  localparam [ALS_KD_DROP_W-1:0] DROP_MAX = ALS_KD_DROP_MAX[ALS_KD_DROP_W-1:0];

  // take one known bit per data bit
  reg [1:0] used;
  reg [1:0] taken;
  reg live;
  reg discard;
  reg [ALS_KD_DROP_W-1:0] drop;
  reg [ALS_KD_DROP_W:0] drop_sum;
  reg under;
  reg [LANES-1:0] kb;
  reg [LANES-1:0] kv;
  always @* begin
    used = 2'd0;
    live = live_q;
    discard = discard_q;
    drop = drop_q;
    drop_sum = {(ALS_KD_DROP_W + 1) {1'b0}};
    under = 1'b0;
    kb = {LANES{1'b0}};
    kv = {LANES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (dat_s3_i[i]) begin
        if (first_s3_i[i]) begin
          // A first beat at the head belongs to an earlier sector while any is counted, so the sector
          // is counted too and its own beats are dropped when they come. Beats still being discarded
          // count as absent, which makes that an underrun.
          live = 1'b0;
          discard = 1'b1;
          if (have[used] && cand_head[used] && drop == DROP_ZERO) begin
            live = 1'b1;
            discard = 1'b0;
          end else begin
            under = !have[used] || discard_q;
            if (drop != DROP_MAX) begin
              drop = drop + DROP_ONE;
            end
          end
        end else if (live && (!have[used] || cand_head[used])) begin
          // a first beat ends the sector early and is kept for the next sector
          under = 1'b1;
          live = 1'b0;
          discard = 1'b1;
        end
        if (live) begin
          kb[i] = cand_bit[used];
          kv[i] = 1'b1;
          used  = used + 1'b1;
        end
      end
    end

    // drop one beat per cycle while discarding, nothing is consumed then
    taken = used;
    if (discard_q && discard && have[0]) begin
      if (drop != DROP_ZERO || rd_bit_q[0] || !heads_q[rd_bit_q[BIT_AW-1:1]]) begin
        if (cand_head[0] && drop != DROP_MAX) begin
          drop = drop - DROP_ONE;
        end
        taken = rd_bit_q[0] ? 2'd1 : 2'd2;
      end else begin
        discard = 1'b0;
      end
    end

    // sector events after the cycle's bits
    if (miss_s3_i != 2'd0) begin
      live = 1'b0;
      discard = 1'b1;
      drop_sum = {1'b0, drop} + {{(ALS_KD_DROP_W - 1) {1'b0}}, miss_s3_i};
      drop = drop_sum > {1'b0, DROP_MAX} ? DROP_MAX : drop_sum[ALS_KD_DROP_W-1:0];
    end
    if (trunc_s3_i) begin
      live = 1'b0;
      discard = 1'b1;
    end
    if (end_s3_i) begin
      live = 1'b0;
      discard = 1'b0;
      drop = DROP_ZERO;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= 1'b0;
      pipe_vld_q <= {LAG{1'b0}};
      pipe_data_q <= {2 * LAG{1'b0}};
      pipe_first_q <= {LAG{1'b0}};
      bits_q <= {ALS_KD_FIFO_BITS{1'b0}};
      heads_q <= {BEATS{1'b0}};
      wr_beat_q <= {(BEAT_AW + 1) {1'b0}};
      rd_bit_q <= {(BIT_AW + 1) {1'b0}};
      level_q <= {(BIT_AW + 1) {1'b0}};
      live_q <= 1'b0;
      discard_q <= 1'b0;
      drop_q <= DROP_ZERO;
      kb_s4_o <= {LANES{1'b0}};
      kv_s4_o <= {LANES{1'b0}};
      under_o <= 1'b0;
    end else begin
      gate_q <= gate_i;
      pipe_vld_q <= {pipe_vld_q[LAG-2:0], accept};
      pipe_data_q <= {pipe_data_q[2*LAG-3:0], kd_data_i};
      pipe_first_q <= {pipe_first_q[LAG-2:0], kd_first_i};
      if (push) begin
        bits_q[{wr_beat_q[BEAT_AW-1:0], 1'b0}+:2] <= push_data;
        heads_q[wr_beat_q[BEAT_AW-1:0]] <= push_first;
        wr_beat_q <= wr_beat_q + 1'b1;
      end
      rd_bit_q <= rd_next[taken];
      level_q  <= level_next[taken];

      // read end, every beat of the read is dropped
      if (end_s3_i) begin
        pipe_vld_q <= {LAG{1'b0}};
        wr_beat_q <= {(BEAT_AW + 1) {1'b0}};
        rd_bit_q <= {(BIT_AW + 1) {1'b0}};
        level_q <= {(BIT_AW + 1) {1'b0}};
      end
      live_q <= live;
      discard_q <= discard;
      drop_q <= drop;
      kb_s4_o <= kb;
      kv_s4_o <= kv;
      under_o <= under;
    end
  end

endmodule
