  import "DPI-C" function real als_chan_true_tau(
    input chandle chan,
    input longint k
  );

  // The read gate stays low for at least 50 cycles plus one per two track-2 slips of the read before.
  localparam longint GAP_BASE_CYCLES = 50;
  localparam int GAP_READS = 6;
  localparam int GAP_READ_BITS = 2000;
  localparam int PAST_LIMIT_SECTORS = 28;
  localparam int LATE_SECTORS = 24;

  // track-2 lock: one read per seed, lock and phase error on the rtl's phase register
  localparam longint LOCK_DEADLINE_BITS = 400;
  localparam real RMS_LIMIT = 0.04;
  localparam int LOCK_READ_BITS = 8000;
  localparam int TAU_FRAC = 24;
  localparam int ALIGN_LAG_MAX = 48;
  localparam real ALIGN_SHARE = 0.95;
  localparam real SETTLE_BOUND = 0.1;

  // per-beat latency
  localparam longint TRACK2_LATE_MAX = 10;
  localparam longint LATENCY_LIMIT = 600;

  bit latency_test = 0;
  bit lock_test = 0;
  bit past_limit_test = 0;
  bit gap_test = 0;
  bit past_overrun = 0;
  int gap_reads_expected = 0;
  sector_t latency_sectors[1:2][$];
  int latency_position[1:2] = '{0, 0};
  longint latency_hist[1:2][longint];
  longint latency_beats[1:2] = '{0, 0};
  longint stamp_mismatch = 0;
  longint latency_stamp_last = -1;

  // phase samples of the lock test, one per intake cycle of the read
  longint lock_c0 = -1;
  longint lock_start_index = 0;
  real phase_error[$];
  int model_tau[$];
  longint rtl_tau[$];
  longint lock_cycle = -1;
  longint lock_losses = 0;
  bit lock_seen = 0;
  bit lock_flag = 0;
  longint locked_cycles = 0;
  real lock_phase = 0.0;

  // every beat against its own bits: track 1 exactly at LATENCY, track 2 at most 10 cycles above it
  function automatic void latency_take(int track, port_beat_t seen, model_beat_t expected);
    int bits = (seen.keep & 2) != 0 ? 2 : 1;
    int offset = 0;
    longint later = 0;
    longint stamp = expected.due - LATENCY;
    longint latency = 0;
    bit together = 0;
    if (latency_sectors[track].size() == 0) begin
      fail($sformatf("track %0d: beat %0d outside the planned sectors", track, latency_beats[track]));
      return;
    end
    offset = latency_sectors[track][0].first_bit + latency_position[track] + bits - 1;
    later = longint'(offset);
    if (track == 1) begin
      if (cycle_of_index(later + EQ_DELAY) != stamp) stamp_mismatch++;
      stamp = cycle_of_index(later + EQ_DELAY);
    end else begin
      // the partner of a track-2 bit lies within about a bit of its true instant
      longint near = cycle_of_index(longint'($floor(als_chan_t2_instant(chan, later) + 0.5)) + EQ_DELAY);
      if (stamp < near - 2 || stamp > near + 2) stamp_mismatch++;
    end
    latency = seen.appear - stamp;
    if (!latency_hist[track].exists(latency)) latency_hist[track][latency] = 0;
    latency_hist[track][latency]++;
    // the second of two beats of a truncated sector that fall due together leaves a cycle later
    together = track == 1 && seen.last && latency == LATENCY + 1 && stamp == latency_stamp_last;
    latency_stamp_last = track == 1 ? stamp : latency_stamp_last;
    if (track == 1 && latency != LATENCY && !together)
      fail($sformatf("track 1: beat %0d latency %0d, programmed %0d", latency_beats[1], latency, LATENCY));
    if (track == 2 && (latency < LATENCY || latency > LATENCY + TRACK2_LATE_MAX))
      fail($sformatf("track 2: beat %0d latency %0d, programmed %0d", latency_beats[2], latency, LATENCY));
    if (latency > LATENCY_LIMIT)
      fail($sformatf("track %0d: beat %0d latency %0d above %0d", track, latency_beats[track], latency,
                     LATENCY_LIMIT));
    latency_position[track] += bits;
    if (seen.last) begin
      void'(latency_sectors[track].pop_front());
      latency_position[track] = 0;
    end
    latency_beats[track]++;
  endfunction

  function automatic string latency_histogram(int track);
    string text = $sformatf("HIST track%0d", track);
    foreach (latency_hist[track][latency])
      text = $sformatf("%s %0d:%0d", text, latency, latency_hist[track][latency]);
    return text;
  endfunction

  // The minimum gap after a read, counted with one track-2 slip more than the channel's drift gives and
  // rounded up, so it lies at most two cycles above the rule.
  function automatic longint minimum_gap(longint start, longint stop);
    longint slips = track2_index_at(real'(stop)) - track2_index_at(real'(start)) - (stop - start) + 1;
    if (slips < 0) slips = 0;
    return GAP_BASE_CYCLES + (slips + 1) / 2;
  endfunction

  // Full sectors in reads of the given lengths, each after a read-gate gap of gap cycles, or of the
  // minimum for a negative gap. Each track's preamble after a gap is lengthened so that 512 preamble bits
  // follow the next read's start.
  task automatic plan_sector_reads(int counts[$], longint gap);
    longint next[2] = '{0, 0};
    longint start = READ_LEAD;
    foreach (counts[read]) begin
      longint stop;
      window_t window;
      for (int index = 0; index < counts[read]; index++) begin
        longint preamble[2];
        sector_t expected;
        preamble[0] = longint'(PREAMBLE_BITS);
        preamble[1] = longint'(PREAMBLE_BITS);
        if (read > 0 && index == 0) begin
          preamble[0] = start + longint'(PREAMBLE_BITS) - next[0];
          preamble[1] = track2_index_at(real'(start)) + longint'(PREAMBLE_BITS) - next[1];
        end
        for (int track = 1; track <= 2; track++) begin
          als_chan_write_sector(chan, track, int'(preamble[track-1]), SYNC_MARK, SECTOR_DATA_BITS, CHAN_RANDOM);
          expected = '{
              first_bit: int'(next[track-1] + preamble[track-1]) + SYNC_BITS,
              count: SECTOR_DATA_BITS,
              tolerance: 0,
              read: reads_planned
          };
          if (track == 1) begin
            written1.sectors.push_back(expected);
            kd1.add_sector(chan, 1, expected.first_bit, SECTOR_DATA_BITS, reads_planned);
          end else begin
            written2.sectors.push_back(expected);
            kd2.add_sector(chan, 2, expected.first_bit, SECTOR_DATA_BITS, reads_planned);
          end
          pass1.firsts[track-1].push_back(expected.first_bit);
          next[track-1] += preamble[track-1] + longint'(SYNC_BITS) + longint'(SECTOR_DATA_BITS);
        end
      end
      stop = next[0];
      if (longint'($ceil(als_chan_t2_instant(chan, next[1]))) > stop)
        stop = longint'($ceil(als_chan_t2_instant(chan, next[1])));
      stop = (stop + TAIL_BITS + 1) & ~longint'(1);
      window = '{start: start, stop: stop, read: reads_planned};
      windows.push_back(window);
      read_plan.push_back(window);
      reads_planned++;
      start = stop + 2 * (gap >= 0 ? gap : minimum_gap(start, stop));
    end
    for (int track = 1; track <= 2; track++)
      als_chan_write_sector(chan, track, PREAMBLE_BITS, SYNC_MARK, SECTOR_DATA_BITS, CHAN_RANDOM);
  endtask

  // test cases of this file, called for a name the main list does not know
  task automatic slip_configure(output bit known);
    known = 1;
    case (test_name)
      "reads_limit_neg", "reads_limit_std": begin
        bit negative = test_name == "reads_limit_neg";
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", negative ? -5.0e-4 : 2.0e-4);
        plan_limit_reads();
        slip_steps = new();
        slip_kind = negative ? 2 : 1;
        limit_test = 1;
        note = $sformatf(
            "%0d full sectors in one read at %s, then %0d one-sector reads after gaps of %0d cycles",
            LIMIT_SECTORS,
            negative ? "-5e-4" : "+2e-4",
            LIMIT_READS - 1,
            MIN_GAP_CYCLES
        );
      end
      "reads_min_gap": begin
        longint gap;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 5.0e-4);
        gap = minimum_gap(0, HEADER_SPAN + longint'(GAP_READ_BITS));
        plan_short_reads(GAP_READS, GAP_READ_BITS, int'(gap));
        gap_test = 1;
        gap_reads_expected = GAP_READS;
        note = $sformatf("%0d reads truncated after %0d data bits at +5e-4, gaps of %0d cycles", GAP_READS,
                         GAP_READ_BITS, gap);
      end
      "reads_limit_gap": begin
        int counts[$] = '{LIMIT_SECTORS, LIMIT_SECTORS, 1};
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 5.0e-4);
        plan_sector_reads(counts, -1);
        gap_test = 1;
        gap_reads_expected = counts.size();
        note = $sformatf("two reads of %0d full sectors at +5e-4 and one of one sector, minimum gaps",
                         LIMIT_SECTORS);
      end
      "read_past_limit", "read_late": begin
        int counts[$];
        past_overrun = test_name == "read_past_limit";
        counts = '{past_overrun ? PAST_LIMIT_SECTORS : LATE_SECTORS, 1};
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 5.0e-4);
        plan_sector_reads(counts, -1);
        past_limit_test = 1;
        check_written = 0;
        note = $sformatf("%0d full sectors in one read at +5e-4, then one sector after the minimum gap",
                         counts[0]);
      end
      "lock_pos", "lock_neg": begin
        bit positive = test_name == "lock_pos";
        als_chan_set(chan, "t2_offset", positive ? 5.0e-4 : -5.0e-4);
        lock_phase = real'(gen.next() % 100000) / 100000.0;
        als_chan_set(chan, "t2_phase", lock_phase);
        plan_short_reads(1, LOCK_READ_BITS, 200);
        lock_test = 1;
        noisy_channel = 1;
        note = $sformatf("one read truncated after %0d data bits, default noise at %s5e-4, phase %.5f",
                         LOCK_READ_BITS, positive ? "+" : "-", lock_phase);
      end
      default: known = 0;
    endcase
  endtask

  // latency on every beat of the tests that keep the sink ready
  function automatic void slip_after_configure();
    if (limit_test || gap_test || past_limit_test) begin
      latency_test = !past_limit_test;
      stream1.keep_log = 1;
      stream2.keep_log = 1;
      latency_sectors[1] = written1.sectors;
      latency_sectors[2] = written2.sectors;
    end
    if (past_limit_test) begin
      stream1.depart_timing = 1;
      stream2.depart_timing = 1;
      stream1.late_bound = 0;
      stream2.late_bound = 0;
    end
  endfunction

  // Past the limit the written bits are checked here, because the sector that the overrun truncates is
  // only known from the model. The rest of that read's sectors must never appear.
  longint past_bits[1:2] = '{0, 0};
  longint past_late[1:2] = '{0, 0};
  longint past_late_max[1:2] = '{0, 0};
  int past_truncated[1:2] = '{-1, -1};
  int past_sectors[1:2] = '{0, 0};

  function automatic void past_bit(int track, int field);
    int written = als_chan_bit(chan, track, latency_sectors[track][0].first_bit + latency_position[track]);
    if ((llr_value(field) > 0) != (written != 0))
      fail($sformatf("track %0d: sector %0d bit %0d written %0d, llr %0d", track, past_sectors[track],
                     latency_position[track], written, llr_value(field)));
    latency_position[track]++;
    past_bits[track]++;
  endfunction

  function automatic void past_take(int track, port_beat_t seen, model_beat_t expected);
    int read = 0;
    if (seen.appear > expected.due) begin
      past_late[track]++;
      if (seen.appear - expected.due > past_late_max[track]) past_late_max[track] = seen.appear - expected.due;
    end
    if (latency_sectors[track].size() == 0) begin
      fail($sformatf("track %0d: beat after every planned sector", track));
      return;
    end
    past_bit(track, seen.data & 63);
    if ((seen.keep & 2) != 0) past_bit(track, (seen.data >> 8) & 63);
    if (!seen.last) return;
    read = latency_sectors[track][0].read;
    if (latency_position[track] != latency_sectors[track][0].count) begin
      if (past_truncated[track] >= 0 || read != 0 || !past_overrun)
        fail($sformatf("track %0d: sector %0d of read %0d ends after %0d bits", track, past_sectors[track], read,
                       latency_position[track]));
      past_truncated[track] = past_sectors[track];
      while (latency_sectors[track].size() != 0 && latency_sectors[track][0].read == read) begin
        void'(latency_sectors[track].pop_front());
        past_sectors[track]++;
      end
    end else begin
      void'(latency_sectors[track].pop_front());
      past_sectors[track]++;
    end
    latency_position[track] = 0;
  endfunction

  // late bits alone for a read short of the overrun, with the overrun and truncation bits past it
  task automatic check_past_limit();
    int unsigned wanted = past_overrun ? 32'h3E0 : 32'h180;
    int unsigned unwanted = past_overrun ? 32'h0 : 32'h260;
    if (reads_started != 2) fail($sformatf("%0d reads started, expected 2", reads_started));
    if ((end_sticky & unwanted) != 0) fail($sformatf("sticky %08h has an overrun or truncation bit", end_sticky));
    for (int track = 1; track <= 2; track++) begin
      if (past_overrun && past_truncated[track] < 0) fail($sformatf("track %0d: no sector ended truncated", track));
      if (past_late[track] == 0) fail($sformatf("track %0d: no beat left after its due time", track));
      if (latency_sectors[track].size() != 0)
        fail($sformatf("track %0d: %0d planned sectors after the overrun's read never seen", track,
                       latency_sectors[track].size()));
    end
    if ((end_sticky & wanted) != wanted)
      fail($sformatf("sticky %08h lacks a late, overrun or truncation bit (%08h)", end_sticky, wanted));
    if ((als_mdl_sticky(model) & wanted) != wanted)
      fail($sformatf("model sticky %08h lacks a late, overrun or truncation bit", als_mdl_sticky(model)));
    note = $sformatf(
        "%s, PAST truncated=%0d/%0d bits=%0d/%0d after_due=%0d/%0d after_due_max=%0d/%0d sticky=%08h",
        note,
        past_truncated[1],
        past_truncated[2],
        past_bits[1],
        past_bits[2],
        past_late[1],
        past_late[2],
        past_late_max[1],
        past_late_max[2],
        end_sticky
    );
  endtask

  // phase of the rtl's loop against the true relative phase, lane 0 of every read cycle
  task automatic lock_sample();
    int tau = 0;
    while (als_mdl_tau_pop(model, tau) != 0) model_tau.push_back(tau);
    if (!gate_now && lock_c0 < 0) return;
    if (lock_c0 < 0) begin
      lock_c0 = cycle;
      lock_start_index = 2 * (ticks - chan_origin);
    end
    if (!gate_now) return;
`ifdef ALS_GATES_ITR
    $fatal(1, "the loop phase register is not visible in a netlist of als_itr");
`else
    rtl_tau.push_back(longint'($signed(dut.u_itr.u_nco.tau_q)));
`endif
    if (dut.itr_lock === 1'b1 && !lock_seen) begin
      lock_seen  = 1;
      lock_cycle = cycle;
    end
    if (lock_seen && lock_flag && dut.itr_lock !== 1'b1) lock_losses++;
    lock_flag = dut.itr_lock === 1'b1;
    if (lock_seen && lock_flag) locked_cycles++;
  endtask

  function automatic real wrap_half(real value);
    while (value >= 0.5) value -= 1.0;
    while (value < -0.5) value += 1.0;
    return value;
  endfunction

  // The model's phase of every track-1 bit is bit-exact, so the register is taken at the lag at which it
  // equals the model's lane-0 phase, which also proves the probe reads the loop's phase.
  task automatic check_lock();
    longint best_lag = -1;
    longint best_hits = -1;
    longint cycles = longint'(rtl_tau.size());
    longint lock_bits = 0;
    longint flag_bits = 0;
    real sum = 0.0;
    real square = 0.0;
    longint count = 0;
    real worst = 0.0;
    real rms = 0.0;
    for (longint lag = 0; lag <= longint'(ALIGN_LAG_MAX); lag++) begin
      longint hits = 0;
      for (longint index = 0; index + lag < cycles && 2 * index < longint'(model_tau.size()); index++)
        if (rtl_tau[index+lag] == longint'(model_tau[2*index])) hits++;
      if (hits > best_hits) begin
        best_hits = hits;
        best_lag = lag;
      end
    end
    if (real'(best_hits) < ALIGN_SHARE * real'(cycles - best_lag)) begin
      fail($sformatf("loop phase register equals the model's phase on %0d of %0d cycles at best (lag %0d)",
                     best_hits, cycles - best_lag, best_lag));
      return;
    end
    for (longint index = 0; index + best_lag < cycles; index++) begin
      real tau = real'(rtl_tau[index+best_lag]) / real'(longint'(1) << TAU_FRAC);
      phase_error.push_back(wrap_half(tau - als_chan_true_tau(chan, lock_start_index + 2 * index)));
    end

    // Lock time is the first bit of the read from which the phase error stays within 0.1 bit to the read's
    // end. T2_LOCK is reported beside it, from the read's start to the first cycle it is set.
    flag_bits = lock_seen ? 2 * (lock_cycle - lock_c0) : -1;
    lock_bits = 0;
    foreach (phase_error[index])
    if (phase_error[index] > SETTLE_BOUND || phase_error[index] < -SETTLE_BOUND) lock_bits = 2 * longint'(index) + 2;
    foreach (phase_error[index])
    if (longint'(2 * index) >= LOCK_DEADLINE_BITS) begin
      sum += phase_error[index];
      square += phase_error[index] * phase_error[index];
      count++;
      if (phase_error[index] > worst) worst = phase_error[index];
      if (-phase_error[index] > worst) worst = -phase_error[index];
    end
    if (count == 0) begin
      fail("no phase sample in the steady window");
      return;
    end
    rms = $sqrt(square / real'(count));
    if (lock_bits > LOCK_DEADLINE_BITS)
      fail($sformatf("phase error within %.2f bit only from bit %0d, limit %0d", SETTLE_BOUND, lock_bits,
                     LOCK_DEADLINE_BITS));
    if (rms > RMS_LIMIT) fail($sformatf("steady rms phase error %.4f bit above %.2f", rms, RMS_LIMIT));
    note = $sformatf(
        "%s, LOCK lock_bits=%0d rms=%.4f mean=%.4f peak=%.4f samples=%0d lag=%0d t2_lock_bits=%0d t2_lock_drops=%0d t2_locked=%0d/%0d",
        note,
        lock_bits,
        rms,
        sum / real'(count),
        worst,
        count,
        best_lag,
        flag_bits,
        lock_losses,
        locked_cycles,
        cycles
    );
  endtask

  // per cycle, after the comparisons
  task automatic slip_cycle();
    if (latency_test) begin
      while (stream1.seen_log.size() != 0) latency_take(1, stream1.seen_log.pop_front(), stream1.model_log.pop_front());
      while (stream2.seen_log.size() != 0) latency_take(2, stream2.seen_log.pop_front(), stream2.model_log.pop_front());
    end
    if (past_limit_test) begin
      while (stream1.seen_log.size() != 0) past_take(1, stream1.seen_log.pop_front(), stream1.model_log.pop_front());
      while (stream2.seen_log.size() != 0) past_take(2, stream2.seen_log.pop_front(), stream2.model_log.pop_front());
    end
    if (lock_test) lock_sample();
  endtask

  task automatic slip_conclude();
    slip_cycle();
    if (latency_test) begin
      if (latency_beats[1] == 0 || latency_beats[2] == 0) fail("no beat latency was measured");
      if (stamp_mismatch != 0)
        fail($sformatf("%0d beats whose model stamp is not their bits' intake cycle", stamp_mismatch));
      $display("%s", latency_histogram(1));
      $display("%s", latency_histogram(2));
      note = $sformatf("%s, latency on %0d/%0d beats", note, latency_beats[1], latency_beats[2]);
    end
    if (gap_test) begin
      if (reads_started != longint'(gap_reads_expected))
        fail($sformatf("%0d reads started, expected %0d", reads_started, gap_reads_expected));
      if ((end_sticky & 32'h380) != 0)
        fail($sformatf("sticky %08h has a late or overrun bit", end_sticky));
    end
    if (lock_test) check_lock();
    if (past_limit_test) check_past_limit();
  endtask
