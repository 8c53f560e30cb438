  // bank drain with a stalled sink after a short read
  localparam int DRAIN_READ_BITS = 1900;
  localparam longint DRAIN_STALL_AFTER = 300;
  localparam longint DRAIN_STALL_CYCLES = 2500;
  localparam longint DRAIN_SWAP_AFTER = 700;
  localparam longint DRAIN_SWAP_SPACING = 400;
  localparam longint DRAIN_WRITE_SPACING = 50;
  localparam longint DRAIN_WRITES_PAST_STALL = 400;

  bit drain_test = 0;
  longint drain_fall = -1;
  longint drain_stall_from = -1;
  longint drain_stall_to = -1;
  longint drain_swaps[$];
  longint drain_writes = 0;
  longint drain_write_errors = 0;
  longint drain_model_refused = 0;
  longint drain_known_polls = 0;
  longint drain_held_beats = 0;
  longint drain_applied = -1;

  task automatic drain_configure(output bit known);
    known = 1;
    case (test_name)
      "drain_stall": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(1, DRAIN_READ_BITS, 200);
        drain_test = 1;
        // the stalled stream overflows, so its beats are aligned with the model's as in the overflow test
        stream1.align_mode = 1;
        drops1 = new(stream1);
        note = $sformatf("one read truncated after %0d data bits, track-1 sink stalled for %0d cycles from %0d cycles after the gate falls",
                         DRAIN_READ_BITS, DRAIN_STALL_CYCLES, DRAIN_STALL_AFTER);
      end
      default: known = 0;
    endcase
  endtask

  // status against the model, and whether the model was certain of both bank states
  task automatic drain_status(output int unsigned status);
    apb_read(REG_STATUS, status);
    if ((apb_sampled_mask & 32'hFC) == 32'hFC) drain_known_polls++;
    drain_seen(status);
  endtask

  // first status read with the second swap applied
  function automatic void drain_seen(int unsigned status);
    if (drain_swaps.size() == 2 && drain_applied < 0 && ((status >> 2) & 1) == 1 && (status & STATUS_SWAP_PENDING) == 0)
      drain_applied = cycle;
  endfunction

  // SWAP completing in cycle at, then status in the next access
  task automatic drain_swap(longint at, int new_bank);
    int unsigned status = 0;
    while (cycle < at - 3) @(negedge clk);
    apb_post(1, REG_CTRL, CTRL_SWAP);
    apb_drain();
    drain_swaps.push_back(write_done_cycle);
    apb_read(REG_STATUS, status);
    drain_seen(status);
    if ((apb_sampled_mask & 32'hC) != 32'hC)
      fail($sformatf("the model leaves the swap written in cycle %0d unpredicted", write_done_cycle));
    // a swap applied in cycle q + 1 shows in the read whose first access cycle is q + 2
    if (((status >> 2) & 1) != new_bank || (status & STATUS_SWAP_PENDING) != 0)
      fail($sformatf("status %08h after the swap written in cycle %0d, expected bank %0d active and no swap pending",
                     status, write_done_cycle, new_bank));
  endtask

  // one write to a bank the model holds free, completing in cycle at, and the word read back
  task automatic drain_write(longint at, int bank, int unsigned data);
    int addr = (bank != 0 ? BANK1_BASE : BANK0_BASE) + (drain_writes % 2 == 0 ? TARGET_OWN : TARGET_CROSS);
    int unsigned earlier = 0;
    int unsigned later = 0;
    int unsigned status = 0;
    int unsigned rdata = 0;
    bit error = 0;
    bit model_error = 0;
    apb_read(addr, earlier);
    while (cycle < at - 3) @(negedge clk);
    model_error = als_mdl_apb_write_err(model, addr) != 0;
    apb_access(1, addr, data, rdata, error);
    drain_writes++;
    if (error) drain_write_errors++;
    if (model_error) drain_model_refused++;
    if (error != model_error)
      fail($sformatf("write to bank %0d word %04h in cycle %0d pslverr %0b, model %0b", bank, addr, write_done_cycle,
                     error, model_error));
    apb_read(addr, later);
    if (later != (model_error ? earlier : data))
      fail($sformatf("bank %0d word %04h reads %08h after writing %08h over %08h", bank, addr, later, data, earlier));
    drain_status(status);
  endtask

  task automatic drain_run();
    int unsigned status = 0;
    longint at;
    int old_bank;
    drain_fall = cycle_of_index(windows[0].stop);
    drain_stall_from = drain_fall + DRAIN_STALL_AFTER;
    drain_stall_to = drain_stall_from + DRAIN_STALL_CYCLES;
    sink1.stall_from = drain_stall_from;
    sink1.stall_to = drain_stall_to;

    // bank 1 is active for the read, swapped out once both passes are empty
    at = drain_fall + DRAIN_SWAP_AFTER;
    drain_swap(at, 0);
    old_bank = 1;
    at += DRAIN_WRITE_SPACING;
    while (at < drain_swaps[0] + DRAIN_SWAP_SPACING) begin
      drain_write(at, old_bank, 32'h0102_0304 * int'(drain_writes + 1));
      at += DRAIN_WRITE_SPACING;
    end

    // swapped back while the sink still stalls, then the bank it leaves written past the stall
    at = drain_swaps[0] + DRAIN_SWAP_SPACING;
    drain_swap(at, 1);
    old_bank = 0;
    at += DRAIN_WRITE_SPACING;
    while (at < drain_stall_to + DRAIN_WRITES_PAST_STALL) begin
      drain_write(at, old_bank, 32'h0403_0201 * int'(drain_writes + 1));
      at += DRAIN_WRITE_SPACING;
    end
    drain_status(status);
  endtask

  task automatic drain_check();
    int unsigned ovfl = 0;
    foreach (stream1.model_beats[index])
      if (stream1.model_beats[index].due >= drain_stall_from) drain_held_beats++;
    if (drain_held_beats == 0) fail("no track-1 beat of the model falls due in the stall");
    if (stream1.model_beats.size() == 0 || !stream1.model_beats[stream1.model_beats.size()-1].last)
      fail("the model's track-1 beats do not end with the sector's tlast beat");
    drops1.align();
    drops1.check_rule(drain_stall_to);
    if (longint'(end_drop1) != drops1.drops || longint'(end_ends1) != drops1.end_drops)
      fail($sformatf("DROPCNT1 %0d and ENDCNT1 %0d, dropped beats %0d and sector ends %0d", end_drop1, end_ends1,
                     drops1.drops, drops1.end_drops));
    ovfl = end_sticky & STICKY_OVFL1;
    if ((ovfl != 0) != (drops1.drops != 0))
      fail($sformatf("sticky %08h with %0d dropped track-1 beats", end_sticky, drops1.drops));
    if (drain_swaps.size() != 2 || drain_swaps[1] - drain_swaps[0] != DRAIN_SWAP_SPACING)
      fail($sformatf("%0d swaps written, %0d cycles apart", drain_swaps.size(),
                     drain_swaps.size() == 2 ? drain_swaps[1] - drain_swaps[0] : 0));
    if (drain_model_refused != 0)
      fail($sformatf("the model refuses %0d writes to a bank left with both passes empty", drain_model_refused));
    if (drain_known_polls == 0) fail("the model predicts no bank state after the swaps");
    note = $sformatf(
        "%s, gate fall in cycle %0d, swaps written in cycles %0d and %0d, the second seen applied in the status read before cycle %0d, %0d writes to the drained bank, %0d refused, %0d status reads with both bank states predicted, %0d track-1 beats due in the stall, %0d dropped, %0d held sector ends",
        note, drain_fall, drain_swaps.size() > 0 ? drain_swaps[0] : -1, drain_swaps.size() > 1 ? drain_swaps[1] : -1,
        drain_applied, drain_writes, drain_write_errors, drain_known_polls, drain_held_beats, drops1.drops, drops1.held);
  endtask
