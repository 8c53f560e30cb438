  // track-2 reacquisition and lock detector
  localparam int LOOP_STEP_SECTOR = 2;
  localparam real LOOP_STEP = -0.5;
  localparam longint LOOP_STEP_PREAMBLE_BIT = 16;
  localparam longint LOOP_LOSS_PREAMBLE_BIT = 300;
  localparam longint LOOP_LOSS_BOUND_BITS = 256;
  localparam longint LOOP_LATER_SECTORS = 2;
  localparam real LOOP_SETTLE = 0.1;
  localparam longint LOOP_DEADLINE_BITS = 400;

  // ACQ_LEN at the largest value of ACQ_LEN + LOCK_ON + PRE_DET / 2 <= 256 with the default LOCK_ON and
  // PRE_DET, and a half-bit step this many bits before the end of the first data field
  localparam int LOOP_ACQ_LEN_MAX = 256 - 40 - 64 / 2;
  localparam int unsigned LOOP_GAINS_DEFAULT = 32'h0000_294D;
  localparam int unsigned LOOP_GAINS_MAX = 32'h0000_FFFF;
  localparam int unsigned GEAR_KI2_MAX = 32'h03FF_001F;
  localparam int LOOP_ACQ_LEN_DEFAULT = 75;
  localparam longint LOOP_END_STEP_BITS = 400;
  localparam int LOOP_PRE_DET = 64;

  // A burst of reader noise near full scale over the bits in which track 2's phase passes the wrap and
  // the loop's hysteresis, about 1/8 bit or 250 bits at +5x10^-4. Decisions inside it may be wrong. A
  // bit lost or repeated there would shift every later bit of the sector, so the decisions must be right
  // again past the spared stretch.
  localparam longint BURST_AFTER_BIT = 8000;
  localparam longint BURST_LEAD = 32;
  localparam longint BURST_SAMPLES = 320;
  localparam real BURST_SIGMA = 40.0;
  localparam real BURST_SIGMA_LOW = 10.0;
  localparam int SPARE_BEFORE = 128;
  localparam int SPARE_AFTER1 = 128;
  localparam int SPARE_AFTER2 = 2048;

  bit loop_test = 0;
  bit loop_reacq = 0;
  bit loop_loss = 0;
  bit loop_later = 0;
  bit loop_end_step = 0;
  bit loop_after_miss = 0;
  int unsigned loop_word = 0;
  bit loop_word_set = 0;
  int unsigned loop_gear = 0;
  bit loop_gear_set = 0;
  int loop_acq_len = LOOP_ACQ_LEN_DEFAULT;
  int loop_sectors = 0;
  longint loop_step_index = -1;
  real loop_step_instant = 0.0;
  longint burst_from = -1;
  longint burst_to = -1;
  longint burst_driven = 0;
  real burst_sigma = BURST_SIGMA;
  rng burst_gen;

  // acquisition intervals of the rtl loop, from the itr checker's inputs
  longint acq_starts[$];
  longint acq_lengths[$];
  bit acq_previous = 0;

  // per read cycle, from the first cycle of the read
  longint loop_c0 = -1;
  longint loop_start_index = 0;
  longint loop_rtl_tau[$];
  longint loop_rtl_register[$];
  bit loop_lock[$];
  int loop_model_tau[$];

  function automatic real loop_wrap(real value);
    while (value >= 0.5) value -= 1.0;
    while (value < -0.5) value += 1.0;
    return value;
  endfunction

  task automatic configure_loop(output bit known);
    bit positive;
    real phase;
    string what;
    known = 1;
    positive = test_name != "reacq_neg" && test_name != "lock_loss_neg" && test_name != "lock_later_neg";
    case (test_name)
      "reacq_pos", "reacq_neg": begin
        als_chan_set(chan, "noiseless", 1.0);
        loop_reacq = 1;
        loop_sectors = 3;
        loop_step_index = sector_start(LOOP_STEP_SECTOR, SECTOR_DATA_BITS) + LOOP_STEP_PREAMBLE_BIT;
      end
      // the preamble of sector 2 follows a missed track-2 mark, so only the move from preamble to sync
      // can start its interval
      "acq_after_miss": begin
        als_chan_set(chan, "noiseless", 1.0);
        loop_reacq = 1;
        loop_after_miss = 1;
        loop_sectors = 3;
        miss2_sector = 1;
        loop_step_index = sector_start(LOOP_STEP_SECTOR, SECTOR_DATA_BITS) + LOOP_STEP_PREAMBLE_BIT;
      end
      "acq_len_lock": begin
        als_chan_set(chan, "noiseless", 1.0);
        loop_end_step = 1;
        loop_sectors = 2;
        loop_acq_len = LOOP_ACQ_LEN_MAX;
        loop_word = (32'(LOOP_ACQ_LEN_MAX) << 16) | LOOP_GAINS_DEFAULT;
        loop_word_set = 1;
        loop_step_index = HEADER_SPAN + longint'(SECTOR_DATA_BITS) - LOOP_END_STEP_BITS;
        written2.spared.push_back('{sector: 0, from: SECTOR_DATA_BITS - int'(LOOP_END_STEP_BITS) - 8, to: SECTOR_DATA_BITS});
        pass1.spared[1].push_back('{sector: 0, from: SECTOR_DATA_BITS - int'(LOOP_END_STEP_BITS) - 8, to: SECTOR_DATA_BITS});
      end
      // every gain field written all ones, which the register clamps to the largest value of its range
      "acq_max_gain_top": begin
        als_chan_set(chan, "noiseless", 1.0);
        loop_sectors = 2;
        loop_word = (32'(LOOP_ACQ_LEN_DEFAULT) << 16) | LOOP_GAINS_MAX;
        loop_word_set = 1;
        loop_gear = GEAR_KI2_MAX;
        loop_gear_set = 1;
        loop_step_index = sector_start(1, SECTOR_DATA_BITS) + LOOP_STEP_PREAMBLE_BIT;
      end
      "wrap_noise_burst": begin
        als_chan_set(chan, "noiseless", 1.0);
        loop_sectors = 2;
      end
      // the same with a burst that the loop must still hold on, well below full scale
      "wrap_noise_burst_low": begin
        als_chan_set(chan, "noiseless", 1.0);
        loop_sectors = 2;
        burst_sigma = BURST_SIGMA_LOW;
      end
      "lock_loss_pos", "lock_loss_neg": begin
        noisy_channel = 1;
        loop_loss = 1;
        loop_sectors = 2;
        loop_step_index = sector_start(1, SECTOR_DATA_BITS) + LOOP_LOSS_PREAMBLE_BIT;
        sticky_expected = sticky_bit(STICKY_LOCKLOSS);
      end
      "lock_later_pos", "lock_later_neg": begin
        noisy_channel = 1;
        loop_later = 1;
        loop_sectors = 1 + int'(LOOP_LATER_SECTORS);
      end
      default: known = 0;
    endcase
    if (!known) return;
    loop_test = 1;
    als_chan_set(chan, "t2_offset", positive ? 5.0e-4 : -5.0e-4);
    phase = real'(gen.next() % 100000) / 100000.0;
    als_chan_set(chan, "t2_phase", phase);
    if (loop_step_index >= 0) begin
      als_chan_set(chan, "t2_step", LOOP_STEP);
      als_chan_set(chan, "t2_step_bit", real'(loop_step_index));
      loop_step_instant = als_chan_t2_instant(chan, loop_step_index);
    end
    plan_full_sectors(loop_sectors);
    if (test_name == "wrap_noise_burst" || test_name == "wrap_noise_burst_low") plan_burst();
    what = loop_reacq ? "zero noise, half-bit step at bit 16 of the third preamble" :
        loop_loss ? "default noise, half-bit step at bit 300 of the second preamble" : "default noise";
    if (loop_after_miss) what = {what, ", track 2 misses the second mark"};
    if (loop_end_step)
      what = $sformatf("zero noise, ACQ_LEN %0d, half-bit step %0d bits before the end of the first data field",
                       loop_acq_len, LOOP_END_STEP_BITS);
    if (test_name == "acq_max_gain_top") what = "zero noise, every loop gain field written all ones, half-bit step at bit 16 of the second preamble";
    if (burst_from >= 0)
      what = $sformatf("zero noise, reader noise of sigma %.0f on samples %0d to %0d around the track-2 wrap", burst_sigma,
                       burst_from, burst_to - 1);
    note = $sformatf("%0d full sectors in one read at %s5e-4, %s, phase %.5f", loop_sectors, positive ? "+" : "-", what,
                     phase);
  endtask

  // The burst starts shortly before the first wrap of the true phase after data bit BURST_AFTER_BIT of
  // track 1, and the bits of both tracks under it and behind it are spared in the first sector.
  task automatic plan_burst();
    longint first = longint'(HEADER_BITS);
    longint wrap = first + BURST_AFTER_BIT;
    longint first2;
    while (als_chan_true_tau(chan, wrap + 1) > als_chan_true_tau(chan, wrap) - 0.5) wrap++;
    burst_from = (wrap - BURST_LEAD) & ~longint'(1);
    burst_to = burst_from + BURST_SAMPLES;
    burst_gen = new(longint'(seed) * 7 + 6);
    written1.spared.push_back('{sector: 0, from: int'(burst_from - first) - SPARE_BEFORE,
                                to: int'(burst_to - first) + SPARE_AFTER1});
    pass1.spared[0].push_back(written1.spared[0]);
    first2 = first;
    written2.spared.push_back('{sector: 0, from: int'(track2_index_at(real'(burst_from)) - first2) - SPARE_BEFORE,
                                to: int'(track2_index_at(real'(burst_to)) - first2) + SPARE_AFTER2});
    pass1.spared[1].push_back(written2.spared[0]);
  endtask

  // reader samples of the burst, clipped to the adc range
  function automatic int burst_sample(int sample);
    real uniform1 = (real'(burst_gen.next()) + 0.5) / 4294967296.0;
    real uniform2 = (real'(burst_gen.next()) + 0.5) / 4294967296.0;
    int noisy = sample + int'(burst_sigma * $sqrt(-2.0 * $ln(uniform1)) * $cos(6.283185307179586 * uniform2));
    return noisy > 63 ? 63 : noisy < -64 ? -64 : noisy;
  endfunction

  task automatic loop_drive_adjust();
    longint index = 2 * (ticks - chan_origin);
    if (burst_from < 0 || !chan_started || cycle < 0 || index < burst_from || index >= burst_to) return;
    for (int lane = 0; lane < 2; lane++) begin
      r1_now[lane] = burst_sample(r1_now[lane]);
      r2_now[lane] = burst_sample(r2_now[lane]);
    end
    burst_driven += 2;
  endtask

  // the stored gains read back against the model's
  task automatic setup_loop();
    int unsigned value = 0;
    if (loop_word_set) apb_post(1, REG_LOOP, loop_word);
    if (loop_gear_set) apb_post(1, REG_GEAR, loop_gear);
    if (loop_word_set) apb_read(REG_LOOP, value);
    if (loop_gear_set) apb_read(REG_GEAR, value);
  endtask

  task automatic run_loop();
  endtask

  // loop phase register and T2_LOCK, once per cycle of the read
  task automatic loop_cycle();
    int tau = 0;
    if (!loop_test) return;
    while (als_mdl_tau_pop(model, tau) != 0) loop_model_tau.push_back(tau);
    if (!gate_now) return;
    if (loop_c0 < 0) begin
      loop_c0 = cycle;
      loop_start_index = 2 * (ticks - chan_origin);
    end
`ifdef ALS_GATES_ITR
    $fatal(1, "the loop phase register and acquisition mode are not visible in a netlist of als_itr");
`else
    loop_rtl_tau.push_back(lane0_phase());
    loop_rtl_register.push_back(longint'($signed(dut.u_itr.u_nco.tau_q)));
    loop_lock.push_back(dut.itr_lock === 1'b1);
    if (dut.u_itr.u_als_itr_sva.acq_mode === 1'b1 && !acq_previous) begin
      acq_starts.push_back(cycle);
      acq_lengths.push_back(0);
    end
    if (dut.u_itr.u_als_itr_sva.acq_mode === 1'b1) acq_lengths[acq_lengths.size()-1]++;
    acq_previous = dut.u_itr.u_als_itr_sva.acq_mode === 1'b1;
`endif
  endtask

  // intake cycle of track-2 bit j of the channel
  function automatic longint loop_cycle_of_t2(longint j);
    return cycle_of_index(longint'($ceil(als_chan_t2_instant(chan, j))));
  endfunction

  function automatic int loop_starts_between(longint from, longint to);
    int count = 0;
    foreach (acq_starts[index]) if (acq_starts[index] >= from && acq_starts[index] < to) count++;
    return count;
  endfunction

  function automatic bit loop_lock_at(longint at);
    longint index = at - loop_c0;
    return index >= 0 && index < longint'(loop_lock.size()) && loop_lock[index];
  endfunction

  // The interval after the miss starts in sector 2's preamble once PRE_DET preamble bits are decided,
  // and none starts from the missed sector's data.
  task automatic check_after_miss();
    longint data1 = loop_cycle_of_t2(sector_start(1, SECTOR_DATA_BITS) + HEADER_SPAN);
    longint detect2 = loop_cycle_of_t2(sector_start(2, SECTOR_DATA_BITS) + longint'(LOOP_PRE_DET));
    longint mark2 = loop_cycle_of_t2(sector_start(2, SECTOR_DATA_BITS) + longint'(PREAMBLE_BITS));
    int missed = loop_starts_between(data1, detect2);
    int found = loop_starts_between(detect2, mark2);
    if (missed != 0) fail($sformatf("%0d acquisition intervals start from the missed sector's data", missed));
    if (found != 1)
      fail($sformatf("%0d acquisition intervals start in sector 2's preamble between cycles %0d and %0d", found, detect2,
                     mark2));
    if ((end_sticky & sticky_bit(STICKY_MISS2)) == 0) fail("sticky MISS2 clear after the corrupted mark");
    foreach (acq_starts[index])
      if (acq_starts[index] >= detect2 && acq_starts[index] < mark2)
        note = $sformatf("%s, interval after the miss from cycle %0d, %0d preamble bits after bit %0d", note,
                         acq_starts[index], 2 * (acq_starts[index] - detect2), LOOP_PRE_DET);
  endtask

  // Lock is lost before the first sector's end and the loop is pulled in on the next preamble by an
  // interval of the largest ACQ_LEN, so the mark must find T2_LOCK set.
  task automatic check_end_step();
    longint step_cycle = loop_cycle_of_t2(loop_step_index);
    longint end_cycle = loop_cycle_of_t2(HEADER_SPAN + longint'(SECTOR_DATA_BITS));
    longint mark_cycle = loop_cycle_of_t2(sector_start(1, SECTOR_DATA_BITS) + HEADER_SPAN);
    bit lost = 0;
    for (longint at = step_cycle; at < end_cycle; at++) if (!loop_lock_at(at)) lost = 1;
    if (!loop_lock_at(step_cycle)) fail("T2_LOCK clear at the phase step");
    if (!lost) fail("T2_LOCK never fell between the phase step and the end of the first data field");
    if (!loop_lock_at(mark_cycle)) fail($sformatf("T2_LOCK clear at the second mark, cycle %0d", mark_cycle));
    if ((end_sticky & sticky_bit(STICKY_LOCKLOSS)) != 0) fail("sticky LOCKLOSS set with the loop in lock");
    foreach (acq_lengths[index])
      if (acq_lengths[index] != longint'(loop_acq_len) && acq_starts[index] + longint'(loop_acq_len) < loop_c0 + longint'(loop_lock.size()))
        fail($sformatf("acquisition interval from cycle %0d lasts %0d cycles, ACQ_LEN %0d", acq_starts[index],
                       acq_lengths[index], loop_acq_len));
    note = $sformatf("%s, %0d intervals of %0d cycles", note, acq_starts.size(), loop_acq_len);
  endtask

  // track-1 instant of the first bit of track-2 sector s, at most the read's end
  function automatic real loop_sector_instant(int s);
    real stop = real'(loop_start_index + 2 * longint'(loop_rtl_tau.size()));
    real instant = als_chan_t2_instant(chan, sector_start(s, SECTOR_DATA_BITS));
    return instant < stop ? instant : stop;
  endfunction

  task automatic check_loop();
    longint cycles = longint'(loop_rtl_tau.size());
    longint best_lag = -1;
    longint best_hits = -1;
    longint register_lag = -1;
    longint register_hits = -1;
    real phase_error[$];
    string figures = "";
    longint worst_later = 0;
    longint first_lock = -1;
    longint drops = 0;
    longint fall_bits = -1;
    real first_fall = -1.0;
    string fall_place = "none";
    if (!loop_test) return;

    // the lane-0 phase is taken at the lag at which it equals the model's, and must equal it from there
    phase_alignment(loop_rtl_tau, loop_model_tau, best_lag, best_hits);
    phase_alignment(loop_rtl_register, loop_model_tau, register_lag, register_hits);
    if (best_hits != cycles - best_lag) begin
      fail($sformatf("loop phase equals the model's lane-0 phase on %0d of %0d cycles at best (lag %0d)",
                     best_hits, cycles - best_lag, best_lag));
      return;
    end
    for (longint index = 0; index + best_lag < cycles; index++) begin
      real tau = real'(loop_rtl_tau[index+best_lag]) / real'(longint'(1) << 24);
      phase_error.push_back(loop_wrap(tau - als_chan_true_tau(chan, loop_start_index + 2 * index)));
    end

    // lock time of each sector from its preamble's start, the first from the read's start
    for (int s = 0; s < loop_sectors; s++) begin
      real from = s == 0 ? real'(loop_start_index) : loop_sector_instant(s);
      real to = loop_sector_instant(s + 1);
      longint bits = 0;
      foreach (phase_error[index]) begin
        real k = real'(loop_start_index + 2 * longint'(index));
        if (k >= from && k < to && (phase_error[index] > LOOP_SETTLE || phase_error[index] < -LOOP_SETTLE))
          bits = longint'($ceil(k - from)) + 2;
      end
      figures = $sformatf("%s s%0d=%0d", figures, s, bits);
      if (s > 0 && bits > worst_later) worst_later = bits;
      if (s > 0 && !loop_loss && bits > LOOP_DEADLINE_BITS)
        fail($sformatf("sector %0d: phase error within %.2f bit only from preamble bit %0d, limit %0d", s,
                       LOOP_SETTLE, bits, LOOP_DEADLINE_BITS));
    end

    // T2_LOCK after its first rise, and its fall after a step
    foreach (loop_lock[index]) begin
      real k = real'(loop_start_index + 2 * longint'(index));
      if (loop_lock[index] && first_lock < 0) first_lock = longint'(index);
      if (index > 0 && first_lock >= 0 && loop_lock[index-1] && !loop_lock[index]) begin
        if (loop_loss && k >= loop_step_instant && fall_bits < 0) fall_bits = longint'($ceil(k - loop_step_instant));
        else begin
          if (drops == 0) first_fall = k;
          drops++;
        end
      end
    end

    // sector and preamble bit of the first fall
    if (first_fall >= 0.0)
      for (int s = 0; s < loop_sectors; s++) begin
        real from = s == 0 ? real'(loop_start_index) : loop_sector_instant(s);
        if (first_fall >= from && first_fall < loop_sector_instant(s + 1))
          fall_place = $sformatf("s%0d+%0d", s, longint'($ceil(first_fall - from)));
      end
    if (first_lock < 0) fail("T2_LOCK never set");
    if (loop_later && drops != 0)
      fail($sformatf("T2_LOCK fell %0d times after its first rise, first at %s", drops, fall_place));
    if (loop_loss) begin
      longint step_cycle = longint'((loop_step_instant - real'(loop_start_index)) / 2.0);
      if (step_cycle <= 0 || step_cycle >= longint'(loop_lock.size()) || !loop_lock[step_cycle])
        fail("T2_LOCK clear at the phase step");
      if (fall_bits < 0 || fall_bits > LOOP_LOSS_BOUND_BITS)
        fail($sformatf("T2_LOCK fell %0d bits after the phase step, bound %0d", fall_bits, LOOP_LOSS_BOUND_BITS));
    end
    note = $sformatf(
        "%s, LOCK sector_lock_bits%s later_bits=%0d t2_lock_bits=%0d t2_lock_drops=%0d first_fall=%s loss_fall_bits=%0d lag=%0d model_equal=%0d/%0d register_equal=%0d/%0d surplus=%0d",
        note,
        figures,
        worst_later,
        first_lock < 0 ? -1 : 2 * first_lock,
        drops,
        fall_place,
        fall_bits,
        best_lag,
        best_hits,
        cycles - best_lag,
        register_hits,
        longint'(loop_rtl_register.size()) - register_lag,
        channel_surplus(loop_start_index, loop_start_index + 2 * cycles)
    );
    if (loop_after_miss) check_after_miss();
    if (loop_end_step) check_end_step();
    if (burst_from >= 0) begin
      if (burst_driven != BURST_SAMPLES) fail($sformatf("%0d burst samples driven, %0d planned", burst_driven, BURST_SAMPLES));
      if (end_holds == 0) fail("HOLDCNT 0 after the burst");
      note = $sformatf("%s, spared bits decided wrong %0d/%0d, pass 1 %0d/%0d, HOLDCNT %0d", note,
                       written1.spared_errors, written2.spared_errors, pass1.spared_errors[0],
                       pass1.spared_errors[1], end_holds);
    end
  endtask
