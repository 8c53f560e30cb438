  // one read from late in both preambles into random data on track 1 and 1010 on track 2
  localparam longint LATE_LEAD_BITS = 300;
  localparam int LATE_T2_DELAY = 60;

  // the same with 1010 on both tracks, on a head with a narrow pulse and crosstalk into reader 2 only, where
  // the bit-exact model's loop stays within 0.04 bit of the true phase and one pass-2 window of track 2 is
  // inverted near half a bit of relative phase
  localparam longint BOTH_LEAD_BITS = 396;
  localparam int BOTH_T2_DELAY = 69;
  localparam real BOTH_T2_PHASE = 0.68341;
  localparam real BOTH_PW50 = 1.05;
  localparam real BOTH_XTALK_READER1 = 0.05;
  localparam string NARROW_BANK = "dv/tests/cases/bank_narrow.txt";
  localparam longint LATE_READ_CYCLES = 7000;
  localparam real LATE_BAND_LOW = 0.40;
  localparam real LATE_BAND_HIGH = 0.60;
  localparam int LATE_CASES_SHOWN = 8;

  import "DPI-C" function void als_chan_write_bit(
    input chandle chan,
    input int track,
    input int value
  );

  bit late_test = 0;
  int late_t2_wrong[3] = '{0, 0, 0};
  int late_firsts[1:2];
  bit late_pass1_bit[1:2][$];
  bit late_pass2_bit[1:2][$];

  task automatic plan_late_read(longint lead_bits, int t2_delay, int t1_pattern);
    rng filler = new(longint'(seed) * 7 + 6);
    longint start = longint'(PREAMBLE_BITS) - lead_bits;
    longint stop = start + 2 * LATE_READ_CYCLES;
    window_t window;
    sector_t expected[1:2];

    // the end of an earlier data field ahead of track 2's preamble
    for (int index = 0; index < t2_delay; index++) als_chan_write_bit(chan, 2, int'(filler.next() & 1));
    als_chan_write_sector(chan, 1, PREAMBLE_BITS, SYNC_MARK, SECTOR_DATA_BITS, t1_pattern);
    als_chan_write_sector(chan, 2, PREAMBLE_BITS, SYNC_MARK, SECTOR_DATA_BITS, CHAN_ALL_TRANSITION);
    late_firsts[1] = HEADER_BITS;
    late_firsts[2] = t2_delay + HEADER_BITS;

    window = '{start: start, stop: stop, read: reads_planned};
    windows.push_back(window);
    read_plan.push_back(window);

    // both sectors end with the read, as in add_read
    expected[1] = '{
        first_bit: late_firsts[1],
        count: int'(stop - EQ_DELAY) - late_firsts[1],
        tolerance: 2,
        read: reads_planned
    };
    expected[2] = '{
        first_bit: late_firsts[2],
        count: track2_bits_before(late_firsts[2], stop - EQ_DELAY),
        tolerance: 3,
        read: reads_planned
    };
    written1.sectors.push_back(expected[1]);
    written2.sectors.push_back(expected[2]);
    pass1.firsts[0].push_back(late_firsts[1]);
    pass1.firsts[1].push_back(late_firsts[2]);
    planned.push_back(expected[1]);
    kd1.add_sector(chan, 1, late_firsts[1], expected[1].count + 64, reads_planned);
    kd2.add_sector(chan, 2, late_firsts[2], expected[2].count + 64, reads_planned);
    reads_planned++;
  endtask

  task automatic configure_late(output bit known);
    known = 1;
    case (test_name)
      "alltrans_late_neg", "alltrans_late_pos": begin
        real offset = test_name == "alltrans_late_pos" ? 2.0e-4 : -2.0e-4;
        late_test = 1;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", offset);
        plan_late_read(LATE_LEAD_BITS, LATE_T2_DELAY, CHAN_RANDOM);
        nn_bank_file = "";
        // decisions are counted per track and pass below
        noisy_channel = 1;
        stream1.keep_log = 1;
        stream2.keep_log = 1;
        note = $sformatf("one read of %0d cycles from %0d bits before track 1's preamble end, %s at %s",
                         LATE_READ_CYCLES, LATE_LEAD_BITS, "random data on track 1 and 1010 on track 2",
                         offset > 0.0 ? "+2e-4, zero noise" : "-2e-4, zero noise");
      end
      "alltrans_both": begin
        late_test = 1;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        als_chan_set(chan, "t2_phase", BOTH_T2_PHASE);
        als_chan_set(chan, "pw50", BOTH_PW50);
        als_chan_set(chan, "xtalk_reader1", BOTH_XTALK_READER1);
        plan_late_read(BOTH_LEAD_BITS, BOTH_T2_DELAY, CHAN_ALL_TRANSITION);
        bank_file = NARROW_BANK;
        nn_bank_file = "";
        noisy_channel = 1;
        stream1.keep_log = 1;
        stream2.keep_log = 1;
        note = $sformatf("one read of %0d cycles from %0d bits before track 1's preamble end, %s", LATE_READ_CYCLES,
                         BOTH_LEAD_BITS, "1010 on both tracks at +2e-4, zero noise, pw50 1.05");
      end
      default: known = 0;
    endcase
  endtask

  // decisions of the data bits leaving pass 1 and pass 2
  always @(posedge clk)
    if (rst_n && late_test && !finished && cycle >= 0)
      for (int lane = 0; lane < 2; lane++) begin
        if (dut.det_vld[lane] === 1'b1) begin
          automatic int rec = int'(dut.det_rec[31*lane+:31]);
          for (int track = 1; track <= 2; track++)
          if (runs_data_bit(rec, track))
            late_pass1_bit[track].push_back(track == 1 ? $signed(dut.det_llr1[14*lane+:14]) > 0 :
                                                          $signed(dut.det_llr2[14*lane+:14]) > 0);
        end
        if (dut.det2_vld[lane] === 1'b1) begin
          automatic int rec = int'(dut.det2_rec[31*lane+:31]);
          for (int track = 1; track <= 2; track++)
          if (runs_data_bit(rec, track))
            late_pass2_bit[track].push_back(track == 1 ? $signed(dut.det2_llr1[14*lane+:14]) > 0 :
                                                          $signed(dut.det2_llr2[14*lane+:14]) > 0);
        end
      end

  // relative phase of a data bit's pair, from 0 to 1 bit
  function automatic real late_phase(int track, int index);
    real instant;
    if (track == 1) return als_chan_true_tau(chan, longint'(index));
    instant = als_chan_t2_instant(chan, longint'(index));
    return $ceil(instant) - instant;
  endfunction

  // Every delivered data bit of both tracks must be right in pass 1, in pass 2 and at the port. Wrong
  // bits are counted with the first one and with those outside 0.40 to 0.60 bit of relative phase.
  task automatic check_late();
    string figures = "";
    if (!late_test) return;
    for (int track = 1; track <= 2; track++) begin
      stream_check stream = track == 1 ? stream1 : stream2;
      bit port_bit[$];
      int wrong[3] = '{0, 0, 0};
      int first[3] = '{-1, -1, -1};
      int outside[3] = '{0, 0, 0};
      real low[3] = '{1.0, 1.0, 1.0};
      real high[3] = '{0.0, 0.0, 0.0};
      int shown = 0;

      foreach (stream.seen_log[beat]) begin
        int fields = (stream.seen_log[beat].keep & 2) != 0 ? 2 : 1;
        for (int field = 0; field < fields; field++)
          port_bit.push_back(llr_value((stream.seen_log[beat].data >> (8 * field)) & 63) > 0);
      end
      if (late_pass1_bit[track].size() != port_bit.size() || late_pass2_bit[track].size() != port_bit.size())
        fail($sformatf("track %0d: %0d data bits left pass 1, %0d pass 2 and %0d reached the port", track,
                       late_pass1_bit[track].size(), late_pass2_bit[track].size(), port_bit.size()));

      for (int place = 0; place < 3; place++) begin
        string where = place == 0 ? "pass 1" : place == 1 ? "pass 2" : "the port";
        int count = place == 0 ? late_pass1_bit[track].size() : place == 1 ? late_pass2_bit[track].size() :
            port_bit.size();
        for (int position = 0; position < count; position++) begin
          int index = late_firsts[track] + position;
          bit decided = place == 0 ? late_pass1_bit[track][position] : place == 1 ?
              late_pass2_bit[track][position] : port_bit[position];
          real phase;
          if (int'(decided) == als_chan_bit(chan, track, index)) continue;
          phase = late_phase(track, index);
          wrong[place]++;
          if (first[place] < 0) first[place] = position;
          if (phase < LATE_BAND_LOW || phase > LATE_BAND_HIGH) outside[place]++;
          if (phase < low[place]) low[place] = phase;
          if (phase > high[place]) high[place] = phase;
          if (place == 2 && shown < LATE_CASES_SHOWN) begin
            shown++;
            $display("CASE track %0d data bit %0d phase %.3f written %0d port %0d", track, position, phase,
                     als_chan_bit(chan, track, index), decided);
          end
        end
        if (track == 2) late_t2_wrong[place] = wrong[place];
        if (wrong[place] != 0 && track == 2)
          fail_t2_1010($sformatf("track 2: %s decides %0d of %0d data bits wrong, the first at data bit %0d",
                                 where, wrong[place], count, first[place]));
        else if (wrong[place] != 0)
          fail($sformatf("track 1: %s decides %0d of %0d data bits wrong, the first at data bit %0d", where,
                         wrong[place], count, first[place]));
      end

      if (longint'(wrong[0]) != pass1.bit_errors[track-1])
        fail($sformatf("track %0d: %0d pass-1 bits wrong at the boundary, %0d in the compared steps", track,
                       wrong[0], pass1.bit_errors[track-1]));
      figures = $sformatf("%s track%0d_bits=%0d track%0d_wrong=%0d/%0d/%0d track%0d_first_wrong=%0d/%0d/%0d",
                          figures, track, port_bit.size(), track, wrong[0], wrong[1], wrong[2], track, first[0],
                          first[1], first[2]);
      figures = $sformatf("%s track%0d_outside_band=%0d/%0d/%0d track%0d_wrong_phase=%.3f-%.3f", figures, track,
                          outside[0], outside[1], outside[2], track, wrong[2] != 0 ? low[2] : 0.0,
                          wrong[2] != 0 ? high[2] : 0.0);
    end
    note = $sformatf("%s,%s", note, figures);
  endtask

  // track-2 bit errors in pass 1, pass 2 and at the port, apart from the other checks
  function automatic string late_summary();
    if (!late_test) return "";
    return $sformatf(" t2_late_wrong=%0d/%0d/%0d other_errors=%0d", late_t2_wrong[0], late_t2_wrong[1],
                     late_t2_wrong[2], error_count - t2_1010_errors);
  endfunction
