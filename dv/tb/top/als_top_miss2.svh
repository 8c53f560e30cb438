  // a sync miss with the mark in one cycle, and two discards at a count of 14
  localparam int FRAME_CYCLE_THREE = 0;
  localparam int FRAME_CYCLE_TWO_MISSES = 1;
  localparam int FRAME_CYCLE_MISS_MARK = 2;
  localparam int FRAME_CYCLE_DROPS_AT_14 = 3;
  localparam longint MARK_DATA_END_GAP = 128;
  localparam longint MARK_TAIL_BITS = 4096;

  // The track-2 cycles of three decisions follow the loop's response to the written bits, so a loop or
  // layout change needs new values here (+mark_slip= and +drop14_delay= set them for a trial). A failure
  // lists the three-decision cycles near the wanted one.
  // sync_miss_mark ends a sync window on the first decision of the first slip cycle, with PRE_DET 0 and
  // SYNC_WIN chosen so that a whole number of windows ends there.
  localparam int MARK_SLIP_DECISION = 1234;

  // kd_drop_two_at_14 reaches 14 discards at a 1100 field after its data field, delayed by this many 1010
  // bits so that the next two misses fall in a slip cycle
  localparam int DROP14_DELAY_BITS = 380;
  localparam longint DROP14_MARK_DECISION = 40;
  localparam longint DROP14_TAIL_DECISIONS = 600;
  localparam int unsigned DROP14_FRAME = 32'h0000_0001;

  bit miss2_test = 0;
  int mark_slip = MARK_SLIP_DECISION;
  int mark_sync_win = 0;
  int drop14_delay = DROP14_DELAY_BITS;
  longint miss2_read_stop = 0;
  bit miss2_mark_test = 0;
  int unsigned miss2_frame = 0;
  int miss2_rtl_drops[1:2][$];
  int miss2_model_drops[1:2][$];
  int miss2_rtl_max[1:2] = '{0, 0};
  int miss2_model_max[1:2] = '{0, 0};
  int miss2_threes[$];
  int miss2_three_seen = 0;

  // decisions of a track under the framing rule of the architecture manual, from written bit first - 5
  // on, with the discard count of a read that is offered no known data
  typedef struct {
    longint misses[$];
    longint marks[$];
    int drops;
    longint at14;
    longint after14;
  } frame_rule_t;

  function automatic void frame_rule(int track, longint first, longint count, int unsigned mark,
                                     int unsigned frame, output frame_rule_t rule);
    int pre_det = int'(frame & 32'h3FF);
    int sync_win = int'((frame >> 16) & 32'h3FF);
    int sync_tol = int'((frame >> 28) & 32'h7);
    int state = 1;
    int pre_count = 0;
    int win_count = 0;
    longint data_count = 0;
    int unsigned window = 0;
    int d1 = 0;
    int d2 = 0;
    rule.misses.delete();
    rule.marks.delete();
    rule.drops = 0;
    rule.at14 = -1;
    rule.after14 = -1;
    for (longint i = 0; i < count; i++) begin
      longint index = first + i - 5;
      int bit_value = index >= 0 ? als_chan_bit(chan, track, int'(index)) : 0;
      bit counted = 0;
      window = {window[30:0], bit_value[0]};
      case (state)
        1: begin
          pre_count = bit_value != d2 ? pre_count + 1 : 0;
          if (pre_count >= pre_det) begin
            state = 2;
            win_count = 0;
          end
        end
        2: begin
          win_count++;
          if ($countones(window ^ mark) <= sync_tol) begin
            state = 3;
            data_count = 0;
            rule.marks.push_back(i);
          end else if (win_count >= sync_win) begin
            state = 1;
            pre_count = 0;
            rule.misses.push_back(i);
            counted = 1;
          end
        end
        default: begin
          // data bit 0 finds no first beat, so its sector is counted as well
          if (data_count == 0) counted = 1;
          data_count++;
          if (data_count == longint'(SECTOR_DATA_BITS)) begin
            state = 1;
            pre_count = 0;
          end
        end
      endcase
      if (counted) begin
        if (rule.drops == KD_DROP_LIMIT - 1) rule.at14 = i;
        else if (rule.drops == KD_DROP_LIMIT && rule.after14 < 0) rule.after14 = i;
        if (rule.drops < KD_DROP_LIMIT) rule.drops++;
      end
      d2 = d1;
      d1 = bit_value;
    end
  endfunction

  function automatic void write_pattern(int track, longint bits, bit alternate);
    for (longint i = 0; i < bits; i++)
      als_chan_write_bit(chan, track, alternate ? int'(i[0]) : int'(i[1] == 1'b0));
  endfunction

  // first channel index at or after at whose read ends away from the track-2 wrap
  function automatic longint miss2_stop(longint at);
    longint stop = (at + 1) & ~longint'(1);
    real tau;
    for (int step = 0; step < 4096; step++, stop += 2) begin
      void'(partner_of(stop - 1, tau));
      if (tau >= MISS_SLIP_MARGIN && tau <= 1.0 - MISS_SLIP_MARGIN) return stop;
    end
    fail($sformatf("no read end near index %0d lies away from the track-2 wrap", at));
    return stop;
  endfunction

  function automatic void expect_sector(int track, longint first_bit);
    sector_t sector = '{first_bit: int'(first_bit), count: SECTOR_DATA_BITS, tolerance: 0, read: reads_planned};
    if (track == 1) written1.sectors.push_back(sector);
    else written2.sectors.push_back(sector);
    pass1.firsts[track-1].push_back(int'(first_bit));
  endfunction

  task automatic miss2_configure(output bit known);
    window_t window;
    real offset = 5.0e-4;
    real tau;
    longint first2;
    longint mark_end;
    longint data_end;
    known = 1;
    if (test_name != "sync_miss_mark" && test_name != "kd_drop_two_at_14") begin
      known = 0;
      return;
    end
    als_chan_set(chan, "noiseless", 1.0);
    als_chan_set(chan, "t2_offset", offset);
    als_chan_set(chan, "t2_phase", MISS_SLIP_START_TAU + real'(READ_LEAD - 1) * offset);
    first2 = partner_of(READ_LEAD, tau);
    window.start = READ_LEAD;
    window.read = reads_planned;

    // track 1 frames one full sector of the usual layout
    als_chan_write_sector(chan, 1, PREAMBLE_BITS, SYNC_MARK, SECTOR_DATA_BITS, CHAN_RANDOM);
    write_pattern(1, MARK_TAIL_BITS, 0);
    expect_sector(1, HEADER_SPAN);

    if (test_name == "sync_miss_mark") begin
      // the mark ends two decisions after the miss in the slip cycle
      void'($value$plusargs("mark_slip=%d", mark_slip));
      for (int windows = 1; windows < KD_DROP_LIMIT - 1 && mark_sync_win == 0; windows++)
        if ((mark_slip + 1) % windows == 0 && (mark_slip + 1) / windows <= 1024)
          mark_sync_win = (mark_slip + 1) / windows - 1;
      if (mark_sync_win == 0) fail($sformatf("no SYNC_WIN ends a window at decision %0d", mark_slip));
      mark_end = first2 + longint'(mark_slip) + 2 - 5;
      als_chan_write_sector(chan, 2, int'(mark_end - 31), SYNC_MARK, SECTOR_DATA_BITS, CHAN_RANDOM);
      write_pattern(2, MARK_TAIL_BITS, 0);
      miss2_frame = 32'(mark_sync_win) << 16;
      miss2_mark_test = 1;
      data_end = mark_end + longint'(SECTOR_DATA_BITS);
      window.stop = miss2_stop(longint'($ceil(als_chan_t2_instant(chan, data_end))) + MARK_DATA_END_GAP);
      note = $sformatf(
          "one read at +5e-4, zero noise, PRE_DET 0, SYNC_WIN %0d, SYNC_TOL 0, track-2 mark two decisions after a window",
          mark_sync_win);
    end else begin
      // 1010 bits hold the framing in preamble, so misses come only from the mark and the 1100 field
      void'($value$plusargs("drop14_delay=%d", drop14_delay));
      mark_end = first2 + DROP14_MARK_DECISION - 5;
      write_pattern(2, mark_end - 31, 1);
      als_chan_write_sector(chan, 2, 0, SYNC_MARK, SECTOR_DATA_BITS, CHAN_RANDOM);
      write_pattern(2, longint'(drop14_delay), 1);
      write_pattern(2, MARK_TAIL_BITS, 0);
      miss2_frame = DROP14_FRAME;
      data_end = mark_end + longint'(SECTOR_DATA_BITS);
      window.stop = miss2_stop(longint'($ceil(als_chan_t2_instant(
          chan, data_end + longint'(drop14_delay) + DROP14_TAIL_DECISIONS))));
      note = "one read at +5e-4, zero noise, PRE_DET 1, SYNC_WIN 0, SYNC_TOL 0, track 2 in 1010 up to its mark";
    end
    expect_sector(2, mark_end + 1);
    if (window.stop < HEADER_SPAN + longint'(SECTOR_DATA_BITS) + MARK_DATA_END_GAP)
      window.stop = miss2_stop(HEADER_SPAN + longint'(SECTOR_DATA_BITS) + MARK_DATA_END_GAP);
    windows.push_back(window);
    miss2_read_stop = window.stop;
    reads_planned++;
    traffic_test = 0;
    miss2_test = 1;
  endtask

  task automatic miss2_setup();
    if (!miss2_test) return;
    apb_post(1, REG_FRAME, miss2_frame);
    apb_post(1, REG_SYNC1, SYNC_MARK);
    apb_post(1, REG_SYNC2, SYNC_MARK);
    apb_post(1, REG_LOOP, MISS_SLIP_LOOP);
    apb_post(1, REG_TONE, MISS_SLIP_TONE);
  endtask

  function automatic void note_value(ref int values[$], input int value);
    if (values.size() == 0 || values[$] != value) values.push_back(value);
  endfunction

  // discard counts of the rtl and the model as they change, and the model's three-decision cycles
  always @(posedge clk)
    if (rst_n && !finished && miss2_test) begin
      int rtl_drop[1:2];
      int model_drop;
      int first;
      int threes;
      threes = als_mdl_frame_cycles(model, 2, FRAME_CYCLE_THREE, first);
`ifdef ALS_GATES_FRM
      $fatal(1, "the discard counts are not visible in a netlist of als_frm");
`else
      rtl_drop[1] = int'(dut.u_frm.u_kd1.drop_q);
      rtl_drop[2] = int'(dut.u_frm.u_kd2.drop_q);
`endif
      for (int track = 1; track <= 2; track++) begin
        model_drop = als_mdl_kd_drop(model, track);
        note_value(miss2_rtl_drops[track], rtl_drop[track]);
        note_value(miss2_model_drops[track], model_drop);
        if (rtl_drop[track] > miss2_rtl_max[track]) miss2_rtl_max[track] = rtl_drop[track];
        if (model_drop > miss2_model_max[track]) miss2_model_max[track] = model_drop;
      end
      if (threes != miss2_three_seen) miss2_threes.push_back(first);
      miss2_three_seen = threes;
    end

  function automatic string values_text(int values[$]);
    string text = "";
    foreach (values[i]) text = {text, i == 0 ? "" : ",", $sformatf("%0d", values[i])};
    return text;
  endfunction

  // three-decision cycles of track 2 near a decision
  function automatic string threes_near(longint decision);
    string text = "";
    foreach (miss2_threes[i])
      if (longint'(miss2_threes[i]) > decision - 4000 && longint'(miss2_threes[i]) < decision + 4000)
        text = {text, $sformatf(" %0d", miss2_threes[i])};
    return text == "" ? " none" : text;
  endfunction

  // a cycle event of the model at the decision the rule gives
  function automatic void expect_cycle(int kind, longint decision, string what);
    int first = -1;
    int cycles = als_mdl_frame_cycles(model, 2, kind, first);
    if (cycles != 1 || longint'(first) != decision)
      fail($sformatf("%s: %0d such track-2 cycles, the last from decision %0d, expected one from %0d; three-decision cycles at%s",
                     what, cycles, first, decision, threes_near(decision)));
  endfunction

  task automatic miss2_conclude();
    longint start = READ_LEAD;
    longint stop;
    longint first2;
    longint last2;
    real tau_first;
    real tau_last;
    frame_rule_t rule[1:2];
    int unsigned count[1:2];
    int unsigned model_count[1:2];
    int model_error = 0;
    string cases = "";
    if (!miss2_test) return;
    stop = miss2_read_stop;

    // decisions of the read on each track
    first2 = partner_of(start, tau_first);
    last2 = partner_of(stop - 1, tau_last);
    if (tau_first < MISS_SLIP_MARGIN || tau_first > 1.0 - MISS_SLIP_MARGIN ||
        tau_last < MISS_SLIP_MARGIN || tau_last > 1.0 - MISS_SLIP_MARGIN)
      fail($sformatf("true phase %.3f at the read start and %.3f at its end, too close to the wrap to count samples",
                     tau_first, tau_last));
    frame_rule(1, start, stop - start, SYNC_MARK, miss2_frame, rule[1]);
    frame_rule(2, first2, last2 - first2 + 1, SYNC_MARK, miss2_frame, rule[2]);
    if (rule[1].marks.size() != 1 || rule[2].marks.size() != 1)
      fail($sformatf("%0d track-1 and %0d track-2 marks found under the framing rule, expected one each",
                     rule[1].marks.size(), rule[2].marks.size()));

    // counters and sticky bits against the rule and the model
    apb_read(REG_MISSCNT1, count[1]);
    apb_read(REG_MISSCNT2, count[2]);
    model_count[1] = als_mdl_apb_read(model, REG_MISSCNT1, model_error);
    model_count[2] = als_mdl_apb_read(model, REG_MISSCNT2, model_error);
    for (int track = 1; track <= 2; track++) begin
      longint expected = longint'(rule[track].misses.size());
      bit sticky = (end_sticky & als_regs_sticky_miss(track)) != 0;
      if ((als_mdl_apb_mask(model, track == 1 ? REG_MISSCNT1 : REG_MISSCNT2) & 32'hFFFF) != 32'hFFFF)
        fail($sformatf("the model leaves MISSCNT%0d undecided at the end", track));
      // With PRE_DET 1 the track-1 count depends on the first decisions of the read, which do not follow
      // the written bits while track 1 is in its 1100 preamble, so only the model decides it there.
      if (track == 1 && !miss2_mark_test) expected = longint'(model_count[1]);
      if (longint'(count[track]) != expected || longint'(model_count[track]) != expected)
        fail($sformatf("MISSCNT%0d %0d, model %0d, expected %0d", track, count[track], model_count[track], expected));
      if (sticky != (expected != 0))
        fail($sformatf("sticky MISS%0d %0b after %0d misses", track, sticky, expected));
      if (miss2_rtl_max[track] != rule[track].drops || miss2_model_max[track] != rule[track].drops)
        fail($sformatf("track-%0d discard count reached %0d, model %0d, expected %0d", track, miss2_rtl_max[track],
                       miss2_model_max[track], rule[track].drops));
      if (miss2_rtl_drops[track] != miss2_model_drops[track])
        fail($sformatf("track-%0d discard count took the values %s, model %s", track,
                       values_text(miss2_rtl_drops[track]), values_text(miss2_model_drops[track])));
    end
    if (kd_beats1 != 0 || kd_beats2 != 0)
      fail($sformatf("%0d and %0d known-data beats accepted", kd_beats1, kd_beats2));
    if (stream1.compared == 0 || stream2.compared == 0) fail("a stream delivered no beat");

    // the case itself, from the rule and from the model's cycles
    if (miss2_mark_test) begin
      longint mark = rule[2].marks.size() != 0 ? rule[2].marks[0] : -1;
      bit missed = 0;
      foreach (rule[2].misses[i]) if (rule[2].misses[i] == mark - 2) missed = 1;
      if (!missed || mark != longint'(mark_slip) + 2)
        fail($sformatf("the track-2 mark is found at decision %0d, not two decisions after a miss at %0d", mark,
                       mark_slip));
      if (rule[2].drops >= KD_DROP_LIMIT)
        fail($sformatf("the track-2 discard count reaches its limit of %0d", KD_DROP_LIMIT));
      expect_cycle(FRAME_CYCLE_MISS_MARK, mark - 2, "a sync miss and the mark in one cycle");
      cases = $sformatf("miss at track-2 decision %0d and mark at %0d in one cycle", mark - 2, mark);
    end else begin
      if (rule[2].at14 < 0 || rule[2].after14 != rule[2].at14 + 2)
        fail($sformatf("track-2 discards from a count of 14 at decisions %0d and %0d, not two decisions apart",
                       rule[2].at14, rule[2].after14));
      expect_cycle(FRAME_CYCLE_DROPS_AT_14, rule[2].at14, "two discards from a count of 14 in one cycle");
      expect_cycle(FRAME_CYCLE_TWO_MISSES, rule[2].at14, "two sync misses in one cycle");
      cases = $sformatf("misses at track-2 decisions %0d and %0d in one cycle from a count of 14", rule[2].at14,
                        rule[2].after14);
    end

    note = $sformatf(
        "%s, %s, MISSCNT1 %0d, MISSCNT2 %0d, discard counts %s and %s",
        note, cases, count[1], count[2], values_text(miss2_rtl_drops[1]), values_text(miss2_rtl_drops[2]));
  endtask
