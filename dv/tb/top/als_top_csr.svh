  // capture position, pending known-data discards, swap in the gap between data fields
  import "DPI-C" function int als_mdl_capture_origin(
    input chandle handle,
    output int read_step,
    output int serial
  );
  import "DPI-C" function int als_mdl_capture_pass1(
    input int lo[4096],
    input int n,
    input int step0,
    input int bm_shift,
    input int unsigned tgt0_own,
    input int unsigned tgt0_cross,
    input int unsigned tgt1_own,
    input int unsigned tgt1_cross,
    output int llr1[4096],
    output int llr2[4096],
    output int valid[4096]
  );
  import "DPI-C" function int als_regs_cappos();

  localparam int TARGET_CROSS = 'h104;
  localparam longint KD_PENDING_BITS = 4000;
  localparam longint KD_PENDING_RESUME = 40;
  localparam int REPEATED_MIN = 4096 - 3 * 64;
  // DET at its reset value but WARM_PEN 0, because the capture records do not hold the early decisions
  localparam int unsigned CAPTURE_DET = 32'h0000_0408;

  // pass-1 llrs of the model in pass order, kept for the capture tests
  int model_llr1[$];
  int model_llr2[$];

  bit kd_pending_test = 0;
  longint kd_pending_beats = -1;
  longint kd_pending_resume = -1;

  bit capture_moved_check = 0;
  bit kd_reset_test = 0;
  localparam int KD_RESET_BITS = 3000;
  // the bits of the last few samples of a truncated read are never received
  localparam int KD_RESET_MIN = KD_RESET_BITS - 16;

  `include "als_top_drain.svh"

  bit swap_gap_test = 0;
  longint gap_swap_cycle = -1;
  int unsigned gap_status_before = 0;
  int unsigned gap_status_after = 0;
  longint gap_polls = 0;
  int gap_last_bank = -1;
  int gap_changes = 0;
  int gap_stamp_before = -1;
  int gap_stamp_after = -1;

  task automatic configure_csr(output bit known);
    known = 1;
    case (test_name)
      "kd_miss_pending": begin
        als_chan_set(chan, "t2_offset", 2.0e-4);
        known1 = new(chan, 1);
        known2 = new(chan, 2);
        miss1_sector = 0;
        write_sectors(3, SECTOR_DATA_BITS);
        add_read(0, 3, SECTOR_DATA_BITS, sector_start(2, SECTOR_DATA_BITS) + HEADER_SPAN + KD_PENDING_BITS, 1);
        ctrl_mode = CTRL_LMS_EN | CTRL_LMS_KD;
        // track 1 has no valid known bit in the read, so known-data lms never runs
        lms_adapts = 0;
        noisy_channel = 1;
        // no track-1 beat until the resume point is known, which needs the channel origin
        kd1.stall_from = -1000;
        kd1.stall_to = 1 << 30;
        kd_pending_test = 1;
        note = "track 1 misses sector 0's mark and gets its first known-data beat only after sector 1's data bit 0";
      end
      "kd_count_reset": begin
        als_chan_set(chan, "t2_offset", 2.0e-4);
        known1 = new(chan, 1);
        known2 = new(chan, 2);
        plan_short_reads(2, KD_RESET_BITS, 200);
        ctrl_mode = CTRL_LMS_EN | CTRL_LMS_KD;
        noisy_channel = 1;
        kd2.stall_from = -1000;
        kd2.stall_to = 1 << 30;
        kd_reset_test = 1;
        note = "track-2 known data withheld through the first of two truncated reads, which ends with a sector counted for discard";
      end
      "capture_1010": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 5.0e-4);
        data_pattern = CHAN_ALL_TRANSITION;
        plan_short_reads(1, 6000, 200);
        capture_test = 1;
        als_mdl_capture_enable(model, 1);
        capture_moved_check = 1;
        // track-2 decisions on 1010 data are not guaranteed, so the written bits are counted, not required
        noisy_channel = 1;
        note = "capture armed before a read of 1010 data truncated after 6000 data bits at +5e-4, zero noise";
      end
      "swap_gap": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", -5.0e-4);
        plan_full_sectors(2);
        banks1 = new(1);
        banks2 = new(2);
        swap_weights = 1;
        swap_gap_test = 1;
        note = "two full sectors at -5e-4, swap written while both tracks are between their data fields, banks differing in fir taps, target and perceptron weights";
      end
      default: drain_configure(known);
    endcase
  endtask

  // pass order of the model's steps
  function automatic void csr_take_step1(int llr1, int llr2);
    if (!capture_test) return;
    model_llr1.push_back(llr1);
    model_llr2.push_back(llr2);
  endfunction

  // bank bit of the steps leaving pass 1 at the unit boundary, with the stamps around its one change
  always @(posedge clk)
    if (rst_n && !finished && swap_gap_test)
      for (int lane = 0; lane < 2; lane++)
      if (dut.det_vld[lane] === 1'b1) begin
        automatic int rec = int'(dut.det_rec[31*lane+:31]);
        automatic int bank = (rec >> 6) & 1;
        automatic int stamp = (rec >> 19) & 4095;
        if (gap_last_bank >= 0 && bank != gap_last_bank) begin
          gap_changes++;
          if (gap_changes == 1) begin
            gap_stamp_after = stamp;
          end
        end else if (gap_changes == 0) begin
          gap_stamp_before = stamp;
        end
        gap_last_bank = bank;
      end

  // before the channel starts
  task automatic setup_csr();
    // pass 1 is repeated from the records only with all-zero warm-up starts
    if (capture_test) begin
      apb_post(1, REG_DET, CAPTURE_DET);
      apb_drain();
    end
    if (swap_gap_test) begin
      wait_bank_free(0);
      load_bank0_skewed();
    end
  endtask

  // STATUS polled from shortly before the end of track 1's first data field. The swap is written once
  // both framing fields show idle or preamble, and STATUS is read again right after it, so that the
  // framing seen by the rule in cycle q + 1 (decisions up to q - 15) lies between two observations.
  task automatic swap_in_gap();
    int unsigned status = 0;
    longint from = cycle_of_index(data_end(0)) - 60;
    longint limit = cycle_of_index(sector_start(1, SECTOR_DATA_BITS) + HEADER_SPAN);
    bit in_data = 0;
    while (cycle < from) @(negedge clk);
    while (cycle < limit) begin
      int fs1;
      int fs2;
      apb_read(REG_STATUS, status);
      gap_polls++;
      fs1 = int'((status >> 10) & 3);
      fs2 = int'((status >> 12) & 3);
      if (fs1 == 3 || fs2 == 3) in_data = 1;
      if (in_data && fs1 <= 1 && fs2 <= 1) break;
    end
    if (cycle >= limit) begin
      fail($sformatf("no status read showed both tracks idle or in preamble after the first data field"));
      return;
    end
    gap_status_before = status;
    apb_post(1, REG_CTRL, CTRL_SWAP);
    apb_read(REG_STATUS, gap_status_after);
    gap_swap_cycle = write_done_cycle;
    if (((gap_status_after >> 10) & 3) > 1 || ((gap_status_after >> 12) & 3) > 1)
      fail($sformatf("status %08h after the swap write has left the gap", gap_status_after));
    // applied in cycle q + 1, so the read whose first access cycle is q + 2 sees bank 0 active
    if (((gap_status_after >> 2) & 1) != 0 || (gap_status_after & STATUS_SWAP_PENDING) != 0)
      fail($sformatf("status %08h in cycle %0d, the swap written in cycle %0d was not applied at once",
                     gap_status_after, gap_swap_cycle + 2, gap_swap_cycle));
  endtask

  // after the channel starts
  task automatic run_csr();
    if (kd_pending_test) begin
      kd_pending_resume = cycle_of_index(sector_start(1, SECTOR_DATA_BITS) + HEADER_SPAN) + KD_PENDING_RESUME;
      kd1.stall_to = kd_pending_resume;
      fork
        begin
          while (cycle < kd_pending_resume) @(negedge clk);
          kd_pending_beats = kd_beats1;
        end
      join_none
    end
    // the first read's track-2 beats are withheld until its gate falls, and dropped then
    if (kd_reset_test) kd2.stall_to = cycle_of_index(windows[0].stop) + 1;
    if (swap_gap_test) swap_in_gap();
    if (drain_test) drain_run();
  endtask

  // CAPPOS against the model, then pass 1 repeated from the records read back and CAPPOS, against the
  // model's own pass-1 llrs of the captured steps
  task automatic csr_capture_pass1(int lo[4096]);
    int unsigned cappos = 0;
    int unsigned det = 0;
    int unsigned own[2];
    int unsigned cross_word[2];
    int read_step = 0;
    int serial = 0;
    int llr1[4096];
    int llr2[4096];
    int valid[4096];
    int repeated = 0;
    int compared = 0;
    int differ = 0;
    if (als_mdl_apb_mask(model, als_regs_cappos()) != 32'hFFFF_FFFF)
      fail("the model leaves CAPPOS unpredicted after the capture");
    apb_read(als_regs_cappos(), cappos);
    if (als_mdl_capture_origin(model, read_step, serial) == 0) begin
      fail("the model took no capture step 0");
      return;
    end
    if (cappos != 32'(read_step & 63))
      fail($sformatf("CAPPOS %0d, capture step 0 is read step %0d", cappos, read_step));
    apb_read(REG_DET, det);
    for (int bank = 0; bank < 2; bank++) begin
      apb_read((bank != 0 ? BANK1_BASE : BANK0_BASE) + TARGET_OWN, own[bank]);
      apb_read((bank != 0 ? BANK1_BASE : BANK0_BASE) + TARGET_CROSS, cross_word[bank]);
    end
    repeated = als_mdl_capture_pass1(lo, CAPTURE_STEPS, int'(cappos), int'((det >> 8) & 15), own[0], cross_word[0], own[1],
                                     cross_word[1], llr1, llr2, valid);
    for (int step = 0; step < CAPTURE_STEPS; step++) begin
      int index = serial + step;
      if (valid[step] == 0) continue;
      if (index >= model_llr1.size()) begin
        fail($sformatf("capture step %0d has no pass-1 step of the model", step));
        break;
      end
      compared++;
      if (llr1[step] != model_llr1[index] || llr2[step] != model_llr2[index]) begin
        if (differ < 5)
          fail($sformatf("capture step %0d repeated llrs %0d %0d, model %0d %0d", step, llr1[step], llr2[step],
                         model_llr1[index], model_llr2[index]));
        differ++;
      end
    end
    if (repeated < REPEATED_MIN || compared != repeated || differ != 0)
      fail($sformatf("%0d capture steps repeated, %0d compared, %0d differ", repeated, compared, differ));
    note = $sformatf("%s, CAPPOS %0d (read step %0d), %0d pass-1 steps repeated from the capture, %0d differ", note,
                     cappos, read_step, repeated, differ);

    // On 1010 data the warm-ups do not always converge, so windows placed half a window off change
    // some llrs. On random data they change none, and only the CAPPOS comparison itself can fail.
    if (capture_moved_check) begin
      int moved1[4096];
      int moved2[4096];
      int moved_valid[4096];
      int moved = 0;
      void'(als_mdl_capture_pass1(lo, CAPTURE_STEPS, int'((cappos + 32) & 63), int'((det >> 8) & 15), own[0],
                                  cross_word[0], own[1], cross_word[1], moved1, moved2, moved_valid));
      for (int step = 0; step < CAPTURE_STEPS; step++)
        if (valid[step] != 0 && moved_valid[step] != 0 && (moved1[step] != llr1[step] || moved2[step] != llr2[step]))
          moved++;
      if (moved == 0) fail("windows moved by 32 steps change no repeated llr, so the check cannot see CAPPOS");
      note = $sformatf("%s, %0d differ with the windows moved by 32 steps", note, moved);
    end
  endtask

  // at the end, before the last comparison
  task automatic check_csr();
    if (kd_pending_test) begin
      int unsigned count = 0;
      check_known_sectors(known1, 2);
      check_known_sectors(known2, 3);
      check_known_full(known2, 0);
      check_known_full(known2, 1);
      if (known2.invalid.size() != 3 || known2.invalid[2] != 0 || known2.wrong_of(2) != 0 || known2.valid_of(2) == 0)
        fail($sformatf("track 2: truncated sector has %0d valid known bits, %0d wrong, and %0d fields with invalid bits",
                       known2.valid_of(2), known2.wrong_of(2), known2.invalid.size()));
      // sector 1 finds no first beat, and sector 2 meets sector 1's beats still being discarded
      for (int sector = 0; sector < 2; sector++)
        if (known1.valid_of(sector) != 0)
          fail($sformatf("track 1: data field %0d has %0d valid known bits", sector, known1.valid_of(sector)));
      if (kd_pending_beats != 0)
        fail($sformatf("%0d track-1 beats accepted before cycle %0d, after sector 1's data bit 0", kd_pending_beats,
                       kd_pending_resume));
      if (kd_beats1 < longint'(SECTOR_DATA_BITS) / 2)
        fail($sformatf("only %0d track-1 beats accepted after the resume", kd_beats1));
      if ((end_sticky & als_regs_sticky_miss(1)) == 0) fail("sticky MISS1 clear after the missed mark");
      if ((end_sticky & als_regs_sticky_under(1)) == 0) fail("sticky UNDER1 clear after data bit 0 found no beat");
      if ((end_sticky & (als_regs_sticky_miss(2) | als_regs_sticky_under(2))) != 0)
        fail($sformatf("sticky %08h has a track-2 miss or underrun", end_sticky));
      apb_read(REG_MISSCNT1, count);
      if (count != 1) fail($sformatf("MISSCNT1 %0d, expected 1", count));
      note = $sformatf("%s, %0d track-1 beats accepted from cycle %0d, %0d pass-1 steps compared", note, kd_beats1,
                       kd_pending_resume, pass1.compared);
    end
    if (kd_reset_test) begin
      check_known_sectors(known1, 2);
      check_known_sectors(known2, 2);
      for (int sector = 0; sector < 2; sector++)
        if (known1.valid_of(sector) < KD_RESET_MIN || known1.invalid[sector] != 0 || known1.wrong_of(sector) != 0)
          fail($sformatf("track 1: sector %0d has %0d valid and %0d invalid known bits, %0d wrong", sector,
                         known1.valid_of(sector), known1.invalid[sector], known1.wrong_of(sector)));
      if (known2.valid_of(0) != 0)
        fail($sformatf("track 2: first read's sector has %0d valid known bits without a beat", known2.valid_of(0)));
      // a count left over from the first read would make the second read's sector discard its own beats
      if (known2.valid_of(1) < KD_RESET_MIN || known2.invalid[1] != 0 || known2.wrong_of(1) != 0)
        fail($sformatf("track 2: second read's sector has %0d valid and %0d invalid known bits, %0d wrong",
                       known2.valid_of(1), known2.invalid[1], known2.wrong_of(1)));
      if ((end_sticky & als_regs_sticky_under(2)) == 0) fail("sticky UNDER2 clear after data bit 0 found no beat");
      if ((end_sticky & als_regs_sticky_under(1)) != 0) fail("sticky UNDER1 set without an underrun");
      note = $sformatf("%s, %0d known bits of the second read's track-2 sector valid", note, known2.valid_of(1));
    end
    if (swap_gap_test) begin
      int unsigned status = 0;
      int expected_after = int'((gap_swap_cycle + 2) % 4096);
      int expected_before = int'((gap_swap_cycle + 1) % 4096);
      foreach (banks1.bank[sector]) sector_bank_check(banks1, sector);
      foreach (banks2.bank[sector]) sector_bank_check(banks2, sector);
      if (banks1.bank.size() != 2 || banks2.bank.size() != 2 || banks1.outside != 0 || banks2.outside != 0)
        fail($sformatf("model steps hold %0d and %0d data fields", banks1.bank.size(), banks2.bank.size()));
      if (gap_swap_cycle < 0) fail("no swap was written");
      if (gap_changes != 1 || gap_stamp_after != expected_after || gap_stamp_before != expected_before)
        fail($sformatf(
             "bank bit changed %0d times at pass 1, last old stamp %0d and first new stamp %0d, expected %0d and %0d",
             gap_changes, gap_stamp_before, gap_stamp_after, expected_before, expected_after));
      apb_read(REG_STATUS, status);
      if (((status >> 2) & 1) != 0 || bank_state(status, 1) != BANK_FREE)
        fail($sformatf("status %08h at the end, expected bank 0 active and bank 1 free", status));
      note = $sformatf(
          "%s, swap written in cycle %0d after %0d status polls (status %08h and %08h around it), samples from intake cycle %0d on bank 0",
          note, gap_swap_cycle, gap_polls, gap_status_before, gap_status_after, gap_swap_cycle + 2);
    end
    if (drain_test) drain_check();
  endtask

  // sector 0 on bank 1, sector 1 on bank 0, none mixed
  task automatic sector_bank_check(bank_check banks, int sector);
    int expected = sector == 0 ? 1 : 0;
    if (banks.bank[sector] != expected || banks.mixed[sector] != 0 || banks.bits[sector] != SECTOR_DATA_BITS)
      fail($sformatf("track %0d: sector %0d has %0d data steps on bank %0d with %0d on the other, expected bank %0d",
                     banks.track, sector, banks.bits[sector], banks.bank[sector], banks.mixed[sector], expected));
  endtask
