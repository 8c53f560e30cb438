  // long runs on one track against 1010 on the other, then a read of random data
  localparam int CHAN_LONG_RUNS = -4;
  localparam int RUNS_SECTORS = 2;
  localparam int RUNS_NEXT_PREAMBLE = PREAMBLE_BITS + 1024;
  localparam longint RUNS_TAIL_BITS = 128;
  localparam int RUNS_POLL_CYCLES = 64;
  localparam longint RUNS_LOCK_MARGIN = 32;
  localparam int unsigned RUNS_STICKY_MISS = 32'h18;
  localparam int unsigned RUNS_STICKY_LOCKLOSS = 32'h4000;

  localparam int RUNS_CASES_SHOWN = 8;

  // the double-precision twin on the channel's true phase, in the detector windows of the architecture manual
  import "DPI-C" function chandle als_twin_chan_run_windows(
    input chandle chan,
    input int start,
    input int stop,
    input string bank_path,
    input string nn_path
  );
  import "DPI-C" function int als_twin_chan_bit(
    input chandle handle,
    input int track,
    input int pass,
    input int index
  );
  import "DPI-C" function real als_twin_chan_bit_phase(
    input chandle handle,
    input int track,
    input int index
  );

  int runs_track = 0;
  int runs_firsts[1:2][$];
  longint runs_lock_from[$];
  longint runs_lock_to[$];
  longint runs_polls = 0;
  longint runs_polls_low = 0;
  longint runs_first_low = -1;
  int runs_det2_llr[1:2][$];
  bit runs_pass1_bit[1:2][$];
  bit runs_port_bit[1:2][$];
  longint runs_pass1_read1[2] = '{-1, -1};

  // Wrong track-2 bits of the 1010 sectors, in pass 1 and at the port by sector. Their errors are counted
  // apart from the rest, so that a known-failures line can waive them alone.
  bit t2_1010_test = 0;
  int unsigned t2_1010_errors = 0;
  int t2_1010_wrong[4] = '{0, 0, 0, 0};

  function automatic void fail_t2_1010(string message);
    t2_1010_errors++;
    fail(message);
  endfunction

  function automatic string alltrans_summary();
    if (!t2_1010_test) return "";
    return $sformatf(" t2_1010_wrong=%0d/%0d/%0d/%0d other_errors=%0d", t2_1010_wrong[0], t2_1010_wrong[1],
                     t2_1010_wrong[2], t2_1010_wrong[3], error_count - t2_1010_errors);
  endfunction

  // wrong track-2 decisions of one full sector, in data-bit order over the sectors
  function automatic int t2_sector_wrong(ref bit decided[$], input int sector);
    int wrong = 0;
    for (int position = 0; position < SECTOR_DATA_BITS; position++)
      if (int'(decided[sector*SECTOR_DATA_BITS+position]) != als_chan_bit(chan, 2, pass1.firsts[1][sector] + position))
        wrong++;
    return wrong;
  endfunction

  // one read over the given sectors of both tracks, as add_read does for sectors of equal length
  task automatic runs_add_read(longint start, longint stop, int first_sector, int sectors);
    window_t window;
    window = '{start: start, stop: stop, read: reads_planned};
    windows.push_back(window);
    read_plan.push_back(window);
    for (int sector = first_sector; sector < first_sector + sectors; sector++) begin
      sector_t expected[1:2];
      for (int track = 1; track <= 2; track++)
        expected[track] = '{
            first_bit: runs_firsts[track][sector],
            count: SECTOR_DATA_BITS,
            tolerance: 0,
            read: reads_planned
        };
      written1.sectors.push_back(expected[1]);
      written2.sectors.push_back(expected[2]);
      pass1.firsts[0].push_back(expected[1].first_bit);
      pass1.firsts[1].push_back(expected[2].first_bit);
      planned.push_back(expected[1]);
      kd1.add_sector(chan, 1, expected[1].first_bit, SECTOR_DATA_BITS, reads_planned);
      kd2.add_sector(chan, 2, expected[2].first_bit, SECTOR_DATA_BITS, reads_planned);
    end

    // T2_LOCK from the track-2 mark of the read's first sector until the gate falls, in channel indices
    runs_lock_from.push_back(longint'($ceil(als_chan_t2_instant(chan, longint'(runs_firsts[2][first_sector]) - 1))) +
                             EQ_DELAY);
    runs_lock_to.push_back(stop);
    reads_planned++;
  endtask

  // the read ends in the track whose data ends later, as plan_full_sectors does
  function automatic longint runs_stop(longint end_index);
    longint stop = end_index;
    if (als_chan_t2_instant(chan, stop) > real'(stop)) stop = longint'(als_chan_t2_instant(chan, stop));
    return (stop + RUNS_TAIL_BITS) & ~longint'(1);
  endfunction

  // Two sectors of each pattern back to back in one read. The third sector holds random data behind a
  // preamble lengthened by 1,024 bits, and the second read starts in it after a gap of about 450 cycles.
  task automatic plan_runs_reads();
    longint next[1:2] = '{0, 0};
    longint read2_start = sector_start(RUNS_SECTORS, SECTOR_DATA_BITS) + 1024 + READ_LEAD;
    for (int sector = 0; sector <= RUNS_SECTORS; sector++)
      for (int track = 1; track <= 2; track++) begin
        int preamble = sector < RUNS_SECTORS ? PREAMBLE_BITS : RUNS_NEXT_PREAMBLE;
        int pattern = sector == RUNS_SECTORS ? CHAN_RANDOM : track == runs_track ? CHAN_LONG_RUNS :
            CHAN_ALL_TRANSITION;
        als_chan_write_sector(chan, track, preamble, SYNC_MARK, SECTOR_DATA_BITS, pattern);
        runs_firsts[track].push_back(int'(next[track]) + preamble + SYNC_BITS);
        next[track] += longint'(preamble) + longint'(SYNC_BITS) + longint'(SECTOR_DATA_BITS);
      end
    for (int track = 1; track <= 2; track++)
      als_chan_write_sector(chan, track, PREAMBLE_BITS, SYNC_MARK, 256, CHAN_RANDOM);
    runs_add_read(READ_LEAD, runs_stop(sector_start(RUNS_SECTORS, SECTOR_DATA_BITS)), 0, RUNS_SECTORS);
    runs_add_read(read2_start, runs_stop(next[1]), RUNS_SECTORS, 1);
  endtask

  function automatic bit runs_data_bit(int rec, int track);
    int kind = rec & 3;
    int flags = (rec >> (track == 1 ? 9 : 12)) & 7;
    return kind != 3 && kind != (track == 1 ? 1 : 2) && (flags & 1) != 0;
  endfunction

  task automatic configure_alltrans(output bit known);
    known = 1;
    case (test_name)
      "all_transition": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        data_pattern = CHAN_ALL_TRANSITION;
        plan_full_sectors(2);
        // decisions are checked per track and sector below
        noisy_channel = 1;
        stream2.keep_log = 1;
        t2_1010_test = 1;
        note = "two full sectors of 1010 data back to back at +2e-4, zero noise";
      end
      "long_runs_t1", "long_runs_t2": begin
        runs_track = test_name == "long_runs_t1" ? 1 : 2;
        t2_1010_test = runs_track == 1;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_runs_reads();
        // decisions are checked per track and sector below
        noisy_channel = 1;
        stream1.keep_log = 1;
        stream2.keep_log = 1;
        note = $sformatf("long runs on track %0d against 1010 on track %0d, %s", runs_track, 3 - runs_track,
                         "two full sectors at +2e-4 and zero noise, then a read of random data");
      end
      default: known = 0;
    endcase
  endtask

  // LLRs of the data bits leaving pass 1 and pass 2, at the unit boundaries, and pass-1 errors of the first read
  always @(posedge clk)
    if (rst_n && (runs_track != 0 || t2_1010_test) && !finished && cycle >= 0)
      for (int lane = 0; lane < 2; lane++) begin
        if (dut.det2_vld[lane] === 1'b1) begin
          automatic int rec = int'(dut.det2_rec[31*lane+:31]);
          for (int track = 1; track <= 2; track++)
          if (runs_data_bit(rec, track))
            runs_det2_llr[track].push_back(track == 1 ? int'($signed(dut.det2_llr1[14*lane+:14])) :
                                                         int'($signed(dut.det2_llr2[14*lane+:14])));
        end
        if (dut.det_vld[lane] === 1'b1) begin
          automatic int rec = int'(dut.det_rec[31*lane+:31]);
          for (int track = 1; track <= 2; track++)
          if (runs_data_bit(rec, track))
            runs_pass1_bit[track].push_back(track == 1 ? $signed(dut.det_llr1[14*lane+:14]) > 0 :
                                                          $signed(dut.det_llr2[14*lane+:14]) > 0);
        end
      end

  always @(negedge clk)
    if (runs_track != 0 && !finished)
      for (int track = 0; track < 2; track++)
      if (pass1.sector[track] < RUNS_SECTORS) runs_pass1_read1[track] = pass1.bit_errors[track];

  // STATUS.T2_LOCK polled through both reads
  task automatic run_alltrans();
    if (runs_track == 0) return;
    foreach (runs_lock_from[index]) begin
      runs_lock_from[index] = cycle_of_index(runs_lock_from[index]) + RUNS_LOCK_MARGIN;
      runs_lock_to[index]   = cycle_of_index(runs_lock_to[index]) - 2;
    end
    while (cycle < runs_lock_to[runs_lock_to.size()-1]) begin
      int unsigned status = 0;
      longint polled = 0;
      repeat (RUNS_POLL_CYCLES) @(negedge clk);
      polled = cycle;
      apb_read(REG_STATUS, status);
      foreach (runs_lock_from[index])
      if (polled >= runs_lock_from[index] && polled <= runs_lock_to[index]) begin
        runs_polls++;
        if ((status & 1) == 0) begin
          runs_polls_low++;
          if (runs_first_low < 0) runs_first_low = polled;
        end
      end
    end
  endtask

  // Every bit of the first read that the twin decides right in a pass must be right in that pass of the
  // design: pass 1 at the unit boundary, pass 2 at the port.
  task automatic check_runs_twin();
    chandle handle = als_twin_chan_run_windows(chan, int'(read_plan[0].start), int'(read_plan[0].stop), bank_file,
                                               nn_float_file);
    if (handle == null) begin
      fail("the twin cannot run the first read");
      return;
    end
    for (int track = 1; track <= 2; track++)
    for (int pass = 1; pass <= 2; pass++) begin
      int faults = 0;
      int twin_wrong = 0;
      int absent = 0;
      for (int sector = 0; sector < RUNS_SECTORS; sector++)
      for (int position = 0; position < SECTOR_DATA_BITS; position++) begin
        int index = runs_firsts[track][sector] + position;
        int order = sector * SECTOR_DATA_BITS + position;
        int written = als_chan_bit(chan, track, index);
        int twin = als_twin_chan_bit(handle, track, pass, index);
        bit decided;
        if (twin < 0 || order >= (pass == 1 ? runs_pass1_bit[track].size() : runs_port_bit[track].size())) begin
          absent++;
          continue;
        end
        decided = pass == 1 ? runs_pass1_bit[track][order] : runs_port_bit[track][order];
        if (twin != written) twin_wrong++;
        else if (int'(decided) != written) begin
          faults++;
          if (faults <= RUNS_CASES_SHOWN)
            $display("CASE track %0d pass %0d sector %0d bit %0d phase %.3f written %0d twin %0d design %0d", track,
                     pass, sector, position, als_twin_chan_bit_phase(handle, track, index), written, twin, decided);
        end
      end
      if (absent != 0)
        fail($sformatf("track %0d pass %0d: %0d bits without a twin or design decision", track, pass, absent));
      if (faults != 0 && track == 2 && t2_1010_test)
        fail_t2_1010($sformatf("track 2 pass %0d: %0d bits the twin on the true phase decides right are wrong in the design",
                               pass, faults));
      else if (faults != 0)
        fail($sformatf("track %0d pass %0d: %0d bits the twin on the true phase decides right are wrong in the design",
                       track, pass, faults));
      note = $sformatf("%s, track%0d pass%0d twin_wrong=%0d twin_right_design_wrong=%0d", note, track, pass,
                       twin_wrong, faults);
    end
    als_twin_chan_free(handle);
  endtask

  // Track 1 must be right in both passes. Track-2 errors are counted per sector and pass, and every
  // count must agree with the scoreboards' totals.
  task automatic check_all_transition();
    longint port_total = 0;
    longint pass1_total = 0;
    foreach (stream2.seen_log[beat]) begin
      int fields = (stream2.seen_log[beat].keep & 2) != 0 ? 2 : 1;
      for (int field = 0; field < fields; field++)
        runs_port_bit[2].push_back(llr_value((stream2.seen_log[beat].data >> (8 * field)) & 63) > 0);
    end
    if (written1.bit_errors != 0) fail($sformatf("track 1: %0d bits decided wrong at the port", written1.bit_errors));
    if (pass1.bit_errors[0] != 0) fail($sformatf("track 1: pass 1 decides %0d bits wrong", pass1.bit_errors[0]));
    if (runs_port_bit[2].size() != 2 * SECTOR_DATA_BITS || runs_pass1_bit[2].size() != 2 * SECTOR_DATA_BITS) begin
      fail($sformatf("track 2: %0d data bits at the port and %0d from pass 1, expected %0d", runs_port_bit[2].size(),
                     runs_pass1_bit[2].size(), 2 * SECTOR_DATA_BITS));
      return;
    end
    for (int sector = 0; sector < 2; sector++) begin
      t2_1010_wrong[sector] = t2_sector_wrong(runs_pass1_bit[2], sector);
      t2_1010_wrong[2+sector] = t2_sector_wrong(runs_port_bit[2], sector);
      pass1_total += longint'(t2_1010_wrong[sector]);
      port_total += longint'(t2_1010_wrong[2+sector]);
    end
    if (pass1_total != pass1.bit_errors[1] || port_total != written2.bit_errors)
      fail($sformatf("track 2: %0d and %0d wrong bits in pass 1 and at the port by sector, %0d and %0d in all",
                     pass1_total, port_total, pass1.bit_errors[1], written2.bit_errors));
    if (pass1_total + port_total != 0)
      fail_t2_1010($sformatf("track 2: pass 1 decides %0d and %0d bits of the two sectors wrong, the port %0d and %0d",
                             t2_1010_wrong[0], t2_1010_wrong[1], t2_1010_wrong[2], t2_1010_wrong[3]));
  endtask

  // decisions at the port per sector, against the written bits and the pass-2 LLRs
  task automatic check_alltrans();
    string figures = "";
    if (t2_1010_test && runs_track == 0) check_all_transition();
    if (runs_track == 0) return;
    for (int track = 1; track <= 2; track++) begin
      stream_check stream = track == 1 ? stream1 : stream2;
      int sector = 0;
      int position = 0;
      int index = 0;
      int sign_errors = 0;
      int wrong[$];
      int longest[$];
      int stretch = 0;
      wrong = '{0};
      longest = '{0};
      foreach (stream.seen_log[beat]) begin
        int fields = (stream.seen_log[beat].keep & 2) != 0 ? 2 : 1;
        for (int field = 0; field < fields; field++) begin
          int value = llr_value((stream.seen_log[beat].data >> (8 * field)) & 63);
          runs_port_bit[track].push_back(value > 0);
          if (index < runs_det2_llr[track].size() && (value > 0) != (runs_det2_llr[track][index] > 0))
            sign_errors++;
          index++;
          if (sector < runs_firsts[track].size()) begin
            int written = als_chan_bit(chan, track, runs_firsts[track][sector] + position);
            if ((value > 0) != (written != 0)) begin
              wrong[sector]++;
              stretch++;
              if (stretch > longest[sector]) longest[sector] = stretch;
            end else stretch = 0;
          end
          position++;
        end
        if (stream.seen_log[beat].last) begin
          sector++;
          position = 0;
          stretch = 0;
          wrong.push_back(0);
          longest.push_back(0);
        end
      end
      if (index != runs_det2_llr[track].size())
        fail($sformatf("track %0d: %0d llrs at the port, %0d data bits left pass 2", track, index,
                       runs_det2_llr[track].size()));
      if (sign_errors != 0)
        fail($sformatf("track %0d: %0d port llrs differ in sign from the pass-2 llr", track, sign_errors));
      if (sector != RUNS_SECTORS + 1)
        fail($sformatf("track %0d: %0d sectors delivered, expected %0d", track, sector, RUNS_SECTORS + 1));
      for (int index_sector = 0; index_sector < sector; index_sector++)
      if ((track == runs_track || index_sector == RUNS_SECTORS) && wrong[index_sector] != 0)
        fail($sformatf("track %0d: sector %0d (%s) has %0d wrong bits", track, index_sector,
                       index_sector == RUNS_SECTORS ? "random data" : "long runs", wrong[index_sector]));
      if (track == 2 && t2_1010_test && sector > 1) begin
        t2_1010_wrong[2] = wrong[0];
        t2_1010_wrong[3] = wrong[1];
      end
      figures = $sformatf("%s track%0d_wrong=%0d/%0d/%0d longest=%0d/%0d", figures, track, wrong[0],
                          sector > 1 ? wrong[1] : -1, sector > 2 ? wrong[2] : -1, longest[0],
                          sector > 1 ? longest[1] : -1);
    end

    if (t2_1010_test && runs_pass1_bit[2].size() >= RUNS_SECTORS * SECTOR_DATA_BITS)
      for (int sector = 0; sector < RUNS_SECTORS; sector++)
        t2_1010_wrong[sector] = t2_sector_wrong(runs_pass1_bit[2], sector);

    check_runs_twin();

    // pass 1 at the unit boundary, first read and then the random read
    if (pass1.bit_errors[runs_track-1] != 0)
      fail($sformatf("pass 1 decides %0d bits of the long-runs track %0d wrong", pass1.bit_errors[runs_track-1],
                     runs_track));
    if (runs_pass1_read1[2-runs_track] < 0 || pass1.bit_errors[2-runs_track] != runs_pass1_read1[2-runs_track])
      fail($sformatf("pass 1 decides %0d bits of the random sector of track %0d wrong",
                     pass1.bit_errors[2-runs_track] - runs_pass1_read1[2-runs_track], 3 - runs_track));

    if (runs_polls == 0) fail("STATUS was never polled inside a data field");
    if (runs_polls_low != 0)
      fail($sformatf("T2_LOCK low in %0d of %0d polls between the first mark and the gate fall, first at cycle %0d",
                     runs_polls_low, runs_polls, runs_first_low));
    if ((end_sticky & RUNS_STICKY_LOCKLOSS) != 0) fail("sticky LOCKLOSS set at a sync mark");
    if ((end_sticky & RUNS_STICKY_MISS) != 0) fail($sformatf("sticky %08h has a miss bit", end_sticky));
    note = $sformatf("%s,%s pass1_1010_wrong=%0d t2_lock_low=%0d/%0d", note, figures,
                     runs_pass1_read1[2-runs_track], runs_polls_low, runs_polls);
  endtask
