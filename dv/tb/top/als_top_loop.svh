  // track-2 reacquisition and lock detector
  localparam int LOOP_STEP_SECTOR = 2;
  localparam real LOOP_STEP = -0.5;
  localparam longint LOOP_STEP_PREAMBLE_BIT = 16;
  localparam longint LOOP_LOSS_PREAMBLE_BIT = 300;
  localparam longint LOOP_LOSS_BOUND_BITS = 256;
  localparam longint LOOP_LATER_SECTORS = 2;
  localparam real LOOP_SETTLE = 0.1;
  localparam longint LOOP_DEADLINE_BITS = 400;
  localparam int LOOP_ALIGN_LAG_MAX = 48;
  localparam real LOOP_ALIGN_SHARE = 0.95;

  bit loop_test = 0;
  bit loop_reacq = 0;
  bit loop_loss = 0;
  bit loop_later = 0;
  int loop_sectors = 0;
  longint loop_step_index = -1;
  real loop_step_instant = 0.0;

  // per read cycle, from the first cycle of the read
  longint loop_c0 = -1;
  longint loop_start_index = 0;
  longint loop_rtl_tau[$];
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
    known = 1;
    positive = test_name == "reacq_pos" || test_name == "lock_loss_pos" || test_name == "lock_later_pos";
    case (test_name)
      "reacq_pos", "reacq_neg": begin
        als_chan_set(chan, "noiseless", 1.0);
        loop_reacq = 1;
        loop_sectors = 3;
        loop_step_index = sector_start(LOOP_STEP_SECTOR, SECTOR_DATA_BITS) + LOOP_STEP_PREAMBLE_BIT;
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
    note = $sformatf("%0d full sectors in one read at %s5e-4, %s, phase %.5f", loop_sectors, positive ? "+" : "-",
                     loop_reacq ? "zero noise, half-bit step at bit 16 of the third preamble" :
                     loop_loss ? "default noise, half-bit step at bit 300 of the second preamble" :
                     "default noise", phase);
  endtask

  task automatic setup_loop();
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
    loop_rtl_tau.push_back(longint'($signed(dut.u_itr.u_nco.tau_q)));
    loop_lock.push_back(dut.itr_lock === 1'b1);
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
    real phase_error[$];
    string figures = "";
    longint worst_later = 0;
    longint first_lock = -1;
    longint drops = 0;
    longint fall_bits = -1;
    real first_fall = -1.0;
    string fall_place = "none";
    if (!loop_test) return;

    // the register is taken at the lag at which it equals the model's lane-0 phase
    for (longint lag = 0; lag <= longint'(LOOP_ALIGN_LAG_MAX); lag++) begin
      longint hits = 0;
      for (longint index = 0; index + lag < cycles && 2 * index < longint'(loop_model_tau.size()); index++)
        if (loop_rtl_tau[index+lag] == longint'(loop_model_tau[2*index])) hits++;
      if (hits > best_hits) begin
        best_hits = hits;
        best_lag  = lag;
      end
    end
    if (real'(best_hits) < LOOP_ALIGN_SHARE * real'(cycles - best_lag)) begin
      fail($sformatf("loop phase register equals the model's phase on %0d of %0d cycles at best",
                     best_hits, cycles - best_lag));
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
        "%s, LOCK sector_lock_bits%s later_bits=%0d t2_lock_bits=%0d t2_lock_drops=%0d first_fall=%s loss_fall_bits=%0d lag=%0d model_equal=%0d/%0d",
        note,
        figures,
        worst_later,
        first_lock < 0 ? -1 : 2 * first_lock,
        drops,
        fall_place,
        fall_bits,
        best_lag,
        best_hits,
        cycles - best_lag
    );
  endtask
