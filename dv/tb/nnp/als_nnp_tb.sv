module als_nnp_tb;
  `include "als_defs.vh"

  // noise predictor model
  import "DPI-C" function chandle als_mdl_nn_create();
  import "DPI-C" function void als_mdl_nn_free(input chandle h);
  import "DPI-C" function void als_mdl_nn_set_bank(input chandle h, input int bank, input int bytes[402],
                                                   input int shifts);
  import "DPI-C" function void als_mdl_nn_push(input chandle h, input int rec, input int y1, input int y2,
                                               input int llr1, input int llr2, input int cycle);
  import "DPI-C" function void als_mdl_nn_advance(input chandle h, input int cycle);
  import "DPI-C" function int als_mdl_nn_errors(input chandle h);
  import "DPI-C" function int als_mdl_nn_get(input chandle h, input int index, output int step_lo,
                                             output int step_hi, output int due);
  import "DPI-C" function void als_mdl_nn_cover_clear();
  import "DPI-C" function int als_mdl_nn_cover(input int layer, input int u);
  import "DPI-C" function int als_mdl_nn_acc_range(input int layer, output int low, output int high);

  localparam int ST_NORMAL = 0;
  localparam int ST_SLIP2 = 1;
  localparam int ST_SLIP1 = 2;
  localparam int ST_PAD = 3;
  localparam int WIN = 64;
  localparam int WARM = 32;
  localparam int NN_BYTES = ALS_NN_NUM;
  localparam int STALL_LIMIT = 1000;
  localparam int REPORT_LIMIT = 10;

  typedef enum int {
    DRIVE_FULL,
    DRIVE_SINGLE,
    DRIVE_MIXED,
    DRIVE_SPARSE
  } drive_t;

  typedef enum int {
    SAMPLE_RANDOM,
    SAMPLE_SMALL,
    SAMPLE_LOW,
    SAMPLE_HIGH
  } sample_t;

  typedef enum int {
    BANK_READ,
    BANK_FLIP,
    BANK_RANDOM,
    BANK_ONCE
  } bank_mode_t;

  // ports
  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic [    1:0] det_vld_i = '0;
  logic [   61:0] det_rec_i = '0;
  logic [   27:0] det_llr1_i = '0;
  logic [   27:0] det_llr2_i = '0;
  logic [   35:0] frm_al1_y_i = '0;
  logic [ 3215:0] csr_nn0_i = '0;
  logic [ 3215:0] csr_nn1_i = '0;
  logic [   15:0] csr_nns0_i = '0;
  logic [   15:0] csr_nns1_i = '0;
  wire  [    1:0] nnp_step_vld_o;
  wire  [   97:0] nnp_step_o;
  wire            nnp_busy_o;

  als_nnp dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .det_vld_i     (det_vld_i),
      .det_rec_i     (det_rec_i),
      .det_llr1_i    (det_llr1_i),
      .det_llr2_i    (det_llr2_i),
      .frm_al1_y_i   (frm_al1_y_i),
      .csr_nn0_i     (csr_nn0_i),
      .csr_nn1_i     (csr_nn1_i),
      .csr_nns0_i    (csr_nns0_i),
      .csr_nns1_i    (csr_nns1_i),
      .nnp_step_vld_o(nnp_step_vld_o),
      .nnp_step_o    (nnp_step_o),
      .nnp_busy_o    (nnp_busy_o)
  );

  always #1 clk = ~clk;

  int cycle = 0;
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

  // banks
  int bank0[NN_BYTES];
  int bank1[NN_BYTES];
  int shifts[2];

  function automatic void bank_set(int bank, int index, int value);
    if (bank == 0) bank0[index] = value;
    else bank1[index] = value;
  endfunction

  function automatic void bank_fill(int bank, int lo, int hi);
    for (int i = 0; i < NN_BYTES; i++) bank_set(bank, i, pick(lo, hi));
  endfunction

  function automatic void bank_load();
    for (int i = 0; i < NN_BYTES; i++) begin
      csr_nn0_i[8*i+:8] = 8'(bank0[i]);
      csr_nn1_i[8*i+:8] = 8'(bank1[i]);
    end
    csr_nns0_i = 16'(shifts[0]);
    csr_nns1_i = 16'(shifts[1]);
  endfunction

  function automatic int shift_word(int llr, int l1, int hid, int out);
    return llr | (l1 << 4) | (hid << 8) | (out << 12);
  endfunction

  // steps in the order pass 1 delivers them
  logic [30:0] step_rec[$];
  int step_y1[$];
  int step_y2[$];
  // early decisions, which the predictor carries unchanged
  logic [1:0] step_ed[$];
  int step_l1[$];
  int step_l2[$];
  int test_reads = 0;
  int stamp = 0;
  sample_t sample_mode = SAMPLE_RANDOM;
  bit dirty = 1'b0;

  function automatic int sample();
    case (sample_mode)
      SAMPLE_SMALL: return pick(-24, 24);
      SAMPLE_LOW: return -128;
      SAMPLE_HIGH: return 127;
      default: return pick(-128, 127);
    endcase
  endfunction

  function automatic int llr();
    case (sample_mode)
      SAMPLE_SMALL: return pick(-600, 600);
      SAMPLE_LOW: return -8192;
      SAMPLE_HIGH: return 8191;
      default: return (pick(0, 3) == 0) ? pick(-8192, 8191) : pick(-2000, 2000);
    endcase
  endfunction

  // one read as it leaves pass 1: real steps closed by a track-1 slip, then padding to 64 W + 32 steps
  task automatic make_read(input int real_steps, input int slip_gap, input bank_mode_t bank_mode,
                           input int only_bank = -1);
    int windows = (real_steps - 1) / WIN + 1;
    int total = WIN * windows + WARM;
    int bank = (only_bank >= 0) ? only_bank : pick(0, 1);
    int since_slip = 1000;
    int flip_at = pick(0, real_steps);
    int kind;
    logic [30:0] rec;

    for (int i = 0; i < real_steps; i++) begin
      kind = ST_NORMAL;
      if (slip_gap > 0 && since_slip >= slip_gap && pick(0, 7) == 0)
        kind = (pick(0, 1) != 0) ? ST_SLIP2 : ST_SLIP1;
      if (i == real_steps - 1 && pick(0, 3) != 0) kind = ST_SLIP1;
      since_slip = (kind == ST_NORMAL) ? since_slip + 1 : 0;
      case (bank_mode)
        BANK_FLIP: bank = (i == 0) ? bank : 1 - bank;
        BANK_RANDOM: bank = pick(0, 1);
        BANK_ONCE: if (i == flip_at) bank = 1 - bank;
        default: ;
      endcase
      rec = 31'(draw()) & 31'h7fff_fe00;
      rec[1:0] = 2'(kind);
      rec[5:2] = (kind == ST_NORMAL) ? 4'(pick(0, 15)) : 4'd0;
      rec[6] = 1'(bank);
      rec[7] = (i == 0);
      rec[8] = (i == real_steps - 1);
      rec[30:19] = 12'(stamp);
      if (kind == ST_SLIP2) begin
        rec[11:9]  = '0;
        rec[16:15] = '0;
      end
      if (kind == ST_SLIP1) begin
        rec[14:12] = '0;
        rec[18:17] = '0;
      end
      if (i == real_steps - 1 && kind == ST_SLIP1) rec[18:9] = '0;
      stamp = (stamp + pick(0, 1)) % 4096;
      step_rec.push_back(rec);
      step_y1.push_back(((kind == ST_SLIP2 || i == 0) && !dirty) ? 0 : sample());
      step_y2.push_back((kind == ST_SLIP1 && !dirty) ? 0 : sample());
      step_ed.push_back(2'(draw()));
      step_l1.push_back((kind == ST_SLIP2 && !dirty) ? 0 : llr());
      step_l2.push_back((kind == ST_SLIP1 && !dirty) ? 0 : llr());
    end

    // padding inside the last window carries the LLRs of a step with zero metrics, look-ahead none
    for (int i = real_steps; i < total; i++) begin
      rec = '0;
      rec[1:0] = 2'(ST_PAD);
      rec[6] = 1'(bank);
      rec[30:19] = step_rec[step_rec.size()-1][30:19];
      step_rec.push_back(rec);
      step_y1.push_back(dirty ? sample() : 0);
      step_y2.push_back(dirty ? sample() : 0);
      step_ed.push_back(dirty ? 2'(draw()) : 2'b00);
      step_l1.push_back((i < WIN * windows) ? pick(-3000, 3000) : 0);
      step_l2.push_back((i < WIN * windows) ? pick(-3000, 3000) : 0);
    end
    test_reads++;
  endtask

  // driver: lane patterns 00, 01 and 11, with undefined data on idle lanes
  chandle model;
  int step_arrival[$];
  int pushed = 0;
  int accepted = 0;
  drive_t drive_mode = DRIVE_MIXED;

  task automatic drive(input int stop_at);
    int gap = 0;
    int lanes;
    while (pushed < step_rec.size() && pushed != stop_at) begin
      lanes = 2;
      case (drive_mode)
        DRIVE_SINGLE: lanes = 1;
        DRIVE_MIXED: lanes = pick(0, 2);
        DRIVE_SPARSE: begin
          if (gap > 0) begin
            lanes = 0;
            gap--;
          end else begin
            lanes = pick(1, 2);
            gap = (pick(0, 31) == 0) ? pick(20, 120) : pick(0, 2);
          end
        end
        default: ;
      endcase
      if (pushed + lanes > step_rec.size()) lanes = step_rec.size() - pushed;
      if (stop_at >= 0 && pushed + lanes > stop_at) lanes = stop_at - pushed;
      det_vld_i = '0;
      det_rec_i = 62'({draw(), draw()});
      det_llr1_i = 28'(draw());
      det_llr2_i = 28'(draw());
      frm_al1_y_i = {4'(draw()), draw()};
      for (int l = 0; l < lanes; l++) begin
        det_vld_i[l] = 1'b1;
        det_rec_i[31*l+:31] = step_rec[pushed];
        det_llr1_i[14*l+:14] = 14'(step_l1[pushed]);
        det_llr2_i[14*l+:14] = 14'(step_l2[pushed]);
        frm_al1_y_i[18*l+:18] = {step_ed[pushed], 8'(step_y2[pushed]), 8'(step_y1[pushed])};
        als_mdl_nn_push(model, int'(step_rec[pushed]), step_y1[pushed], step_y2[pushed], step_l1[pushed],
                        step_l2[pushed], cycle);
        step_arrival.push_back(cycle);
        pushed++;
      end
      @(negedge clk);
    end
    det_vld_i = '0;
  endtask

  always @(posedge clk) if (rst_n) accepted <= accepted + int'(det_vld_i[0]) + int'(det_vld_i[1]);

  // checker: every step in order, exactly once, bit-exact and at its release plus ALS_NNP_LAT
  int checked = 0;
  int mismatches = 0;
  int order_errors = 0;
  int latency_errors = 0;
  int busy_errors = 0;
  int passthrough_errors = 0;
  int latency_min = 1 << 30;
  int latency_max = -(1 << 30);
  int transit_min = 1 << 30;
  int transit_max = -(1 << 30);
  int last_progress = 0;
  bit passthrough = 1'b0;

  task automatic check_output(input int lane);
    logic [48:0] got = nnp_step_o[49*lane+:49];
    logic [48:0] want;
    int lo;
    int hi;
    int due;
    int latency;
    int index = checked;
    if (index >= pushed) begin
      order_errors++;
      if (order_errors <= REPORT_LIMIT)
        $display("ERROR step leaves at cycle %0d before %0d steps arrived", cycle, index + 1);
      return;
    end
    if (als_mdl_nn_get(model, index, lo, hi, due) == 0) begin
      order_errors++;
      if (order_errors <= REPORT_LIMIT)
        $display("ERROR step %0d leaves at cycle %0d before it can be evaluated", index, cycle);
      checked++;
      return;
    end
    want = {step_ed[index], hi[14:0], lo};
    latency = cycle - due;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (step_rec[index][1:0] != 2'(ST_PAD)) begin
      if (cycle - step_arrival[index] < transit_min) transit_min = cycle - step_arrival[index];
      if (cycle - step_arrival[index] > transit_max) transit_max = cycle - step_arrival[index];
    end
    if (latency != ALS_NNP_LAT) begin
      latency_errors++;
      if (latency_errors <= REPORT_LIMIT)
        $display("ERROR step %0d released in cycle %0d leaves in cycle %0d, expected %0d", index, due,
                 cycle, due + ALS_NNP_LAT);
    end
    if (got !== want) begin
      mismatches++;
      if (mismatches <= REPORT_LIMIT)
        $display("ERROR step %0d type %0d bank %0d: %h (y1 %0d y2 %0d), expected %h (y1 %0d y2 %0d)",
                 index, step_rec[index][1:0], step_rec[index][6], got, $signed(got[38:31]),
                 $signed(got[46:39]), want, $signed(want[38:31]), $signed(want[46:39]));
    end

    // with a zero bank the samples pass unchanged, which the model is not asked for
    if (passthrough) begin
      int kind = int'(step_rec[index][1:0]);
      int y1 = (kind == ST_NORMAL || kind == ST_SLIP1) ? step_y1[index] : 0;
      int y2 = (kind == ST_NORMAL || kind == ST_SLIP2) ? step_y2[index] : 0;
      if (got !== {step_ed[index], 8'(y2), 8'(y1), step_rec[index]}) passthrough_errors++;
    end
    checked++;
    last_progress = cycle;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      als_mdl_nn_advance(model, cycle);
      if (nnp_step_vld_o == 2'b10) begin
        order_errors++;
        $display("ERROR lane 1 valid without lane 0 at cycle %0d", cycle);
      end
      if ($isunknown({nnp_step_vld_o, nnp_busy_o})) begin
        order_errors++;
        $display("ERROR unknown valid or busy at cycle %0d", cycle);
      end
      for (int l = 0; l < 2; l++) if (nnp_step_vld_o[l] === 1'b1) check_output(l);
      if (accepted > checked && nnp_busy_o !== 1'b1) begin
        busy_errors++;
        if (busy_errors <= REPORT_LIMIT)
          $display("ERROR busy low at cycle %0d with %0d steps inside", cycle, accepted - checked);
      end
    end
  end

  // test plans
  string test_name = "random_mixed";
  int seed = 1;
  int cut_at = -1;
  int rewrite_at = -1;
  bit tanh_check = 1'b0;
  bit extremes_check = 1'b0;

  function automatic void random_banks(int weight_limit, int bias_limit);
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < ALS_NN_W_NUM; i++) bank_set(b, i, pick(-weight_limit, weight_limit - 1));
      for (int i = ALS_NN_W_NUM; i < NN_BYTES; i++) bank_set(b, i, pick(-bias_limit, bias_limit - 1));
      shifts[b] = shift_word(pick(3, 7), pick(4, 9), pick(3, 7), pick(2, 7));
    end
  endfunction

  // weights in layer l of neuron j from input i
  function automatic int weight_index(int layer, int neuron, int input_index);
    if (layer == 1) return 20 * neuron + input_index;
    if (layer <= 4) return 160 + 64 * (layer - 2) + 8 * neuron + input_index;
    return 352 + 8 * neuron + input_index;
  endfunction

  function automatic int bias_index(int layer, int neuron);
    return ALS_NN_W_NUM + 8 * (layer - 1) + neuron;
  endfunction

  int tanh_offset[4][8] = '{
      '{0, -40, 40, -90, 90, -20, 20, 0},
      '{0, -60, 60, -100, 100, -30, 30, 0},
      '{0, -60, 60, -100, 100, -30, 30, 5},
      '{0, -70, 70, -110, 110, -35, 35, -10}
  };

  task automatic plan();
    drive_mode  = DRIVE_MIXED;
    sample_mode = SAMPLE_RANDOM;
    random_banks(128, 128);
    case (test_name)
      "zero_bank": begin
        bank_fill(0, 0, 0);
        bank_fill(1, 0, 0);
        shifts[0] = 0;
        shifts[1] = shift_word(pick(1, 15), pick(1, 15), pick(1, 15), pick(1, 15));
        passthrough = 1'b1;
        for (int r = 0; r < 6; r++) make_read(pick(1, 300), 8, BANK_RANDOM);
      end
      "random_full": begin
        drive_mode = DRIVE_FULL;
        for (int r = 0; r < 8; r++) make_read(pick(1, 400), 16, BANK_READ);
      end
      "random_mixed": begin
        for (int r = 0; r < 8; r++) make_read(pick(1, 400), 16, BANK_ONCE);
      end
      "random_small": begin
        sample_mode = SAMPLE_SMALL;
        random_banks(40, 20);
        for (int r = 0; r < 8; r++) make_read(pick(1, 400), 16, BANK_ONCE);
      end
      "single_lane": begin
        drive_mode = DRIVE_SINGLE;
        for (int r = 0; r < 5; r++) make_read(pick(1, 300), 16, BANK_READ);
      end
      "sparse": begin
        drive_mode = DRIVE_SPARSE;
        for (int r = 0; r < 5; r++) make_read(pick(1, 300), 16, BANK_READ);
      end
      "short_reads": begin
        for (int r = 0; r < 40; r++) make_read(pick(1, 4), 0, BANK_READ);
      end
      "short_reads_full": begin
        drive_mode = DRIVE_FULL;
        for (int r = 0; r < 40; r++) make_read(pick(1, 6), 0, BANK_READ);
      end
      "back_to_back": begin
        drive_mode = DRIVE_FULL;
        for (int r = 0; r < 20; r++) make_read(pick(1, 3) == 1 ? pick(1, 5) : pick(60, 200), 8, BANK_READ);
      end
      "slips": begin
        for (int r = 0; r < 8; r++) make_read(pick(20, 300), 1, BANK_READ);
      end
      "bank_flip": begin
        drive_mode = DRIVE_FULL;
        shifts[0] = shift_word(3, 9, 4, 3);
        shifts[1] = shift_word(8, 5, 6, 6);
        for (int r = 0; r < 3; r++) make_read(pick(100, 300), 16, BANK_FLIP);
        for (int r = 0; r < 3; r++) make_read(pick(100, 300), 16, BANK_RANDOM);
      end
      "shifts": begin
        // bank 0 shifts all 0, bank 1 all 15, alternating step by step
        shifts[0] = 0;
        shifts[1] = shift_word(15, 15, 15, 15);
        for (int r = 0; r < 4; r++) make_read(pick(50, 250), 16, BANK_FLIP);
        sample_mode = SAMPLE_SMALL;
        for (int r = 0; r < 4; r++) make_read(pick(50, 250), 16, BANK_RANDOM);
      end
      "acc_extremes": begin
        // every weight -128 with every input -128, then +127, with shifts 0 and 15
        extremes_check = 1'b1;
        bank_fill(0, -128, -128);
        bank_fill(1, 127, 127);
        shifts[0] = 0;
        shifts[1] = shift_word(0, 15, 15, 15);
        drive_mode = DRIVE_FULL;
        sample_mode = SAMPLE_LOW;
        for (int r = 0; r < 3; r++) make_read(pick(30, 100), 0, BANK_RANDOM);
        sample_mode = SAMPLE_HIGH;
        for (int r = 0; r < 3; r++) make_read(pick(30, 100), 0, BANK_RANDOM);
      end
      "tanh_edges": begin
        // each neuron adds two neurons of the layer before with an offset, so that every layer sees
        // the whole tanh range; the outputs copy layer-4 neurons 0 and 4 (bank 0) or 2 and 6 (bank 1)
        tanh_check = 1'b1;
        for (int b = 0; b < 2; b++) begin
          bank_fill(b, 0, 0);
          for (int j = 0; j < 8; j++) begin
            bank_set(b, weight_index(1, j, 2), 1);
            bank_set(b, weight_index(1, j, 7), (j % 2 == 1) ? 1 : -1);
            for (int layer = 2; layer <= 4; layer++) begin
              bank_set(b, weight_index(layer, j, j), 1);
              bank_set(b, weight_index(layer, j, (j + 1) % 8), (j / 2 % 2 == 1) ? 1 : -1);
            end
            for (int layer = 1; layer <= 4; layer++)
              bank_set(b, bias_index(layer, j), tanh_offset[layer-1][j] + 3 * b);
          end
          bank_set(b, weight_index(5, 0, 2 * b), 1);
          bank_set(b, weight_index(5, 1, 2 * b + 4), 1);
          shifts[b] = 0;
        end
        for (int r = 0; r < 10; r++) make_read(pick(400, 600), 16, BANK_RANDOM);
      end
      "dirty_fields": begin
        // samples and LLRs of a track the step does not advance, and padding samples, are not zero,
        // and the unit must still take them as zero
        dirty = 1'b1;
        for (int r = 0; r < 8; r++) make_read(pick(1, 300), 4, BANK_ONCE);
      end
      "long_random": begin
        for (int r = 0; r < 4; r++) make_read(pick(1200, 2000), 16, BANK_ONCE);
      end
      "reset_mid": begin
        // a read cut by reset, then reads from the first cycle after reset
        make_read(400, 16, BANK_READ);
        cut_at = pick(100, 300);
      end
      "reset_pad": begin
        // reset while the padding of a read drains through empty slots
        drive_mode = DRIVE_SPARSE;
        make_read(100, 16, BANK_READ);
        cut_at = pick(101, 150);
      end
      "bank_rewrite": begin
        // bank 1 is written while only bank-0 steps are inside, then the reads after a gap use it
        for (int r = 0; r < 3; r++) make_read(pick(50, 200), 16, BANK_READ, 0);
        rewrite_at = step_rec.size();
        for (int r = 0; r < 3; r++) make_read(pick(50, 200), 16, BANK_READ, 1);
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        order_errors++;
      end
    endcase
  endtask

  function automatic void clear_steps();
    step_rec.delete();
    step_y1.delete();
    step_y2.delete();
    step_ed.delete();
    step_l1.delete();
    step_l2.delete();
  endfunction

  // tanh inputs of every hidden layer, with every segment edge and both table ends required
  int tanh_missing = 0;
  function automatic void tanh_report();
    for (int layer = 1; layer <= 4; layer++) begin
      int seen = 0;
      for (int u = -128; u < 128; u++) begin
        if (als_mdl_nn_cover(layer, u) > 0) seen++;
        else if (u % 8 == 0 || (u + 1) % 8 == 0) tanh_missing++;
      end
      $display("tanh inputs seen in layer %0d: %0d of 256", layer, seen);
    end
  endfunction

  int extremes_missing = 0;
  function automatic void extremes_report();
    int low;
    int high;
    for (int layer = 1; layer <= 5; layer++) begin
      if (als_mdl_nn_acc_range(layer, low, high) != 0)
        $display("accumulator range of layer %0d: %0d to %0d", layer, low, high);
    end
    if (als_mdl_nn_acc_range(1, low, high) == 0 || low != -128 * 127 * 20 || high != 128 * 128 * 20)
      extremes_missing++;
    if (als_mdl_nn_acc_range(2, low, high) == 0 || low != -128 * 127 * 8 || high != 128 * 127 * 8)
      extremes_missing++;
  endfunction

  initial begin
    bit pass;
    int stalled;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = unsigned'(seed) * 32'h9E37_79B9 + 32'h2545_F491;
    if (rng == 0) rng = 1;

    als_mdl_nn_cover_clear();
    plan();
    bank_load();
    model = als_mdl_nn_create();
    als_mdl_nn_set_bank(model, 0, bank0, shifts[0]);
    als_mdl_nn_set_bank(model, 1, bank1, shifts[1]);
    $display("test %s seed %0d: %0d reads, %0d steps, shifts %h %h, ALS_NNP_LAT %0d", test_name, seed,
             test_reads, step_rec.size(), shifts[0], shifts[1], ALS_NNP_LAT);

    // the first steps go in with the release of reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (cut_at >= 0) begin
      drive(cut_at);
      repeat (pick(1, 40)) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      if (nnp_step_vld_o !== 2'b00 || nnp_busy_o !== 1'b0) begin
        order_errors++;
        $display("ERROR outputs active in reset");
      end
      als_mdl_nn_free(model);
      model = als_mdl_nn_create();
      als_mdl_nn_set_bank(model, 0, bank0, shifts[0]);
      als_mdl_nn_set_bank(model, 1, bank1, shifts[1]);
      clear_steps();
      step_arrival.delete();
      pushed = 0;
      checked = 0;
      accepted = 0;
      for (int r = 0; r < 4; r++) make_read(pick(1, 300), 16, BANK_ONCE);
      @(negedge clk);
      rst_n = 1'b1;
    end
    if (rewrite_at >= 0) begin
      drive(rewrite_at);
      bank_fill(1, -128, 127);
      shifts[1] = shift_word(pick(3, 7), pick(4, 9), pick(3, 7), pick(2, 7));
      bank_load();
      als_mdl_nn_set_bank(model, 1, bank1, shifts[1]);
      repeat (2 * ALS_NNP_LAT) @(negedge clk);
    end
    drive(-1);

    // watchdog: every step must leave within STALL_LIMIT cycles of the previous one
    last_progress = cycle;
    stalled = 0;
    while (checked < step_rec.size() && cycle - last_progress < STALL_LIMIT) @(negedge clk);
    if (checked < step_rec.size()) begin
      stalled = 1;
      $display("ERROR watchdog: %0d of %0d steps left, none in the last %0d cycles", checked,
               step_rec.size(), STALL_LIMIT);
    end
    repeat (ALS_NNP_LAT + 40) @(negedge clk);

    if (als_mdl_nn_errors(model) != 0) begin
      order_errors++;
      $display("ERROR the driver gave the model steps out of order in time");
    end
    if (tanh_check) tanh_report();
    if (extremes_check) extremes_report();
    pass = (step_rec.size() > 0) && (checked == step_rec.size()) && (mismatches == 0) &&
        (order_errors == 0) && (latency_errors == 0) && (busy_errors == 0) && (passthrough_errors == 0) &&
        (stalled == 0) && (nnp_busy_o === 1'b0) && (tanh_missing == 0) && (extremes_missing == 0);
    $display("steps %0d checked %0d mismatches %0d order errors %0d latency errors %0d busy errors %0d",
             step_rec.size(), checked, mismatches, order_errors, latency_errors, busy_errors);
    $display("real steps in to out: %0d..%0d cycles (%s arrival)", transit_min, transit_max,
             drive_mode.name());
    if (passthrough) $display("zero bank: %0d steps differ from their input samples", passthrough_errors);
    if (tanh_check) $display("segment edges and table ends not reached: %0d", tanh_missing);
    if (extremes_check) $display("accumulator extremes not reached: %0d", extremes_missing);
    if (nnp_busy_o !== 1'b0) $display("ERROR busy after the last step left");
    $display("SUMMARY %s %s steps=%0d mismatches=%0d latency=%0d..%0d", pass ? "PASS" : "FAIL", test_name,
             checked, mismatches, latency_min, latency_max);
    als_mdl_nn_free(model);
    if (!pass) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
