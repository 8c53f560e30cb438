module als_itr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] itr_kind_o,
    input logic [ 7:0] itr_bin_o,
    input logic [23:0] itr_r1_o,
    input logic [23:0] itr_r2_o,
    input logic        itr_rd_o,
    input logic        itr_sor_o,
    input logic        rd,
    input logic        sor_s2,
    input logic        rd_s4,
    input logic        sor_s4,
    input logic [ 3:0] kind_s4,
    input logic [ 2:0] count_s4,
    input logic [ 3:0] pick_s4,
    input logic [83:0] pos_s4,
    input logic [ 7:0] bin_s5,
    input logic [27:0] w_s2,
    input logic [27:0] tau_q,
    input logic [23:0] int_q,
    input logic [ 9:0] gear_q,
    input logic [ 9:0] gear_len,
    input logic        gear_fast,
    input logic        fhold,
    input logic        freq_hold,
    input logic        pre2,
    input logic        read_start,
    input logic [11:0] age_ahead,
    input logic [ 9:0] acq_len,
    input logic        acq_mode,
    input logic        acq_apply,
    input logic        trk_apply,
    input logic        gear_clear,
    input logic        hold,
    input logic        kick_apply,
    input logic        kick_out,
    input logic        kick_go,
    input logic        kick_cancel,
    input logic [ 6:0] kick_est_next,
    input logic [ 5:0] kick_est,
    input logic        kick_level,
    input logic        kick_valid,
    input logic [ 5:0] tone_thr,
    input logic [25:0] prop_s1,
    input logic [25:0] intg_s1,
    input logic        lock_count,
    input logic        lock_inside,
    input logic [ 5:0] lock_count_q,
    input logic        lock_q,
    input logic [ 3:0] lock_down,
    input logic [ 5:0] lock_on,
    input logic [ 5:0] lock_off,
    input logic        burst_hold,
    input logic        burst_trigger,
    input logic        burst_holding,
    input logic        burst_start,
    input logic [14:0] burst_sum,
    input logic        burst_trk,
    input logic [10:0] burst_ted,
    input logic        burst_en,
    input logic [ 9:0] burst_thr,
    input logic [ 7:0] burst_max
);

  localparam int TAU_W = 28;
  localparam int FRAC = 24;
  localparam int ONE = 1 << FRAC;
  localparam int EIGHTH = ONE >> 3;
  localparam int TAU_LO = -3 * EIGHTH;
  localparam int TAU_HI = ONE + 3 * EIGHTH - 1;
  localparam int SLIP_GAP = 64;
  localparam int W_MAX = (1 << (FRAC - 2)) - 1;
  localparam int INT_FRAC = 8;
  localparam int INT_LIMIT = (1 << (FRAC - 9 + INT_FRAC)) - (1 << INT_FRAC);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int lane_samples(logic [1:0] kind);
    return kind == 2'd0 ? 1 : (kind == 2'd1 ? 2 : 0);
  endfunction

  function automatic int pos_of(logic [83:0] pos, int index);
    logic [TAU_W-1:0] field;
    field = pos[index*TAU_W+:TAU_W];
    return int'(signed'({{(32 - TAU_W) {field[TAU_W-1]}}, field}));
  endfunction

  // phase of the normal sample of each lane, from its position
  int tau_lane[2];
  logic [7:0] bin_expect;
  logic normal_lane[2];
  logic [2:0] window_ok;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      int t;
      int b;
      t = lane * ONE - pos_of(pos_s4, int'(pick_s4[2*lane+:2]) > 2 ? 2 : int'(pick_s4[2*lane+:2]));
      tau_lane[lane] = t;
      normal_lane[lane] = rd_s4 && kind_s4[2*lane+:2] != 2'd2;
      b = t >>> (FRAC - 4);
      bin_expect[4*lane+:4] = !normal_lane[lane] ? 4'd0 : (b < 0 ? 4'd0 : (b > 15 ? 4'd15 : 4'(b)));
    end
    for (int i = 0; i < 3; i++) begin
      int f;
      f = pos_of(pos_s4, i) >>> FRAC;
      window_ok[i] = i >= int'(count_s4) || (f >= -3 && f <= 1);
    end
  end

  // slip spacing in track-1 bits, counted from the start of each read
  int   bit_index;
  int   last_slip;
  int   base;
  int   last;
  int   slip_bit;
  logic slip_now;

  always_comb begin
    slip_now = itr_rd_o && (itr_kind_o[1:0] != 2'd0 || itr_kind_o[3:2] != 2'd0);
    base = itr_sor_o ? 0 : bit_index;
    last = itr_sor_o ? -SLIP_GAP : last_slip;
    slip_bit = base + (itr_kind_o[1:0] != 2'd0 ? 0 : 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_index <= 0;
      last_slip <= -SLIP_GAP;
    end else if (itr_rd_o) begin
      bit_index <= base + 2;
      last_slip <= slip_now ? slip_bit : last;
    end
  end

  a_slip_spacing :
  assert property (slip_now |-> slip_bit - last >= SLIP_GAP);

  a_one_slip_per_cycle :
  assert property (itr_rd_o |-> itr_kind_o[1:0] == 2'd0 || itr_kind_o[3:2] == 2'd0);

  a_kind_code :
  assert property (itr_kind_o[1:0] != 2'd3 && itr_kind_o[3:2] != 2'd3);

  a_count_matches_kinds :
  assert property (rd_s4 |-> int'(count_s4) == lane_samples(
      kind_s4[1:0]
  ) + lane_samples(
      kind_s4[3:2]
  ));

  a_count_range :
  assert property (rd_s4 |-> count_s4 >= 3'd1 && count_s4 <= 3'd3);

  a_idle_quiet :
  assert property (!itr_rd_o |-> itr_kind_o == 4'd0 && itr_bin_o == 8'd0 && itr_r1_o == 24'd0 && itr_r2_o == 24'd0);

  a_sor_in_read :
  assert property (itr_sor_o |-> itr_rd_o);

  // bits within the slip gap at the loop's stage, where a wrap is held off
  int   since_s4;
  int   base_s4;
  logic guard_lane[2];

  always_comb begin
    base_s4 = sor_s4 ? SLIP_GAP : since_s4;
    guard_lane[0] = base_s4 < SLIP_GAP;
    guard_lane[1] = kind_s4[1:0] != 2'd0 || base_s4 + 1 < SLIP_GAP;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_s4 <= SLIP_GAP;
    end else if (rd_s4) begin
      since_s4 <= kind_s4[3:2] != 2'd0 ? 1 : (kind_s4[1:0] != 2'd0 ? 2 : (base_s4 + 2 > SLIP_GAP ? SLIP_GAP : base_s4 + 2));
    end else begin
      since_s4 <= base_s4;
    end
  end

  // hysteresis band outside a guard, clamp range inside one, and phase bins
  a_guard_normal_lane0 :
  assert property (rd_s4 && guard_lane[0] |-> kind_s4[1:0] == 2'd0);

  a_guard_normal_lane1 :
  assert property (rd_s4 && guard_lane[1] |-> kind_s4[3:2] == 2'd0);

  a_band_lane0 :
  assert property (normal_lane[0] && !guard_lane[0] |-> tau_lane[0] >= -EIGHTH && tau_lane[0] < ONE + EIGHTH);

  a_band_lane1 :
  assert property (normal_lane[1] && !guard_lane[1] |-> tau_lane[1] >= -EIGHTH && tau_lane[1] < ONE + EIGHTH);

  a_guard_range_lane0 :
  assert property (normal_lane[0] && guard_lane[0] |-> tau_lane[0] >= TAU_LO && tau_lane[0] <= TAU_HI);

  a_guard_range_lane1 :
  assert property (normal_lane[1] && guard_lane[1] |-> tau_lane[1] >= TAU_LO && tau_lane[1] <= TAU_HI);

  a_bin :
  assert property (rd_s4 |=> bin_s5 == $past(bin_expect));

  a_window :
  assert property (rd_s4 |-> &window_ok);

  // loop word and phase range
  int w_value;
  int tau_value;

  always_comb begin
    w_value   = int'(signed'(w_s2));
    tau_value = int'(signed'(tau_q));
  end

  // every track-2 sample 1 to 1 - w bits after the one before it, w of the earlier sample's cycle
  int   w_s3;
  int   w_s4;
  int   last_pos;
  int   last_w;
  logic has_last;

  function automatic logic step_ok(int step, int word);
    return step >= ONE - (word > 0 ? word : 0) && step <= ONE - (word < 0 ? word : 0);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_s3 <= 0;
      w_s4 <= 0;
      last_pos <= 0;
      last_w <= 0;
      has_last <= 1'b0;
    end else begin
      w_s3 <= sor_s2 ? 0 : w_value;
      w_s4 <= w_s3;
      if (rd_s4) begin
        last_pos <= pos_of(pos_s4, count_s4 == 3'd0 ? 0 : int'(count_s4) - 1) - 2 * ONE;
        last_w   <= w_s4;
        has_last <= 1'b1;
      end else if (sor_s4) begin
        has_last <= 1'b0;
      end
    end
  end

  logic [2:0] step_good;

  always_comb begin
    step_good[0] = step_ok(pos_of(pos_s4, 0) - last_pos, last_w);
    step_good[1] = count_s4 < 3'd2 || step_ok(pos_of(pos_s4, 1) - pos_of(pos_s4, 0), w_s4);
    step_good[2] = count_s4 < 3'd3 || step_ok(pos_of(pos_s4, 2) - pos_of(pos_s4, 1), w_s4);
  end

  a_sample_step :
  assert property (rd_s4 |-> step_good[1] && step_good[2]);

  a_sample_step_cycle :
  assert property (rd_s4 && !sor_s4 && has_last |-> step_good[0]);

  a_word_range :
  assert property (w_value >= -W_MAX && w_value <= W_MAX);

  a_integrator_range :
  assert property (int'(signed'(int_q)) >= -INT_LIMIT && int'(signed'(int_q)) <= INT_LIMIT);

  // gear count
  a_gear_read_start :
  assert property (read_start |=> gear_q == 10'd0);

  a_gear_acq :
  assert property (gear_clear |=> gear_q == 10'd0);

  a_gear_with_acq :
  assert property (acq_apply && !freq_hold |-> gear_clear);

  a_gear_kept_on_hold :
  assert property (freq_hold |-> !gear_clear);

  logic [9:0] gear_next;

  always_comb gear_next = gear_q + 10'(trk_apply && gear_q < gear_len);

  a_gear_step :
  assert property (!read_start && !gear_clear |=> gear_q == $past(gear_next));

  // GEAR_LEN and MAX as they stood at the latest read start, which software may change only between reads
  logic [9:0] gear_len_start;
  logic [7:0] burst_max_start;
  logic       gear_kept_q;
  logic       max_kept_q;
  logic       gear_kept;
  logic       max_kept;

  always_comb begin
    gear_kept = read_start || gear_kept_q && gear_len == gear_len_start;
    max_kept  = read_start || max_kept_q && burst_max == burst_max_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_len_start  <= '0;
      burst_max_start <= '0;
      gear_kept_q     <= 1'b0;
      max_kept_q      <= 1'b0;
    end else begin
      if (read_start) begin
        gear_len_start  <= gear_len;
        burst_max_start <= burst_max;
      end
      gear_kept_q <= gear_kept;
      max_kept_q  <= max_kept;
    end
  end

  a_gear_limit :
  assert property (gear_kept && !read_start |-> gear_q <= gear_len);

  a_phase_range :
  assert property (tau_value >= TAU_LO && tau_value <= TAU_HI);

  // acquisition intervals, counted up from each framing start
  int since_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= 1 << 20;
    end else if (read_start) begin
      since_start <= 1 << 20;
    end else if (pre2) begin
      since_start <= 1;
    end else if (since_start < (1 << 20)) begin
      since_start <= since_start + 1;
    end
  end

  logic acq_expect;

  always_comb begin
    acq_expect = int'(age_ahead) >= 10 && (int'(age_ahead) < int'(acq_len) + 10 ||
        (pre2 && acq_len != 10'd0) || since_start < int'(acq_len));
  end

  a_acq_interval :
  assert property (rd && !read_start |-> acq_mode == acq_expect);

  a_one_error_per_cycle :
  assert property (!(acq_apply && trk_apply));

  // frequency hold, chosen from T2_LOCK of the interval's start cycle, eight cycles before its first error
  int read_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_age <= 0;
    end else if (read_start) begin
      read_age <= 1;
    end else if (read_age < (1 << 20)) begin
      read_age <= read_age + 1;
    end
  end

  a_fhold_choice :
  assert property (pre2 && acq_len != 10'd0 && !read_start |->
      freq_hold == (fhold && read_age >= 9 && $past(lock_q, 8)));

  a_fhold_kept :
  assert property (!(pre2 && acq_len != 10'd0) && !$past(read_start) |-> $stable(freq_hold));

  a_fhold_read_start :
  assert property (!(pre2 && acq_len != 10'd0) && $past(read_start) |-> !freq_hold);

  a_fhold_integral :
  assert property (acq_apply && freq_hold |=> intg_s1 == 26'd0);

  // lock count and its thresholds
  a_lock_hold :
  assert property (!lock_count && !read_start |=> $stable(lock_count_q) && $stable(lock_q));

  a_lock_read_start :
  assert property (read_start |=> lock_count_q == 6'd0 && !lock_q);

  a_lock_up :
  assert property (lock_count && lock_inside && !read_start |=> lock_count_q == ($past(
      lock_count_q
  ) == 6'd63 ? 6'd63 : $past(
      lock_count_q
  ) + 6'd1));

  a_lock_down :
  assert property (lock_count && !lock_inside && !read_start |=> int'(lock_count_q) == (int'($past(
      lock_count_q
  )) > int'($past(
      lock_down
  )) ? int'($past(
      lock_count_q
  )) - int'($past(
      lock_down
  )) : 0));

  a_lock_set :
  assert property (lock_count && !read_start ##1 lock_count_q >= lock_on |-> lock_q);

  a_lock_clear :
  assert property (lock_count && !read_start ##1 lock_count_q <= lock_off && lock_count_q < lock_on |-> !lock_q);

  // tone hold and kick
  int est_value;
  int kick_value;

  always_comb begin
    est_value  = int'(signed'(kick_est_next));
    kick_value = -int'(signed'(kick_est)) * 65536;
  end

  a_hold_applies_nothing :
  assert property (hold && !kick_apply |=> prop_s1 == 26'd0 && intg_s1 == 26'd0);

  a_kick_in_hold :
  assert property (kick_apply |-> hold);

  a_kick_word :
  assert property (kick_apply |=> int'(signed'(prop_s1)) == $past(kick_value) && intg_s1 == 26'd0);

  a_kick_after_estimate :
  assert property (kick_out |-> $past(kick_go) || $past(kick_go, 2) && !$past(kick_cancel));

  // cycles since the latest read start on the port, zero in its own cycle
  int since_read_q;
  int since_read;

  always_comb since_read = read_start ? 0 : since_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_read_q <= 1 << 20;
    else if (since_read < (1 << 20)) since_read_q <= since_read + 1;
  end

  // a share loads the word two intakes ahead, for a block that ended at least 13 intakes before it
  a_kick_in_read :
  assert property (kick_out |-> since_read >= 11);

  a_kick_two_cycles :
  assert property (kick_go ##1 !kick_cancel && since_read >= 11 |-> kick_out ##1 (kick_out || read_start));

  a_kick_gate :
  assert property (kick_go |-> kick_level && (est_value < 0 ? -est_value : est_value) >= int'(tone_thr));

  a_estimate_values :
  assert property (kick_go |-> est_value % 2 != 0 && est_value >= -37 && est_value <= 37);

  // burst hold, on tracking cycles only and never on an acquisition error or a kick
  localparam int BURST_SUM_MAX = 1024 << 4;

  a_burst_tracking_only :
  assert property (burst_hold |-> !acq_mode && !acq_apply && !kick_apply);

  a_burst_applies_nothing :
  assert property (burst_hold |-> !trk_apply ##1 prop_s1 == 26'd0 && intg_s1 == 26'd0);

  a_burst_lock_down :
  assert property (burst_hold |-> ##2 !lock_inside);

  // held cycles of the read, a hold being an unbroken run of them
  logic held;
  logic held_q;
  logic barred_q;
  logic hold_first;
  logic hold_cut;
  logic over_thr;
  int   age;
  int   age_q;
  int   bound;
  int   sum_next;
  int   ted_mag;

  always_comb begin
    held = rd && !read_start && (burst_trigger || burst_holding);
    hold_first = held && !held_q;
    age = hold_first ? 0 : age_q + 1;
    bound = burst_max == 8'd0 ? 1 : 4 * int'(burst_max);
    hold_cut = held && age == bound - 1;
    ted_mag = int'(signed'(burst_ted)) < 0 ? -int'(signed'(burst_ted)) : int'(signed'(burst_ted));
    sum_next = int'(burst_sum) - (int'(burst_sum) >> 4) + ted_mag;
    over_thr = sum_next > 16 * int'(burst_thr);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= 1'b0;
      barred_q <= 1'b0;
      age_q    <= 0;
    end else if (read_start) begin
      held_q   <= 1'b0;
      barred_q <= 1'b0;
      age_q    <= 0;
    end else if (rd) begin
      held_q <= held;
      age_q  <= held ? age : 0;
      if (hold_cut) barred_q <= 1'b1;
      else if (burst_trk && !over_thr) barred_q <= 1'b0;
    end
  end

  a_burst_bound :
  assert property (max_kept && held |-> age < bound);

  a_burst_bar :
  assert property (rd && !read_start && barred_q |-> !held);

  a_burst_first :
  assert property (hold_first |-> burst_trk && burst_en && over_thr);

  a_burst_gear_kept :
  assert property (burst_hold && !read_start && !gear_clear |=> $stable(gear_q));

  logic start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_q <= 1'b0;
    else start_q <= hold_first;
  end

  a_burst_start_once :
  assert property (burst_start == start_q);

  a_burst_sum_range :
  assert property (int'(burst_sum) <= BURST_SUM_MAX);

  c_burst_hold :
  cover property (burst_start);

  c_burst_retrigger :
  cover property (burst_trigger && burst_holding);

  c_burst_extend :
  cover property (held && !burst_holding && held_q);

  c_burst_acq :
  cover property (burst_holding && acq_mode);

  c_burst_read_start :
  cover property (burst_holding && read_start);

  c_burst_cut :
  cover property (hold_cut && age > 0);

  c_kick :
  cover property (kick_apply);

  c_level_gate :
  cover property (kick_valid && !kick_level);

  c_kick_cancel :
  cover property (kick_cancel);

  c_kick_stale :
  cover property (kick_go ##1 !kick_cancel && since_read < 11);

  c_hold :
  cover property (hold && acq_mode);

  c_acq_restart :
  cover property (pre2 && !read_start && since_start < int'(acq_len));

  c_lock_fall :
  cover property (lock_count && !read_start ##1 $fell(lock_q));

  c_slip2 :
  cover property (itr_rd_o && (itr_kind_o[1:0] == 2'd1 || itr_kind_o[3:2] == 2'd1));

  c_slip1 :
  cover property (itr_rd_o && (itr_kind_o[1:0] == 2'd2 || itr_kind_o[3:2] == 2'd2));

  c_guard_hold :
  cover property (normal_lane[0] && guard_lane[0] && (tau_lane[0] < -EIGHTH || tau_lane[0] >= ONE + EIGHTH));

  c_integrator_limit :
  cover property (int'(signed'(int_q)) == INT_LIMIT || int'(signed'(int_q)) == -INT_LIMIT);

  c_slow_gear :
  cover property (trk_apply && !gear_fast);

  c_fhold :
  cover property (acq_apply && freq_hold);

  c_three_samples :
  cover property (rd_s4 && count_s4 == 3'd3);

endmodule

bind als_itr als_itr_sva u_als_itr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .itr_kind_o   (itr_kind_o),
    .itr_bin_o    (itr_bin_o),
    .itr_r1_o     (itr_r1_o),
    .itr_r2_o     (itr_r2_o),
    .itr_rd_o     (itr_rd_o),
    .itr_sor_o    (itr_sor_o),
    .rd           (eq_xrd_i),
    .sor_s2       (eq_xsor_i),
    .rd_s4        (rd_s4),
    .sor_s4       (sor_pipe[1]),
    .kind_s4      (kind_s4),
    .count_s4     (count_s4),
    .pick_s4      (pick_s4),
    .pos_s4       (pos_s4),
    .bin_s5       (bin_pipe[0]),
    .w_s2         (w_s2),
    .tau_q        (u_nco.tau_q),
    .int_q        (u_loop.int_q),
    .gear_q       (u_loop.gear_q),
    .gear_len     (csr_gear_len_i),
    .gear_fast    (u_loop.gear_fast),
    .fhold        (csr_fhold_i),
    .freq_hold    (u_loop.freq_hold),
    .pre2         (u_loop.pre_q),
    .read_start   (u_loop.read_start),
    .age_ahead    (u_loop.age_ahead),
    .acq_len      (csr_acq_len_i),
    .acq_mode     (u_loop.acq_mode),
    .acq_apply    (u_loop.acq_apply),
    .trk_apply    (u_loop.trk_apply),
    .gear_clear   (u_loop.gear_clear),
    .hold         (u_loop.itr_hold_s10_i),
    .kick_apply   (u_loop.kick_apply),
    .kick_out     (u_tone.itr_kick_s13_o),
    .kick_go      (u_tone.kick_go),
    .kick_cancel  (u_tone.kick_cancel),
    .kick_est_next(u_tone.est),
    .kick_est     (u_tone.itr_kick_est_s13_o),
    .kick_level   (u_tone.level_s12),
    .kick_valid   (u_tone.valid_s12),
    .tone_thr     (csr_tone_thr_i),
    .prop_s1      (u_loop.prop_s1),
    .intg_s1      (u_loop.intg_s1),
    .lock_count   (u_loop.lock_count),
    .lock_inside  (u_loop.lock_inside),
    .lock_count_q (u_loop.count_q),
    .lock_q       (u_loop.lock_q),
    .lock_down    (csr_lock_down_i),
    .lock_on      (csr_lock_on_i),
    .lock_off     (csr_lock_off_i),
    .burst_hold   (burst_hold_s10),
    .burst_trigger(u_burst.trigger),
    .burst_holding(u_burst.holding),
    .burst_start  (itr_burst_o),
    .burst_sum    (u_burst.sum_q),
    .burst_trk    (u_burst.trk),
    .burst_ted    (u_burst.frm_ted_i),
    .burst_en     (csr_burst_en_i),
    .burst_thr    (csr_burst_thr_i),
    .burst_max    (csr_burst_max_i)
);
