  // HOLDCNT cleared around the cycle in which a burst hold is counted
  localparam int HOLD_OFFSET_FIRST = -3;
  localparam int HOLD_OFFSET_LAST = 9;
  localparam int HOLD_BURSTS = HOLD_OFFSET_LAST - HOLD_OFFSET_FIRST + 1;
  localparam int HOLD_SECTOR_BURSTS = 7;
  localparam longint HOLD_FIRST_BIT = 2000;
  localparam longint HOLD_SPACING_BITS = 5000;
  localparam longint HOLD_SEARCH_CYCLES = 400;
  localparam longint HOLD_LATE_READ = 16;
  localparam longint HOLD_AHEAD_TAIL = 64;

  bit hold_test = 0;
  bit hold_ahead = 0;
  chandle hold_model;
  longint hold_from[$];
  int hold_noise1[$];
  int hold_noise2[$];
  longint hold_counted[$];
  longint hold_read_first[$];
  int unsigned hold_read_mask[$];
  string hold_figures = "";

  task automatic hold_configure(output bit known);
    real phase;
    known = test_name == "holdcnt_clear";
    if (!known) return;
    hold_test = 1;
    als_chan_set(chan, "noiseless", 1.0);
    als_chan_set(chan, "t2_offset", 5.0e-4);
    phase = real'(gen.next() % 100000) / 100000.0;
    als_chan_set(chan, "t2_phase", phase);
    plan_full_sectors(2);
    hold_plan_bursts();
    hold_model = als_mdl_create();
    note = $sformatf(
        "2 full sectors in one read at +5e-4, zero noise, %0d bursts of sigma %.0f, HOLDCNT written %0d to %0d cycles from each count, phase %.5f",
        HOLD_BURSTS, BURST_SIGMA, HOLD_OFFSET_FIRST, HOLD_OFFSET_LAST, phase);
  endtask

  // bursts in both data fields, with the bits under and behind each spared
  task automatic hold_plan_bursts();
    rng noise = new(longint'(seed) * 7 + 6);
    for (int burst = 0; burst < HOLD_BURSTS; burst++) begin
      int sector = burst / HOLD_SECTOR_BURSTS;
      longint first = sector_start(sector, SECTOR_DATA_BITS) + HEADER_SPAN;
      longint from = (first + HOLD_FIRST_BIT + HOLD_SPACING_BITS * (longint'(burst) % longint'(HOLD_SECTOR_BURSTS))) & ~longint'(1);
      longint to = from + BURST_SAMPLES;
      span_t span1;
      span_t span2;
      hold_from.push_back(from);
      span1 = '{sector: sector, from: int'(from - first) - SPARE_BEFORE, to: int'(to - first) + SPARE_AFTER1};
      span2 = '{sector: sector, from: int'(track2_index_at(real'(from)) - first) - SPARE_BEFORE,
                to: int'(track2_index_at(real'(to)) - first) + SPARE_AFTER2};
      written1.spared.push_back(span1);
      pass1.spared[0].push_back(span1);
      written2.spared.push_back(span2);
      pass1.spared[1].push_back(span2);

      // reader noise drawn once, so the lookahead model sees the samples of the ports
      for (int sample = 0; sample < 2 * int'(BURST_SAMPLES); sample++) begin
        real uniform1 = (real'(noise.next()) + 0.5) / 4294967296.0;
        real uniform2 = (real'(noise.next()) + 0.5) / 4294967296.0;
        int value = int'(BURST_SIGMA * $sqrt(-2.0 * $ln(uniform1)) * $cos(6.283185307179586 * uniform2));
        if (sample % 2 == 0) hold_noise1.push_back(value);
        else hold_noise2.push_back(value);
      end
    end
  endtask

  function automatic int hold_sample(int reader, longint index, int sample);
    foreach (hold_from[burst])
      if (index >= hold_from[burst] && index < hold_from[burst] + BURST_SAMPLES) begin
        int place = burst * int'(BURST_SAMPLES) + int'(index - hold_from[burst]);
        int noisy = sample + (reader == 1 ? hold_noise1[place] : hold_noise2[place]);
        return noisy > 63 ? 63 : noisy < -64 ? -64 : noisy;
      end
    return sample;
  endfunction

  task automatic hold_drive_adjust();
    longint index = 2 * (ticks - chan_origin);
    if (!hold_test || !chan_started || cycle < 0) return;
    for (int lane = 0; lane < 2; lane++) begin
      r1_now[lane] = hold_sample(1, index + longint'(lane), r1_now[lane]);
      r2_now[lane] = hold_sample(2, index + longint'(lane), r2_now[lane]);
    end
  endtask

  // The lookahead model follows the block model's cycles and writes until the channel starts, and then runs
  // over the whole read at once, because a clear before the count must be set up before the model has
  // reached the hold.
  task automatic hold_cycle();
    if (!hold_test) return;
    if (!hold_ahead)
      als_mdl_cycle(hold_model, int'(adc_valid_now), r1_now[0], r1_now[1], r2_now[0], r2_now[1], int'(gate_now));
    if (psel_i && penable_i && pready_o !== 1'b1 && apb_waits == 0 && !apb_current.write &&
        apb_current.addr == REG_HOLDCNT) begin
      hold_read_first.push_back(cycle);
      hold_read_mask.push_back(als_mdl_apb_mask(model, REG_HOLDCNT));
    end
  endtask

  task automatic hold_mirror_write(int addr, int unsigned data, int strobe);
    if (hold_test && !hold_ahead) void'(als_mdl_apb_write_strb(hold_model, addr, data, strobe));
  endtask

  // every cycle whose HOLDCNT of the lookahead model takes a hold, up to the end of the reads
  task automatic hold_look_ahead();
    longint last = 0;
    int unsigned count = 0;
    foreach (read_plan[index])
      if (cycle_of_index(read_plan[index].stop) > last) last = cycle_of_index(read_plan[index].stop);
    last += HOLD_AHEAD_TAIL;
    hold_ahead = 1;
    for (longint at = cycle; at <= last; at++) begin
      int valid = int'(adc_valid_now);
      int r1[2] = r1_now;
      int r2[2] = r2_now;
      int gate = int'(gate_now);
      int model_error = 0;
      int unsigned value = 0;
      if (at > cycle) begin
        longint index = 2 * (at + cycle_base - chan_origin);
        valid = 1;
        gate = 0;
        for (int lane = 0; lane < 2; lane++) begin
          r1[lane] = index >= 0 ? hold_sample(1, index + longint'(lane), als_chan_sample(chan, 1, index + longint'(lane))) : 0;
          r2[lane] = index >= 0 ? hold_sample(2, index + longint'(lane), als_chan_sample(chan, 2, index + longint'(lane))) : 0;
        end
        foreach (read_plan[read]) if (index >= read_plan[read].start && index < read_plan[read].stop) gate = 1;
      end
      als_mdl_cycle(hold_model, valid, r1[0], r1[1], r2[0], r2[1], gate);
      value = als_mdl_apb_read(hold_model, REG_HOLDCNT, model_error);
      if ((als_mdl_apb_mask(hold_model, REG_HOLDCNT) & 32'hFFFF) != 32'hFFFF) begin
        fail($sformatf("the lookahead model leaves HOLDCNT open in cycle %0d", at));
        return;
      end
      // a read in cycle at sees the holds counted before it, so the latest was counted in cycle at - 1
      if (value > count + 1) fail($sformatf("the lookahead model counts %0d holds in cycle %0d", value - count, at - 1));
      if (value > count) hold_counted.push_back(at - 1);
      count = value;
    end
    als_mdl_free(hold_model);
  endtask

  function automatic int hold_expected(longint clear, longint first_access);
    int count = 0;
    foreach (hold_counted[index]) if (hold_counted[index] >= clear && hold_counted[index] < first_access) count++;
    return count;
  endfunction

  // one clear and two reads for each burst, the clear completing offset cycles after the count
  task automatic run_hold();
    if (!hold_test) return;
    hold_look_ahead();
    for (int burst = 0; burst < HOLD_BURSTS; burst++) begin
      int offset = HOLD_OFFSET_FIRST + burst;
      longint start = cycle_of_index(hold_from[burst]);
      longint counted = -1;
      longint clear;
      int write_id;
      int early_id;
      int late_id;
      int early_expected;
      int late_expected;
      int unsigned early;
      int unsigned late;
      foreach (hold_counted[index])
        if (counted < 0 && hold_counted[index] >= start && hold_counted[index] < start + HOLD_SEARCH_CYCLES)
          counted = hold_counted[index];
      if (counted < 0) begin
        fail($sformatf("burst %0d from cycle %0d starts no hold in the model", burst, start));
        continue;
      end
      clear = counted + longint'(offset);
      apb_drain();
      if (cycle > clear - 3) begin
        fail($sformatf("burst %0d: clear due in cycle %0d requested in cycle %0d", burst, clear, cycle));
        continue;
      end

      // the write is set up two cycles before it completes, and the first read follows it at once
      while (cycle < clear - 3) @(negedge clk);
      write_id = apb_issued;
      apb_post(1, REG_HOLDCNT, gen.next());
      early_id = apb_issued;
      apb_post(0, REG_HOLDCNT, 0);
      apb_drain();
      if (write_done_cycle != clear)
        fail($sformatf("burst %0d: HOLDCNT written in cycle %0d, planned for %0d", burst, write_done_cycle, clear));
      while (cycle < clear + HOLD_LATE_READ - 2) @(negedge clk);
      late_id = apb_issued;
      apb_post(0, REG_HOLDCNT, 0);
      apb_drain();
      if (apb_results[write_id].error || apb_results[early_id].error || apb_results[late_id].error)
        fail($sformatf("burst %0d: HOLDCNT access answered PSLVERR", burst));

      // a hold counted in the clear's cycle is kept, and one counted before it is not counted again
      early = apb_results[early_id].rdata;
      late = apb_results[late_id].rdata;
      early_expected = hold_expected(clear, hold_read_first[hold_read_first.size()-2]);
      late_expected = hold_expected(clear, hold_read_first[hold_read_first.size()-1]);
      if (late_expected != int'(offset <= 0))
        fail($sformatf("burst %0d: %0d holds counted from cycle %0d to the late read, the burst's alone expected",
                       burst, late_expected, clear));
      if (early != early_expected || late != late_expected)
        fail($sformatf(
             "burst %0d: HOLDCNT cleared in cycle %0d, hold counted in %0d (offset %0d), reads in %0d and %0d return %0d and %0d, expected %0d and %0d",
             burst, clear, counted, offset, hold_read_first[hold_read_first.size()-2],
             hold_read_first[hold_read_first.size()-1], early, late, early_expected, late_expected));
      foreach (hold_read_mask[index])
        if ((hold_read_mask[index] & 32'hFFFF) != 32'hFFFF)
          fail($sformatf("burst %0d: the model leaves HOLDCNT open in a read", burst));
      hold_read_mask.delete();
      hold_figures = $sformatf("%s %0d:%0d/%0d", hold_figures, offset, early, late);
    end
    note = $sformatf("%s, holds counted %0d, offset:early/late%s", note, hold_counted.size(), hold_figures);
  endtask
