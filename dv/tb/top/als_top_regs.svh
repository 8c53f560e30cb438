  // sticky bits, counters and the capture window through the software header
  import "DPI-C" function int als_regs_sticky_count();
  import "DPI-C" function int unsigned als_regs_sticky_mask(input int index);
  import "DPI-C" function string als_regs_sticky_name(input int index);
  import "DPI-C" function int als_regs_capture_lo(input int step);
  import "DPI-C" function int als_regs_capture_hi(input int step);
  import "DPI-C" function int unsigned als_regs_ctrl_cap_arm();
  import "DPI-C" function void als_mdl_capture_enable(
    input chandle handle,
    input int on
  );

  localparam int STICKY_SAT1 = 0;
  localparam int STICKY_SAT2 = 1;
  localparam int STICKY_GAP = 2;
  localparam int STICKY_MISS1 = 3;
  localparam int STICKY_MISS2 = 4;
  localparam int STICKY_TRUNC1 = 5;
  localparam int STICKY_TRUNC2 = 6;
  localparam int STICKY_LATE1 = 7;
  localparam int STICKY_LATE2 = 8;
  localparam int STICKY_OVERRUN = 9;
  localparam int STICKY_UNDER1 = 12;
  localparam int STICKY_UNDER2 = 13;
  localparam int STICKY_LOCKLOSS = 14;
  localparam int unsigned STATUS_T2_LOCK = 32'h1;
  localparam int COUNTER_MAX = 65535;
  localparam int FLOOD_CYCLES = 33000;
  localparam longint GAP_CYCLES = 3;
  localparam longint LATE_LATENCY = 100;
  localparam int LOCK_POLL_CYCLES = 500;
  localparam int COEFFICIENT_RAIL = 511;

  // test options
  int unsigned sticky_expected = 0;
  int unsigned sticky_absent = 0;
  bit flood_on = 0;
  longint flood_counted = 0;
  longint gap_from = -1;
  longint gap_to = -1;
  longint gaps_driven = 0;
  bit kd_stall_both = 0;
  bit reset_checks = 0;
  bit reset_mid = 0;
  longint reset_negedge_checks = 0;
  bit swap_weights = 0;
  bit drain_probe = 0;
  longint drain_refused = 0;
  longint drain_unsure = 0;
  bit front_end_test = 0;
  longint lock_polls = 0;
  longint lock_misses = 0;
  bit counter_test = 0;
  bit capture_test = 0;
  bit miss_test = 0;
  bit late_poll = 0;
  longint late_seen[2] = '{-1, -1};
  localparam int LATE_POLL_CYCLES = 32;
  localparam int MISS_PREAMBLE_BITS = 150000;
  localparam longint MISS_READ_BITS = 146000;
  // PRE_DET 1, SYNC_WIN 1, SYNC_TOL 0: a long preamble then misses a mark about every second bit
  localparam int unsigned MISS_FRAME = 32'h0001_0001;
  longint capture_busy_reads = 0;
  localparam int CAPTURE_STEPS = 4096;
  localparam int REARM_BITS = 6392;
  // LMS from a bank moved off the fit. At MU 10 no move of the 10-bit taps lets e x reach the dead band of
  // 512 on 1010 data at zero noise without a missed mark, because the samples stay within 3 codes, so the
  // test moves four track-2 taps and runs at MU 6.
  localparam int MOVED_FIRST_TAP = 7;
  localparam int MOVED_TAPS = 4;
  localparam int MOVED_STEP = 20;
  localparam int MOVED_MU = 6;
  int lms_mu = -1;
  bit lms_moved = 0;
  int unsigned fitted_taps[int];
  longint capture_first = longint'(HEADER_BITS);
  longint capture_busy_index = HEADER_SPAN;
  longint capture_arm_index = -1;

  function automatic int unsigned sticky_bit(int index);
    return als_regs_sticky_mask(index);
  endfunction

  task automatic regs_configure(output bit known);
    known = 1;
    case (test_name)
      "sticky_events": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        als_chan_set(chan, "gain", SAT_GAIN);
        miss1_sector = 1;
        miss2_sector = 2;
        plan_short_reads(3, 3000, 200);
        ctrl_mode = CTRL_LMS_EN | CTRL_LMS_KD;
        lock_threshold = 0;
        kd_stall_both = 1;
        sticky_expected = sticky_bit(STICKY_SAT1) | sticky_bit(STICKY_SAT2) | sticky_bit(STICKY_GAP) |
            sticky_bit(STICKY_MISS1) | sticky_bit(STICKY_MISS2) | sticky_bit(STICKY_TRUNC1) |
            sticky_bit(STICKY_TRUNC2) | sticky_bit(STICKY_UNDER1) | sticky_bit(STICKY_UNDER2) |
            sticky_bit(STICKY_LOCKLOSS);
        sticky_absent = sticky_bit(STICKY_LATE1) | sticky_bit(STICKY_LATE2) | sticky_bit(STICKY_OVERRUN);
        note = "three reads truncated after 3000 data bits, clipping gain, a sample gap, misses on both tracks, known-data stalls, lock threshold 0";
      end
      "sticky_late": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(1, 2000, 200);
        LATENCY = LATE_LATENCY;
        latency_set = 1;
        stream1.timing_check = 0;
        stream2.timing_check = 0;
        sticky_expected = sticky_bit(STICKY_LATE1) | sticky_bit(STICKY_LATE2);
        sticky_absent = sticky_bit(STICKY_OVERRUN);
        note = $sformatf("one read truncated after 2000 data bits with LATENCY %0d, below the pipeline depth",
                         LATE_LATENCY);
      end
      "counter_saturate": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(1, 2000, 200);
        counter_test = 1;
        note = $sformatf("one read truncated after 2000 data bits, then a read of %0d cycles of clipped samples",
                         FLOOD_CYCLES);
      end
      "reset_sector": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        write_sectors(3, SECTOR_DATA_BITS);
        add_read(0, 1, SECTOR_DATA_BITS, HEADER_SPAN + 4000, 1);
        add_read(1, 1, SECTOR_DATA_BITS, sector_start(2, SECTOR_DATA_BITS) + 128, 0);
        reset_read = 0;
        reset_checks = 1;
        note = "reset in the data field of a truncated read and again before the next read, an apb write held through each, then a full sector";
      end
      "swap_weights": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", -5.0e-4);
        plan_full_sectors(SWAP_SECTORS);
        banks1 = new(1);
        banks2 = new(2);
        swap_test = 1;
        swap_weights = 1;
        drain_probe = 1;
        note = "three full sectors at -5e-4, banks differing in fir taps, target and perceptron weights, writes to the draining bank";
      end
      "lms_kd_fast": begin
        als_chan_set(chan, "t2_offset", 5.0e-4);
        known1 = new(chan, 1);
        known2 = new(chan, 2);
        plan_full_sectors(2);
        ctrl_mode = CTRL_LMS_EN | CTRL_LMS_KD;
        noisy_channel = 1;
        sticky_absent = sticky_bit(STICKY_UNDER1) | sticky_bit(STICKY_UNDER2);
        note = "known-data lms over two full sectors at +5e-4, default noise";
      end
      "all_transition_lms": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        data_pattern = CHAN_ALL_TRANSITION;
        known1 = new(chan, 1);
        known2 = new(chan, 2);
        plan_full_sectors(2);
        ctrl_mode = CTRL_LMS_EN | CTRL_LMS_KD;
        lms_mu = MOVED_MU;
        lms_moved = 1;
        front_end_test = 1;
        // the detector's decisions on this pattern are the all_transition test's subject, so the written
        // bits are counted here and not required
        noisy_channel = 1;
        sticky_absent = sticky_bit(STICKY_LOCKLOSS) | sticky_bit(STICKY_UNDER1) | sticky_bit(STICKY_UNDER2) |
            sticky_bit(STICKY_MISS1) | sticky_bit(STICKY_MISS2);
        note = $sformatf("two full sectors of 1010 data at +2e-4 with known-data lms at MU %0d, taps %0d to %0d of F12 and F22 moved by %0d",
                         MOVED_MU, MOVED_FIRST_TAP, MOVED_FIRST_TAP + MOVED_TAPS - 1, MOVED_STEP);
      end
      "capture_slip": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 5.0e-4);
        plan_short_reads(1, 6000, 200);
        capture_test = 1;
        als_mdl_capture_enable(model, 1);
        note = "capture armed before a read truncated after 6000 data bits at +5e-4, read back in full";
      end
      "miss_saturate": begin
        window_t window;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        for (int track = 1; track <= 2; track++)
          als_chan_write_sector(chan, track, MISS_PREAMBLE_BITS, SYNC_MARK, 1000, CHAN_RANDOM);
        window.start = READ_LEAD;
        window.stop = MISS_READ_BITS;
        window.read = reads_planned;
        windows.push_back(window);
        reads_planned++;
        traffic_test = 0;
        miss_test = 1;
        note = $sformatf("one read of %0d preamble bits with PRE_DET and SYNC_WIN at 1", MISS_READ_BITS);
      end
      "overflow_late": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(4, 3000, 200);
        overflow_test = 1;
        check_written = 0;
        late_poll = 1;
        sticky_expected = STICKY_OVFL1 | STICKY_OVFL2;
        sticky_absent = sticky_bit(STICKY_LATE1) | sticky_bit(STICKY_LATE2) | sticky_bit(STICKY_OVERRUN);
        note = "the overflow test's stall, with STICKY polled for late bits";
      end
      "capture_rearm": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 5.0e-4);
        write_sectors(4, REARM_BITS);
        for (int read = 0; read < 3; read++)
          add_read(read, 1, REARM_BITS, sector_start(read, REARM_BITS) + HEADER_SPAN + (read == 2 ? 6000 : 3000), 1);
        capture_test = 1;
        als_mdl_capture_enable(model, 1);
        capture_arm_index = HEADER_SPAN + 1500;
        capture_busy_index = sector_start(1, REARM_BITS) + HEADER_SPAN;
        capture_first = sector_start(2, REARM_BITS) + longint'(HEADER_BITS);
        note = "capture armed in the data field of the first of three reads, the second too short to fill it";
      end
      default: known = 0;
    endcase
  endtask

  // port values of the cycle now starting
  task automatic regs_drive_adjust(inout bit gate);
    // samples with the gate low are ignored, so the clipped samples form a read of their own
    if (flood_on) begin
      adc_valid_now = 1;
      r1_now = '{63, 63};
      r2_now = '{-64, -64};
      gate = 1;
      flood_counted++;
    end
    if (cycle >= gap_from && cycle < gap_to && gate) begin
      adc_valid_now = 0;
      gaps_driven++;
    end
  endtask

  // events planned against the channel, which starts just before this
  task automatic regs_during_run();
    if (miss_test) begin
      apb_post(1, REG_FRAME, MISS_FRAME);
      apb_drain();
    end
    if (capture_test) begin
      probe(0, CAPTURE_BASE, 0, 1);
      if (capture_arm_index >= 0) while (cycle < cycle_of_index(capture_arm_index)) @(negedge clk);
      apb_post(1, REG_CTRL, als_regs_ctrl_cap_arm());
      apb_drain();
      probe(0, REG_CTRL, 0, 0, 0);
      probe(0, als_regs_capture_hi(CAPTURE_STEPS - 1), 0, 1);
      fork
        capture_busy();
      join_none
    end
    if (test_name == "sticky_events") begin
      longint stall;
      gap_from = cycle_of_index(windows[0].start) + 40;
      gap_to = gap_from + GAP_CYCLES;
      stall = cycle_of_index(HEADER_SPAN + 1000);
      kd1.stall_from = stall;
      kd1.stall_to = stall + KD_STALL_CYCLES;
      kd2.stall_from = stall + 100;
      kd2.stall_to = stall + 100 + KD_STALL_CYCLES;
    end
    if (reset_checks) fork
      hold_first_write();
    join_none
    if (front_end_test) fork
      poll_lock();
    join_none
    if (late_poll) fork
      poll_late();
    join_none
  endtask

  // reads refused and a second arming ignored while the capture fills
  task automatic capture_busy();
    int unsigned status = 0;
    longint at = cycle_of_index(capture_busy_index) + 800;
    while (cycle < at) @(negedge clk);
    apb_read(REG_STATUS, status);
    if ((status & 32'h300) != 32'h100) fail($sformatf("STATUS %08h while the capture fills", status));
    probe(0, CAPTURE_BASE, 0, 1);
    probe(0, als_regs_capture_lo(5), 0, 1);
    apb_post(1, REG_CTRL, als_regs_ctrl_cap_arm());
    apb_drain();
    probe(0, als_regs_capture_hi(0), 0, 1);
    apb_read(als_regs_cappos(), status);
    capture_busy_reads += 3;
  endtask

  // Every record read back against the model. The stamps advance by at most one per step and the known
  // bits of track-1 steps follow the written data from data bit 0, which holds without the model.
  task automatic check_capture();
    int unsigned status = 0;
    int unsigned low = 0;
    int unsigned high = 0;
    int model_error = 0;
    int slips = 0;
    int track1 = 0;
    int known_wrong = 0;
    int stamp_jumps = 0;
    int masked = 0;
    int previous_stamp = -1;
    int lows[4096];
    apb_read(REG_STATUS, status);
    if ((status & 32'h300) != 32'h200) fail($sformatf("STATUS %08h after the capture, expected CAP_DONE alone", status));
    probe(0, REG_CTRL, 0, 0, 0);
    for (int step = 0; step < CAPTURE_STEPS; step++) begin
      int kind;
      int stamp;
      if (als_mdl_apb_mask(model, als_regs_capture_lo(step)) != 32'hFFFF_FFFF ||
          als_mdl_apb_mask(model, als_regs_capture_hi(step)) != 32'hFFFF_FFFF)
        masked++;
      apb_read(als_regs_capture_lo(step), low);
      apb_read(als_regs_capture_hi(step), high);
      if (apb_results[apb_completed-1].error || apb_results[apb_completed-2].error) begin
        fail($sformatf("capture step %0d read with PSLVERR", step));
        // a refused window is refused throughout, so the rest is not read
        if (step >= 8) break;
      end
      if ((high & 32'hFFFF_FF80) != 0) fail($sformatf("capture step %0d high word %08h", step, high));
      lows[step] = int'(low);
      kind = int'((low >> 24) & 3);
      stamp = int'(((high & 32'h7F) << 5) | (low >> 27));
      if (kind == 1 || kind == 2) slips++;
      if (previous_stamp >= 0 && ((stamp - previous_stamp) & 4095) > 1) stamp_jumps++;
      previous_stamp = stamp;
      if (kind == 0 || kind == 2) begin
        if (((low >> 17) & 1) == 0 || ((low >> 16) & 1) != als_chan_bit(chan, 1, int'(capture_first) + track1))
          known_wrong++;
        track1++;
      end
    end
    if (masked != 0) fail($sformatf("the model leaves %0d capture steps unpredicted", masked));
    if (slips == 0) fail("no slip step among the captured steps");
    if (stamp_jumps != 0) fail($sformatf("%0d captured steps whose stamp jumps by more than one", stamp_jumps));
    if (known_wrong != 0) fail($sformatf("%0d captured track-1 steps without the written known bit", known_wrong));
    note = $sformatf("%s, %0d steps read back, %0d slip steps, %0d reads refused while filling", note, CAPTURE_STEPS,
                     slips, capture_busy_reads);
    csr_capture_pass1(lows);
  endtask

  // Within the read-length limit no bit leaves pass 2 late, whatever the sink does, so the late bits
  // must stay clear. The first cycle each is seen set is kept for the report.
  task automatic poll_late();
    int unsigned value = 0;
    while (windows.size() != 0 || cycle < last_read_end_cycle + 1000) begin
      apb_read(REG_STICKY, value, 0);
      for (int track = 0; track < 2; track++)
        if (late_seen[track] < 0 && (value & sticky_bit(STICKY_LATE1 + track)) != 0) late_seen[track] = cycle;
      repeat (LATE_POLL_CYCLES) @(negedge clk);
    end
  endtask

  // T2_LOCK polled through the data fields of the read
  task automatic poll_lock();
    int unsigned status = 0;
    longint from = cycle_of_index(sector_start(0, SECTOR_DATA_BITS) + HEADER_SPAN) + 200;
    longint to = cycle_of_index(sector_start(2, SECTOR_DATA_BITS)) - 200;
    while (cycle < from) @(negedge clk);
    while (cycle < to) begin
      apb_read(REG_STATUS, status);
      lock_polls++;
      if ((status & STATUS_T2_LOCK) == 0) begin
        lock_misses++;
        fail($sformatf("T2_LOCK clear in cycle %0d of the data fields, status %08h", cycle, status));
      end
      repeat (LOCK_POLL_CYCLES) @(negedge clk);
    end
  endtask

  // Resets in reset_sector with an APB write held through each. The block takes a held access phase as
  // an access once the release is synchronized, so PREADY comes in intake cycle 1 after its one wait
  // state in cycle 0.
  localparam longint HELD_DONE_CYCLE = 1;
  localparam longint HELD_RESETS = 2;
  localparam int unsigned HELD_LATENCY = 580;
  int held_id = -1;
  int unsigned held_value = 0;
  longint held_done = -1;
  int held_waits[$];
  longint held_cycles[$];

  function automatic longint regs_resets();
    return reset_checks ? HELD_RESETS : 1;
  endfunction

  function automatic string held_phase(int waits);
    return waits == 0 ? "after the setup cycle" : waits == 1 ? "after the first access cycle" : "outside the access phase";
  endfunction

  // outputs low within the cycle the reset falls in, and the access phase that the reset meets
  always @(negedge rst_n) begin
    if (reset_checks && cycle >= 0) begin
      reset_mid = 1;
      held_waits.push_back(held_id >= 0 && apb_completed <= held_id && apb_state == APB_ACCESS ? apb_waits : -1);
      #1 check_reset_outputs();
      reset_negedge_checks++;
    end
  end

  always @(negedge clk) begin
    if (reset_mid && (!rst_n || cycle < 0)) begin
      check_reset_outputs();
      reset_negedge_checks++;
    end
    if (held_id >= 0 && held_done < 0 && apb_completed > held_id) held_done = write_done_cycle;
  end

  task automatic post_held_write();
    held_id = apb_issued;
    held_done = -1;
    held_value = HELD_LATENCY + held_waits.size();
    apb_post(1, REG_LATENCY, held_value);
  endtask

  // The write is set up two cycles before the planned reset, which the main sequence asserts in cycle
  // reset_at or the next, so the reset meets the first or the second access cycle.
  task automatic hold_first_write();
    while (reset_at < 0 || cycle < reset_at - 2) @(negedge clk);
    post_held_write();
  endtask

  task automatic check_held_write();
    int unsigned value = 0;
    int index = held_waits.size() - 1;
    while (held_done < 0) @(negedge clk);
    held_cycles.push_back(held_done);
    if (held_waits[index] < 0) fail("the reset met no access phase of the held write");
    if (held_done != HELD_DONE_CYCLE)
      fail($sformatf("write held through a reset %s completed in cycle %0d, expected %0d",
                     held_phase(held_waits[index]), held_done, HELD_DONE_CYCLE));
    if (apb_results[held_id].error)
      fail($sformatf("write held through a reset %s completed with PSLVERR", held_phase(held_waits[index])));
    apb_read(REG_LATENCY, value);
    if (value != held_value)
      fail($sformatf("LATENCY reads %0d after a write of %0d held through a reset %s", value, held_value,
                     held_phase(held_waits[index])));
  endtask

  task automatic regs_after_reset();
    int unsigned value = 0;
    longint id_done = cycle - 1;
    if (!reset_checks) return;

    // the read of ID is set up in the cycle after the held write completes
    check_held_write();
    if (id_done != held_done + 3)
      fail($sformatf("read of ID after the held write completed in cycle %0d, expected %0d", id_done,
                     held_done + 3));

    // a second reset in the access cycle that the first did not meet
    post_held_write();
    if (held_waits[0] == 1) begin
      while (apb_state != APB_SETUP) @(negedge clk);
    end else begin
      while (apb_state != APB_ACCESS || apb_waits != 0) @(negedge clk);
    end
    @(posedge clk);
    #2 rst_n = 0;
    repeat (gen.range(2, 6)) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    check_held_write();

    // the reset value back for the next read
    apb_post(1, REG_LATENCY, 32'(LATENCY));
    apb_drain();
    apb_read(REG_STICKY, value);
    if (value != 0) fail($sformatf("STICKY reads %08h after the reset", value));
  endtask

  // start value of a bank word: F12 and F22 taps moved by alternating steps, which the 2T preamble does not
  // see, so that both marks are still found
  function automatic int unsigned regs_bank_start(int offset, int unsigned value);
    int index = offset / 4;
    int tap = index % 12;
    int coefficient = 0;
    if (!lms_moved || offset >= 4 * FIR_COEFFICIENTS || index < 24) return value;
    if (tap < MOVED_FIRST_TAP || tap >= MOVED_FIRST_TAP + MOVED_TAPS) return value;
    fitted_taps[offset] = value;
    coefficient = int'(sign_extend10(value));
    coefficient += (tap - MOVED_FIRST_TAP) % 2 == 0 ? MOVED_STEP : -MOVED_STEP;
    return 32'(coefficient) & 32'h3FF;
  endfunction

  // On 1010 data the samples of both readers alternate in sign at the track-2 sample times, so the
  // errors see each filter only through its response at half the bit rate, sum of (-1)^i c[i]. A move of
  // the taps that keeps that response is invisible to LMS, and the moved taps are not expected back at
  // their fitted values. Each filter's half-rate response, which the moves lower by 80, must end nearer
  // the fit's than it started.
  task automatic check_moved_taps();
    int unsigned value = 0;
    if (fitted_taps.num() != 2 * MOVED_TAPS) fail($sformatf("%0d taps moved", fitted_taps.num()));
    for (int filter = 2; filter < 4; filter++) begin
      int fitted = 0;
      int start = 0;
      int final_value = 0;
      string deltas = "";
      for (int tap = 0; tap < 12; tap++) begin
        int offset = 4 * (12 * filter + tap);
        int loaded = int'(sign_extend10(loaded_bank[offset]));
        int sign = tap % 2 == 0 ? 1 : -1;
        apb_read(als_regs_bank_coef(1, filter, tap), value);
        fitted += sign * (fitted_taps.exists(offset) ? int'(sign_extend10(fitted_taps[offset])) : loaded);
        start += sign * loaded;
        final_value += sign * int'(value);
        deltas = $sformatf("%s %0d", deltas, int'(value) - loaded);
      end
      if ((final_value - fitted) * (final_value - fitted) >= (start - fitted) * (start - fitted))
        fail($sformatf("filter %0d: half-rate response ends at %0d from %0d, fit %0d, tap deltas%s", filter,
                       final_value, start, fitted, deltas));
      note = $sformatf("%s, filter %0d half-rate response %0d to %0d (fit %0d), tap deltas%s", note, filter, start,
                       final_value, fitted, deltas);
    end
  endtask

  // bank words of bank 0 for the swap test: every fir tap but the held main taps and the first 64
  // perceptron weights one lsb away from bank 1
  function automatic int unsigned regs_bank0_value(int offset, int unsigned value);
    if (!swap_weights) return value;
    if (offset < 4 * FIR_COEFFICIENTS) begin
      int tap = (offset / 4) % 12;
      if (tap != 5 && tap != 6) return (value & 32'h3FF) == 32'h1FF ? value - 1 : (value + 1) & 32'h3FF;
    end
    if (offset >= 'h400 && offset < 'h400 + 4 * 64)
      return (value & 32'hFF) == 32'h7F ? value - 1 : (value + 1) & 32'hFF;
    return value;
  endfunction

  // A write to the draining bank, between two status reads that both show it draining, must be refused
  // and leave the word unchanged. The model cannot time the end of a drain, so the outcome is judged here.
  task automatic regs_draining_probe(int bank);
    int unsigned earlier = 0;
    int unsigned later = 0;
    int unsigned value = 0;
    int unsigned rdata = 0;
    bit error = 0;
    int id = 0;
    int base = bank != 0 ? BANK1_BASE : BANK0_BASE;
    if (!drain_probe) return;
    apb_read(base + 4 * 2, value, 0);
    apb_read(REG_STATUS, earlier, 0);
    id = apb_issued;
    apb_post(1, base + 4 * 2, value ^ 32'h3, 0);
    while (apb_completed <= id) @(negedge clk);
    error = apb_results[id].error;
    apb_read(REG_STATUS, later, 0);
    apb_read(base + 4 * 2, rdata, 0);
    if (bank_state(earlier, bank) == BANK_DRAINING && bank_state(later, bank) == BANK_DRAINING) begin
      drain_refused++;
      if (!error) fail($sformatf("write to draining bank %0d completed without PSLVERR", bank));
      if (rdata != value)
        fail($sformatf("draining bank %0d word reads %08h after a refused write, %08h before", bank, rdata, value));
    end else begin
      drain_unsure++;
      // the write may have landed after the drain ended, so the word is put back for the model
      if (!error) begin
        apb_post(1, base + 4 * 2, value, 0);
        apb_drain();
      end
    end
  endtask

  // every sticky bit in the expected set is set, each clears alone by its own W1C
  task automatic check_sticky_w1c();
    int unsigned value = 0;
    int unsigned remaining = 0;
    int cleared = 0;
    if ((end_sticky & sticky_expected) != sticky_expected)
      for (int index = 0; index < als_regs_sticky_count(); index++)
        if ((sticky_expected & sticky_bit(index)) != 0 && (end_sticky & sticky_bit(index)) == 0)
          fail($sformatf("sticky %s clear after its event, STICKY %08h", als_regs_sticky_name(index), end_sticky));
    for (int index = 0; index < als_regs_sticky_count(); index++)
      if ((sticky_absent & sticky_bit(index)) != 0 && (end_sticky & sticky_bit(index)) != 0)
        fail($sformatf("sticky %s set without its event, STICKY %08h", als_regs_sticky_name(index), end_sticky));
    if (sticky_expected == 0) return;

    // a write of zero and a write to bits that are clear change nothing
    remaining = end_sticky;
    probe(1, REG_STICKY, 0, 0);
    probe(0, REG_STICKY, 0, 0, remaining);
    probe(1, REG_STICKY, ~remaining & 32'h7FFF, 0);
    probe(0, REG_STICKY, 0, 0, remaining);

    for (int index = 0; index < als_regs_sticky_count(); index++) begin
      if ((remaining & sticky_bit(index)) == 0) continue;
      probe(1, REG_STICKY, sticky_bit(index), 0);
      remaining &= ~sticky_bit(index);
      apb_read(REG_STICKY, value);
      if (value != remaining)
        fail($sformatf("STICKY reads %08h after W1C of %s, expected %08h", value, als_regs_sticky_name(index),
                       remaining));
      cleared++;
    end
    note = $sformatf("%s, STICKY %08h, %0d bits cleared one by one", note, end_sticky, cleared);
  endtask

  // miss and saturation counters against the model, each cleared alone by any write
  task automatic check_counter_clears();
    int unsigned counts[4];
    int model_error = 0;
    for (int index = 0; index < 4; index++) begin
      counts[index] = als_mdl_apb_read(model, REG_SATCNT1 + 4 * index, model_error);
      if ((als_mdl_apb_mask(model, REG_SATCNT1 + 4 * index) & 32'hFFFF) != 32'hFFFF)
        fail($sformatf("the model leaves counter %04h open", REG_SATCNT1 + 4 * index));
    end
    if (counts[0] == 0 || counts[1] == 0 || counts[2] != 1 || counts[3] != 1)
      fail($sformatf("model counts %0d and %0d saturated samples, %0d and %0d misses", counts[0], counts[1],
                     counts[2], counts[3]));
    for (int index = 0; index < 4; index++) begin
      probe(0, REG_SATCNT1 + 4 * index, 0, 0, counts[index]);
      probe(1, REG_SATCNT1 + 4 * index, gen.next(), 0);
      counts[index] = 0;
      for (int other = 0; other < 4; other++) probe(0, REG_SATCNT1 + 4 * other, 0, 0, counts[other]);
    end
  endtask

  // SATCNT1 and SATCNT2 stop at 65535 under clipped samples and count again from zero after a clear
  task automatic check_counter_saturation();
    int unsigned value = 0;
    int model_error = 0;
    flood_on = 1;
    repeat (FLOOD_CYCLES) @(negedge clk);
    flood_on = 0;
    repeat (32) @(negedge clk);
    for (int index = 0; index < 2; index++) begin
      if (als_mdl_apb_read(model, REG_SATCNT1 + 4 * index, model_error) != COUNTER_MAX ||
          (als_mdl_apb_mask(model, REG_SATCNT1 + 4 * index) & 32'hFFFF) != 32'hFFFF)
        fail("the model's saturation counter is not at its limit after the clipped samples");
      probe(0, REG_SATCNT1 + 4 * index, 0, 0, COUNTER_MAX);
    end

    // held at the limit by more clipped samples, and a W1C of SAT1 while its event recurs leaves it set
    flood_on = 1;
    repeat (50) @(negedge clk);
    probe(1, REG_STICKY, sticky_bit(STICKY_SAT1), 0);
    apb_read(REG_STICKY, value);
    if ((value & sticky_bit(STICKY_SAT1)) == 0) fail("SAT1 cleared by a W1C in a cycle its event recurs");
    repeat (50) @(negedge clk);
    flood_on = 0;
    repeat (32) @(negedge clk);
    probe(0, REG_SATCNT1, 0, 0, COUNTER_MAX);
    probe(0, REG_SATCNT2, 0, 0, COUNTER_MAX);

    // cleared, then counting again
    probe(1, REG_SATCNT1, 0, 0);
    probe(0, REG_SATCNT1, 0, 0, 0);
    probe(0, REG_SATCNT2, 0, 0, COUNTER_MAX);
    flood_on = 1;
    repeat (10) @(negedge clk);
    flood_on = 0;
    repeat (32) @(negedge clk);
    probe(0, REG_SATCNT1, 0, 0, 20);
    probe(0, REG_SATCNT2, 0, 0, COUNTER_MAX);
    probe(1, REG_SATCNT2, 0, 0);
    probe(0, REG_SATCNT2, 0, 0, 0);
    apb_read(REG_STICKY, value);
    if ((value & (sticky_bit(STICKY_SAT1) | sticky_bit(STICKY_SAT2))) != (sticky_bit(STICKY_SAT1) | sticky_bit(STICKY_SAT2)))
      fail($sformatf("STICKY %08h after clipped samples", value));
    if ((value & sticky_bit(STICKY_GAP)) != 0) fail("sticky GAP set without a missing sample");
    repeat (int'(DRAIN_CYCLES)) @(negedge clk);
    note = $sformatf("%s, %0d clipped cycles driven", note, flood_counted);
  endtask

  // DROPCNT and ENDCNT left by the stall, each cleared alone by any write
  task automatic check_drop_clears();
    int unsigned counts[4] = '{end_drop1, end_drop2, end_ends1, end_ends2};
    for (int index = 0; index < 4; index++) begin
      if (counts[index] == 0) fail($sformatf("counter %04h is zero after the stall", REG_DROPCNT1 + 4 * index));
      probe(1, REG_DROPCNT1 + 4 * index, gen.next(), 0);
      counts[index] = 0;
      for (int other = 0; other < 4; other++) begin
        int unsigned value = 0;
        apb_read(REG_DROPCNT1 + 4 * other, value, 0);
        if (value != counts[other])
          fail($sformatf("counter %04h reads %0d after a write to %04h, expected %0d", REG_DROPCNT1 + 4 * other,
                         value, REG_DROPCNT1 + 4 * index, counts[other]));
      end
    end
  endtask

  // MISSCNT1 and MISSCNT2 stop at 65535 and clear on a write
  task automatic check_miss_saturation();
    int model_error = 0;
    for (int index = 0; index < 2; index++)
      if (als_mdl_apb_read(model, REG_MISSCNT1 + 4 * index, model_error) != COUNTER_MAX ||
          (als_mdl_apb_mask(model, REG_MISSCNT1 + 4 * index) & 32'hFFFF) != 32'hFFFF)
        fail("the model's miss counter is not at its limit after the read");
    probe(0, REG_MISSCNT1, 0, 0, COUNTER_MAX);
    probe(0, REG_MISSCNT2, 0, 0, COUNTER_MAX);
    probe(1, REG_MISSCNT2, 0, 0);
    probe(0, REG_MISSCNT1, 0, 0, COUNTER_MAX);
    probe(0, REG_MISSCNT2, 0, 0, 0);
    probe(1, REG_MISSCNT1, 0, 0);
    probe(0, REG_MISSCNT1, 0, 0, 0);
    sticky_expected = sticky_bit(STICKY_MISS1) | sticky_bit(STICKY_MISS2);
    check_sticky_w1c();
  endtask

  // fir coefficients of the active bank within the rails after lms
  task automatic check_coefficients_bounded();
    int unsigned value = 0;
    int railed = 0;
    for (int index = 0; index < FIR_COEFFICIENTS; index++) begin
      int signed coefficient;
      apb_read(als_regs_bank_coef(1, index / 12, index % 12), value);
      coefficient = int'(value);
      if (coefficient >= COEFFICIENT_RAIL || coefficient <= -COEFFICIENT_RAIL) railed++;
    end
    if (railed != 0) fail($sformatf("%0d fir coefficients at the rail after lms", railed));
  endtask

  task automatic regs_final_checks();
    if (test_name == "sticky_events") begin
      if (gaps_driven != GAP_CYCLES) fail($sformatf("%0d gap cycles driven inside the read", gaps_driven));
      check_sticky_w1c();
      check_counter_clears();
    end
    if (test_name == "sticky_late") check_sticky_w1c();
    if (counter_test) check_counter_saturation();
    if (capture_test) check_capture();
    if (miss_test) check_miss_saturation();
    if (late_poll)
      note = $sformatf("%s, sinks stalled from %0d to %0d, LATE1 first seen at %0d, LATE2 at %0d", note,
                       sink1.stall_from, sink1.stall_to, late_seen[0], late_seen[1]);
    if (test_name == "overflow" || late_poll) begin
      sticky_expected = STICKY_OVFL1 | STICKY_OVFL2;
      check_sticky_w1c();
      check_drop_clears();
    end
    if (test_name == "lms_kd_fast") begin
      check_known_sectors(known1, 2);
      check_known_sectors(known2, 2);
      for (int sector = 0; sector < 2; sector++) begin
        check_known_full(known1, sector);
        check_known_full(known2, sector);
      end
      check_sticky_w1c();
    end
    if (lms_moved) check_moved_taps();
    if (front_end_test) begin
      if (lock_polls == 0) fail("T2_LOCK never polled");
      check_known_sectors(known1, 2);
      check_known_sectors(known2, 2);
      check_coefficients_bounded();
      check_sticky_w1c();
      note = $sformatf("%s, T2_LOCK set in %0d of %0d polls, %0d/%0d bits decided wrong", note,
                       lock_polls - lock_misses, lock_polls, written1.bit_errors, written2.bit_errors);
    end
    if (reset_checks) begin
      if (reset_negedge_checks == 0) fail("no output check inside the reset");
      if (longint'(held_waits.size()) != HELD_RESETS || longint'(held_cycles.size()) != HELD_RESETS ||
          held_waits[0] + held_waits[1] != 1)
        fail($sformatf("%0d resets met %0d held writes, not one after the setup cycle and one after the first access cycle",
                       held_waits.size(), held_cycles.size()));
      note = $sformatf("%s, %0d mid-cycle output checks in the resets", note, reset_negedge_checks);
      foreach (held_cycles[index])
        note = $sformatf("%s, write held through a reset %s done in cycle %0d", note, held_phase(held_waits[index]),
                         held_cycles[index]);
    end
    if (drain_probe) begin
      if (drain_refused == 0)
        fail($sformatf("no write met a bank seen draining before and after it (%0d unsure)", drain_unsure));
      note = $sformatf("%s, %0d writes refused by a draining bank, %0d unsure", note, drain_refused, drain_unsure);
    end
  endtask
