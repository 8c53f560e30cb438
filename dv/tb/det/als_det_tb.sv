module als_det_tb;
  `include "als_model_dpi.svh"

  localparam int ST_NORMAL = 0;
  localparam int ST_SLIP2 = 1;
  localparam int ST_SLIP1 = 2;
  localparam int ST_PAD = 3;
  localparam int WIN = 64;
  localparam int WARM = 32;
  localparam int BM_SHIFT = 4;
  localparam int WARM_PEN = 16;
  localparam int REC_W = 49;
  localparam int DRAIN_LIMIT = 3000;
  localparam int REPORT_LIMIT = 10;

  typedef enum int {
    DRIVE_FULL,
    DRIVE_SINGLE,
    DRIVE_GAPS,
    DRIVE_SPARSE
  } drive_t;

  typedef enum int {
    SAMPLE_CLEAN,
    SAMPLE_NOISY,
    SAMPLE_RANDOM
  } sample_t;

  // ports
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [ 1:0] step_vld_i = '0;
  logic [97:0] step_i = '0;
  logic [ 3:0] csr_bm_shift_i = 4'(BM_SHIFT);
  int          bm_shift = BM_SHIFT;
  logic [ 5:0] csr_warm_pen_i = 6'(WARM_PEN);
  int          warm_pen = WARM_PEN;
  // chance in 64 that an early decision differs from the written bit
  int          early_flip = 0;
  // track 2 written as 1010
  bit          track2_alternate = 1'b0;
  logic [63:0] csr_tgt0_i = '0;
  logic [63:0] csr_tgt1_i = '0;
  wire  [ 1:0] det_vld_o;
  wire  [61:0] det_rec_o;
  wire  [27:0] det_llr1_o;
  wire  [27:0] det_llr2_o;
  wire         det_busy_o;

  als_det dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_vld_i    (step_vld_i),
      .step_i        (step_i),
      .csr_bm_shift_i(csr_bm_shift_i),
      .csr_warm_pen_i(csr_warm_pen_i),
      .csr_tgt0_i    (csr_tgt0_i),
      .csr_tgt1_i    (csr_tgt1_i),
      .det_vld_o     (det_vld_o),
      .det_rec_o     (det_rec_o),
      .det_llr1_o    (det_llr1_o),
      .det_llr2_o    (det_llr2_o),
      .det_busy_o    (det_busy_o)
  );

  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // seeded generator, so that a run is repeatable from its seed
  int unsigned rng = 1;

  function automatic int unsigned draw();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int pick(int lo, int hi);
    return lo + int'(draw() % unsigned'(hi - lo + 1));
  endfunction

  function automatic int sext(int value, int width);
    int shift = 32 - width;
    return (value <<< shift) >>> shift;
  endfunction

  function automatic int amp(int bit_value);
    return (bit_value != 0) ? 1 : -1;
  endfunction

  // expected sample values of the signal model, rounded to the sample scale
  function automatic void expected(input logic [63:0] target, input int kind, input int bin,
                                   input int state, input int a, input int b, output int e1,
                                   output int e2);
    int g0 = sext(int'(target[7:0]), 8);
    int g1 = sext(int'(target[15:8]), 8);
    int f0 = sext(int'(target[23:16]), 8);
    int f1 = sext(int'(target[31:24]), 8);
    int c0 = sext(int'(target[39:32]), 8);
    int c1 = sext(int'(target[47:40]), 8);
    int d0 = sext(int'(target[55:48]), 8);
    int d1 = sext(int'(target[63:56]), 8);
    int s3 = amp((state >> 3) & 1);
    int s2 = amp((state >> 2) & 1);
    int s1 = amp((state >> 1) & 1);
    int s0 = amp(state & 1);
    int t = 2 * bin + 1;
    int x1 = 0;
    int x2 = 0;
    if (kind == ST_NORMAL) begin
      x1 = 32 * g0 * s3 + 32 * g1 * s2 + t * c0 * amp(b) + ((32 - t) * c0 + t * c1) * s1 +
          (32 - t) * c1 * s0;
      x2 = 32 * f0 * amp(b) + 32 * f1 * s1 + (32 - t) * d0 * amp(a) +
          (t * d0 + (32 - t) * d1) * s3 + t * d1 * s2;
    end else if (kind == ST_SLIP2) begin
      x2 = 32 * f0 * amp(b) + 32 * f1 * s1 + 32 * d0 * s3 + 32 * d1 * s2;
    end else if (kind == ST_SLIP1) begin
      x1 = 32 * g0 * s3 + 32 * g1 * s2 + 32 * c0 * s1 + 32 * c1 * s0;
    end
    e1 = (x1 + 16) >>> 5;
    e2 = (x2 + 16) >>> 5;
  endfunction

  function automatic int clamp8(int value);
    return value > 127 ? 127 : (value < -128 ? -128 : value);
  endfunction

  // stimulus and expected results, one entry per step over the whole test
  logic [REC_W-1:0] records[$];
  int expect_llr1[$];
  int expect_llr2[$];
  int written_a[$];
  int written_b[$];
  longint arrival[$];
  int read_starts[$];

  int test_reads = 0;
  int model_spread_max = 0;
  int model_spread_errors = 0;
  logic [63:0] bank_target[2];
  int stamp = 0;

  // one read: real steps with optional slips at given indices, then padding to 64 W + 32 steps
  task automatic make_read(input int real_steps, input sample_t samples, input int slip_gap,
                           input int bank_mode, input int forced_index[$],
                           input int forced_kind[$]);
    int first = records.size();
    int windows = (real_steps - 1) / WIN + 1;
    int total = WIN * windows + WARM;
    int state = pick(0, 15);
    int since_slip = 1000;
    int bank = pick(0, 1);
    int last_track1 = -1;
    chandle model;
    int kind;
    int bin;
    int a;
    int b;
    int e1;
    int e2;
    int y1;
    int y2;
    logic [REC_W-1:0] rec;

    read_starts.push_back(first);
    for (int i = 0; i < real_steps; i++) begin
      kind = ST_NORMAL;
      if (slip_gap > 0 && since_slip >= slip_gap && pick(0, 29) == 0)
        kind = (pick(0, 1) != 0) ? ST_SLIP2 : ST_SLIP1;
      foreach (forced_index[f]) if (forced_index[f] == i) kind = forced_kind[f];
      since_slip = (kind == ST_NORMAL) ? since_slip + 1 : 0;
      bin = (kind == ST_NORMAL) ? pick(0, 15) : 0;
      if (bank_mode == 2) bank = pick(0, 1);
      a = pick(0, 1);
      b = pick(0, 1);
      if (track2_alternate) b = 1 - ((state >> 1) & 1);
      expected(bank_target[bank], kind, bin, state, a, b, e1, e2);
      if (samples == SAMPLE_RANDOM) begin
        y1 = pick(-128, 127);
        y2 = pick(-128, 127);
      end else begin
        y1 = (kind == ST_SLIP2) ? 0 : e1;
        y2 = (kind == ST_SLIP1) ? 0 : e2;
        if (samples == SAMPLE_NOISY) begin
          y1 = clamp8(y1 + pick(-3, 3));
          y2 = clamp8(y2 + pick(-3, 3));
        end
      end
      if (i == 0) y1 = 0;
      rec = '0;
      rec[1:0] = 2'(kind);
      rec[5:2] = 4'(bin);
      rec[6] = 1'(bank);
      rec[7] = (i == 0);
      rec[8] = (i == real_steps - 1);
      rec[18:9] = 10'(draw());
      rec[30:19] = 12'(stamp);
      rec[38:31] = 8'(y1);
      rec[46:39] = 8'(y2);
      if (kind != ST_SLIP2) rec[47] = 1'(a ^ int'(pick(0, 63) < early_flip));
      if (kind != ST_SLIP1) rec[48] = 1'(b ^ int'(pick(0, 63) < early_flip));
      stamp = stamp + pick(0, 1);
      records.push_back(rec);
      written_a.push_back(kind == ST_SLIP2 ? -1 : a);
      written_b.push_back(kind == ST_SLIP1 ? -1 : b);
      if (kind != ST_SLIP2) last_track1 = records.size() - 1;
      case (kind)
        ST_SLIP2: state = (state & 12) | (b << 1) | ((state >> 1) & 1);
        ST_SLIP1: state = (a << 3) | (((state >> 3) & 1) << 2) | (state & 3);
        default:  state = (a << 3) | (((state >> 3) & 1) << 2) | (b << 1) | ((state >> 1) & 1);
      endcase
    end

    // the last track-1 bit has no sample of its own, so only cross-talk decides it
    if (last_track1 >= 0) written_a[last_track1] = -1;

    for (int i = real_steps; i < total; i++) begin
      rec = '0;
      rec[1:0] = 2'(ST_PAD);
      rec[6] = records[first+real_steps-1][6];
      rec[30:19] = records[first+real_steps-1][30:19];
      records.push_back(rec);
      written_a.push_back(-1);
      written_b.push_back(-1);
    end

    // reference model of the pass, one read at a time
    model = als_mdl_det_create();
    for (int i = first; i < records.size(); i++) begin
      als_mdl_det_push(model, int'(records[i][31:0]), int'({15'd0, records[i][48:32]}));
    end
    als_mdl_det_warm(model, warm_pen);
    als_mdl_det_finish(model, bm_shift, bank_target[0][31:0], bank_target[0][63:32],
                       bank_target[1][31:0], bank_target[1][63:32]);
    for (int i = 0; i < total; i++) begin
      int l1;
      int l2;
      if (als_mdl_det_get(model, i, l1, l2) == 0) begin
        $display("ERROR model returned no LLR for step %0d of read %0d", i, test_reads);
        l1 = 99999;
        l2 = 99999;
      end
      expect_llr1.push_back(l1);
      expect_llr2.push_back(l2);
    end
    begin
      int spread = als_mdl_det_spread(model);
      if (spread < 0) begin
        model_spread_errors++;
        spread = -spread - 1;
      end
      if (spread > model_spread_max) model_spread_max = spread;
    end
    als_mdl_det_free(model);
    test_reads++;
  endtask

  // drive every step in order, with the arrival pattern of the test
  // the first steps go in with the release of reset, so the first cycle after reset carries traffic
  task automatic drive(input drive_t mode, input int stop_at = -1);
    int next = 0;
    int gap = 0;
    int lanes;
    bit first = 1'b1;
    while (next < records.size() && next != stop_at) begin
      if (!first) @(negedge clk);
      first = 1'b0;
      lanes = 2;
      if (mode == DRIVE_SINGLE) lanes = 1;
      if (mode == DRIVE_GAPS) begin
        if (gap > 0) begin
          lanes = 0;
          gap--;
        end else begin
          lanes = pick(0, 2);
          if (pick(0, 15) == 0) gap = pick(1, 40);
        end
      end
      if (mode == DRIVE_SPARSE) begin
        if (gap > 0) begin
          lanes = 0;
          gap--;
        end else begin
          lanes = pick(1, 2);
          if (pick(0, 63) == 0) gap = pick(100, 400);
          else gap = pick(0, 3);
        end
      end
      if (next + lanes > records.size()) lanes = records.size() - next;
      if (stop_at >= 0 && next + lanes > stop_at) lanes = stop_at - next;
      step_vld_i = '0;
      step_i = '0;
      for (int l = 0; l < lanes; l++) begin
        step_vld_i[l] = 1'b1;
        step_i[REC_W*l+:REC_W] = records[next];
        arrival.push_back(cycle);
        next++;
      end
    end
    @(negedge clk);
    step_vld_i = '0;
    step_i = '0;
  endtask

  // compare every step that leaves the pass
  int checked = 0;
  int mismatches = 0;
  int sign_checked = 0;
  int sign_errors = 0;
  longint latency_min = 0;
  longint latency_max = 0;
  int order_errors = 0;
  int latency_count[longint];

  task automatic check_output(input int lane);
    int index = checked;
    logic [30:0] rec = det_rec_o[31*lane+:31];
    int l1 = sext(int'(det_llr1_o[14*lane+:14]), 14);
    int l2 = sext(int'(det_llr2_o[14*lane+:14]), 14);
    longint latency;
    if (index >= records.size()) begin
      order_errors++;
      if (order_errors <= REPORT_LIMIT)
        $display("ERROR extra step leaves the pass at cycle %0d", cycle);
      return;
    end
    latency = cycle - arrival[index];
    if (checked == 0 || latency < latency_min) latency_min = latency;
    if (checked == 0 || latency > latency_max) latency_max = latency;
    if (latency_count.exists(latency)) latency_count[latency]++;
    else latency_count[latency] = 1;
    if (rec != records[index][30:0] || l1 != expect_llr1[index] || l2 != expect_llr2[index]) begin
      mismatches++;
      if (mismatches <= REPORT_LIMIT) begin
        $display("ERROR step %0d type %0d: rec %h llr %0d %0d, expected rec %h llr %0d %0d", index,
                 records[index][1:0], rec, l1, l2, records[index][30:0], expect_llr1[index],
                 expect_llr2[index]);
      end
    end
    if (written_a[index] >= 0) begin
      sign_checked++;
      if ((l1 > 0) != (written_a[index] == 1)) sign_errors++;
    end
    if (written_b[index] >= 0) begin
      sign_checked++;
      if ((l2 > 0) != (written_b[index] == 1)) sign_errors++;
    end
    checked++;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (det_vld_o == 2'b10) begin
        order_errors++;
        $display("ERROR lane 1 valid without lane 0 at cycle %0d", cycle);
      end
      for (int l = 0; l < 2; l++) if (det_vld_o[l]) check_output(l);
    end
  end

  // test plans
  string test_name = "zero_noise";
  int cut_at = -1;
  int seed = 1;
  drive_t drive_mode;
  sample_t sample_mode;
  bit sign_check;

  task automatic plan();
    int none_index[$];
    int none_kind[$];
    int index[$];
    int kind[$];
    drive_mode  = DRIVE_FULL;
    sample_mode = SAMPLE_NOISY;
    sign_check  = 1'b0;
    case (test_name)
      "zero_noise": begin
        sample_mode = SAMPLE_CLEAN;
        sign_check  = 1'b1;
        for (int r = 0; r < 5; r++)
        make_read(pick(100, 700), SAMPLE_CLEAN, 16, 0, none_index, none_kind);
      end
      "zero_noise_slips": begin
        sample_mode = SAMPLE_CLEAN;
        sign_check  = 1'b1;
        drive_mode  = DRIVE_GAPS;
        warm_pen    = 63;
        for (int r = 0; r < 5; r++)
        make_read(pick(100, 700), SAMPLE_CLEAN, 12, 2, none_index, none_kind);
      end
      "noisy_full": begin
        warm_pen   = pick(0, 63);
        early_flip = 8;
        for (int r = 0; r < 8; r++)
        make_read(pick(1, 900), SAMPLE_NOISY, 16, 2, none_index, none_kind);
      end
      "random_samples": begin
        sample_mode = SAMPLE_RANDOM;
        bm_shift = pick(0, 8);
        warm_pen = pick(0, 63);
        early_flip = 32;
        for (int r = 0; r < 6; r++)
        make_read(pick(1, 700), SAMPLE_RANDOM, 16, 2, none_index, none_kind);
      end
      "gaps": begin
        drive_mode = DRIVE_GAPS;
        bm_shift   = pick(2, 6);
        warm_pen   = 63;
        early_flip = 16;
        for (int r = 0; r < 8; r++)
        make_read(pick(1, 900), SAMPLE_NOISY, 16, 2, none_index, none_kind);
      end
      "warm_start": begin
        // Equal track-2 taps and no cross-talk make 1010 and 0101 on track 2 give the same samples, so
        // the two paths stay apart through every warm-up and only the start metrics choose between them.
        bank_target[0] = {8'sd0, 8'sd0, 8'sd0, 8'sd0, 8'sd20, 8'sd20, 8'sd18, 8'sd38};
        bank_target[1] = {8'sd0, 8'sd0, 8'sd0, 8'sd0, 8'sd16, 8'sd16, 8'sd12, -8'sd7};
        track2_alternate = 1'b1;
        warm_pen = pick(1, 63);
        early_flip = 4;
        for (int r = 0; r < 6; r++)
        make_read(pick(1, 700), SAMPLE_NOISY, 0, 2, none_index, none_kind);
      end
      "sparse": begin
        drive_mode = DRIVE_SPARSE;
        early_flip = 8;
        for (int r = 0; r < 5; r++)
        make_read(pick(1, 500), SAMPLE_NOISY, 16, 2, none_index, none_kind);
      end
      "single_lane": begin
        // all-zero warm-up starts, the detector without early decisions
        drive_mode = DRIVE_SINGLE;
        warm_pen   = 0;
        early_flip = 8;
        for (int r = 0; r < 4; r++)
        make_read(pick(1, 700), SAMPLE_NOISY, 16, 0, none_index, none_kind);
      end
      "short_reads": begin
        early_flip = 8;
        for (int r = 0; r < 24; r++)
        make_read(pick(1, 130), SAMPLE_NOISY, 16, 0, none_index, none_kind);
      end
      "reset_mid": begin
        // a read cut by reset part way through its second window, then clean reads from the
        // first cycle after reset
        early_flip = 8;
        make_read(500, SAMPLE_NOISY, 16, 0, none_index, none_kind);
        cut_at = 150;
      end
      "long_read": begin
        early_flip = 8;
        make_read(6000, SAMPLE_NOISY, 16, 0, none_index, none_kind);
      end
      "slip_places", "slip_places_gaps": begin
        if (test_name == "slip_places_gaps") drive_mode = DRIVE_GAPS;
        warm_pen = 63;
        early_flip = 16;
        // mid-window, either side of a window boundary, inside both warm-ups, and as the last real step
        index = '{30, 63, 80, 100, 128, 160, 191, 230};
        kind = '{ST_SLIP2, ST_SLIP1, ST_SLIP2, ST_SLIP1, ST_SLIP2, ST_SLIP1, ST_SLIP2, ST_SLIP1};
        make_read(260, SAMPLE_NOISY, 0, 0, index, kind);
        index = '{0, 64, 120, 199};
        kind  = '{ST_SLIP1, ST_SLIP2, ST_SLIP1, ST_SLIP2};
        make_read(200, SAMPLE_NOISY, 0, 1, index, kind);
        index = '{40, 127};
        kind  = '{ST_SLIP2, ST_SLIP1};
        make_read(128, SAMPLE_NOISY, 0, 2, index, kind);
        index = '{0};
        kind  = '{ST_SLIP2};
        make_read(1, SAMPLE_NOISY, 0, 0, index, kind);
        index = '{10, 64};
        kind  = '{ST_SLIP1, ST_SLIP2};
        make_read(65, SAMPLE_NOISY, 0, 0, index, kind);
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
      end
    endcase
  endtask

  initial begin
    bit pass;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    rng = unsigned'(seed) * 32'h9E37_79B9 + 32'h1234_5677;
    if (rng == 0) rng = 1;

    // two banks with different targets, small enough that clean samples never saturate
    bank_target[0] = {8'sd6, 8'sd10, 8'sd5, 8'sd9, 8'sd20, 8'sd40, 8'sd18, 8'sd38};
    bank_target[1] = {-8'sd7, 8'sd12, -8'sd4, 8'sd8, 8'sd16, 8'sd36, 8'sd22, 8'sd42};
    plan();
    csr_tgt0_i = bank_target[0];
    csr_tgt1_i = bank_target[1];
    csr_bm_shift_i = 4'(bm_shift);
    csr_warm_pen_i = 6'(warm_pen);
    $display("test %s seed %0d: %0d reads, %0d steps, bm shift %0d, warm pen %0d", test_name, seed,
             test_reads, records.size(), bm_shift, warm_pen);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (cut_at >= 0) begin
      drive(drive_mode, cut_at);
      repeat (pick(1, 150)) @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      if (det_vld_o != 2'b00 || det_busy_o) begin
        order_errors++;
        $display("ERROR outputs active in reset");
      end
      records.delete();
      expect_llr1.delete();
      expect_llr2.delete();
      written_a.delete();
      written_b.delete();
      arrival.delete();
      checked = 0;
      begin
        int no_index[$];
        int no_kind [$];
        for (int r = 0; r < 4; r++) make_read(pick(1, 400), SAMPLE_NOISY, 16, 2, no_index, no_kind);
      end
      rst_n = 1'b1;
    end
    drive(drive_mode);

    for (
        int wait_cycles = 0; wait_cycles < DRAIN_LIMIT && checked < records.size(); wait_cycles++
    ) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);

    pass = (records.size() > 0) && (checked == records.size()) && (mismatches == 0) && (order_errors == 0)
        && (model_spread_errors == 0) && !det_busy_o;
    if (sign_check) pass = pass && (sign_checked > 0) && (sign_errors == 0);
    $display("steps %0d checked %0d mismatches %0d order errors %0d busy %0d", records.size(),
             checked, mismatches, order_errors, det_busy_o);
    $display("model metric spread max %0d, spread errors %0d", model_spread_max,
             model_spread_errors);
    if (sign_check) $display("zero-noise signs checked %0d errors %0d", sign_checked, sign_errors);
    $display("latency min %0d max %0d cycles (%s arrival)", latency_min, latency_max,
             drive_mode.name());
    foreach (latency_count[l]) begin
      if (drive_mode == DRIVE_FULL) $display("latency %0d cycles: %0d steps", l, latency_count[l]);
    end
    $display("SUMMARY %s %s steps=%0d mismatches=%0d latency=%0d..%0d", pass ? "PASS" : "FAIL",
             test_name, checked, mismatches, latency_min, latency_max);
    if (!pass) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
