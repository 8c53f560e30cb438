module als_itr_tb;

  `include "als_model_dpi.svh"

  // cycles from an intake's samples on the unit port to its outputs and to its tracking error
  localparam int LAT = 6;
  localparam int TED_LAT = 14;
  localparam int PRE_LAT = 13;
  localparam int PRE_END_GUARD = 8;
  // A model cycle's burst decision is made two cycles before its loop word, and its HOLDCNT pulse
  // follows one cycle after the decision.
  localparam int HELD_LAT = -2;
  localparam int START_LAT = -1;
  localparam int WRITE_LAT = 2;
  localparam int unsigned LOCK_RESET = 32'h0C28_0330;
  localparam int unsigned GEAR_RESET = 32'h13FF_0005;
  localparam int unsigned TONE_RESET = 32'h0410_0805;
  localparam int unsigned BURST_RESET = 32'h4010_0381;
  localparam int ERROR_PRINT_LIMIT = 30;
  localparam real PI = 3.14159265358979;
  localparam int W_MAX = (1 << 22) - 1;
  localparam int TAU_LOW = -(3 << 21);
  localparam int TAU_HIGH = 11 << 21;

  // sample and error sources
  typedef enum int {
    SRC_RANDOM,
    SRC_SINE,
    SRC_FULL_SCALE
  } sample_src_e;

  typedef enum int {
    TED_ZERO,
    TED_RANDOM,
    TED_CLOSED,
    TED_PULSE,
    TED_SCRIPT
  } ted_src_e;

  // error shapes of the scripted cases, by intake cycle of the read
  typedef enum int {
    SCRIPT_RETRIGGER,
    SCRIPT_LONG,
    SCRIPT_AFTER_END,
    SCRIPT_CUT_AT_THR,
    SCRIPT_CUT_AT_THR_SHORT,
    SCRIPT_HIGH,
    SCRIPT_HIGH_DIP_50,
    SCRIPT_HIGH_DIP_36,
    SCRIPT_SINGLE,
    SCRIPT_AT_LEN,
    SCRIPT_ALTERNATE,
    SCRIPT_APART_18,
    SCRIPT_READ_END
  } script_e;

  // levels of the decaying sum B that a scripted case steers to
  typedef enum int {
    B_ZERO,
    B_HALF,
    B_AT,
    B_ABOVE
  } level_e;

  typedef struct {
    string       name;
    int          seed;
    int          acq_kp;
    int          acq_ki;
    int          trk_kp;
    int          trk_ki;
    int          acq_len;
    int unsigned preeq;
    int unsigned lock;
    int          pre_per_mille;
    sample_src_e samples;
    real         offset;
    real         amplitude;
    ted_src_e    ted;
    int          ted_span;
    int          outlier_per_mille;
    int          vld_drop_per_mille;
    int          read_min;
    int          read_max;
    int          gap_min;
    int          gap_max;
    int          cycles;
    int          reset_at;
    int          want_slip2;
    int          want_slip1;
    int          want_lock;
    real         phase_step;
    int          want_clamp;
    int unsigned tone;
    int          tone_random;
    int          want_kick;
    int unsigned burst;
    int          burst_every;
    int          burst_cycles;
    int          burst_span;
    int          burst_end;
    int          want_hold;
    int          alone;
    int unsigned gear;
    int          want_fhold;
    script_e     script;
    int          write_after;
    int unsigned write_gear;
    int unsigned write_burst;
    int          want_starts;
    int          write_on;
    int          write_acq_len;
    int          pre_before_end;
  } case_t;

  logic        clk;
  logic        rst_n;
  logic [13:0] eq_x1;
  logic [13:0] eq_x2;
  logic        eq_xrd;
  logic        eq_xsor;
  logic        eq_xbank;
  logic [ 3:0] acq_kp;
  logic [ 3:0] acq_ki;
  logic [ 3:0] trk_kp;
  logic [ 3:0] trk_ki;
  logic [ 4:0] trk_ki2;
  logic [ 9:0] gear_len;
  logic        fhold;
  logic [ 9:0] acq_len;
  logic [23:0] preeq;
  logic [ 7:0] lock_thr;
  logic [ 3:0] lock_down;
  logic [ 5:0] lock_on;
  logic [ 5:0] lock_off;
  logic [31:0] tone;
  logic [31:0] burst;
  logic        pre2;
  logic        ted_vld;
  logic [10:0] ted;
  logic [ 3:0] itr_kind;
  logic [ 7:0] itr_bin;
  logic [23:0] itr_r1;
  logic [23:0] itr_r2;
  logic        itr_rd;
  logic        itr_sor;
  logic        itr_bank;
  logic        itr_lock;
  logic        itr_burst;

  als_itr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .eq_x1_i         (eq_x1),
      .eq_x2_i         (eq_x2),
      .eq_xrd_i        (eq_xrd),
      .eq_xsor_i       (eq_xsor),
      .eq_xbank_i      (eq_xbank),
      .csr_acq_kp_i    (acq_kp),
      .csr_acq_ki_i    (acq_ki),
      .csr_trk_kp_i    (trk_kp),
      .csr_trk_ki_i    (trk_ki),
      .csr_trk_ki2_i   (trk_ki2),
      .csr_gear_len_i  (gear_len),
      .csr_fhold_i     (fhold),
      .csr_acq_len_i   (acq_len),
      .csr_preeq_i     (preeq),
      .csr_lock_thr_i  (lock_thr),
      .csr_lock_down_i (lock_down),
      .csr_lock_on_i   (lock_on),
      .csr_lock_off_i  (lock_off),
      .csr_tone_en_i   (tone[0]),
      .csr_tone_xacq_i (tone[2]),
      .csr_tone_thr_i  (tone[13:8]),
      .csr_tone_len_i  (tone[20:16]),
      .csr_tone_cross_i(tone[27:24]),
      .csr_burst_en_i  (burst[0]),
      .csr_burst_thr_i (burst[13:4]),
      .csr_burst_len_i (burst[23:16]),
      .csr_burst_max_i (burst[31:24]),
      .frm_ted_vld_i   (ted_vld),
      .frm_ted_i       (ted),
      .frm_pre2_i      (pre2),
      .itr_kind_o      (itr_kind),
      .itr_bin_o       (itr_bin),
      .itr_r1_o        (itr_r1),
      .itr_r2_o        (itr_r2),
      .itr_rd_o        (itr_rd),
      .itr_sor_o       (itr_sor),
      .itr_bank_o      (itr_bank),
      .itr_lock_o      (itr_lock),
      .itr_burst_o     (itr_burst)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // seeded generator, the same on every simulator
  longint unsigned rng_state;

  function automatic int unsigned rng_next();
    rng_state = rng_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'(rng_state >> 33);
  endfunction

  function automatic int rng_range(int low, int high);
    return low + int'(rng_next() % (high - low + 1));
  endfunction

  function automatic real rng_unit();
    return real'(rng_next()) / 2147483648.0;
  endfunction

  // stimulus of one case, per intake cycle
  int s_rd[];
  int s_sor[];
  int s_bank[];
  int s_x1[][2];
  int s_x2[][2];
  int s_ted[];
  int s_tedv[];
  int s_pre[];

  // expected outputs per intake cycle
  int e_kind[];
  int e_bin[];
  int e_n[];
  int e_r1[][3];
  int e_r2[][3];
  int e_lock[];
  int e_word[];
  int e_holds;
  int e_held[];
  int e_start[];
  int s_to_end[];
  int s_age[];
  int write_cycle;

  int unsigned total_errors;
  int unsigned total_cycles;
  int unsigned total_samples;
  int unsigned total_slip2;
  int unsigned total_slip1;
  int unsigned total_reads;
  int unsigned burst_start_holds;
  int unsigned burst_cuts;

  // loop word and phase of the model, per case
  int word_clamped;
  int word_peak;
  int tau_low;
  int tau_high;

  // burst hold and HOLDCNT pulse of every cycle, taken at its clock edge
  int p_held[];
  int p_start[];
  int p_index;

  always @(posedge clk) begin
    if (p_index >= 0 && p_index < p_held.size()) begin
      p_held[p_index]  = int'(u_dut.burst_hold_s10 === 1'b1);
      p_start[p_index] = int'(itr_burst === 1'b1);
      p_index++;
    end
  end

  function automatic void fail(string message);
    total_errors++;
    if (total_errors <= ERROR_PRINT_LIMIT) $display("ERROR %s", message);
    else if (total_errors == ERROR_PRINT_LIMIT + 1) $display("ERROR further errors not printed");
  endfunction

  function automatic int clamp_adc(int value);
    return value > 63 ? 63 : (value < -64 ? -64 : value);
  endfunction

  function automatic int wrap_sample(int value);
    return value & 127;
  endfunction

  // TONE of a case, from its own generator so that the stimulus stays that of the seed
  function automatic int unsigned tone_pick(int seed);
    longint unsigned state = longint'(seed) * 64'd2862933555777941757 + 64'd3037000493;
    int unsigned draw[6];
    int thr_set[9] = '{0, 1, 8, 11, 17, 21, 37, 38, 63};
    for (int i = 0; i < 6; i++) begin
      state   = state * 64'd6364136223846793005 + 64'd1442695040888963407;
      draw[i] = int'(state >> 33);
    end
    case (draw[0] % 8)
      0, 1, 2: return TONE_RESET;
      3: return TONE_RESET & ~32'h1 ^ ((draw[1] & 1) << 2);
      4: return TONE_RESET & ~32'h001F_0000;
      default:
      return 32'h1 | ((draw[1] & 1) << 2) | (thr_set[draw[2] % 9] << 8) | ((draw[3] % 32) << 16) |
          ((draw[4] % 16) << 24);
    endcase
  endfunction

  // tracking error of a scripted case in cycle a of the read, of alternating sign
  function automatic int script_error(script_e script, int a);
    int size;
    case (script)
      // THR 30: one trigger, two cycles at or below the threshold, then above it from the third on
      SCRIPT_RETRIGGER: size = a < 200 || a >= 300 ? 20 : (a == 200 ? 200 : (a < 203 ? 0 : 1000));
      // THR 30: above the threshold for over 100 cycles, again for some 40, then for one
      SCRIPT_LONG:
      size = (a >= 200 && a < 260) || (a >= 420 && a < 424) ? 1000 : (a == 540 ? 200 : 20);
      default: size = 0;
    endcase
    return size;
  endfunction

  // Level of B after the tracking error of cycle a of the read. Cycle 200 is the first trigger m. Every error
  // before cycle 100 is zero, so B is zero there however many of the first errors the loop takes.
  function automatic level_e script_level(script_e script, int a);
    if (a < 200) return a < 195 ? B_ZERO : B_HALF;
    case (script)
      // LEN 10: a trigger one cycle after the first hold's last cycle, later one two cycles after it
      SCRIPT_AFTER_END:
      return a == 200 || a == 211 || a == 400 || a == 412 ? B_ABOVE :
          (a < 230 || (a > 400 && a < 430) ? B_AT : (a >= 385 && a < 400 ? B_HALF : B_ZERO));
      // LEN 2, MAX 9: at 16 THR in the cut cycle m + 35, above it before and after
      SCRIPT_CUT_AT_THR: return a == 235 ? B_AT : (a < 300 ? B_ABOVE : B_ZERO);
      // LEN 255, MAX 1: above in m, at 16 THR in m + 1 to the cut cycle m + 3, above from m + 4
      SCRIPT_CUT_AT_THR_SHORT: return a > 200 && a < 204 ? B_AT : (a < 300 ? B_ABOVE : B_ZERO);
      SCRIPT_HIGH: return a < 500 ? B_ABOVE : B_ZERO;
      // one cycle at 16 THR in m + 50 or in m + 36, the cycle after the cut at MAX 9
      SCRIPT_HIGH_DIP_50: return a == 250 ? B_AT : (a < 300 ? B_ABOVE : B_ZERO);
      SCRIPT_HIGH_DIP_36: return a == 236 ? B_AT : (a < 300 ? B_ABOVE : B_ZERO);
      // LEN 2: triggers in m and m + LEN
      SCRIPT_AT_LEN: return a == 200 || a == 202 ? B_ABOVE : (a < 220 ? B_AT : B_ZERO);
      SCRIPT_ALTERNATE: return a < 300 ? (a % 2 == 0 ? B_ABOVE : B_AT) : B_ZERO;
      SCRIPT_APART_18: return a < 380 ? ((a - 200) % 18 == 0 ? B_ABOVE : B_AT) : B_ZERO;
      // above from m to the read's end at cycle 599
      SCRIPT_READ_END: return a >= 560 ? B_ABOVE : B_ZERO;
      default: return B_ZERO;
    endcase
  endfunction

  // error that takes B from sum to the level, 16 THR + THR / 2 for above
  function automatic int script_step(level_e level, int sum, int thr);
    int kept = sum - (sum >> 4);
    int target = level == B_ABOVE ? 16 * thr + thr / 2 : (level == B_AT ? 16 * thr : (level == B_HALF ? 8 * thr : 0));
    return target > kept ? target - kept : 0;
  endfunction

  // read gate pattern, samples and expected values from the model
  function automatic void build_case(case_t tc);
    int n = tc.cycles;
    int c = 0;
    chandle model;
    int kind;
    int bin;
    int count;
    int r1[3];
    int r2[3];
    int lock;
    real phase1;
    real phase2;
    real step_phase;
    real true_phase;
    int bank;
    int pulse_sign;
    int holds_before;
    int script_sum = 0;

    s_rd = new[n];
    s_sor = new[n];
    s_bank = new[n];
    s_x1 = new[n];
    s_x2 = new[n];
    s_ted = new[n];
    s_tedv = new[n];
    s_pre = new[n];
    e_kind = new[n];
    e_bin = new[n];
    e_n = new[n];
    e_r1 = new[n];
    e_r2 = new[n];
    e_lock = new[n];
    e_word = new[n];
    e_held = new[n];
    e_start = new[n];

    rng_state = longint'(tc.seed) * 64'd2654435761 + 64'd12345;
    bank = 0;
    while (c < n) begin
      int len = rng_range(tc.read_min, tc.read_max);
      int gap = rng_range(tc.gap_min, tc.gap_max);
      if (c > 0 && gap == 0) gap = 1;
      bank = rng_range(0, 1);
      for (int i = 0; i < gap && c < n; i++, c++) begin
        s_rd[c]   = 0;
        s_sor[c]  = 0;
        s_bank[c] = bank;
      end
      for (int i = 0; i < len && c < n; i++, c++) begin
        s_rd[c]   = 1;
        s_sor[c]  = int'(i == 0);
        s_bank[c] = bank;
      end
    end

    // intake cycles left in the read of each cycle, and cycles since its start
    s_to_end = new[n];
    for (c = n - 1; c >= 0; c--)
      s_to_end[c] = s_rd[c] == 0 ? 0 : (c + 1 < n && s_sor[c+1] == 0 ? s_to_end[c+1] + 1 : 1);
    s_age = new[n];
    for (c = 0; c < n; c++) s_age[c] = s_sor[c] != 0 || c == 0 ? 0 : s_age[c-1] + 1;

    // register write write_after cycles after the first read ends
    write_cycle = -1;
    if (tc.write_on != 0)
      for (c = 1; c < n && write_cycle < 0; c++)
      if (s_rd[c-1] != 0 && s_rd[c] == 0) write_cycle = c + tc.write_after;

    // reader streams, zero outside reads as the intake delivers them
    phase1 = rng_unit() * 4.0;
    phase2 = rng_unit() * 4.0;
    step_phase = 0.0;
    for (c = 0; c < n; c++) begin
      // track 2 moves by phase_step bits at every read start
      if (s_sor[c] != 0) step_phase = step_phase + tc.phase_step;
      for (int lane = 0; lane < 2; lane++) begin
        int  v1;
        int  v2;
        real k = real'(2 * c + lane);
        case (tc.samples)
          SRC_SINE: begin
            v1 = clamp_adc(
                $rtoi(
                    $floor(tc.amplitude * $sin(2.0 * PI * (k + phase1) / 4.0) + 0.5)
                ) + rng_range(
                    -2, 2)
            );
            v2 = clamp_adc(
                $rtoi(
                    $floor(
                        tc.amplitude * $sin(
                            2.0 * PI * (k * (1.0 + tc.offset) + phase2 + step_phase) / 4.0
                        ) + 0.5
                    )
                ) + rng_range(
                    -2, 2)
            );
          end
          SRC_FULL_SCALE: begin
            v1 = rng_range(0, 3) == 0 ? rng_range(-64, 63) : (rng_range(0, 1) != 0 ? 63 : -64);
            v2 = rng_range(0, 3) == 0 ? rng_range(-64, 63) : (rng_range(0, 1) != 0 ? 63 : -64);
          end
          default: begin
            v1 = rng_range(-64, 63);
            v2 = rng_range(-64, 63);
          end
        endcase
        s_x1[c][lane] = s_rd[c] != 0 ? v1 : 0;
        s_x2[c][lane] = s_rd[c] != 0 ? v2 : 0;
      end
    end

    // model run; the tracking error may depend on the model's own phase, as a real detector's would
    model = als_mdl_itr_create();
    als_mdl_itr_config(model, tc.acq_kp, tc.acq_ki, tc.trk_kp, tc.trk_ki, tc.acq_len, tc.preeq,
                       tc.lock);
    als_mdl_itr_gear(model, tc.gear);
    als_mdl_itr_tone(model, tc.tone);
    als_mdl_itr_burst(model, tc.burst);
    true_phase = 0.5;
    pulse_sign = -1;
    word_clamped = 0;
    word_peak = 0;
    tau_low = 0;
    tau_high = 0;
    for (c = 0; c <= n; c++) begin
      int rd = c < n ? s_rd[c] : 0;
      int x1_0 = c < n ? s_x1[c][0] : 0;
      int x1_1 = c < n ? s_x1[c][1] : 0;
      int x2_0 = c < n ? s_x2[c][0] : 0;
      int x2_1 = c < n ? s_x2[c][1] : 0;
      int err = 0;
      int vld = 0;

      if (c < n) begin
        if (s_sor[c] != 0) begin
          true_phase = 0.5 + (rng_unit() - 0.5) * 0.5;
          pulse_sign = -pulse_sign;
        end
        case (tc.ted)
          TED_RANDOM: err = rng_range(-tc.ted_span, tc.ted_span);
          TED_CLOSED: begin
            real diff = true_phase - real'(als_mdl_itr_tau(model)) / 16777216.0;
            diff = diff - $floor(diff + 0.5);
            err  = $rtoi($floor(diff * real'(tc.ted_span) + 0.5)) + rng_range(-3, 3);
          end
          TED_PULSE: err = s_sor[c] != 0 ? pulse_sign * tc.ted_span : 0;
          TED_SCRIPT: begin
            int thr = int'(tc.burst[13:4]);
            if (s_sor[c] != 0) script_sum = 0;
            if (tc.script == SCRIPT_SINGLE) begin
              err = s_age[c] == 200 ? 150 : (s_age[c] >= 100 ? 12 : 0);
            end else if (tc.script <= SCRIPT_LONG) begin
              err = script_error(tc.script, s_age[c]);
            end else begin
              level_e level = script_level(tc.script, s_age[c]);
              err = script_step(level, script_sum, thr);
              if (err > 1023 || (level == B_ABOVE && script_sum - (script_sum >> 4) + err <= 16 * thr) ||
                  (level == B_AT && script_sum - (script_sum >> 4) + err != 16 * thr))
                fail($sformatf("%s c=%0d script cannot reach its level from %0d", tc.name, c, script_sum));
            end
            script_sum = script_sum - (script_sum >> 4) + (err < 0 ? -err : err);
            if (s_age[c] % 2 != 0) err = -err;
          end
          default: err = 0;
        endcase
        if (rng_range(0, 999) < tc.outlier_per_mille) err = rng_range(0, 1) != 0 ? 400 : -400;
        if ((tc.burst_every > 0 && c % tc.burst_every < tc.burst_cycles) ||
            (rd != 0 && s_to_end[c] <= tc.burst_end))
          err = err + rng_range(-tc.burst_span, tc.burst_span);
        err = err > 1023 ? 1023 : (err < -1024 ? -1024 : err);
        vld = int'(rd != 0 && rng_range(0, 999) >= tc.vld_drop_per_mille);
        if (rd != 0) true_phase = true_phase + 2.0 * tc.offset;
        s_ted[c]  = err;
        s_tedv[c] = vld;
        // framing starts only where a read runs on for the start latency, as the read gate gap ensures
        s_pre[c]  = int'(rd != 0 && (rng_range(0, 999) < tc.pre_per_mille || s_to_end[c] == tc.pre_before_end));
        for (int i = 1; i <= PRE_END_GUARD; i++)
        if (c + i >= n || s_rd[c+i] == 0 || s_sor[c+i] != 0) s_pre[c] = 0;
      end

      if (write_cycle >= 0 && c == write_cycle + WRITE_LAT) begin
        als_mdl_itr_gear(model, tc.write_gear);
        als_mdl_itr_burst(model, tc.write_burst);
        if (tc.write_acq_len >= 0)
          als_mdl_itr_config(model, tc.acq_kp, tc.acq_ki, tc.trk_kp, tc.trk_ki, tc.write_acq_len, tc.preeq,
                             tc.lock);
      end
      holds_before = als_mdl_itr_holds(model);
      als_mdl_itr_cycle(model, rd, wrap_sample(x1_0), wrap_sample(x1_1), wrap_sample(x2_0),
                        wrap_sample(x2_1), err & 2047, vld, kind, bin, count, r1, r2, lock);
      if (c < n && s_pre[c] != 0) als_mdl_itr_pre2(model);
      if (c < n) e_lock[c] = lock;
      if (c < n) e_word[c] = als_mdl_itr_word(model);
      if (c < n) e_held[c] = als_mdl_itr_held(model);
      if (c < n) e_start[c] = als_mdl_itr_holds(model) - holds_before;
      if (rd != 0) begin
        int word = als_mdl_itr_word(model);
        int tau = als_mdl_itr_tau(model);
        if (word > W_MAX || word < -W_MAX)
          fail($sformatf("%s c=%0d model loop word %0d outside its range", tc.name, c, word));
        if (word == W_MAX || word == -W_MAX) word_clamped++;
        if (word > word_peak) word_peak = word;
        if (-word > word_peak) word_peak = -word;
        if (tau < tau_low) tau_low = tau;
        if (tau > tau_high) tau_high = tau;
        if (tau < TAU_LOW || tau >= TAU_HIGH)
          fail($sformatf("%s c=%0d model phase %0d outside its range", tc.name, c, tau));
      end
      if (c > 0) begin
        e_kind[c-1] = kind;
        e_bin[c-1]  = bin;
        e_n[c-1]    = count;
        for (int i = 0; i < 3; i++) begin
          e_r1[c-1][i] = r1[i];
          e_r2[c-1][i] = r2[i];
        end
      end
    end
    e_holds = als_mdl_itr_holds(model);
    als_mdl_itr_free(model);
  endfunction

  function automatic int field8(logic [23:0] bus, int lane);
    logic [7:0] v = bus[8*lane+:8];
    return int'(signed'(v));
  endfunction

  // one case on the unit, reset first
  task automatic run_case(case_t tc);
    int n = tc.cycles;
    int errors_before = total_errors;
    int slip2 = 0;
    int slip1 = 0;
    int locks = 0;
    int samples = 0;
    int reads = 0;
    int kicks = 0;
    int holds = 0;
    int start_holds = 0;
    int cuts = 0;
    int fholds = 0;
    int flips = 0;
    int last_checked;

    if (tc.tone_random != 0) tc.tone = tone_pick(tc.seed);
    build_case(tc);

    acq_kp    = 4'(tc.acq_kp);
    acq_ki    = 4'(tc.acq_ki);
    trk_kp    = 4'(tc.trk_kp);
    trk_ki    = 4'(tc.trk_ki);
    trk_ki2   = tc.gear[4:0];
    gear_len  = tc.gear[25:16];
    fhold     = tc.gear[28];
    acq_len   = 10'(tc.acq_len);
    preeq     = tc.preeq[23:0];
    lock_thr  = tc.lock[7:0];
    lock_down = tc.lock[11:8];
    lock_on   = tc.lock[21:16];
    lock_off  = tc.lock[29:24];
    tone      = tc.tone;
    burst     = tc.burst;
    pre2      = 1'b0;
    eq_x1     = '0;
    eq_x2     = '0;
    eq_xrd    = 1'b0;
    eq_xsor   = 1'b0;
    eq_xbank  = 1'b0;
    ted       = '0;
    ted_vld   = 1'b0;
    rst_n     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    last_checked = tc.reset_at >= 0 ? tc.reset_at - LAT - 1 : n - 1;
    p_held = new[n + LAT + 4];
    p_start = new[n + LAT + 4];
    p_index = 0;
    // the first intake is on the port in the first cycle after the reset release
    for (int t = 0; t < n + LAT + 4; t++) begin
      int c;

      if (tc.reset_at >= 0 && t >= tc.reset_at) begin
        rst_n = 1'b0;
        if (t > tc.reset_at && (itr_rd !== 1'b0 || itr_kind !== 4'd0 || itr_lock !== 1'b0))
          fail($sformatf("%s t=%0d outputs active in reset", tc.name, t));
        eq_xrd  = 1'b0;
        eq_xsor = 1'b0;
        @(negedge clk);
        continue;
      end

      // outputs of intake t - 6
      c = t - LAT;
      if (c >= 0 && c <= last_checked) begin
        int rd = s_rd[c];
        if (itr_rd !== 1'(rd) || itr_sor !== 1'(s_sor[c]) || (rd != 0 && itr_bank !== 1'(s_bank[c])))
          fail($sformatf(
               "%s c=%0d flags rd=%0b sor=%0b bank=%0b expected %0d %0d %0d",
               tc.name,
               c,
               itr_rd,
               itr_sor,
               itr_bank,
               rd,
               s_sor[c],
               s_bank[c]
               ));
        if (int'(itr_kind) != e_kind[c] || int'(itr_bin) != e_bin[c])
          fail($sformatf(
               "%s c=%0d kind %h bin %h expected %h %h",
               tc.name,
               c,
               itr_kind,
               itr_bin,
               e_kind[c],
               e_bin[c]
               ));
        for (int i = 0; i < 3; i++) begin
          if (field8(itr_r1, i) != e_r1[c][i] || field8(itr_r2, i) != e_r2[c][i])
            fail($sformatf(
                 "%s c=%0d lane %0d r1 %0d r2 %0d expected %0d %0d (n=%0d)",
                 tc.name,
                 c,
                 i,
                 field8(
                     itr_r1, i
                 ),
                 field8(
                     itr_r2, i
                 ),
                 e_r1[c][i],
                 e_r2[c][i],
                 e_n[c]
                 ));
        end
        if (int'(itr_lock) != e_lock[c])
          fail($sformatf("%s c=%0d lock %0b expected %0d", tc.name, c, itr_lock, e_lock[c]));
        samples += e_n[c];
        if ((e_kind[c] & 3) == 1 || (e_kind[c] >> 2) == 1) slip2++;
        if ((e_kind[c] & 3) == 2 || (e_kind[c] >> 2) == 2) slip1++;
        if (itr_lock && (c == 0 || e_lock[c-1] == 0)) locks++;
        if (s_sor[c] != 0) reads++;
      end

      // loop word of intake t, from the third cycle of a read on

      // intake t on the sample port, tracking error of intake t - 14
      c = t;
      if (c >= 0 && c < n) begin
        eq_x1    = {7'(s_x1[c][1]), 7'(s_x1[c][0])};
        eq_x2    = {7'(s_x2[c][1]), 7'(s_x2[c][0])};
        eq_xrd   = 1'(s_rd[c]);
        eq_xsor  = 1'(s_sor[c]);
        eq_xbank = 1'(s_bank[c]);
      end else begin
        eq_x1   = '0;
        eq_x2   = '0;
        eq_xrd  = 1'b0;
        eq_xsor = 1'b0;
      end
      c = t - TED_LAT;
      if (c >= 0 && c < n) begin
        ted     = 11'(s_ted[c]);
        ted_vld = 1'(s_tedv[c]);
      end else begin
        ted     = '0;
        ted_vld = 1'b0;
      end
      c = t - PRE_LAT;
      pre2 = c >= 0 && c < n && s_pre[c] != 0;

      // register write between reads
      if (t == write_cycle) begin
        if (tc.write_gear != tc.gear && u_dut.u_loop.gear_q != tc.gear[25:16])
          fail($sformatf("%s gear count %0d at the write, not GEAR_LEN", tc.name, u_dut.u_loop.gear_q));
        if (tc.write_burst != tc.burst && u_dut.u_burst.run_q == '0)
          fail($sformatf("%s no burst hold running at the write", tc.name));
        trk_ki2  = tc.write_gear[4:0];
        gear_len = tc.write_gear[25:16];
        fhold    = tc.write_gear[28];
        burst    = tc.write_burst;
        if (tc.write_acq_len >= 0) acq_len = 10'(tc.write_acq_len);
      end

      // loop word of intake t, except in a read's first cycle, where the oscillator takes zero
      if (t < n && t <= last_checked && s_rd[t] != 0 && s_sor[t] == 0 &&
          int'(signed'(u_dut.w_s2)) != e_word[t])
        fail($sformatf(
             "%s c=%0d loop word %0d expected %0d", tc.name, t, int'(signed'(u_dut.w_s2)), e_word[t]
             ));
      if (u_dut.u_loop.kick_apply) kicks++;
      if (itr_burst === 1'b1) holds++;
      if (eq_xrd && eq_xsor && u_dut.u_burst.holding) start_holds++;
      if (u_dut.u_burst.in_hold && u_dut.u_burst.run_end && eq_xrd) cuts++;
      if (u_dut.u_loop.acq_apply && u_dut.u_loop.freq_hold) fholds++;
      if (u_dut.u_loop.acq_restart && u_dut.u_loop.freq_hold != u_dut.u_loop.freq_hold_q) flips++;
      @(negedge clk);
    end
    rst_n   = 1'b1;
    p_index = -1;

    if (tc.want_slip2 != 0 && slip2 == 0) fail($sformatf("%s saw no track-2 slip", tc.name));
    if (tc.want_slip1 != 0 && slip1 == 0) fail($sformatf("%s saw no track-1 slip", tc.name));
    if (tc.want_lock != 0 && locks == 0) fail($sformatf("%s never locked", tc.name));
    if (tc.want_kick != 0 && kicks == 0) fail($sformatf("%s made no tone kick", tc.name));
    if (tc.want_hold != 0 && holds == 0) fail($sformatf("%s made no burst hold", tc.name));
    if (tc.burst_end > 0) begin
      burst_start_holds += start_holds;
      burst_cuts += cuts;
    end
    if (tc.reset_at < 0 && holds != e_holds)
      fail($sformatf("%s started %0d burst holds, the model %0d", tc.name, holds, e_holds));
    if (tc.want_starts >= 0 && e_holds != tc.want_starts)
      fail($sformatf("%s model started %0d burst holds, the rule %0d", tc.name, e_holds, tc.want_starts));

    // held cycles and hold starts, cycle by cycle
    for (int c = 0; c <= last_checked; c++) begin
      if (c + HELD_LAT >= 0 && p_held[c+HELD_LAT] != e_held[c])
        fail($sformatf("%s c=%0d burst hold %0d expected %0d", tc.name, c, p_held[c+HELD_LAT], e_held[c]));
      if (c + START_LAT >= 0 && p_start[c+START_LAT] != e_start[c])
        fail($sformatf("%s c=%0d hold start %0d expected %0d", tc.name, c, p_start[c+START_LAT], e_start[c]));
    end
    if (tc.want_fhold != 0 && fholds == 0)
      fail($sformatf("%s applied no acquisition error with the frequency hold", tc.name));
    if (tc.gear[28] == 1'b0 && fholds != 0)
      fail($sformatf("%s held the frequency with FHOLD clear", tc.name));
    if (tc.want_clamp != 0 && word_clamped == 0)
      fail($sformatf("%s never drove the loop word to its limit", tc.name));
    total_cycles += n;
    total_samples += samples;
    total_slip2 += slip2;
    total_slip1 += slip1;
    total_reads += reads;
    $display(
        "CASE %s %s cycles=%0d reads=%0d samples=%0d slip2=%0d slip1=%0d lock_rises=%0d tone=%h gear=%h kick_cycles=%0d fhold_cycles=%0d fhold_changes=%0d burst=%h holds=%0d holds_at_start=%0d cut_holds=%0d word_peak=%0d word_clamped=%0d tau=%0.3f..%0.3f errors=%0d",
        total_errors == errors_before ? "PASS" : "FAIL", tc.name, n, reads, samples, slip2, slip1,
        locks, tc.tone, tc.gear, kicks, fholds, flips, tc.burst, holds, start_holds, cuts, word_peak, word_clamped, real'(tau_low) / 16777216.0,
        real'(tau_high) / 16777216.0, total_errors - errors_before);
  endtask

  function automatic case_t base_case(string name, int seed);
    case_t tc;
    tc.name = name;
    tc.seed = seed;
    tc.acq_kp = 11;
    tc.acq_ki = 5;
    tc.trk_kp = 10;
    tc.trk_ki = 3;
    tc.acq_len = 200;
    tc.preeq = 32'h0000_4000;
    tc.lock = LOCK_RESET;
    tc.pre_per_mille = 0;
    tc.samples = SRC_RANDOM;
    tc.offset = 0.0;
    tc.amplitude = 40.0;
    tc.ted = TED_ZERO;
    tc.ted_span = 0;
    tc.outlier_per_mille = 0;
    tc.vld_drop_per_mille = 0;
    tc.read_min = 2000;
    tc.read_max = 3000;
    tc.gap_min = 1;
    tc.gap_max = 5;
    tc.cycles = 6000;
    tc.reset_at = -1;
    tc.want_slip2 = 0;
    tc.want_slip1 = 0;
    tc.want_lock = 0;
    tc.phase_step = 0.0;
    tc.want_clamp = 0;
    tc.tone = TONE_RESET;
    tc.tone_random = 1;
    tc.want_kick = 0;
    tc.burst = BURST_RESET;
    tc.burst_every = 0;
    tc.burst_cycles = 0;
    tc.burst_span = 0;
    tc.burst_end = 0;
    tc.want_hold = 0;
    tc.alone = 0;
    tc.gear = GEAR_RESET;
    tc.want_fhold = 0;
    tc.script = SCRIPT_RETRIGGER;
    tc.write_after = -1;
    tc.write_gear = GEAR_RESET;
    tc.write_burst = BURST_RESET;
    tc.want_starts = -1;
    tc.write_on = 0;
    tc.write_acq_len = -1;
    tc.pre_before_end = 0;
    return tc;
  endfunction

  function automatic case_t sine_case(string name, int seed, real offset, int acq_len);
    case_t tc = base_case(name, seed);
    tc.samples = SRC_SINE;
    tc.offset  = offset;
    tc.acq_len = acq_len;
    return tc;
  endfunction

  // tracking from a closed synthetic detector, after short intervals at low acquisition gains
  function automatic case_t closed_case(string name, int seed, real offset, int acq_len);
    case_t tc = base_case(name, seed);
    tc.ted = TED_CLOSED;
    tc.ted_span = 256;
    tc.offset = offset;
    tc.acq_len = acq_len;
    tc.acq_kp = 6;
    tc.acq_ki = 0;
    tc.want_lock = 1;
    return tc;
  endfunction

  // lock count near both thresholds, with intervals holding it
  function automatic case_t lock_rule_case(string name, int seed);
    case_t tc = base_case(name, seed);
    tc.ted = TED_RANDOM;
    tc.ted_span = 56;
    tc.acq_len = 30;
    tc.pre_per_mille = 6;
    tc.lock = 32'h1428_0630;
    tc.read_min = 500;
    tc.read_max = 2500;
    tc.want_lock = 1;
    tc.tone_random = 0;
    return tc;
  endfunction

  // THR 1 and LEN 16, so that every block of the tone kicks
  function automatic case_t kick_case(string name, int seed, real offset);
    case_t tc = sine_case(name, seed, offset, 60);
    tc.phase_step = 0.375;
    tc.tone_random = 0;
    tc.tone = 32'h0410_0105;
    tc.want_kick = 1;
    return tc;
  endfunction

  // open-loop scripted tracking errors, no acquisition, three reads
  function automatic case_t script_case(string name, int seed, script_e script, int unsigned burst);
    case_t tc = base_case(name, seed);
    tc.ted = TED_SCRIPT;
    tc.script = script;
    tc.burst = burst;
    tc.acq_len = 0;
    tc.read_min = 600;
    tc.read_max = 600;
    tc.gap_min = 40;
    tc.gap_max = 40;
    tc.cycles = 1950;
    tc.want_hold = 1;
    return tc;
  endfunction

  // two reads of 2,000 cycles with the registers written again 900 cycles into the gap
  function automatic case_t between_reads(case_t tc);
    tc.read_min = 2000;
    tc.read_max = 2000;
    tc.gap_min = 1000;
    tc.gap_max = 1000;
    tc.write_on = 1;
    tc.write_after = 900;
    tc.write_gear = tc.gear;
    tc.write_burst = tc.burst;
    return tc;
  endfunction

  // every case runs once per round with its own seed; a case marked alone runs only when named
  function automatic bit selected(case_t tc, string only);
    return only == tc.name || (only == "" && tc.alone == 0);
  endfunction

  initial begin
    case_t tc;
    string only;
    int rounds;
    int seed;

    total_errors = 0;
    p_index = -1;
    burst_start_holds = 0;
    burst_cuts = 0;
    if (!$value$plusargs("case=%s", only)) only = "";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;

    for (int round = 0; round < rounds; round++) begin
      seed = 1000 * round;

      // acquisition on a preamble-like tone with a frequency ramp, both signs
      tc = sine_case("acq_tone_fast", seed + 1, 3.0e-3, 1023);
      tc.want_slip2 = 1;
      if (selected(tc, only)) run_case(tc);

      tc = sine_case("acq_tone_slow", seed + 2, -3.0e-3, 1023);
      tc.want_slip1 = 1;
      if (selected(tc, only)) run_case(tc);

      tc = sine_case("acq_tone_preeq", seed + 3, 1.5e-3, 1023);
      tc.preeq = 32'h00F0_3A10;
      if (selected(tc, only)) run_case(tc);

      // acquisition on random samples, gains low enough to keep slips apart
      tc = base_case("acq_random", seed + 4);
      tc.acq_kp = 7;
      tc.acq_ki = 1;
      tc.acq_len = 1023;
      tc.read_min = 300;
      tc.read_max = 1500;
      if (selected(tc, only)) run_case(tc);

      // tracking from a closed synthetic detector, both offset signs
      tc = closed_case("trk_closed_fast", seed + 5, 4.0e-3, 40);
      tc.outlier_per_mille = 2;
      tc.vld_drop_per_mille = 20;
      tc.want_slip2 = 1;
      if (selected(tc, only)) run_case(tc);

      tc = closed_case("trk_closed_slow", seed + 6, -4.0e-3, 40);
      tc.outlier_per_mille = 2;
      tc.vld_drop_per_mille = 20;
      tc.want_slip1 = 1;
      if (selected(tc, only)) run_case(tc);

      // open-loop random tracking errors, no acquisition at all
      tc = base_case("trk_random", seed + 7);
      tc.ted = TED_RANDOM;
      tc.ted_span = 40;
      tc.acq_len = 0;
      tc.outlier_per_mille = 5;
      tc.vld_drop_per_mille = 100;
      tc.lock = (LOCK_RESET & ~32'hFF) | 40;
      tc.read_min = 200;
      tc.read_max = 1200;
      tc.want_lock = 1;
      if (selected(tc, only)) run_case(tc);

      // acquisition restarted from the framing within reads, tracking in between
      tc = closed_case("reacq_closed", seed + 14, 2.0e-3, 75);
      tc.pre_per_mille = 4;
      if (selected(tc, only)) run_case(tc);

      // starts close together, so that intervals restart and error modes meet at both ends
      tc = base_case("reacq_restart", seed + 15);
      tc.ted = TED_RANDOM;
      tc.ted_span = 60;
      tc.acq_len = 9;
      tc.acq_kp = 7;
      tc.acq_ki = 1;
      tc.pre_per_mille = 80;
      tc.vld_drop_per_mille = 50;
      tc.lock = 32'h0805_0320;
      tc.read_min = 300;
      tc.read_max = 900;
      tc.want_lock = 1;
      if (selected(tc, only)) run_case(tc);

      // Intervals shorter than the acquisition delay, so that tracking errors of cycles before a start
      // fall due inside it, with other GEAR values and the frequency hold on and off.
      tc = base_case("gear_short_hold", seed + 20);
      tc.ted = TED_CLOSED;
      tc.ted_span = 256;
      tc.offset = 1.0e-3;
      tc.acq_len = 7;
      tc.acq_kp = 6;
      tc.acq_ki = 3;
      tc.pre_per_mille = 30;
      tc.vld_drop_per_mille = 30;
      tc.lock = 32'h0805_0340;
      tc.gear = 32'h1028_0003;
      tc.want_lock = 1;
      tc.want_fhold = 1;
      if (selected(tc, only)) run_case(tc);

      tc = base_case("gear_short_open", seed + 21);
      tc.ted = TED_CLOSED;
      tc.ted_span = 256;
      tc.offset = -1.0e-3;
      tc.acq_len = 4;
      tc.acq_kp = 6;
      tc.acq_ki = 3;
      tc.pre_per_mille = 30;
      tc.vld_drop_per_mille = 30;
      tc.lock = 32'h0805_0340;
      tc.gear = 32'h0011_000C;
      tc.want_lock = 1;
      if (selected(tc, only)) run_case(tc);

      // later intervals on a locked loop, with the tone estimate, slow gear from the first errors
      tc = base_case("fhold_reacq", seed + 22);
      tc.ted = TED_CLOSED;
      tc.ted_span = 256;
      tc.offset = 2.0e-3;
      tc.acq_len = 75;
      tc.acq_kp = 8;
      tc.acq_ki = 2;
      tc.pre_per_mille = 5;
      tc.gear = 32'h1000_0006;
      tc.tone_random = 0;
      tc.want_lock = 1;
      tc.want_fhold = 1;
      if (selected(tc, only)) run_case(tc);

      // lock count near both thresholds, with intervals holding it
      tc = lock_rule_case("lock_rule", seed + 16);
      tc.tone = TONE_RESET & ~32'h1;
      if (selected(tc, only)) run_case(tc);

      // the same with the tone estimate on, where starts land between the block and the kick
      tc = lock_rule_case("lock_rule_tone", seed + 16);
      tc.alone = 1;
      if (selected(tc, only)) run_case(tc);

      // short reads with errors in flight across the read boundaries
      tc = base_case("short_reads", seed + 8);
      tc.ted = TED_RANDOM;
      tc.ted_span = 30;
      tc.acq_len = 6;
      tc.acq_kp = 8;
      tc.acq_ki = 2;
      tc.preeq = 32'h00E0_4818;
      tc.read_min = 1;
      tc.read_max = 40;
      tc.gap_min = 1;
      tc.gap_max = 3;
      tc.cycles = 4000;
      if (selected(tc, only)) run_case(tc);

      // full-scale samples for the interpolator saturation
      tc = base_case("full_scale", seed + 9);
      tc.samples = SRC_FULL_SCALE;
      tc.acq_kp = 6;
      tc.acq_ki = 0;
      tc.acq_len = 1023;
      tc.read_min = 500;
      tc.read_max = 1000;
      if (selected(tc, only)) run_case(tc);

      // One error of 64 with both tracking shifts at 10 sets w to exactly 2^-8 bit, so tau lands
      // exactly on the slip thresholds and on every bin and fraction edge.
      tc = base_case("exact_edges", seed + 12);
      tc.ted = TED_PULSE;
      tc.ted_span = 64;
      tc.acq_len = 0;
      tc.trk_kp = 10;
      tc.trk_ki = 10;
      tc.lock = (LOCK_RESET & ~32'hFF) | 64;
      tc.read_min = 1200;
      tc.read_max = 1200;
      tc.want_slip2 = 1;
      tc.want_slip1 = 1;
      if (selected(tc, only)) run_case(tc);

      // preamble tone at a half-bit step every read start, at the reset TONE
      tc = sine_case("tone_kick", seed + 17, 5.0e-4, 75);
      tc.phase_step = 0.5;
      tc.read_min = 150;
      tc.read_max = 400;
      tc.tone_random = 0;
      tc.want_kick = 1;
      if (selected(tc, only)) run_case(tc);

      // framing starts close together, across blocks, estimates and kicks
      tc = kick_case("tone_restart", seed + 18, -1.0e-3);
      tc.ted = TED_RANDOM;
      tc.ted_span = 30;
      tc.pre_per_mille = 40;
      tc.read_min = 200;
      tc.read_max = 700;
      tc.alone = 1;
      if (selected(tc, only)) run_case(tc);

      // Reads of 17 to 40 cycles one gap cycle apart, so that the next read starts from b + 3 to b + 26
      // of the tone block b that each read start opens, among them b + 5 to b + 12, where only the read
      // start itself can cancel the kick.
      tc = kick_case("tone_read_gap", seed + 20, 0.0);
      tc.read_min = 17;
      tc.read_max = 40;
      tc.gap_min = 1;
      tc.gap_max = 1;
      if (selected(tc, only)) run_case(tc);

      // weak and strong tones with random TONE fields
      tc = sine_case("tone_fields", seed + 19, 2.0e-4, 50);
      tc.amplitude = (round % 2) != 0 ? 3.0 : 55.0;
      tc.phase_step = 0.25;
      tc.pre_per_mille = 5;
      tc.read_min = 100;
      tc.read_max = 500;
      if (selected(tc, only)) run_case(tc);

      // Largest acquisition gains, track 2 stepped by half a bit at every read start. It runs alone,
      // because a failed bound assertion stops the simulation.
      tc = sine_case("acq_max_gain", seed + 13, 5.0e-4, 1023);
      tc.amplitude = 61.0;
      tc.acq_kp = 15;
      tc.acq_ki = 15;
      tc.phase_step = 0.5;
      tc.read_min = 200;
      tc.read_max = 600;
      tc.want_clamp = 1;
      tc.alone = 1;
      if (selected(tc, only)) run_case(tc);

      // Closed-loop tracking with bursts of large errors, also over the last 100 cycles of every read,
      // at the reset BURST in rounds 0 and 1 and with other THR, LEN and MAX later, so that holds are
      // retriggered, cut, run into acquisition intervals and meet read ends and starts.
      tc = base_case("burst_hold", seed + 20);
      tc.ted = TED_CLOSED;
      tc.ted_span = 256;
      tc.offset = 5.0e-4;
      tc.acq_len = 75;
      tc.acq_kp = 6;
      tc.acq_ki = 0;
      tc.trk_kp = 9;
      tc.trk_ki = 2;
      tc.pre_per_mille = 2;
      tc.read_min = 600;
      tc.read_max = 2500;
      tc.burst_every = 700;
      tc.burst_cycles = 160;
      tc.burst_span = round == 1 ? 120 : 600;
      tc.burst_end = 100;
      if (round >= 2)
        tc.burst = 32'h1 | (32'(round * 37 % 80 + 8) << 4) | (32'(round * 91 % 256) << 16) |
            (32'(round * 23 % 64) << 24);
      tc.want_hold = 1;
      tc.want_lock = 1;
      if (selected(tc, only)) run_case(tc);

      // Scripted tracking errors on three reads of 600 cycles. A trigger in the cycle after a hold's last
      // cycle extends the hold, and the count of holds is worked out from the rule by hand.
      tc = script_case("burst_retrigger", seed + 23, SCRIPT_RETRIGGER, 32'h0902_01E1);
      tc.want_starts = 3;
      if (selected(tc, only)) run_case(tc);

      tc = script_case("burst_len_zero", seed + 24, SCRIPT_LONG, 32'h0200_01E1);
      tc.want_starts = 9;
      if (selected(tc, only)) run_case(tc);

      tc = script_case("burst_after_end", seed + 25, SCRIPT_AFTER_END, 32'h090A_0431);
      tc.want_starts = 9;
      if (selected(tc, only)) run_case(tc);

      tc = script_case("burst_cut_at_thr", seed + 28, SCRIPT_CUT_AT_THR, 32'h0902_01E1);
      tc.want_starts = 3;
      if (selected(tc, only)) run_case(tc);

      tc = script_case("burst_cut_at_thr_short", seed + 29, SCRIPT_CUT_AT_THR_SHORT, 32'h01FF_01E1);
      tc.want_starts = 3;
      if (selected(tc, only)) run_case(tc);

      // LEN 0 above the threshold for 300 cycles, one-cycle holds at MAX 0, cut at m + 255 at MAX 64
      tc = script_case("burst_len_zero_max_zero", seed + 30, SCRIPT_HIGH, 32'h0000_01E1);
      tc.want_starts = 3;
      if (selected(tc, only)) run_case(tc);

      tc = script_case("burst_len_zero_max_64", seed + 31, SCRIPT_HIGH, 32'h4000_01E1);
      tc.want_starts = 3;
      if (selected(tc, only)) run_case(tc);

      // the bar after a cut at LEN 2, MAX 9, with B above throughout or at 16 THR for one cycle
      tc = script_case("burst_bar_high", seed + 32, SCRIPT_CUT_AT_THR, 32'h0902_01E1);
      tc.script = SCRIPT_HIGH;
      tc.want_starts = 3;
      if (selected(tc, only)) run_case(tc);

      tc = script_case("burst_bar_dip_50", seed + 33, SCRIPT_HIGH_DIP_50, 32'h0902_01E1);
      tc.want_starts = 6;
      if (selected(tc, only)) run_case(tc);

      tc = script_case("burst_bar_dip_36", seed + 34, SCRIPT_HIGH_DIP_36, 32'h0902_01E1);
      tc.want_starts = 6;
      if (selected(tc, only)) run_case(tc);

      // no hold: one error of 150 that leaves B below 16 THR at THR 56, and B above it with EN 0
      tc = script_case("burst_single_error", seed + 35, SCRIPT_SINGLE, BURST_RESET);
      tc.want_starts = 0;
      tc.want_hold = 0;
      if (selected(tc, only)) run_case(tc);

      tc = script_case("burst_off", seed + 36, SCRIPT_HIGH, 32'h4010_01E0);
      tc.want_starts = 0;
      tc.want_hold = 0;
      if (selected(tc, only)) run_case(tc);

      // a trigger in m + LEN extends the hold
      tc = script_case("burst_at_len", seed + 37, SCRIPT_AT_LEN, 32'h0902_01E1);
      tc.want_starts = 3;
      if (selected(tc, only)) run_case(tc);

      // LEN 0 with B above in every second cycle, 50 one-cycle holds per read
      tc = script_case("burst_alternate", seed + 38, SCRIPT_ALTERNATE, 32'h0900_01E1);
      tc.want_starts = 150;
      if (selected(tc, only)) run_case(tc);

      // LEN 16 with triggers 18 cycles apart, ten holds per read and no cut
      tc = script_case("burst_apart_18", seed + 39, SCRIPT_APART_18, 32'h0910_01E1);
      tc.want_starts = 30;
      if (selected(tc, only)) run_case(tc);

      // the read gate falls in a hold at LEN 2, and the next read starts from a clear hold
      tc = script_case("burst_read_end", seed + 40, SCRIPT_READ_END, 32'h4002_01E1);
      tc.want_starts = 3;
      if (selected(tc, only)) run_case(tc);

      // MAX lowered from 64 to 1 in the first read, 100 cycles into a hold, which is cut in its next cycle
      tc = script_case("burst_write_in_hold", seed + 41, SCRIPT_HIGH, 32'h4000_01E1);
      tc.write_on = 1;
      tc.write_after = -284;
      tc.write_gear = tc.gear;
      tc.write_burst = 32'h0100_01E1;
      tc.want_starts = 3;
      if (selected(tc, only)) run_case(tc);

      // GEAR_LEN lowered between reads below the gear count that the read before left
      tc = base_case("gear_len_write", seed + 26);
      tc.ted = TED_RANDOM;
      tc.ted_span = 30;
      tc.acq_len = 75;
      tc.acq_kp = 7;
      tc.acq_ki = 1;
      tc.gear = 32'h112C_0005;
      tc = between_reads(tc);
      tc.write_gear = 32'h1000_0005 | (32'(150 + round) << 16);
      if (selected(tc, only)) run_case(tc);

      // ACQ_LEN lowered between reads while the interval of a framing start late in the read counts on
      tc = between_reads(closed_case("acq_len_write", seed + 42, 1.0e-3, 1023));
      tc.pre_before_end = 100;
      tc.write_acq_len = 100;
      if (selected(tc, only)) run_case(tc);

      // a read that ends in a burst hold, then LEN and MAX lowered between reads
      tc = closed_case("burst_max_write", seed + 27, 5.0e-4, 75);
      tc.want_lock = 0;
      tc.burst = 32'hFFC8_01E1;
      tc.burst_span = 600;
      tc.burst_end = 250;
      tc = between_reads(tc);
      tc.write_burst = 32'h0102_01E1;
      tc.want_hold = 1;
      if (selected(tc, only)) run_case(tc);

      // reset in the middle of a read, then a fresh unit
      tc = sine_case("reset_mid_read", seed + 10, 2.0e-3, 200);
      tc.read_min = 3000;
      tc.read_max = 3000;
      tc.gap_min = 4;
      tc.gap_max = 4;
      tc.cycles = 2000;
      tc.reset_at = 1500;
      if (selected(tc, only)) run_case(tc);

      tc = sine_case("after_reset", seed + 11, -2.0e-3, 200);
      tc.read_min = 1500;
      tc.read_max = 2500;
      tc.gap_min = 0;
      tc.gap_max = 0;
      tc.cycles = 3000;
      if (selected(tc, only)) run_case(tc);

    end

    if ((only == "" || only == "burst_hold") && (burst_start_holds == 0 || burst_cuts == 0))
      fail($sformatf("burst_hold cases started %0d reads in a running hold and cut %0d holds", burst_start_holds,
                     burst_cuts));
    $display("SUMMARY itr cycles=%0d reads=%0d samples=%0d slip2=%0d slip1=%0d errors=%0d",
             total_cycles, total_reads, total_samples, total_slip2, total_slip1, total_errors);
    if (total_errors != 0 || total_cycles == 0) $fatal(1, "test-itr FAILED");
    $display("test-itr PASSED");
    $finish;
  end

endmodule
