  // sync misses at the shortest framing settings
  import "DPI-C" function int als_mdl_kd_drop(
    input chandle handle,
    input int track
  );

  // PRE_DET 0, SYNC_WIN 0 and SYNC_TOL 0 turn every second decision into a miss. ACQ_LEN 0 and the tone
  // estimate off leave the loop tracking through the preamble entries, so track 2 slips every 2,000 bits.
  localparam int unsigned MISS_SLIP_FRAME = 32'h0000_0000;
  localparam int unsigned MISS_SLIP_LOOP = LOOP_GAINS_DEFAULT;
  localparam int unsigned MISS_SLIP_TONE = 32'h0410_0804;
  localparam longint MISS_SLIP_BITS = 16000;
  localparam int KD_DROP_LIMIT = 15;

  // the loop starts a read at tau 1/2, so a true phase of 1/2 at the start leaves nothing to acquire
  localparam real MISS_SLIP_START_TAU = 0.5;

  // both ends of the read must lie this far from the wrap for the sample count to follow from the channel
  localparam real MISS_SLIP_MARGIN = 0.25;

  bit miss_slip_test = 0;
  longint miss_slip_double = 0;
  longint miss_slip_single = 0;
  int miss_slip_rtl_drop = 0;
  int miss_slip_model_drop = 0;
  int miss_slip_last_drop = 0;
  bit miss_slip_last_end = 0;
  bit miss_slip_drop_fell = 0;

  task automatic miss_configure(output bit known);
    known = 1;
    case (test_name)
      "sync_miss_slip": begin
        window_t window;
        real offset = 5.0e-4;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", offset);
        als_chan_set(chan, "t2_phase", MISS_SLIP_START_TAU + real'(READ_LEAD - 1) * offset);
        write_sectors(1, SECTOR_DATA_BITS);
        window.start = READ_LEAD;
        window.stop = READ_LEAD + MISS_SLIP_BITS;
        window.read = reads_planned;
        windows.push_back(window);
        reads_planned++;
        traffic_test = 0;
        miss_slip_test = 1;
        note = $sformatf(
            "one read of %0d cycles at +5e-4, zero noise, PRE_DET, SYNC_WIN and SYNC_TOL 0, marks never written, ACQ_LEN 0, tone estimate off",
            MISS_SLIP_BITS / 2);
      end
      default: known = 0;
    endcase
  endtask

  task automatic miss_setup();
    if (!miss_slip_test) return;
    apb_post(1, REG_FRAME, MISS_SLIP_FRAME);
    apb_post(1, REG_SYNC1, BAD_MARK);
    apb_post(1, REG_SYNC2, BAD_MARK);
    apb_post(1, REG_LOOP, MISS_SLIP_LOOP);
    apb_post(1, REG_TONE, MISS_SLIP_TONE);
  endtask

  // misses per cycle at the framing output, and the discard counts of the rtl and the model
  always @(posedge clk)
    if (rst_n && !finished && miss_slip_test) begin
      int model_drop;
      int rtl_drop;
      model_drop = als_mdl_kd_drop(model, 2);
`ifdef ALS_GATES_FRM
      $fatal(1, "the discard counts are not visible in a netlist of als_frm");
`else
      rtl_drop = int'(dut.u_frm.u_kd2.drop_q);
`endif
      if (int'(dut.u_frm.frm_miss2_o) == 2) miss_slip_double++;
      if (int'(dut.u_frm.frm_miss2_o) == 1) miss_slip_single++;
      if (rtl_drop < miss_slip_last_drop && !miss_slip_last_end) miss_slip_drop_fell = 1;
      miss_slip_last_drop = rtl_drop;
`ifndef ALS_GATES_FRM
      miss_slip_last_end = dut.u_frm.u_kd2.end_s3_i === 1'b1;
`endif
      if (rtl_drop > miss_slip_rtl_drop) miss_slip_rtl_drop = rtl_drop;
      if (model_drop > miss_slip_model_drop) miss_slip_model_drop = model_drop;
    end

  // last track-2 bit centred at or before a channel index, and the true phase between them
  function automatic longint partner_of(longint index, output real tau);
    real period = als_chan_t2_instant(chan, 1) - als_chan_t2_instant(chan, 0);
    longint j = longint'($floor((real'(index) - als_chan_t2_instant(chan, 0)) / period));
    while (als_chan_t2_instant(chan, j + 1) <= real'(index)) j++;
    while (als_chan_t2_instant(chan, j) > real'(index)) j--;
    tau = real'(index) - als_chan_t2_instant(chan, j);
    return j;
  endfunction

  // The framing rule of the architecture manual over the written bits from first to first + count - 1.
  // Decision i of a read is of bit i - 5, and the window holds zeros before the read's first decision.
  function automatic longint framing_misses(int track, longint first, longint count, int unsigned mark,
                                            int unsigned frame, output longint found);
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
    longint misses = 0;
    found = 0;
    for (longint i = 0; i < count; i++) begin
      longint index = first + i - 5;
      int bit_value = index >= 0 ? als_chan_bit(chan, track, int'(index)) : 0;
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
            found++;
          end else if (win_count >= sync_win) begin
            state = 1;
            pre_count = 0;
            misses++;
          end
        end
        default: begin
          data_count++;
          if (data_count == longint'(SECTOR_DATA_BITS)) begin
            state = 1;
            pre_count = 0;
          end
        end
      endcase
      d2 = d1;
      d1 = bit_value;
    end
    return misses;
  endfunction

  task automatic miss_conclude();
    longint start = READ_LEAD;
    longint stop = READ_LEAD + MISS_SLIP_BITS;
    real tau_first;
    real tau_last;
    longint first2;
    longint last2;
    longint samples2;
    longint found1;
    longint found2;
    longint expected1;
    longint expected2;
    int unsigned count1 = 0;
    int unsigned count2 = 0;
    int unsigned model1;
    int unsigned model2;
    int model_error = 0;
    if (!miss_slip_test) return;

    // track-2 samples of the read: partners of track-1 bits 0 and N - 1 with the loop locked
    first2 = partner_of(start, tau_first);
    last2 = partner_of(stop - 1, tau_last);
    if (tau_first < MISS_SLIP_MARGIN || tau_first > 1.0 - MISS_SLIP_MARGIN ||
        tau_last < MISS_SLIP_MARGIN || tau_last > 1.0 - MISS_SLIP_MARGIN)
      fail($sformatf("true phase %.3f at the read start and %.3f at its end, too close to the wrap to count samples",
                     tau_first, tau_last));
    samples2 = last2 - first2 + 1;

    expected1 = framing_misses(1, start, stop - start, BAD_MARK, MISS_SLIP_FRAME, found1);
    expected2 = framing_misses(2, first2, samples2, BAD_MARK, MISS_SLIP_FRAME, found2);
    if (found1 != 0 || found2 != 0)
      fail($sformatf("the mark is written within the read, %0d and %0d matches", found1, found2));

    apb_read(REG_MISSCNT1, count1);
    apb_read(REG_MISSCNT2, count2);
    model1 = als_mdl_apb_read(model, REG_MISSCNT1, model_error);
    model2 = als_mdl_apb_read(model, REG_MISSCNT2, model_error);
    if ((als_mdl_apb_mask(model, REG_MISSCNT2) & 32'hFFFF) != 32'hFFFF)
      fail("the model leaves MISSCNT2 undecided at the end");
    if (longint'(count1) != expected1 || longint'(model1) != expected1)
      fail($sformatf("MISSCNT1 %0d, model %0d, expected %0d from %0d decisions", count1, model1, expected1,
                     stop - start));
    if (longint'(count2) != expected2 || longint'(model2) != expected2)
      fail($sformatf("MISSCNT2 %0d, model %0d, expected %0d from %0d decisions", count2, model2, expected2,
                     samples2));
    if ((end_sticky & als_regs_sticky_miss(2)) == 0) fail("sticky MISS2 clear after the misses");
    if (miss_slip_double == 0) fail("no cycle held two track-2 misses");

    // with no known-data beat offered the discard count only rises, to its limit
    if (kd_beats2 != 0) fail($sformatf("%0d track-2 known-data beats accepted", kd_beats2));
    if (miss_slip_drop_fell) fail("the track-2 discard count fell within the read");
    if (miss_slip_rtl_drop != KD_DROP_LIMIT || miss_slip_model_drop != KD_DROP_LIMIT)
      fail($sformatf("track-2 discard count reached %0d, model %0d, expected %0d", miss_slip_rtl_drop,
                     miss_slip_model_drop, KD_DROP_LIMIT));

    note = $sformatf(
        "%s, %0d track-2 decisions from tau %.3f to %.3f, MISSCNT1 %0d, MISSCNT2 %0d, %0d cycles with two track-2 misses and %0d with one",
        note, samples2, tau_first, tau_last, count1, count2, miss_slip_double, miss_slip_single);
  endtask
