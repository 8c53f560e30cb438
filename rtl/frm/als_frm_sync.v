module als_frm_sync #(
    parameter integer LANES = 2
) (
    input wire clk,
    input wire rst_n,

    input wire             rd_s1_i,
    input wire             sor_s1_i,
    input wire [LANES-1:0] vld_s1_i,
    input wire [LANES-1:0] dec_s1_i,

    input wire [31:0] mark_i,
    input wire [ 9:0] pre_det_i,
    input wire [ 9:0] sync_win_i,
    input wire [ 2:0] sync_tol_i,

    input wire end_s2_i,
    input wire overrun_s2_i,
    input wire halt_s2_i,

    output reg [LANES-1:0] dat_s3_o,
    output reg [LANES-1:0] first_s3_o,
    output reg [LANES-1:0] last_s3_o,
    output reg [      1:0] miss_s3_o,
    output reg             trunc_s3_o,
    output reg             found_s3_o,
    output reg             pre_s3_o,
    output reg [      1:0] fs_o
);

  `include "als_defs.vh"

  localparam integer HIST_W = ALS_SYNC_W - 1;
  localparam integer CNT_W = 16;
  localparam [CNT_W-1:0] LAST_BIT = ALS_SECTOR_BITS[CNT_W-1:0] - 16'd1;

  integer i;
  integer b;
  integer n;
  integer k;

  reg [HIST_W-1:0] hist_q;
  reg [LANES-1:0] pat_s2_q;
  reg [LANES-1:0] match_s2_q;
  reg [LANES-1:0] vld_s2_q;
  reg rd_s2_q;
  reg sor_s2_q;
  reg [1:0] state_q;
  reg [CNT_W-1:0] left_q;
  reg count_zero_q;
  reg missed_q;

  // mark windows and preamble pattern per bit
  reg [HIST_W-1:0] hist_base;
  reg [HIST_W-1:0] hist_next;
  reg [ALS_SYNC_W-1:0] window;
  reg [ALS_SYNC_W-1:0] diff;
  reg [5:0] ones;
  reg [LANES-1:0] pat;
  reg [LANES-1:0] match;
  integer num;
  always @* begin
    hist_base = sor_s1_i ? {HIST_W{1'b0}} : hist_q;
    pat = {LANES{1'b0}};
    match = {LANES{1'b0}};
    num = 0;
    for (i = 0; i < LANES; i = i + 1) begin
      for (b = 0; b < ALS_SYNC_W; b = b + 1) begin
        if (b <= i) begin
          window[b] = dec_s1_i[i-b];
        end else begin
          window[b] = hist_base[b-i-1];
        end
      end
      diff = window ^ mark_i;
      ones = 6'd0;
      for (b = 0; b < ALS_SYNC_W; b = b + 1) begin
        ones = ones + {5'd0, diff[b]};
      end
      pat[i] = window[0] ^ window[2];
      match[i] = ones <= {3'd0, sync_tol_i};
      num = num + (vld_s1_i[i] ? 1 : 0);
    end
    for (b = 0; b < HIST_W; b = b + 1) begin
      if (b < num) begin
        hist_next[b] = dec_s1_i[num-1-b];
      end else begin
        hist_next[b] = hist_base[b-num];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= {HIST_W{1'b0}};
      pat_s2_q <= {LANES{1'b0}};
      match_s2_q <= {LANES{1'b0}};
      vld_s2_q <= {LANES{1'b0}};
      rd_s2_q <= 1'b0;
      sor_s2_q <= 1'b0;
    end else begin
      if (rd_s1_i) begin
        hist_q <= hist_next;
      end
      pat_s2_q <= pat;
      match_s2_q <= match;
      vld_s2_q <= rd_s1_i ? vld_s1_i : {LANES{1'b0}};
      rd_s2_q <= rd_s1_i;
      sor_s2_q <= sor_s1_i;
    end
  end

  // the count runs down to the state's threshold, so every test on the
  // stored value is a compare against a small constant
  wire [CNT_W-1:0] pre_det = {6'd0, pre_det_i};
  wire [CNT_W-1:0] sync_win = {6'd0, sync_win_i};
  reg [CNT_W-1:0] base_left[0:3];
  reg [CNT_W-1:0] pre_left[0:3];
  reg [CNT_W-1:0] win_left[0:3];
  reg [CNT_W-1:0] data_left[0:3];
  reg [3:0] base_reach;
  reg [3:0] base_last;
  reg [3:0] fresh_pre;
  reg [3:0] fresh_win;
  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      base_left[k]  = left_q - k[CNT_W-1:0];
      pre_left[k]   = pre_det - k[CNT_W-1:0];
      win_left[k]   = sync_win - k[CNT_W-1:0];
      data_left[k]  = LAST_BIT - k[CNT_W-1:0];
      base_reach[k] = left_q <= k[CNT_W-1:0];
      base_last[k]  = left_q == k[CNT_W-1:0];
      fresh_pre[k]  = k[CNT_W-1:0] >= pre_det;
      fresh_win[k]  = k[CNT_W-1:0] >= sync_win;
    end
  end

  // framing state machine, one bit at a time. The count is the stored one
  // moved by the bits seen so far, or a fresh one restarted in this cycle.
  reg [1:0] state;
  reg on_base;
  reg [1:0] step;
  reg [1:0] fresh;
  reg at_pre;
  reg at_win;
  reg at_last;
  reg [CNT_W-1:0] left;
  reg count_zero;
  reg [LANES-1:0] dat;
  reg [LANES-1:0] first;
  reg [LANES-1:0] last;
  reg [1:0] miss;
  reg found;
  reg trunc;
  reg missed;
  reg pre;
  wire [LANES:0] vld_next = {1'b0, vld_s2_q};
  always @* begin
    state = sor_s2_q ? ALS_FS_PRE : state_q;
    on_base = !sor_s2_q;
    step = 2'd0;
    fresh = 2'd0;
    dat = {LANES{1'b0}};
    first = {LANES{1'b0}};
    last = {LANES{1'b0}};
    miss = 2'd0;
    found = 1'b0;
    trunc = 1'b0;
    missed = missed_q && !sor_s2_q;
    pre = 1'b0;
    for (n = 0; n < LANES; n = n + 1) begin
      at_pre  = on_base ? base_reach[step+1'b1] : fresh_pre[fresh+1'b1];
      at_win  = on_base ? base_reach[step+1'b1] : fresh_win[fresh+1'b1];
      at_last = on_base && base_last[step];
      if (vld_s2_q[n] && !halt_s2_i) begin
        case (state)
          ALS_FS_PRE: begin
            if (!pat_s2_q[n]) begin
              on_base = 1'b0;
              fresh   = 2'd0;
              at_pre  = fresh_pre[0];
            end
            if (at_pre) begin
              state   = ALS_FS_SYNC;
              on_base = 1'b0;
              fresh   = 2'd0;
              pre     = pre || missed;
              missed  = 1'b0;
            end else if (on_base) begin
              step = step + 1'b1;
            end else if (pat_s2_q[n]) begin
              fresh = fresh + 1'b1;
            end
          end
          ALS_FS_SYNC: begin
            if (match_s2_q[n] || at_win) begin
              state = match_s2_q[n] ? ALS_FS_DATA : ALS_FS_PRE;
              found = match_s2_q[n];
              miss = miss + {1'b0, !match_s2_q[n]};
              missed = missed || !match_s2_q[n];
              on_base = 1'b0;
              fresh = 2'd0;
            end else if (on_base) begin
              step = step + 1'b1;
            end else begin
              fresh = fresh + 1'b1;
            end
          end
          ALS_FS_DATA: begin
            dat[n]   = 1'b1;
            first[n] = on_base ? (count_zero_q && step == 2'd0) : fresh == 2'd0;
            last[n]  = at_last;
            if (at_last) begin
              state   = ALS_FS_PRE;
              on_base = 1'b0;
              fresh   = 2'd0;
              pre     = 1'b1;
            end else if (on_base) begin
              step = step + 1'b1;
            end else begin
              fresh = fresh + 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
    if (on_base) begin
      left = base_left[step];
    end else if (state == ALS_FS_SYNC) begin
      left = win_left[fresh];
    end else if (state == ALS_FS_DATA) begin
      left = data_left[fresh];
    end else begin
      left = pre_left[fresh];
    end
    count_zero = on_base ? (count_zero_q && step == 2'd0) : fresh == 2'd0;

    // the last received bit ends a sector cut by the read end or by an overrun
    if (rd_s2_q && !halt_s2_i && (end_s2_i || overrun_s2_i) && state == ALS_FS_DATA) begin
      trunc = 1'b1;
      for (n = 0; n < LANES; n = n + 1) begin
        if (vld_s2_q[n] && !vld_next[n+1]) begin
          last[n] = dat[n];
        end
      end
    end

    // the read's last cycle leaves the track in idle
    if (!rd_s2_q || halt_s2_i || end_s2_i || overrun_s2_i) begin
      state = ALS_FS_IDLE;
      left = {CNT_W{1'b0}};
      count_zero = 1'b1;
      missed = 1'b0;
      pre = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ALS_FS_IDLE;
      left_q <= {CNT_W{1'b0}};
      count_zero_q <= 1'b1;
      dat_s3_o <= {LANES{1'b0}};
      first_s3_o <= {LANES{1'b0}};
      last_s3_o <= {LANES{1'b0}};
      miss_s3_o <= 2'd0;
      trunc_s3_o <= 1'b0;
      found_s3_o <= 1'b0;
      missed_q <= 1'b0;
      pre_s3_o <= 1'b0;
      fs_o <= ALS_FS_IDLE;
    end else begin
      state_q <= state;
      left_q <= left;
      count_zero_q <= count_zero;
      dat_s3_o <= dat;
      first_s3_o <= first;
      last_s3_o <= last;
      miss_s3_o <= miss;
      trunc_s3_o <= trunc;
      found_s3_o <= found;
      missed_q <= missed;
      pre_s3_o <= pre;
      fs_o <= state_q;
    end
  end

endmodule
