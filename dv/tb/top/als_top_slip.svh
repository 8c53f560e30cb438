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
  localparam real SETTLE_BOUND = 0.1;

  // Reads holding an exact number of slips: the limit of 320, and one surplus step more than the 169
  // cycles of backlog admit at the issue parity of the read past the budget, whose steps take 394 cycles
  // from issue to the exit of pass 2.
  localparam longint LIMIT_SLIPS = 320;
  localparam longint BUDGET_SLIPS = 338;
  localparam longint BUDGET_LATE_FIRST = 337;
  localparam longint SLIP_HALF_SPACING = 1000;
  localparam real EXACT_PHASE = 0.5;

  // Truncated reads whose gate falls 1 to 5 track-1 bits after a slip in track 2's data field, a track-2
  // slip at +5e-4 (a tail slip2 step) or a track-1 slip at -5e-4 (bit N - 6 formed as a slip1 step). The
  // slips are found by a model of its own that runs each read ahead on the same samples, because the loop
  // decides the slip bit and its decisions up to the gate fall do not depend on where the gate falls.
  localparam int TAIL_READS = 6;
  localparam int TAIL_DATA_BITS = 10000;
  localparam int TAIL_GAP_CYCLES = 200;
  localparam int TAIL_MAX = 5;
  localparam longint TAIL_DATA_MARGIN = 64;
  localparam int TAU_ONE = 1 << 24;

  // per-llr latency
  localparam longint TRACK2_LATE_MAX = 10;
  localparam longint LATENCY_LIMIT = 600;

  bit tail_test = 0;
  int tail_kind = 1;
  int tail_after[$];
  int tail_previous = -1;
  int tail_seen[$];

  bit latency_test = 0;
  bit lock_test = 0;
  bit past_limit_test = 0;
  bit gap_test = 0;
  bit exact_test = 0;
  bit budget_test = 0;
  longint exact_slips = 0;
  int exact_kind = 0;
  int exact_read = -1;
  longint exact_count[3] = '{0, 0, 0};
  longint exact_stamps[$];
  longint exact_gap = 0;
  longint budget_late[1:2] = '{0, 0};
  longint budget_first_late[1:2] = '{-1, -1};
  longint budget_moved[1:2] = '{0, 0};
  longint budget_model_late = 0;
  longint budget_issue[$];
  longint budget_pass_hist[longint];
  longint budget_exit[longint];
  longint budget_exit_depth[longint];
  bit past_overrun = 0;
  int gap_reads_expected = 0;
  sector_t latency_sectors[1:2][$];
  int latency_position[1:2] = '{0, 0};
  longint latency_hist[1:2][longint];
  longint latency_beats[1:2] = '{0, 0};
  longint latency_llrs[1:2] = '{0, 0};
  longint latency_max[1:2] = '{-1, -1};
  longint stamp_mismatch = 0;

  // phase samples of the lock test, one per intake cycle of the read
  longint lock_c0 = -1;
  longint lock_start_index = 0;
  real phase_error[$];
  int model_tau[$];
  longint rtl_tau[$];
  longint rtl_register[$];
  longint lock_cycle = -1;
  longint lock_losses = 0;
  bit lock_seen = 0;
  bit lock_flag = 0;
  longint locked_cycles = 0;
  real lock_phase = 0.0;
  bit lock_set_start = 0;
  real lock_start_error = 0.0;

  // Every llr against its own sample, the intake cycle that the model stamps on its step. A track-1 stamp
  // must be the cycle of the llr's own written bit, and a track-2 stamp lie within two cycles of the cycle
  // of its bit's true instant. A beat is due at its earlier llr, so that llr leaves at exactly LATENCY on
  // track 1 and at most TRACK2_LATE_MAX later on track 2.
  function automatic void latency_take(int track, port_beat_t seen, model_beat_t expected);
    int bits = (seen.keep & 2) != 0 ? 2 : 1;
    longint earlier = seen.appear - expected.stamp[0];
    if (latency_sectors[track].size() == 0) begin
      fail($sformatf("track %0d: beat %0d outside the planned sectors", track, latency_beats[track]));
      return;
    end
    for (int lane = 0; lane < bits; lane++) begin
      longint index = longint'(latency_sectors[track][0].first_bit) + longint'(latency_position[track]) + longint'(lane);
      longint stamp = expected.stamp[lane];
      longint latency = seen.appear - stamp;
      if (track == 1) begin
        if (cycle_of_index(index + EQ_DELAY) != stamp) stamp_mismatch++;
      end else begin
        longint near = cycle_of_index(longint'($floor(als_chan_t2_instant(chan, index) + 0.5)) + EQ_DELAY);
        if (stamp < near - 2 || stamp > near + 2) stamp_mismatch++;
      end
      if (!latency_hist[track].exists(latency)) latency_hist[track][latency] = 0;
      latency_hist[track][latency]++;
      if (latency > latency_max[track]) latency_max[track] = latency;
      if (latency > LATENCY_LIMIT)
        fail($sformatf("track %0d: llr %0d of beat %0d latency %0d above %0d", track, lane, latency_beats[track],
                       latency, LATENCY_LIMIT));
      latency_llrs[track]++;
    end
    if (track == 1 && earlier != LATENCY)
      fail($sformatf("track 1: beat %0d earlier llr latency %0d, programmed %0d", latency_beats[1], earlier,
                     LATENCY));
    if (track == 2 && (earlier < LATENCY || earlier > LATENCY + TRACK2_LATE_MAX))
      fail($sformatf("track 2: beat %0d earlier llr latency %0d, programmed %0d", latency_beats[2], earlier,
                     LATENCY));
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

  // surplus track-2 bits of the channel between two track-1 bit indices, negative for track-1 slips
  function automatic longint channel_surplus(longint start, longint stop);
    return track2_index_at(real'(stop)) - track2_index_at(real'(start)) - (stop - start);
  endfunction

  // half a slip spacing before the channel's surplus reaches slips + 1, so that the loop's own slips,
  // which follow the channel's by about an eighth of a bit of phase, number exactly slips
  function automatic longint exact_stop(longint start, longint slips);
    longint low = start;
    longint high = start + (slips + 2) * 4 * SLIP_HALF_SPACING;
    while (high - low > 1) begin
      longint middle = (low + high) / 2;
      longint surplus = channel_surplus(start, middle);
      if (surplus < 0) surplus = -surplus;
      if (surplus >= slips + 1) high = middle;
      else low = middle;
    end
    return (high - SLIP_HALF_SPACING) & ~longint'(1);
  endfunction

  // One read of full sectors and a shorter last sector that the read gate cuts, then one full sector after
  // the minimum gap. Each track's last sector of the first read is written 64 bits past the read's end.
  task automatic plan_exact_reads(longint slips, bit positive);
    longint next[2] = '{0, 0};
    longint start = READ_LEAD;
    longint stop = exact_stop(READ_LEAD, slips);
    exact_gap = GAP_BASE_CYCLES + (positive ? (slips + 1) / 2 : 0);
    for (int read = 0; read < 2; read++) begin
      window_t window;
      for (int track = 1; track <= 2; track++) begin
        longint end_bit = track == 1 ? stop : track2_index_at(real'(stop));
        bit more = 1;
        for (int index = 0; more; index++) begin
          longint preamble = longint'(PREAMBLE_BITS);
          longint first;
          int data_bits = SECTOR_DATA_BITS;
          sector_t expected;
          if (read > 0 && index == 0)
            preamble = (track == 1 ? start : track2_index_at(real'(start))) + longint'(PREAMBLE_BITS) - next[track-1];
          first = next[track-1] + preamble + longint'(SYNC_BITS);
          expected = '{first_bit: int'(first), count: SECTOR_DATA_BITS, tolerance: 0, read: reads_planned};
          more = read == 0;
          if (read == 0 && first + longint'(SECTOR_DATA_BITS) + TAIL_BITS > end_bit) begin
            if (end_bit - first < 2 * TAIL_BITS) break;
            data_bits = int'(end_bit - first) + 64;
            if (data_bits > SECTOR_DATA_BITS) data_bits = SECTOR_DATA_BITS;
            // the bits of the last EQ_DELAY samples of a read have no equalized sample
            expected.count = track == 1 ? int'(stop - EQ_DELAY - first) : track2_bits_before(int'(first), stop - EQ_DELAY);
            expected.tolerance = track == 1 ? 2 : 3;
            if (expected.count >= SECTOR_DATA_BITS) expected = '{first_bit: int'(first), count: SECTOR_DATA_BITS,
                                                                 tolerance: 0, read: reads_planned};
            more = 0;
          end
          als_chan_write_sector(chan, track, int'(preamble), SYNC_MARK, data_bits, CHAN_RANDOM);
          if (track == 1) begin
            written1.sectors.push_back(expected);
            kd1.add_sector(chan, 1, expected.first_bit, data_bits, reads_planned);
          end else begin
            written2.sectors.push_back(expected);
            kd2.add_sector(chan, 2, expected.first_bit, data_bits, reads_planned);
          end
          pass1.firsts[track-1].push_back(expected.first_bit);
          next[track-1] = first + longint'(data_bits);
        end
      end
      if (read > 0) begin
        stop = next[0];
        if (longint'($ceil(als_chan_t2_instant(chan, next[1]))) > stop)
          stop = longint'($ceil(als_chan_t2_instant(chan, next[1])));
        stop = (stop + TAIL_BITS + 1) & ~longint'(1);
      end
      window = '{start: start, stop: stop, read: reads_planned};
      windows.push_back(window);
      read_plan.push_back(window);
      reads_planned++;
      start = stop + 2 * exact_gap;
    end
    for (int track = 1; track <= 2; track++)
      als_chan_write_sector(chan, track, PREAMBLE_BITS, SYNC_MARK, SECTOR_DATA_BITS, CHAN_RANDOM);
  endtask

  // loop phase of every track-1 bit of one read, from a model of its own with the loaded bank
  function automatic void dry_read(longint start, longint stop, ref int taus[$]);
    chandle dry = als_mdl_create();
    int unsigned entries[int];
    int tau = 0;
    if (!read_bank_file(bank_file, entries)) fail($sformatf("cannot open bank file %s", bank_file));
    foreach (entries[offset]) begin
      als_mdl_cycle(dry, 0, 0, 0, 0, 0, 0);
      als_mdl_apb_write(dry, BANK1_BASE + offset, entries[offset]);
    end
    als_mdl_apb_write(dry, REG_CTRL, CTRL_SWAP);
    repeat (8) als_mdl_cycle(dry, 0, 0, 0, 0, 0, 0);
    for (longint index = start; index < stop; index += 2)
      als_mdl_cycle(dry, 1, als_chan_sample(chan, 1, index), als_chan_sample(chan, 1, index + 1),
                    als_chan_sample(chan, 2, index), als_chan_sample(chan, 2, index + 1), 1);
    repeat (64) als_mdl_cycle(dry, 0, 0, 0, 0, 0, 0);
    while (als_mdl_tau_pop(dry, tau) != 0) taus.push_back(tau);
    als_mdl_free(dry);
  endfunction

  // One truncated read per sector. Each read takes the first data-field slip whose parity allows a
  // distance still missing, since a read ends on an even bit count.
  task automatic plan_tail_reads();
    int written_bits = TAIL_DATA_BITS + 2 * TAIL_GAP_CYCLES - int'(READ_LEAD);
    bit missing[int];
    for (int distance = 1; distance <= TAIL_MAX; distance++) missing[distance] = 1;
    write_sectors(TAIL_READS + 1, written_bits);
    for (int read = 0; read < TAIL_READS; read++) begin
      longint start = sector_start(read, written_bits) + READ_LEAD;
      longint limit = sector_start(read, written_bits) + HEADER_SPAN + longint'(TAIL_DATA_BITS);
      real data_from = als_chan_t2_instant(chan, sector_start(read, written_bits) + HEADER_SPAN) + real'(TAIL_DATA_MARGIN);
      int taus[$];
      longint slips[$];
      int chosen = 0;
      longint slip = -1;
      dry_read(start, limit, taus);
      for (int bit_index = 1; bit_index < taus.size(); bit_index++) begin
        // a track-1 slip of bit k shows in the phase of bit k + 1, after its wrap
        longint slip_bit = longint'(bit_index) - longint'(tail_kind == 2);
        if ((tail_kind == 1 ? taus[bit_index] < taus[bit_index-1] - TAU_ONE / 2 :
                              taus[bit_index] > taus[bit_index-1] + TAU_ONE / 2) &&
            real'(bit_index) + real'(start) >= data_from &&
            longint'(bit_index) + longint'(TAIL_MAX) <= limit - start)
          slips.push_back(slip_bit);
      end
      if (slips.size() == 0) begin
        fail($sformatf("read %0d: no track-%0d slip in the data field before bit %0d", read, 3 - tail_kind,
                       limit - start));
        continue;
      end
      foreach (slips[index])
        for (int distance = 1; distance <= TAIL_MAX && chosen == 0; distance++)
          if (missing.exists(distance) && longint'(distance) % 2 == slips[index] % 2) begin
            chosen = distance;
            slip = start + slips[index];
          end
      // every distance this read could take is planned already, so it takes the first slip again
      if (chosen == 0) begin
        chosen = slips[0] % 2 == 0 ? 2 : 1;
        slip = start + slips[0];
      end
      missing.delete(chosen);
      tail_after.push_back(chosen);
      add_read(read, 1, written_bits, slip + longint'(chosen), 1);
    end
    if (missing.num() != 0) fail($sformatf("%0d gate-fall distances after a slip not planned", missing.num()));
  endtask

  // the step before each closing step, which must be a tail slip2 step holding track 2's last bit, or the
  // slip1 step of bit N - 6 holding track 1's last bit
  function automatic void tail_step(int rec_lo);
    if (!tail_test) return;
    if (((rec_lo >> 8) & 1) != 0 && (rec_lo & 3) == 2) tail_seen.push_back(tail_previous);
    tail_previous = rec_lo;
  endfunction

  task automatic check_tail();
    string distances = "";
    int found = 0;
    foreach (tail_seen[read]) begin
      int rec = tail_seen[read];
      int flags = tail_kind == 1 ? rec >> 12 : rec >> 9;
      if ((rec & 3) == tail_kind && (flags & 1) != 0 && (flags & 4) != 0) found++;
      else fail($sformatf("read %0d: the step before the closing step is %08h, not a slip step of kind %0d with the last bit",
                          read, rec, tail_kind));
    end
    if (tail_seen.size() != TAIL_READS)
      fail($sformatf("%0d closing steps, %0d reads", tail_seen.size(), TAIL_READS));
    if (als_mdl_read_ends(model, tail_kind) != TAIL_READS)
      fail($sformatf("the model ends %0d reads with a %s, planned %0d", als_mdl_read_ends(model, tail_kind),
                     tail_kind == 1 ? "tail slip2 step" : "slip1 step formed for bit N - 6", TAIL_READS));
    foreach (tail_after[read]) distances = $sformatf("%s %0d", distances, tail_after[read]);
    note = $sformatf("%s, TAIL reads=%0d tail_slip_steps=%0d gate_after_slip=%s", note, TAIL_READS, found, distances);
  endtask

  // slip steps of the first read, with the stamps of its track-2 slips
  function automatic void exact_step(int rec_lo);
    int kind = rec_lo & 3;
    int stamp = (rec_lo >> 19) & 4095;
    if (!exact_test) return;
    if (((rec_lo >> 7) & 1) != 0) exact_read++;
    // the closing slip of a read carries the end-of-read flag and adds no delivered bit
    if (exact_read != 0 || (kind != 1 && kind != 2) || ((rec_lo >> 8) & 1) != 0) return;
    exact_count[kind]++;
    if (kind == 1) exact_stamps.push_back(cycle - ((cycle - longint'(stamp)) & 4095));
  endfunction

  // Late beats of the read past the budget. Track 1 is late exactly where it leaves after its due time.
  // The sink is always ready, so every beat must appear in the model's departure cycle, which the timing
  // check of the stream skips for a beat compared before that cycle.
  function automatic void budget_take(int track, port_beat_t seen, model_beat_t expected);
    bit late = track == 1 ? seen.appear > expected.due : seen.appear > expected.due && seen.appear > seen.previous + 1;
    if (track == 1 && expected.depart > expected.due) budget_model_late++;
    if (seen.appear != expected.depart) begin
      budget_moved[track]++;
      if (budget_moved[track] <= 5)
        $display("BUDGET track %0d beat appears %0d, model departure %0d, due %0d, tlast %0d, stamps %0d %0d, last track-1 data step of stamp %0d leaves pass 2 in %0d, %0d cycles after its issue",
                 track, seen.appear, expected.depart, expected.due, seen.last, expected.stamp[0], expected.stamp[1], expected.stamp[1],
                 budget_exit.exists(expected.stamp[1]) ? budget_exit[expected.stamp[1]] : -1,
                 budget_exit_depth.exists(expected.stamp[1]) ? budget_exit_depth[expected.stamp[1]] : -1);
    end
    if (!late) return;
    budget_late[track]++;
    if (budget_first_late[track] < 0) budget_first_late[track] = expected.stamp[1];
  endfunction

  task automatic check_exact();
    int other = 3 - exact_kind;
    int unsigned late_mask = 32'h180;
    int unsigned model_sticky = als_mdl_sticky(model);
    if (exact_count[exact_kind] != exact_slips || exact_count[other] != 0)
      fail($sformatf("first read holds %0d track-2 and %0d track-1 slips, planned %0d of kind %0d",
                     exact_count[1], exact_count[2], exact_slips, exact_kind));
    if (reads_started != 2) fail($sformatf("%0d reads started, expected 2", reads_started));
    note = $sformatf("%s, EXACT slips=%0d/%0d gap=%0d", note, exact_count[1], exact_count[2], exact_gap);
    if (!budget_test) return;
    if ((end_sticky & 32'h200) != 0) fail($sformatf("sticky %08h has the overrun bit", end_sticky));
    if ((end_sticky & late_mask) != (model_sticky & late_mask) || (end_sticky & 32'h80) == 0)
      fail($sformatf("late bits of sticky %08h, model %08h, track 1 must be late", end_sticky, model_sticky));
    if (budget_moved[1] != 0 || budget_moved[2] != 0)
      fail($sformatf("%0d/%0d beats away from the model's departure cycle", budget_moved[1], budget_moved[2]));
    if (budget_late[1] != budget_model_late)
      fail($sformatf("track 1: %0d beats left after their due time, model %0d", budget_late[1], budget_model_late));
    if (budget_late[1] == 0) fail("track 1: no beat left after its due time");
    else begin
      longint ahead = 0;
      foreach (exact_stamps[index]) if (exact_stamps[index] <= budget_first_late[1]) ahead++;
      if (ahead < BUDGET_LATE_FIRST || ahead > BUDGET_SLIPS)
        fail($sformatf("track 1: first late beat after %0d track-2 slips, expected %0d or %0d", ahead,
                       BUDGET_LATE_FIRST, BUDGET_SLIPS));
      note = $sformatf("%s, BUDGET first_late_after=%0d", note, ahead);
    end
    note = $sformatf("%s late_beats=%0d/%0d sticky=%08h", note, budget_late[1], budget_late[2], end_sticky);
    begin
      string text = "PASSDEPTH";
      foreach (budget_pass_hist[depth]) text = $sformatf("%s %0d:%0d", text, depth, budget_pass_hist[depth]);
      $display("%s", text);
    end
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
      "read_at_limit", "read_at_limit_neg", "read_over_budget": begin
        bit positive = test_name != "read_at_limit_neg";
        budget_test = test_name == "read_over_budget";
        exact_slips = budget_test ? BUDGET_SLIPS : LIMIT_SLIPS;
        exact_kind = positive ? 1 : 2;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", positive ? 5.0e-4 : -5.0e-4);
        als_chan_set(chan, "t2_phase", EXACT_PHASE);
        plan_exact_reads(exact_slips, positive);
        exact_test = 1;
        gap_test = !budget_test;
        gap_reads_expected = 2;
        note = $sformatf("one read of %0d track-%0d slips at %s5e-4 in full sectors and a shorter last one, then one sector after a gap of %0d cycles",
                         exact_slips, positive ? 2 : 1, positive ? "+" : "-", exact_gap);
      end
      "tail_slip_trunc", "tail_slip1_trunc": begin
        tail_kind = test_name == "tail_slip_trunc" ? 1 : 2;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", tail_kind == 1 ? 5.0e-4 : -5.0e-4);
        plan_tail_reads();
        tail_test = 1;
        gap_test = 1;
        gap_reads_expected = TAIL_READS;
        note = $sformatf("%0d reads at %s5e-4, each truncated 1 to %0d track-1 bits after a track-%0d slip in the data field",
                         TAIL_READS, tail_kind == 1 ? "+" : "-", TAIL_MAX, 3 - tail_kind);
      end
      "lock_pos", "lock_neg", "lock_phase_pos", "lock_phase_neg": begin
        bit positive = test_name == "lock_pos" || test_name == "lock_phase_pos";
        real offset = positive ? 5.0e-4 : -5.0e-4;
        als_chan_set(chan, "t2_offset", offset);
        lock_phase = real'(gen.next() % 100000) / 100000.0;
        lock_set_start = test_name == "lock_phase_pos" || test_name == "lock_phase_neg";
        if (lock_set_start) begin
          if (!$value$plusargs("start_error=%f", lock_start_error)) fail("no +start_error given");
          lock_phase = phase_for_start_error(lock_start_error, offset);
        end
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
    if (budget_test) begin
      stream1.keep_log = 1;
      stream2.keep_log = 1;
      stream1.depart_timing = 1;
      stream2.depart_timing = 1;
      stream1.late_bound = 0;
      stream2.late_bound = 0;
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

  // Phase of each cycle's first track-1 bit, from the position of its partner sample. After a track-2 slip
  // on lane 0 the partner is the cycle's second sample, while the phase register still holds the phase
  // from before the slip, about one bit higher.
  function automatic longint lane0_phase();
`ifdef ALS_GATES_ITR
    $fatal(1, "the sample positions of the loop are not visible in a netlist of als_itr");
    return 0;
`else
    logic [27:0] position = dut.u_itr.pick_s4[0] ? dut.u_itr.pos_s4[55:28] : dut.u_itr.pos_s4[27:0];
    return -longint'($signed(position));
`endif
  endfunction

  // lag of an rtl phase record behind the model's lane-0 phases, where most of its cycles equal them
  function automatic void phase_alignment(ref longint record[$], ref int model[$], output longint best_lag,
                                          output longint best_hits);
    best_lag  = -1;
    best_hits = -1;
    for (longint lag = 0; lag <= longint'(ALIGN_LAG_MAX); lag++) begin
      longint hits = 0;
      for (longint index = 0; index + lag < longint'(record.size()) && 2 * index < longint'(model.size()); index++)
        if (record[index+lag] == longint'(model[2*index])) hits++;
      if (hits > best_hits) begin
        best_hits = hits;
        best_lag  = lag;
      end
    end
  endfunction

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
    rtl_tau.push_back(lane0_phase());
    rtl_register.push_back(longint'($signed(dut.u_itr.u_nco.tau_q)));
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

  // The loop starts a read at tau = 1/2, so a start error e needs the last track-2 bit centre at or before
  // the read's first index to lie 1/2 - e bit (modulo one) before it. The centre is placed 1e-9 bit
  // earlier still, because rounding could otherwise put it after the index and turn an error of 1/2 into
  // one of about -1/2.
  function automatic real phase_for_start_error(real error, real offset);
    real period = 1.0 - offset;
    real first = real'((READ_LEAD + 1) & ~longint'(1));
    real behind = 0.5 - error;
    real centre;
    behind -= $floor(behind);
    centre = first - behind - 1.0e-9;
    return centre - period * $floor(centre / period);
  endfunction

  // The model's phase of every track-1 bit is bit-exact, so the rtl's lane-0 phase is taken at the lag at
  // which it equals the model's, and it must equal it in every cycle from there.
  task automatic check_lock();
    longint best_lag = -1;
    longint best_hits = -1;
    longint register_lag = -1;
    longint register_hits = -1;
    longint cycles = longint'(rtl_tau.size());
    longint lock_bits = 0;
    longint flag_bits = 0;
    real sum = 0.0;
    real square = 0.0;
    longint count = 0;
    real worst = 0.0;
    real rms = 0.0;
    phase_alignment(rtl_tau, model_tau, best_lag, best_hits);
    phase_alignment(rtl_register, model_tau, register_lag, register_hits);
    if (best_hits != cycles - best_lag) begin
      fail($sformatf("loop phase equals the model's lane-0 phase on %0d of %0d cycles at best (lag %0d)",
                     best_hits, cycles - best_lag, best_lag));
      return;
    end
    for (longint index = 0; index + best_lag < cycles; index++) begin
      real tau = real'(rtl_tau[index+best_lag]) / real'(longint'(1) << TAU_FRAC);
      phase_error.push_back(wrap_half(tau - als_chan_true_tau(chan, lock_start_index + 2 * index)));
    end
    if (lock_set_start) begin
      real set_error = wrap_half(0.5 - als_chan_true_tau(chan, lock_start_index));
      real miss = wrap_half(set_error - lock_start_error);
      if (lock_start_index != ((READ_LEAD + 1) & ~longint'(1)) || miss > 1.0e-6 || miss < -1.0e-6)
        fail($sformatf("read starts at index %0d with a start error of %.6f bit, %.6f set", lock_start_index,
                       set_error, lock_start_error));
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
    if (lock_losses != 0) fail($sformatf("T2_LOCK fell %0d times after its first rise", lock_losses));
    note = $sformatf(
        "%s, LOCK start_error=%.4f lock_bits=%0d rms=%.4f mean=%.4f peak=%.4f samples=%0d lag=%0d model_equal=%0d/%0d register_equal=%0d/%0d t2_lock_bits=%0d t2_lock_drops=%0d t2_locked=%0d/%0d",
        note,
        phase_error[0],
        lock_bits,
        rms,
        sum / real'(count),
        worst,
        count,
        best_lag,
        best_hits,
        cycles - best_lag,
        register_hits,
        longint'(rtl_register.size()) - register_lag,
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
    if (budget_test) begin
      // cycles from the issue of a step to its exit from pass 2, on the rtl
      for (int lane = 0; lane < 2; lane++)
      if (dut.det2_vld[lane] === 1'b1 && budget_issue.size() != 0) begin
        longint depth = cycle - budget_issue.pop_front();
        longint stamp = longint'(dut.det2_rec[31*lane+19+:12]);
        longint stamp_cycle = cycle - ((cycle - stamp) & 4095);
        if (!budget_pass_hist.exists(depth)) budget_pass_hist[depth] = 0;
        budget_pass_hist[depth]++;
        if (dut.det2_rec[31*lane+9] === 1'b1) begin
          budget_exit[stamp_cycle] = cycle;
          budget_exit_depth[stamp_cycle] = depth;
        end
      end
      for (int lane = 0; lane < 2; lane++) if (dut.frm_step_vld[lane] === 1'b1) budget_issue.push_back(cycle);
      while (stream1.seen_log.size() != 0) budget_take(1, stream1.seen_log.pop_front(), stream1.model_log.pop_front());
      while (stream2.seen_log.size() != 0) budget_take(2, stream2.seen_log.pop_front(), stream2.model_log.pop_front());
    end
    if (lock_test) lock_sample();
  endtask

  task automatic slip_conclude();
    slip_cycle();
    if (latency_test) begin
      if (latency_beats[1] == 0 || latency_beats[2] == 0) fail("no beat latency was measured");
      if (stamp_mismatch != 0)
        fail($sformatf("%0d llrs whose model stamp is not their bit's intake cycle", stamp_mismatch));
      $display("%s", latency_histogram(1));
      $display("%s", latency_histogram(2));
      for (int track = 1; track <= 2; track++)
        $display("LATENCY track%0d llrs=%0d max=%0d limit=%0d", track, latency_llrs[track], latency_max[track],
                 LATENCY_LIMIT);
      note = $sformatf("%s, latency on %0d/%0d llrs, max %0d/%0d", note, latency_llrs[1], latency_llrs[2],
                       latency_max[1], latency_max[2]);
    end
    if (gap_test) begin
      if (reads_started != longint'(gap_reads_expected))
        fail($sformatf("%0d reads started, expected %0d", reads_started, gap_reads_expected));
      if ((end_sticky & 32'h380) != 0)
        fail($sformatf("sticky %08h has a late or overrun bit", end_sticky));
    end
    if (lock_test) check_lock();
    if (tail_test) check_tail();
    if (past_limit_test) check_past_limit();
    if (exact_test) check_exact();
  endtask
