  localparam int REG_DET = 'h0020;
  localparam int REG_PREEQ = 'h0028;
  localparam int REG_LMS = 'h002C;
  localparam int unsigned STATUS_SWAP_PENDING = 32'h8;
  localparam int TARGET_OWN = 'h100;
  localparam longint TLAST_STALL_CYCLES = 50;

  // other legal values for the configuration registers
  localparam longint CONFIG_LATENCY = 560;
  localparam int unsigned CONFIG_DET = 32'h0000_050A;
  localparam int unsigned CONFIG_LOOP = 32'h0064_3A4C;
  localparam int unsigned CONFIG_PREEQ = 32'h00FC_40FC;
  localparam int unsigned CONFIG_LMS = 32'h0000_0009;
  localparam int unsigned CONFIG_GEAR = 32'h012C_0008;

  // gains outside their ranges, every field below, then integral fields above and proportional fields below
  localparam int unsigned CLAMP_LOOP_LOW = 32'h0000_0000;
  localparam int unsigned CLAMP_LOOP = 32'h0000_F0F0;
  localparam int unsigned CLAMP_GEAR = 32'hFFFF_FFFF;

  int lms_bank = 1;
  longint pending_swap_writes = 0;
  longint swaps_held = 0;
  longint swaps_waiting = 0;
  longint tlast_stalls[1:2] = '{0, 0};
  longint lms_updates[2] = '{0, 0};

  function automatic int lms_bank_expected();
    return lms_bank;
  endfunction

  // cases reached, seen on the ports or on the bound cover checker's inputs
  always @(posedge clk)
    if (rst_n && !finished) begin
      // a netlist in place of a unit has no cover checker to read, so these counts stay at zero
`ifndef ALS_GATES_CSR
      if (dut.u_csr.u_als_csr_cover.swap_wr && dut.u_csr.u_als_csr_cover.swap_pend_q) pending_swap_writes++;
      if (dut.u_csr.u_als_csr_cover.swap_pend_q && dut.u_csr.u_als_csr_cover.drain_q) swaps_waiting++;
      if (dut.u_csr.u_als_csr_cover.swap_pend_q && !dut.u_csr.u_als_csr_cover.drain_q &&
          dut.u_csr.u_als_csr_cover.other_wr && !read_gate_i)
        swaps_held++;
`endif
`ifndef ALS_GATES_EQ
      if (dut.u_eq.u_als_eq_cover.upd_vld) lms_updates[dut.u_eq.u_als_eq_cover.upd_bank]++;
`endif
      if (t1_tvalid_o && t1_tlast_o && !t1_tready_i) tlast_stalls[1]++;
      if (t2_tvalid_o && t2_tlast_o && !t2_tready_i) tlast_stalls[2]++;
    end

  task automatic configure_more(output bit known);
    known = 1;
    case (test_name)
      "swap_meet": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(2, 2000, 1600);
        note = "swap rules around the end of the first of two reads truncated after 2000 data bits";
      end
      "lms_bank0": begin
        als_chan_set(chan, "t2_offset", 5.0e-4);
        plan_full_sectors(2);
        ctrl_mode = CTRL_LMS_EN;
        noisy_channel = 1;
        lms_bank = 0;
        note = "decision-directed lms on bank 0 over two full sectors, default noise at +5e-4";
      end
      "stall_tlast": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(2, 2000, 200);
        note = "both sinks stalled across the tlast beats of the first of two truncated reads";
      end
      "kd_underrun_t1": begin
        als_chan_set(chan, "t2_offset", 2.0e-4);
        known1 = new(chan, 1);
        known2 = new(chan, 2);
        plan_full_sectors(2);
        ctrl_mode = CTRL_LMS_EN | CTRL_LMS_KD;
        noisy_channel = 1;
        note = "known-data lms over two full sectors, track-1 known data stalled mid-sector, default noise";
      end
      "config_values": begin
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(1, 6000, 200);
        LATENCY = CONFIG_LATENCY;
        latency_set = 1;
        ctrl_mode = CTRL_LMS_EN;
        noisy_channel = 1;
        note = "LATENCY, DET, LOOP, PREEQ, LMS and GEAR off their reset values, one read truncated after 6000 data bits";
      end
      default: known = 0;
    endcase
  endtask

  // before the channel starts
  task automatic setup_more();
    case (test_name)
      "lms_bank0": begin
        int unsigned status = 0;
        wait_bank_free(0);
        foreach (loaded_bank[offset]) apb_post(1, BANK0_BASE + offset, loaded_bank[offset]);
        apb_post(1, REG_CTRL, CTRL_SWAP | ctrl_mode);
        apb_drain();
        for (int poll = 0; poll < 64; poll++) begin
          apb_read(REG_STATUS, status);
          if (((status >> 2) & 1) == 0 && bank_state(status, 1) == BANK_FREE) break;
        end
        if (((status >> 2) & 1) != 0 || bank_state(status, 1) != BANK_FREE)
          fail($sformatf("bank 0 not active with bank 1 free after the swap back, status %08h", status));
      end
      "config_values": begin
        int unsigned value = 0;
        apb_post(1, REG_LOOP, CLAMP_LOOP_LOW);
        apb_read(REG_LOOP, value);
        apb_post(1, REG_LOOP, CLAMP_LOOP);
        apb_post(1, REG_GEAR, CLAMP_GEAR);
        apb_read(REG_LOOP, value);
        apb_read(REG_GEAR, value);
        apb_post(1, REG_DET, CONFIG_DET);
        apb_post(1, REG_LOOP, CONFIG_LOOP);
        apb_post(1, REG_PREEQ, CONFIG_PREEQ);
        apb_post(1, REG_LMS, CONFIG_LMS);
        apb_post(1, REG_GEAR, CONFIG_GEAR);
        apb_drain();
        apb_read(REG_LATENCY, value);
        if (longint'(value) != CONFIG_LATENCY) fail($sformatf("LATENCY reads %0d", value));
        apb_read(REG_DET, value);
        if (value != CONFIG_DET) fail($sformatf("DET reads %08h", value));
        apb_read(REG_LOOP, value);
        if (value != CONFIG_LOOP) fail($sformatf("LOOP reads %08h", value));
        apb_read(REG_PREEQ, value);
        if (value != CONFIG_PREEQ) fail($sformatf("PREEQ reads %08h", value));
        apb_read(REG_LMS, value);
        if (value != CONFIG_LMS) fail($sformatf("LMS reads %08h", value));
        apb_read(REG_GEAR, value);
        if (value != CONFIG_GEAR) fail($sformatf("GEAR reads %08h", value));
      end
      default: ;
    endcase
  endtask

  // Swaps around the end of the first read. The swap written in the data field waits for the gate to fall,
  // a write to bank 0 completing in that cycle holds it one cycle, and a swap back written while bank 1
  // drains waits for the drain.
  task automatic run_swap_meet();
    int unsigned value = 0;
    int unsigned status = 0;
    bit error = 0;
    longint gate_low = cycle_of_index(windows[0].stop);
    longint mid_data = gate_low - 400;

    while (cycle < mid_data) @(negedge clk);
    apb_post(1, REG_CTRL, CTRL_SWAP);
    apb_post(1, REG_CTRL, CTRL_SWAP);
    apb_drain();
    apb_read(REG_CTRL, value);
    if ((value & CTRL_SWAP) != 0) fail($sformatf("CTRL %08h reads SWAP, which reads as zero", value));
    apb_read(REG_STATUS, status);
    if ((status & STATUS_SWAP_PENDING) == 0 || ((status >> 2) & 1) != 1)
      fail($sformatf("status %08h in the data field, expected a pending swap with bank 1 active", status));

    if (cycle > gate_low - 3) fail($sformatf("bank 0 write due at cycle %0d requested at %0d", gate_low, cycle));
    while (cycle < gate_low - 3) @(negedge clk);
    apb_access(1, BANK0_BASE + TARGET_OWN, loaded_bank[TARGET_OWN], value, error);
    if (write_done_cycle != gate_low)
      fail($sformatf("bank 0 write completed in cycle %0d, planned for %0d", write_done_cycle, gate_low));
    if (error) fail("the write to bank 0 in the cycle the swap would apply was refused");

    for (int poll = 0; poll < 64; poll++) begin
      apb_read(REG_STATUS, status);
      if (bank_state(status, 1) == BANK_DRAINING) break;
    end
    if (bank_state(status, 1) != BANK_DRAINING || ((status >> 2) & 1) != 0)
      fail($sformatf("status %08h after the gate fell, expected bank 0 active and bank 1 draining", status));
    apb_access(1, BANK1_BASE + TARGET_OWN, 32'h0102_0304, value, error);
    if (!error) fail("a write to the draining bank 1 completed without PSLVERR");
    apb_post(1, REG_CTRL, CTRL_SWAP);
    apb_read(REG_STATUS, status);
    if ((status & STATUS_SWAP_PENDING) == 0 || bank_state(status, 1) != BANK_DRAINING)
      fail($sformatf("status %08h after the swap back, expected it pending with bank 1 draining", status));

    for (int poll = 0; poll < 256; poll++) begin
      apb_read(REG_STATUS, status);
      if (((status >> 2) & 1) == 1 && bank_state(status, 0) == BANK_FREE) break;
    end
    if (((status >> 2) & 1) != 1 || bank_state(status, 0) != BANK_FREE)
      fail($sformatf("status %08h, expected bank 1 active and bank 0 free before the second read", status));
    apb_read(BANK0_BASE + TARGET_OWN, value);
    if (value != loaded_bank[TARGET_OWN])
      fail($sformatf("bank 0 own target reads %08h after the write that held the swap, written %08h", value,
                     loaded_bank[TARGET_OWN]));
    apb_read(BANK1_BASE + TARGET_OWN, value);
    if (value != loaded_bank[TARGET_OWN])
      fail($sformatf("bank 1 own target reads %08h after a refused write, loaded %08h", value,
                     loaded_bank[TARGET_OWN]));
    if (cycle >= cycle_of_index(windows[windows.size()-1].start))
      fail($sformatf("the swap back was still open at cycle %0d, after the second read began", cycle));
    note = $sformatf("%s, first gate low in cycle %0d", note, gate_low);
  endtask

  // Each sink stalls from the cycle in which the model's first tlast beat leaves. A stall that starts
  // earlier keeps an older beat on the port, so the tlast beat would never be seen there with tready low.
  task automatic stall_first_tlast();
    bit armed[1:2] = '{0, 0};
    while (!(armed[1] && armed[2]) && cycle < budget) begin
      @(negedge clk);
      for (int track = 1; track <= 2; track++)
      if (!armed[track]) begin
        stream_check stream = track == 1 ? stream1 : stream2;
        sink sink_now = track == 1 ? sink1 : sink2;
        foreach (stream.model_beats[index])
        if (stream.model_beats[index].last) begin
          longint depart = stream.model_beats[index].depart;
          // the last two beats of a truncated sector can fall due together
          if (index > 0 && stream.model_beats[index-1].depart >= depart)
            depart = stream.model_beats[index-1].depart + 1;
          if (depart <= cycle + 1)
            fail($sformatf("track %0d: tlast beat leaves in cycle %0d, seen at %0d", track, depart, cycle));
          sink_now.stall_from = depart;
          sink_now.stall_to = depart + TLAST_STALL_CYCLES;
          armed[track] = 1;
          break;
        end
      end
    end
  endtask

  // after the channel starts
  task automatic run_more();
    case (test_name)
      "swap_meet": run_swap_meet();
      "stall_tlast": begin
        // the late bound holds for an always-ready sink only
        stream1.late_bound = 0;
        stream2.late_bound = 0;
        stall_first_tlast();
      end
      "kd_underrun_t1": begin
        longint from = cycle_of_index(
            sector_start(0, SECTOR_DATA_BITS) + HEADER_SPAN + longint'(SECTOR_DATA_BITS) / 2);
        kd1.stall_from = from;
        kd1.stall_to   = from + KD_STALL_CYCLES;
      end
      default: ;
    endcase
  endtask

  // at the end, before the last comparison
  task automatic check_more();
    case (test_name)
      "lms_bank0": begin
        // bank 1 is free after the swap back, and only a bank in use is updated
        if (lms_updates[0] == 0 || lms_updates[1] != 0)
          fail($sformatf("lms updates %0d to bank 0 and %0d to the free bank 1", lms_updates[0],
                         lms_updates[1]));
        note = $sformatf("%s, %0d lms updates", note, lms_updates[0]);
      end
      "swap_meet": begin
        if (pending_swap_writes == 0) fail("no SWAP write met a pending swap");
        if (swaps_held == 0) fail("no bank 0 write met the cycle in which the swap would apply");
        if (swaps_waiting == 0) fail("no swap waited for a drain");
        note = $sformatf("%s, %0d cycles of a swap waiting for the drain", note, swaps_waiting);
      end
      "stall_tlast": begin
        if (tlast_stalls[1] == 0 || tlast_stalls[2] == 0)
          fail($sformatf("tlast beats stalled for %0d and %0d cycles", tlast_stalls[1], tlast_stalls[2]));
        note = $sformatf("%s, tlast beats stalled for %0d and %0d cycles", note, tlast_stalls[1],
                         tlast_stalls[2]);
      end
      "kd_underrun_t1": begin
        check_known_sectors(known1, 2);
        check_known_sectors(known2, 2);
        for (int sector = 0; sector < 2; sector++) check_known_full(known2, sector);
        check_known_full(known1, 1);
        if (known1.valid_of(0) == 0 || known1.valid_of(0) >= SECTOR_DATA_BITS || known1.wrong_of(0) != 0 ||
            known1.last_valid[0] != known1.valid[0] - 1)
          fail($sformatf(
               "track 1: underrun sector has %0d valid known bits ending at bit %0d, %0d wrong",
               known1.valid_of(0),
               known1.last_valid.size() != 0 ? known1.last_valid[0] : -1,
               known1.wrong_of(0)
               ));
        if ((end_sticky & als_regs_sticky_under(1)) == 0) fail("sticky UNDER1 clear after the stall");
        if ((end_sticky & als_regs_sticky_under(2)) != 0) fail("sticky UNDER2 set without an underrun");
        note = $sformatf("%s, %0d known bits valid before the underrun", note, known1.valid_of(0));
      end
      default: ;
    endcase
  endtask
