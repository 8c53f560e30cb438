Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. A second
reading of the plan added five cases (N1 to N5). The double-precision twin of the algorithm found N6 and
N7, and the top-level testbench found N8. The noise predictor, the second pass, the step pairing through
the equalizer delay, the clamped loop word and the shorter detector schedule were reviewed in the same way
before they were merged, which gave V1 to V7. The capture SRAM, the known-data timing rule, the read-gate
gap and the overrun point were reviewed in the same way, which gave C1 to C10, and the bank ownership proof
found F1. A stalled sink behind a bank drain gave F2. A later code review gave C11, and later changes to the architecture were reviewed in the same
way, which gave the D rows: D1 and D2 for the known-data count, D3 and D4 for the due rule of the
output, D5 to D7 for reacquisition and the lock count (K1, K2), and D8 to D10 for the cross-track
part of the track-2 early decisions (X1), whose lock runs gave X2 and X3, W1 and W2 for the
warm-ups that start from the early decisions, G1 for the slip guard of the timing loop, I1 to I3
for the integrator with fraction bits and two tracking gears, T1 to T12 for the preamble tone
estimate, B1 to B6 for the burst hold and its checkers, B7 to B14 for the definition of a hold, L1 to L5 for the ranges of the loop gains, whose sweep found L6,
H1 to H5 for the frequency hold of an interval on a locked loop, and N1 and N2 for a correction of the
integrator by the tone kick, which was removed. M1 covers the framing events that one cycle can hold,
and P1 to P11 the reset value of WARM_PEN.
Each row gives the failing case, its
severity, the fix now in the architecture manual, and the test or run that covers it. A test named here as
planned has not been
written yet, and a row whose fix is open is listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - row
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - Back-to-back sectors at +5x10^-4. Track 2 drifts 18.7 bits per sector against track 1, so per-sector
       detection spans merged and the slip surplus of about 19 steps per sector never drained. Latency grew
       until the step FIFO overflowed.
     - serious
     - Every step of a read is detected. The step FIFO absorbs 320 surplus steps and als_out holds each beat
       to a fixed latency. The read-length limit, the minimum read-gate gap and the late and overrun rules
       are specified.
     - ``reads_limit``, ``reads_limit_neg`` and ``reads_limit_std`` top-level tests (16 full sectors in one
       read at +5x10^-4, -5x10^-4 and +2x10^-4, then two one-sector reads, every delivered bit against the
       written bits, no late or overrun bit); ``read_late`` and ``read_past_limit`` in ``make test-slip``
       (one read of 24 and of 28 full sectors at +5x10^-4, late beats and the overrun against the model)
   * - R2
     - A stream carries at most two LLRs per cycle, but track 2 delivers 2.001 bits per cycle at
       +5x10^-4, so every track-2 sector ended about 9 cycles late.
     - serious
     - Track-2 beats leave at the later of their due time and one cycle after the previous beat. The latency
       rises at most 10 cycles per sector and recovers in the preamble.
     - latency of every LLR against its own sample in ``reads_limit`` and ``reads_limit_neg``, histograms
       and the largest latency per track from ``make latency-hist``; ``a_due_on_port`` in every top-level
       test (a beat that is not late is on the port from its due time once every earlier beat has left),
       whose harness of the formal manual did not finish
   * - R3
     - Capture at two steps per cycle into one single-port SRAM lost every other step.
     - serious
     - Two 2,048 x 39 single-port macros. Step ``i`` goes to macro ``i mod 2``, so the two consecutive
       steps of a cycle always reach different macros, whichever lane holds step 0 and however many
       cycles issue one step only. APB reads are issued in the setup cycle and only once the capture is
       done, so they never meet a write.
     - ``test-csr`` (every capture word read back against the steps sent, with one- and two-lane cycles
       and step 0 on either lane); ``a_cap_lanes_apart`` and ``a_cap_read_no_write`` in the csr checker;
       ``capture_slip`` and ``capture_rearm`` at the top level (4,096 steps with slip steps read back over
       APB against the model, a capture armed in mid-sector and carried over a short read)
   * - R4
     - A bank swap with a new target left the FIR coefficients equalized to the old target, and an APB
       coefficient write could be overwritten by a delayed LMS update.
     - serious
     - Coefficients are banked with the target and weights, the bank bit travels with every sample, LMS
       writes only its samples' bank, and an APB write to a bank in use gets PSLVERR.
     - ``regs`` top-level test (PSLVERR and no effect on a write to the active bank); ``swap_skew``
       top-level test (two swaps between back-to-back sectors with different targets, bit-exact);
       ``swap_weights`` top-level test (the same swaps with banks that differ in FIR taps, target and
       perceptron weights, and writes to the draining bank refused with no effect); ``als_eq_lms_window``
       and ``als_eq_lms_coef`` proofs of ``make formal`` (an update carries the bank that the filters used
       for its window and changes only that bank); ``a_lms_bank_in_use`` in every top-level test (the
       bank is still active or draining when the update lands, not proved)
   * - R5
     - After a sync miss or a truncated sector nothing consumed the rest of that sector's known bits, so
       every later sector trained against the wrong bits.
     - serious
     - Per-track known-data streams with a first-of-sector flag; the rest of the sector is discarded up to
       the next flag.
     - ``lms_kd_miss`` top-level test (known-data LMS, track 1 misses the mark of the second of three
       sectors, and the third trains on its own known bits); ``kd_underrun`` and ``sticky_events``
       top-level tests (underruns, misses and truncated sectors on both tracks in known-data LMS)
   * - R6
     - Pass 1 gave no LLRs for look-ahead steps, so the alignment FIFOs slipped by 32 entries per span and
       pass 2's last window waited forever.
     - serious
     - Every issued step, padding and look-ahead included, leaves each pass exactly once. Reads end with
       padding steps.
     - ``reads`` top-level test (several reads in a row); ``reads_min_gap`` top-level test (six short reads
       at +5x10^-4 at the minimum read-gate gap); in-order exit assertion in the detector checker;
       ``a_step_fifo_empty_at_read`` (the step FIFO is empty when a read starts) and ``a_al1_empty_at_read``
       (a read's first step, on leaving pass 1, reads its own alignment entry, so no entry of an earlier read
       is left unread) in every top-level test
   * - R7
     - The forward unit of window w+2 overwrote the forward-metric store and reorder buffer of window w
       before they were read.
     - serious
     - The address direction alternates from window to window, and a read precedes the write to the same
       address.
     - ``test-det`` over many consecutive windows with the overwrite assertion
   * - R8
     - The step buffers held about 350 records in all with one read port for three readers per engine.
     - serious
     - One circular buffer of 352 steps per pass, replicated three times, each copy serving two readers.
     - ``test-det`` at full arrival and with gaps, with the buffer overwrite assertion and
       ``a_step_buffer_word`` (every step of a unit's job has arrived and is not overwritten when the unit
       reads the buffer), also in every top-level test. ``test-det`` reports the least margin of any read
       to the arrival that overwrites its job's oldest step: 6 steps, 3 cycles at full arrival, in every
       full-arrival test. The margin is not proved, and the harness of the formal manual did not finish.
   * - R9
     - Acquisition through the interpolator, FIR and decisions had a loop delay of about 16 cycles, leaving
       about 15 degrees of phase margin at the gains needed for 400-bit lock.
     - serious
     - Acquisition takes its error from a 3-tap pre-equalizer on the interpolated reader-2 samples with a
       loop delay of 10 cycles. Tracking uses y2 with a delay of 16 cycles and lower gains.
     - ``lock_pos`` and ``lock_neg`` top-level tests (one read with default noise at +5x10^-4 and
       -5x10^-4 from a random phase, lock time and steady RMS phase error of the loop's phase
       against the channel's true phase); ``make lock`` runs them on 12 seeds each
   * - R10
     - At zero offset with the phase parked on the wrap boundary, jitter crossed it back and forth and added
       hundreds of slip steps per sector.
     - serious
     - Slips are declared only outside [-1/8, 9/8), and the bin is clamped in the guard band.
     - slip spacing assertion in the timing-loop checker; ``wrap_parked`` top-level test (one sector
       with default noise at zero offset, track 2 on the wrap boundary, no slip in the data field)
   * - R11
     - The sink stalls across two sector ends, and the tlast beat could not survive a full buffer.
     - minor
     - A dropped tlast beat is kept in a one-deep register and later sector ends are counted.
     - ``overflow`` top-level test
   * - R12
     - Known data at one bit per cycle per track cannot feed two bits per cycle.
     - minor
     - Two bits per beat and a 64-bit FIFO per track filled ahead.
     - ``lms_kd_fast`` top-level test (known-data LMS over two full sectors at +5x10^-4, every data bit's
       known bit valid and equal to the written bit, no underrun)
   * - N1
     - The track-1 sample needs the track-2 bit after its partner (at tau = 0.9 its largest cross term is
       0.9 c0 b[j+1]), which a step adding a[k] and b[j] does not hold. The model and the RTL shared the
       fault, so they agreed while joint detection lost its gain.
     - serious
     - The step that adds a[k] and b[j] uses y1[k-1] with y2[j], so every cross term of both samples lies in
       the state or the step. Slip steps snap the phase to the bin edge that keeps this exact.
     - ``zero_noise`` and ``zero_noise_offset`` top-level tests (hard decisions equal the written bits)
   * - N2
     - A swap requested between reads waited for the end of a track-1 data field, which a sync miss could
       delay forever, and a swap at track 1's sector end split a track-2 sector when the tracks were skewed.
     - serious
     - A swap applies at once while the read gate is low, and within a read only where the framing of both
       tracks is in idle or preamble. Between sectors that needs the two tracks' sector ends within about
       PRE_DET bits of each other, and otherwise the swap waits for the read gate to fall.
     - swap between reads in every top-level test's set-up; ``swap_skew`` top-level test (swaps requested
       in track 1's data field and between the two tracks' data ends at -5x10^-4)
   * - N3
     - LMS and the track-2 loop could drift against each other, moving the equalizer delay and so the
       phase bin away from the true relative phase.
     - serious
     - Taps 5 and 6 of F11 and F22 are never adapted, which pins the equalizer delay.
     - frozen-tap assertion in the equalizer checker; ``lms_dd`` top-level test (decision-directed LMS
       over two sectors at +5x10^-4, taps 5 and 6 of F11 and F22 read back unchanged)
   * - N4
     - After an overflow, the held tlast beat of sector A could leave after sector B's beats, so the sink
       saw two sectors merged.
     - serious
     - The held beat is written into the first free slot before any later beat, and later beats are dropped
       until the next sector's first beat.
     - ``overflow`` top-level test with the sink resuming while the next sector arrives
   * - N5
     - One known-data underrun shifted every later known bit of the sector by one.
     - serious
     - After an underrun the rest of the sector's known bits are invalid and the stream is discarded up to
       the next first-of-sector flag.
     - ``kd_underrun`` top-level test (track-2 known data stalled in mid-sector with known-data LMS)
   * - N6
     - The step former takes each step's kind and phase bin from the track-1 lane at the FIR input, but the
       equalized samples decide bits written five samples earlier, so for five steps after each slip the
       detector pairs the bits one track-2 bit apart in its cross-track terms.
     - serious
     - Each step takes its kind and bin from the loop decision of its own track-1 bit, five bits after
       the loop made it, and its track-2 sample from a queue in emission order.
     - ``slip_pairing_pos`` and ``slip_pairing_neg`` top-level tests (zero noise at +/-5x10^-4 with
       cross taps of half the own main tap into y1, 37 slips, one in mid-window and one on a sector's last
       bit, hard decisions equal the written bits). Run on the design before the fix, the same tests gave
       no bit errors either, so the cost of the fault was not shown at zero noise.
   * - N7
     - The Mueller-Muller detectors used bare sign decisions, which give a mean of minus the second target
       tap per sample, so the track-2 loop never locked with the fitted target.
     - serious
     - Tracking and the track-1 timing error use decisions shaped by the own target.
     - ``test-model`` lock check on the fitted bank at 0 and +/-5x10^-4; the twin's ``twin-loop``
   * - N8
     - The step that adds a[k] uses y1[k-1], so no step used the sample of the last track-1 bit of a read,
       which was then decided on cross-talk alone and came out wrong in truncated reads.
     - serious
     - Each read closes with a track-1 slip step that carries the last y1 sample and adds a bit that is not
       delivered.
     - ``backpressure`` and ``reset_traffic`` top-level tests; truncated-read check of ``test-model``
   * - V1
     - A track-1 slip on bit 101 of a read leaves bit 96 without its track-2 sample ``y2[E(96)+5]`` in the
       cycle that forms bits 95 and 96, because that sample is emitted only with bit 102 in the next cycle.
       Formed in that cycle, the queue would underflow and every later step would take its sample one place
       early.
     - serious
     - The track-1 side of the step former waits one cycle, so the sample is queued before its step is
       formed. Stamps are unchanged.
     - framing checker (a step lacks its track-2 sample only at a read's end, the queue never overflows);
       ``slip_pairing_neg`` top-level test (37 track-1 slips, bit-exact)
   * - V2
     - Reads at the read-length limit separated by 200 cycles. The backlog of 320 surplus steps, the closing
       step and up to 95 padding steps of the last window need 208 cycles to drain, so each read starts
       about 7 cycles behind the previous one, its last beats turn late from the third read on, and the
       fifteenth overruns the step FIFO.
     - serious
     - After a read the read gate must stay low for at least 50 cycles plus one cycle per two track-2
       slips of the read, 210 cycles at the limit (417 steps at two per cycle), as the interface manual
       gives.
     - ``reads_limit_gap`` in ``make test-slip`` (two reads of 16 full sectors at +5x10^-4 and one of one
       sector, each after the minimum gap); ``reads_min_gap`` top-level test (short reads at the minimum
       gap). The long reads hold about 300 track-2 slips, below the limit of 320, so a read at exactly the
       limit followed by the 210-cycle gap is not tested.
   * - V3
     - A step FIFO overrun in a cycle that forms three steps drops the third. The read then ends at that
       cycle, so the closing step carries the sample of the dropped step's bit. The truncated sector's last
       received bit, which was in the dropped step, never gets tlast, and the bit before it is decided on
       the wrong sample.
     - serious
     - No RTL change was needed, because the case does not arise. The overrun threshold of 506 records
       admits the overrunning cycle whole with its tail and closing steps (at most 511 records), so the
       read ends after that cycle's three steps, with the last flags on its last decided bits. The rule is
       now written out in the framing section. With the threshold lowered to 58 in a copy of the RTL,
       ``reads_limit`` overran in a three-step cycle, kept all three steps and closed both sectors with
       tlast.
     - ``read_past_limit``; ``a_sector_closed_at_end`` (no sector open when a read closes) in every
       top-level test
   * - V4
     - The first step of a read carries the placeholder ``y1[-1] = 0``, which the noise predictor turned into
       ``-n1``, so pass 2 saw a made-up sample where pass 1 used zero.
     - minor
     - The first step of a read keeps ``y1' = 0`` in the noise predictor, as a slip2 step does.
     - noise predictor checker (no y1' on a step without a y1 sample); ``test-nnp`` (short reads, first steps
       of every read)
   * - V5
     - The second-pass text ended draining only when a step of the other bank left pass 2, so a swap between
       reads right after reset left bank 0 draining until the next read and refused every write to it.
     - minor
     - Draining also ends when the pipeline is empty, as in the register section.
     - ``swap_skew`` top-level test (swaps between reads in its set-up)
   * - V6
     - One draft of the predictor's release rule released steps after the last real step out of order and
       up to three in a cycle.
     - minor
     - Only the window rule remains, with one move per slot.
     - ``test-nnp`` (order, exactly-once and depth checks on every step)
   * - V7
     - A LATENCY above about 673 leaves more than 256 beats waiting per track, so beats are dropped with the
       sink ready.
     - minor
     - The LATENCY field is specified up to 600, the requirements' bound.
     - none; values above 600 are outside the specification
   * - C1
     - CTRL.SWAP read back 1 while a swap was pending and CTRL.CAP_ARM read back CAP_BUSY. Firmware that
       changes LMS_EN by a read-modify-write of CTRL wrote them back, so a finished capture was armed again
       and its records lost, or a second swap reactivated the old bank while firmware rewrote it.
     - serious
     - SWAP and CAP_ARM read as zero. STATUS keeps SWAP_PENDING and CAP_BUSY.
     - ``regs`` and ``capture_slip`` top-level tests (CTRL read back against the model); ``test-csr``
   * - C2
     - The capture window was listed as RO, whose writes complete normally, while the error rules gave a
       write to it PSLVERR.
     - minor
     - The window's access type says that a write gets PSLVERR.
     - ``sticky_events`` top-level test (PSLVERR cases); ``test-csr``
   * - C3
     - The capture table armed the capture from cycle ``q + 1`` and took step 0 from cycle ``q``, so a
       data-bit-0 step issued in the cycle of the arm write had two readings.
     - minor
     - The table says that steps reach the capture one cycle after their issue, so a step issued in cycle
       ``q`` is taken.
     - ``test-csr`` (arm at data bit 0 offsets -1, 0 and +1)
   * - C4
     - A read whose real steps end fewer than 4,096 steps after step 0 could still fill the capture with its
       closing and padding steps, against the text that it leaves the capture armed.
     - minor
     - Issued steps are counted with the closing and padding steps, and a done capture can end in them.
     - ``test-csr``; ``capture_rearm`` top-level test
   * - C5
     - The records hold no read step number, so firmware cannot place the detector's windows and warm-ups
       as pass 1 did, and its pass-1 LLRs, the predictor's inputs, differ where a warm-up has not converged.
     - serious
     - CAPPOS holds the read step number of capture step 0 modulo 64, written when step 0 is taken.
     - ``capture_slip``, ``capture_rearm`` and ``capture_1010`` top-level tests (CAPPOS against the model,
       pass 1 repeated from the records read back and CAPPOS equal to the model's pass-1 LLRs of those
       steps, and on 1010 data some LLRs changed by windows moved 32 steps); ``test-model`` capture cases
       (the same repeat on random data, and on 1010 data with the default noise, where the moved windows
       change 529 of 3,968 LLRs); ``test-csr`` (CAPPOS against an independent count);
       ``a_cap_pos_lane0``, ``a_cap_pos_lane1`` and ``a_cap_pos_held`` in the register checker. On the
       design before the fix ``capture_1010`` got PSLVERR at 0x0060, and with the position taken as 0,
       3,738 of 3,968 repeated LLRs differed from the model's.
   * - C6
     - A read aborted in the last 64 data bits of sector ``s`` leaves the first beat of ``s + 1`` at the
       head of the known-data FIFO, and a retry of ``s`` trains on the bits of ``s + 1`` with valid flags set.
     - serious
     - kd ready is low while the read gate is low, both known-data FIFOs and their intake pipe are emptied
       when a read ends, and a first beat met after data bit 0 ends that sector's known bits as an
       underrun and waits for the next sector.
     - ``kd_retry`` top-level test (a read aborted 8 bits before a sector's end, the sector retried, every
       known bit valid and right; on the design before the fix 2,038 of 3,995 track-1 known bits were
       wrong); ``a_kd_ready_gate`` and ``a_kd_flush`` in the framing checker
   * - C7
     - The overrun text ended open sectors as truncated, but the error table set the truncation bit only
       when the read gate falls inside a sector.
     - minor
     - An overrun sets the truncation bit of each track whose sector it ends.
     - ``read_past_limit`` in ``make test-slip`` (STICKY against the model)
   * - C8
     - Row R6 described ``a_al1_empty_at_read`` as an empty alignment FIFO at a read's start, which cannot
       hold, because about 370 entries of the previous read are still there after a 50-cycle gap.
     - minor
     - Row R6 now describes the check that is made.
     - ``reads_min_gap`` top-level test
   * - C9
     - A beat is due at its later bit's stamp plus LATENCY, so the earlier LLR of a track-1 beat leaves
       LATENCY + 1 cycles after its own sample, 601 at LATENCY 600, and a track-2 LLR up to LATENCY + 11.
     - serious
     - A beat is due at the stamp of its earlier LLR, in RTL and model, and LATENCY is specified up to 590.
       Track-1 LLRs leave at LATENCY or LATENCY - 1 and track-2 LLRs at most LATENCY + 10, which is 600 at
       the default. The budget keeps 7 cycles at the read-length limit.
     - latency of every LLR against its own sample in ``reads_limit``, ``reads_limit_neg``,
       ``reads_limit_std``, ``reads_min_gap`` and the limit reads of ``make test-slip``; ``make
       latency-hist`` (largest latency 590 and 600 on tracks 1 and 2 at +5x10^-4, 590 and 590 at
       -5x10^-4, against 591 and 600, 591 and 591 on the design before the fix, where the earlier LLR of
       every track-1 beat left at 591); ``a_due_earlier_bit`` in the output checker
   * - C10
     - The long read of ``reads_limit`` holds about 300 track-2 slips, 20 short of the limit, so the full
       backlog, the 13-cycle margin of the budget and the 210-cycle gap after a read at the limit are not run.
     - serious
     - Reads of exactly 320 track-2 and 320 track-1 slips, each followed by the minimum gap and another read,
       and a read of 336 track-2 slips, one more than the budget admits in the better issue lane.
     - ``read_at_limit`` in ``make test-slip`` (17 full sectors and 3,195 bits of an 18th at +5x10^-4 with
       exactly 320 track-2 slips, then one sector after 210 cycles, every bit once and in order, every beat
       at its due cycle, no late or overrun bit, largest LLR latency 590 and 600); ``read_at_limit_neg``
       (the same at -5x10^-4 with 320 track-1 slips and a 50-cycle gap, 590 and 590); ``read_over_budget``
       (336 track-2 slips) fails and is a known issue: the model makes 370 track-1 beats late by one
       cycle and the RTL none. In that read the RTL's steps take 394 cycles from issue to the exit of
       pass 2 against the model's 395. A check for beats that leave before the model's departure shows the
       same disagreement at the onset of late beats in ``read_late`` and ``read_past_limit``. The model now
       times each pass by the window start rule, and those two pass. Since acquisition runs on every
       preamble, ``read_at_limit`` stops on the slip-spacing assertion before its beat checks, which is open
       (X3). With the window start rule a step of ``read_over_budget`` takes 394 cycles from issue to the
       exit of pass 2, one less than the budget assumes, so its 336 slips make no beat late in the model or
       the RTL, and the test needs a longer read.
   * - C11
     - Track 1 misses the mark of sector ``s`` before any of its known data has arrived, and data bit 0 of
       ``s + 1`` finds no first beat. The RTL kept one skip flag where the model kept a count, so it
       discarded the first beat of ``s`` only, stopped at that of ``s + 1`` and gave it to ``s + 2`` with
       valid flags.
     - serious
     - Sectors whose own first beat was never consumed are counted, the discard passes over that many
       first beats, and a count of 15 holds until the read ends. The RTL keeps the count.
     - ``kd_miss_pending`` top-level test (every known bit against the model at pass 1; on the design
       before the fix the pass-1 records differed from step 75,372 on, where sector 2 carried sector 1's
       known bits as valid, and the test failed with 7,462 errors); ``a_kd_drop_clear``,
       ``a_kd1_drop_step`` and ``a_kd1_drop_held`` with their track-2 twins in the framing checker
   * - D1
     - Known-data LMS, track-2 known data stalled from before data bit 0 of the last sector of a read that
       the gate then truncates. If the count of first beats to discard were not cleared at the read's end,
       the next read's first sector would lose its known bits, and every later sector of that read too.
     - serious
     - The count is cleared when a read ends, together with the known-data FIFOs, in RTL and model.
     - ``kd_count_reset`` top-level test (passes on the design before the fix too, whose skip flag was
       also cleared at a read's end)
   * - D2
     - The text gave a sector whose missed predecessor's beats are still arriving as the example of a data
       bit 0 met with the count not zero, but the missed sector's first beat is taken at the miss, so the
       count is already zero there and the older non-first-head rule applies.
     - minor
     - The example names a counted sector whose own first beat has not yet arrived.
     - none; text only, the outcome is the same
   * - F1
     - A swap applied in the first access cycle of an APB write to the free bank made that bank active, and
       the write, whose error was decided in that cycle, landed in it in the second cycle.
     - serious
     - A pending swap waits through both access cycles of a write to the other bank, in RTL and model.
     - ``als_csr_bank`` proof of ``make formal`` (fails on the old RTL in 6 cycles, proved on the new)
   * - F2
     - A read of about 1,200 cycles, the track-1 sink holding tready low for 2,500 cycles from 300 cycles
       after the gate falls, SWAP 700 cycles after the fall and again 400 cycles later, and writes to the
       old bank every 50 cycles. The drain of als_csr also waited for als_out, so the old bank read
       draining long after both passes were empty, its writes got PSLVERR, and the second SWAP stayed
       pending until about 260 cycles after the stall. A sink that never resumes held the bank for good.
     - serious
     - The drain ends when a step of the new bank leaves pass 2 or the pipeline up to pass 2 is empty,
       in the RTL, the bound checkers and the proof. The model already freed the bank by then. Beats
       waiting in als_out were scaled on entry with LLR_SCALE of DET and read no bank. READ_ACTIVE still
       follows the output streams.
     - ``drain_stall`` top-level test (on the old RTL 46 of 48 writes refused and 186 errors against
       the model, none on the new), ``a_free_bank0_write`` and ``a_free_bank1_write`` in the bank
       checker, and the same property in the ``als_csr_bank`` proof (fails on the old RTL at step 19,
       proved on the new)
   * - K1
     - The acquisition gains and error ran only in the first ACQ_LEN cycles of a read, so every later
       preamble of a read of back-to-back sectors was taken in tracking mode. A loop that had drifted or
       coasted to near half a bit of phase error pulled in slowly or not at all.
     - serious
     - Every track-2 preamble starts an acquisition interval with the same gains, delay and length,
       ``ALS_LOOP_ACQ_START`` cycles after the decision that ends a sector or finds the preamble after a miss.
     - ``reacq_pos``, ``reacq_neg`` top-level tests, ``reacq_closed`` and ``reacq_restart`` cases of
       ``make test-itr``, later sectors in ``make lock``
   * - K2
     - T2_LOCK fell on the first tracking error outside LOCK_THR, so with the default noise it fell 37 to 52
       times per read and the sticky lock-loss bit could be set by chance.
     - serious
     - A lock count with separate lock and loss thresholds (LOCK_DOWN, LOCK_ON, LOCK_OFF in the LOCK
       register) that holds through acquisition intervals.
     - ``lock_pos``, ``lock_neg`` and ``lock_later_*`` in ``make lock`` (no fall after the first rise),
       ``lock_loss_pos``, ``lock_loss_neg`` top-level tests, ``lock_rule`` case of ``make test-itr``
   * - D5
     - A track-2 sync miss is declared on about data bit 161 of the missed sector, so its acquisition
       interval ran on that sector's data, and the next preamble, which the framing was already in, started
       none. A loop that had lost phase was never pulled in on a preamble.
     - serious
     - No interval starts at a miss. An interval starts where the track-2 framing moves from preamble to
       sync after a miss, as well as after each sector's last bit.
     - ``acq_after_miss`` top-level test (passes: one interval starts in the preamble after the miss, 36
       preamble bits after bit 64, none from the missed sector's data, and the next sector has no bit
       error); the start rule itself against the model in ``make test-model`` and the top-level tests
   * - D6
     - With ACQ_LEN 240, inside the stated bound of 247, a loop that lost lock before a sector's end and was
       pulled in on the next preamble had only 17 tracking errors counted before the mark's lock check, so
       the sector set LOCKLOSS with the loop in lock.
     - serious
     - ACQ_LEN + LOCK_ON + PRE_DET / 2 must be at most 256, which leaves LOCK_ON tracking errors before the
       check after either start.
     - ``acq_len_lock`` top-level test at ACQ_LEN 184, the largest the bound allows: passes. Before the
       crosstalk-free acquisition error (X3) the interval on the next preamble moved the pulled-in loop
       about 0.15 bit off, and LOCKLOSS was set at the mark in the model as in the RTL
   * - D7
     - The interface held the lock count through an acquisition interval, but the first ten cycles of an
       interval apply the tracking errors of the cycles before it, which the architecture counts.
     - serious
     - The interface says that the count holds from cycle s + 10 of an interval to 15 cycles after its
       end.
     - ``lock_rule`` and ``reacq_restart`` cases of ``make test-itr`` (lock status per cycle against the
       model, with interval starts among random errors); ``a_lock_hold`` assertion
   * - X1
     - Cross taps into y2 of half the own main tap (15 and 4 against own taps of 29) at -5x10^-4 and zero
       noise. The track-2 slicer and the tracking error used only the own taps, so the track-1 pattern in
       ``y2`` acted as pattern noise on the loop, which lost lock and slipped 162 times in two sectors.
     - serious
     - The track-2 slicer and the tracking error remove the cross-track part estimated from the track-1
       early decisions, with the cross taps weighted by the phase bin as in the branch metrics (sections
       Framing and steps, Timing loop). Track 1 keeps its slicer.
     - ``slip_pairing_pos`` and ``slip_pairing_neg`` top-level tests with the strong-crosstalk bank
       (half the own main tap into y1 and y2)
   * - D8
     - The text put the place whose track-1 decision is missing near bin 15, which holds in tracking only.
       In acquisition a loop word of 0.12 bit per bit and a slip four bits later leave bin 10 and 11/32 of
       d0 in the sample that the track-2 slicer sees.
     - minor
     - The text gives bin 14 or 15 in tracking and up to 27/32 of d0 in acquisition. No design change,
       because acquisition uses its own sign decisions and the residual stays below f0 for d0 <= f0.
     - none, text only
   * - D9
     - Track-2 slicer with the cross term: three samples in a cycle, a track-2 slip in either lane, a
       track-1 slip before the sample and the tail sample of a read. Worked through, only the newest
       track-1 decision of a normal place can be missing, as the text states.
     - none (held)
     - none needed
     - ``slip_pairing_pos`` and ``slip_pairing_neg`` top-level tests with the strong-crosstalk bank
       (framing flags of every pass-1 step against the model)
   * - D10
     - Tracking error with z = y2 - x2 and the 16-cycle loop delay, and one wrong track-1 decision entering
       three places. Worked through, the decisions and z are ready together and a wrong track-1 decision
       shifts at most three track-2 slicer inputs by twice the cross tap.
     - none (held)
     - none needed
     - ``lock_pos`` and ``lock_neg`` top-level tests (steady RMS phase error), ``make lock``
   * - X2
     - Default bank and noise, start phase near the wrap (0.9 to 1.0 of a bit). With the cross-track part
       removed from the tracking error, the loop settles about 0.1 bit off the true phase in the 2T
       preamble and returns only in the data field, so ``lock_neg`` seed 76 of ``make lock`` locks at bit
       496. Removing it from the slicer alone keeps the old lock times but leaves the strong-crosstalk loop
       unlocked.
     - serious
     - ACQ_KI defaults to 4 (LOOP register, interface manual). The model shows the phases near the wrap
       as the starts farthest from the loop's start phase of 0.5 bit. The first acquisition interval pulls
       them almost half a bit, and with ACQ_KI 5 the integrator took most of that pull (-11,936 units at
       preamble bit 80 of seed 76, where the offset is -8,389, and -11,456 on ``lock_pos`` seed 55, where
       it is +8,389). Tracking then walked the phase away before it unwound the integrator. With ACQ_KI 4
       these are -6,048 and -5,824 (``make loop-lock``). Seed 76 then locks at bit 254, and the worst of
       ``make lock`` is 254 bits and 0.0312 bit. Shorter intervals alone (ACQ_LEN 40 to 60) gave 378 to
       388 bits in the model, and 30 lost lock on seed 74. A bias of the cross-track estimate near the wrap
       (bin clamp, snapped slip form) was not examined.
     - ``make lock``, ``make loop-lock``
   * - X3
     - Default bank and noise, later sectors of a three-sector read. The acquisition interval of a later
       preamble can move an already locked loop by more than 0.2 bit, and T2_LOCK falls while tracking
       pulls it back. With ACQ_KI 5 this happened on ``lock_later_neg`` seed 71 in the RTL. With ACQ_KI 4
       the model shows it in 3 of 24 three-sector reads on the seeds of ``make lock`` (seeds 61, 77 and 79,
       110 to 270 bits into a later preamble), none of them in a read that ``make lock`` runs. In the long
       zero-noise read of ``read_at_limit`` two slips come less than 64 bits apart and the slip-spacing
       assertion stops the run. The same excursion near the wrap is the likely cause,
       but it was not analysed.
     - serious
     - The cause is the track-1 preamble, a tone of the same frequency, which reaches reader 2 through the
       cross-track response and moves the lock point of the acquisition error by up to about 0.2 bit. The
       acquisition error now takes reader 2 less the track-1 part seen through reader 1 (XACQ of TONE),
       and each interval starts with the preamble tone estimate (rows T1 to T11).
     - ``make lock`` (seeds 61, 77 and 79 in the later-sector reads, no fall of T2_LOCK in 54 reads),
       ``make loop-lock`` (no fall in 24 model reads); the slip spacing of ``read_at_limit`` is now kept
       by the slip guard (G1)
   * - D3
     - A truncated read at +5x10^-4 whose last five track-1 bits hold a track-2 slip ends with a tail slip2
       step carrying track 2's last received bit. The interface stamped a slip bit with the next track-1
       bit, here the closing step's bit, whose sample lies after the read, while the framing gives the
       tail step the stamp of the step before it, so the tlast beat's due cycle had two readings one cycle
       apart.
     - serious
     - A slip bit in a read's tail step takes the stamp of the step before it, the read's last intake
       cycle, in both manuals.
     - ``tail_slip_trunc`` top-level test (passes): six truncated reads at +5x10^-4 with the gate falling 1
       to 5 track-1 bits after a track-2 slip in track 2's data field, each ending with a tail slip step,
       every beat's due cycle against the model
   * - D4
     - The budget said a beat turns late at a step backlog of 168 cycles, but a beat whose two bits share
       a stamp is on time there and turns late at 169.
     - minor
     - The text gives 168 for beats whose bits are a cycle apart and 169 for beats whose bits share a
       stamp. The late rule itself is unchanged and exact.
     - ``read_late`` in ``make test-slip`` (late beats against the model)
   * - W1
     - The closing step adds track-1 bit ``a[N-5]``, whose early decision would be taken on ``y1[N]``,
       a sample after the read. Its ED1 was left open, so the record and ``D(n)`` could differ between
       the RTL and the model where the closing step lies before step ``64w + 96`` of a read's last window.
     - minor
     - ED1 of the closing step is 0. The step record table gives ED1 as ``A^[k+5]``, the slicer decision
       on ``y1[k+5]``, and ED2 as the decision on the step's own y2 sample.
     - ``a_step_early_decisions`` in the framing checker on every issued step of the top-level tests,
       ``a_warm_start`` in the detector checker, and every pass-1 record of the top-level tests against
       the model's with its samples and early decisions, ED1 of every closing step checked to be 0. The
       read ends were run in ``zero_noise`` and ``ber_26`` (closing step alone after full sectors),
       ``reads``, ``backpressure`` and ``reset_traffic`` (sector truncated by the gate),
       ``tail_slip_trunc`` (tail slip2 step), ``tail_slip1_trunc`` (bit ``N - 6`` formed as a slip1 step),
       ``read_past_limit`` (overrun), and ``slip_pairing_pos`` and ``slip_pairing_neg`` (a track-2 and a
       track-1 slip on a sector's last bit). The two tail tests hold closing steps in the first and in the
       second half of the last window.
   * - W2
     - The double-precision twin had no stated penalty. The fixed-point branch metric is shifted right by
       BM_SHIFT, so one WARM_PEN weighs twice as much against the branch metrics at BM_SHIFT 3 as at 4,
       and the twin would weigh the same warm-up start differently from the pass it is compared with.
     - minor
     - The twin charges ``WARM_PEN * 2^BM_SHIFT`` per differing state bit, in squared samples at the
       fixed-point sample scale.
     - ``make ber`` with the twin in the detector windows (``TOP_PLUSARGS``, ``+twin_windows``) at
       BM_SHIFT 4 with WARM_PEN 48 and 24, and at BM_SHIFT 3 with WARM_PEN 48, which weighs the same as 24
       at BM_SHIFT 4. Every pass-2 BER is within 10% of the twin's, with LLR_SHIFT raised by one at
       BM_SHIFT 3. The error counts of these reads do not change with WARM_PEN in the RTL or in the twin,
       so the penalty rule itself is not tested by them.
   * - G1
     - The first text of the slip guard wrote the track-2 slip as a branch of its own, so a slip bit
       emitted only the slip sample. With tau just above 9/8 and the loop word at +8,389, the partner of
       the slip bit was never emitted, the two samples came ``2 - w`` apart, and every later step would
       have taken the wrong track-2 sample.
     - serious
     - A slip bit emits the slip sample and then its partner, as before the guard, and only then sets
       the guard count to 63.
     - ``als_itr_nco`` proof of ``make formal`` (samples 1 to ``1 - w`` apart, the sample count matching
       the kinds), ``make test-itr``, ``slip_pairing_pos`` and ``slip_pairing_neg``
   * - I1
     - With TRK_KI2 of four bits the slow gear could not equal the fast gear for TRK_KI above 7, so the
       stated setting that keeps the earlier loop did not exist for the usable TRK_KI up to 10.
     - minor
     - TRK_KI2 is five bits (0 to 31), and every value is accepted with sums wide enough for the clamp.
       Only TRK_KI2 equal to TRK_KI + 8 gives the earlier loop exactly.
     - ``make test-model`` (gear rule against a separate implementation on random GEAR values),
       ``make test-itr``
   * - I2
     - An integrator held within 2^23 - 1 gives ``I >>> 8`` of -32,768 at the negative limit, one below
       the earlier limit of -32,767, so a clipped read left the loop word one unit low.
     - minor
     - ``I`` is held within 2^23 - 256.
     - ``a_integrator_range`` in the timing-loop checker, ``make test-itr``
   * - I3
     - An interval that starts less than six cycles after the previous one ends had two readings, because
       acquisition errors and tracking errors of cycles before it fell due in the same cycles.
     - minor
     - A cycle that applies an acquisition error drops any tracking error due in it, and only applied
       tracking errors count toward GEAR_LEN and the lock count. The gear count rule of RTL and model
       differed for intervals shorter than 10 cycles until row H3 gave them one rule.
     - ``make test-itr`` (``short_reads``, ``reacq_restart``, ``gear_short_hold`` and
       ``gear_short_open`` with ACQ_LEN 4 to 9, loop word per cycle against the model)
   * - T1
     - A tone block of LEN 0 was still formed, and its empty sums gave the largest estimate, so every
       interval kicked a locked loop by 37/64 bit. Constant reader samples gave the same.
     - serious
     - LEN 0 gives no estimate and no hold, and a kick needs ``max(|U|, |V|) >= 2048`` besides
       ``|e| >= THR``.
     - ``make test-model`` (LEN 0, constant samples), ``tone_fields`` in ``make test-itr``
   * - T2
     - TONE reset to the estimate off, which leaves the hang-up at half a bit (608 bits in the model
       against 400) and the falls of X3 at the reset values.
     - serious
     - TONE resets to 0x04100805 (EN, XACQ, THR 8, LEN 16, CROSS 4).
     - ``make lock``, ``make loop-lock``, ``make loop-hangup``
   * - T3
     - The kick goes through the loop word, which the NCO adds once per emitted sample, so a slip inside
       the four kick bits adds or drops one share.
     - minor
     - Kept. The manual states that a kick across the wrap moves ``tau`` by three to five shares, and
       the acquisition error after the hold takes out the rest.
     - ``make loop-hangup`` (lock from 0.375 to 0.625 bit)
   * - T4
     - A kick already due landed inside the block of a restarted interval and moved the new estimate.
     - minor
     - A start cancels a block that has not ended and an estimate in progress. A framing start cancels
       the kick only up to ``b + 4``, because the loop learns of it in stage 9 of its cycle, after the
       words of later kick cycles are formed.
     - ``make test-model``, ``tone_restart`` in ``make test-itr``
   * - T5
     - The hold did not say which errors it covers across a restart, so RTL and model could hold
       different cycles.
     - minor
     - The hold follows the intake cycle of each error: the errors of cycles ``s`` to ``b + 14`` are
       neither applied nor counted.
     - ``make test-itr`` (hold and kick assertions of the timing-loop checker)
   * - T6
     - A read end or a reset during a block or a hold was not covered.
     - minor
     - A read start cancels every block, hold and kick, a kick is applied only in the read of its block,
       and reset clears the sums, the hold and the kick.
     - ``make test-model`` (read ends at ``b + 2`` and ``b + 12``), ``make test-itr``
   * - T7
     - The half-bit kick mode kicked small errors past zero with the default THR.
     - minor
     - The mode was dropped. EN alone turns the estimate on.
     - none needed
   * - T8, T9
     - The stage plan left the estimate one stage late, and XACQ put the crosstalk-free sample in series
       with the pre-equalizer.
     - minor
     - The fold is taken from the sign of ``C S`` without an adder, two vectoring steps per stage, and
       the kick word is registered. The pre-equalizer moved one stage, and the acquisition error keeps
       its delay of 10.
     - ``tone_kick`` in ``make test-itr`` (kick words against the model), ``make synth SYNTH_TOP=als_itr``
   * - T10
     - The twin has no tone estimate.
     - minor
     - Open, listed in the README.
     - none
   * - T11
     - The kick and the values of ``e`` were not written exactly.
     - minor
     - ``w = clamp((I >>> 8) + P + Kq)``, ``Kq = (-e) << 16``, and ``e`` takes 16 odd values up to 37.
     - ``make test-model`` (angle against a separate implementation on 200,000 vectors)
   * - T12
     - A read that ended between ``b + 3`` and ``b + 10``, with the next read starting by ``b + 12``,
       put one or both kick shares into the first words of the next read in the RTL. The manual's rule
       that a start after ``b + 4`` leaves the kick could be read as covering read starts, against the
       rule that a read start cancels every kick of the read before.
     - minor
     - The b + 4 rule names framing starts only. The tone unit takes the read age at the intake and
       drops a share unless its read started at or before ``b``.
     - ``tone_read_gap`` and ``tone_restart`` in ``make test-itr`` (loop word of every read cycle
       against the model), ``a_kick_in_read`` in the timing-loop checker
   * - B1
     - The detector cannot tell a burst from a real phase error, and a retriggered hold had no bound. With
       a hold on single errors above 128, a half-bit step at bit 300 of the second preamble (``lock_loss``)
       kept the hold alive, T2_LOCK fell 1,103 to 1,659 cycles after the step or never, and the phase
       returned within 0.1 bit only 2,000 to 3,000 bits late.
     - serious
     - A hold ends after ``4 MAX`` intake cycles (256 with the defaults), and no hold starts again until
       a tracking error leaves the decaying sum at or below the threshold. An error dropped by the hold
       counts as one outside LOCK_THR, so T2_LOCK falls as without the hold. The defaults were checked on
       the ``lock_loss`` reads. A half-bit step still starts holds, because the errors near half a bit
       are large and of either sign, so the phase returns within 0.1 bit 1,291 to 1,497 bits after the
       step against 653 to 749 without the hold (``make loop-burst``, four seeds).
     - ``lock_loss_pos``, ``lock_loss_neg``; ``burst_hold`` in ``make test-itr`` (holds cut at ``4 MAX``),
       checker assertion on the longest hold; loss reads of ``make loop-burst``
   * - B2
     - A burst over a later preamble's acquisition interval is not held, because acquisition errors never
       are. With sigma 40 on the first 320 bits of the second preamble at +5x10^-4 and default noise, seeds
       99, 51 and 52 took one or two extra track-2 slips, all in the preamble before the mark, so the mark
       frames the data field and every bit of the sector arrives. T2_LOCK is clear at the mark, so LOCKLOSS
       is set for that sector, and the phase error stays above 0.1 bit up to about sector bit 1,300.
     - none
     - None needed for the first invariant. A burst over a preamble can set LOCKLOSS and leave the first
       bits of the data field off phase, which the interface manual states.
     - planned: a top-level test with a sigma-40 burst over a later preamble's interval (every bit of the
       sector once and in order)
   * - B3
     - Read ends, read starts and reset were not given for the hold. A hold still running at a read end
       could hold the first tracking errors of the next read, and the hold counter had no rule for a clear
       during a hold.
     - serious
     - A read start and reset clear the sum, the hold, its length count and the bar. A hold is counted once,
       in the cycle it starts, and a hold running at a clear of HOLDCNT is not counted again.
     - ``burst_hold`` in ``make test-itr`` (bursts over the last 100 cycles of every read, reads started
       while a hold runs, per-cycle outputs and T2_LOCK against the model)
   * - B4
     - The hold cannot drop errors formed before the detecting error reaches the loop, because the loop sees
       an error of intake cycle ``x`` only in cycle ``x + 16``.
     - minor
     - The architecture manual states that the hold drops the detecting error and every later one, and
       that the errors of earlier cycles are applied.
     - ``wrap_noise_burst``, ``wrap_noise_burst_low``; wrap reads of ``make loop-burst``
   * - B5
     - The bound, HOLDCNT and the bar had no common definition of a hold. At LEN 2, MAX 9, a trigger in
       ``m``, ``B`` at or below ``16 THR`` in ``m + 1`` and ``m + 2`` and above it from ``m + 3`` on, HOLDCNT
       counted a second hold in ``m + 3`` while the cut still came in ``m + 35`` from the first start, and
       at LEN 0 every trigger counted as a hold of its own, so the bound of ``4 MAX`` from a hold's start
       never acted.
     - serious
     - A hold is an unbroken run of held cycles. A trigger right after a hold's last cycle extends it, the
       cut comes ``4 MAX - 1`` cycles after the hold's start (in the start cycle for MAX 0), the cycle
       after a cut is never held, and only a cut bars. HOLDCNT counts a hold once and counts no
       extension.
     - ``burst_retrigger``, ``burst_after_end``, ``burst_at_len``, ``burst_len_zero`` and the other
       scripted ``burst_`` cases of ``make test-itr`` (held cycles, HOLDCNT pulses and loop word of every
       cycle against the model, hold count worked out by hand), ``a_burst_bound``, ``a_burst_bar``,
       ``a_burst_start_once`` in the timing-loop checker
   * - B6
     - Checkers fired on legal register writes between reads. With GEAR_LEN 300, a read that took the gear
       count to 300, and GEAR_LEN written below 200 900 cycles after the read gate fell,
       ``a_gear_limit`` failed in the cycle after the write. With BURST at EN 1, THR 30, LEN 200, MAX 255,
       a read that ended in a hold, and LEN 2, MAX 1 written 900 cycles later, ``a_burst_bound`` failed.
       ``a_acq_interval`` failed in the same way when ACQ_LEN was lowered while the interval of a framing
       start late in the read still counted down. Each compared state left by the last read with a limit
       that software may change between reads, while a read start clears that state.
     - minor
     - The checkers judge the read only. The gear count stays at or below GEAR_LEN in a read whose
       GEAR_LEN is unchanged since its start, a held cycle lies less than ``max(4 MAX, 1)`` cycles after
       its hold's start in a read whose MAX is unchanged, and the acquisition mode is checked in read
       cycles.
     - ``gear_len_write``, ``burst_max_write``, ``acq_len_write`` in ``make test-itr``
   * - B7
     - LEN 0 and MAX 0 or 64 under a burst with ``B`` above ``16 THR`` in every tracking cycle from ``m``.
       The hold's last cycle is both its cut cycle and the cycle in which LEN 0 ends it after its last
       trigger. The first text of the definition said that only a cut bars and that a hold that runs out
       bars nothing, so it did not decide the bar, and under one reading the trigger in the next cycle
       extended the hold past its bound.
     - serious
     - A hold still held in cycle ``s + 4 MAX - 1`` (cycle ``s`` for MAX 0) is cut there, also where its
       last trigger and LEN would end it in that cycle. Only a hold that runs out before its cut cycle bars
       nothing.
     - ``burst_len_zero`` and the MAX 0 and MAX 64 cases of ``make test-itr``; ``a_burst_bound``
   * - B8
     - LEN 2, MAX 9 with ``B`` above ``16 THR`` in ``m`` to ``m + 34``, at or below it in the cut cycle
       ``m + 35`` and above it from ``m + 36`` (and MAX 1, LEN 255 with the dip in the cut cycle ``m + 3``).
       The text did not say whether the cut cycle lifts the bar. If it did, the trigger in ``m + 36``
       extended the cut hold past its bound.
     - serious
     - Only a tracking cycle later than the cut cycle lifts the bar, so the cycle after a cut is never held
       and a cut hold is never extended.
     - cut-cycle cases at LEN 2, MAX 9 and LEN 255, MAX 1 in ``make test-itr``; ``a_burst_bar``
   * - B9
     - A hold running when the read gate falls in cycle ``g``. The tracking errors of the read's last
       intake cycles fall due in ``g`` to ``g + 15``, and "counted in intake cycles of the read" gave them
       no rule, so the errors applied at the read's end and the hold's end were open.
     - serious
     - The manual names the cycles in which the hold decides, from a read's first cycle to the second cycle
       after the gate falls, and states that the next read start ends a running hold.
     - gate-fall case of the scripted ``burst_`` cases in ``make test-itr`` (loop word and holds of every
       cycle against the model)
   * - B10
     - A hold starts in ``s`` and a write clears HOLDCNT a few cycles later. "Counts each hold once, in the
       cycle that starts it" and "within eight cycles" allowed a design in which the clear removed the
       count and one in which it kept it.
     - serious
     - The interface manual gives the one cycle in which HOLDCNT counts a hold and states that a clear in
       that same cycle keeps the count.
     - ``holdcnt_clear`` (a clear of HOLDCNT completing from 3 cycles before to 9 cycles after each of 13
       holds' count cycle, every read against the model and the rule)
   * - B11
     - MAX 0, LEN 16 and one trigger in ``m``. The architecture manual holds cycle ``m``, drops its error,
       sets the bar and counts one hold, while the register text gave MAX as a bound of zero cycles.
     - serious
     - The interface manual gives MAX 0 as a bound of one cycle.
     - MAX 0 case of ``make test-itr``
   * - B12
     - THR 56, ``B(m)`` 200 and ``|et(m)|`` 150 give ``B(m + 1)`` of 338, below 896, so no trigger, while
       the register text described LEN as the cycles held after the last error above THR. EN had a reset
       value but no bit.
     - serious
     - LEN is the number of cycles held after the last tracking cycle whose ``B`` exceeds ``16 THR``, and
       EN has its bit in the register text.
     - single-error and EN 0 cases of ``make test-itr`` (no hold)
   * - B13
     - BURST written during a running hold, MAX from 64 to 1, had no stated outcome.
     - serious
     - The manuals state that the fields are used as they stand in each cycle, so a lower MAX cuts a hold
       already past the new bound.
     - MAX-lowered case of ``make test-itr``
   * - B14
     - Cases the definition decides, worked through by the review: a trigger in ``m + LEN + 1`` (one
       hold, cut in ``m + 35`` at MAX 9), a trigger in ``m + LEN`` (an extension, not counted), LEN 0 with
       ``B`` alternating (one-cycle holds, HOLDCNT up by one every two tracking cycles, no cut), LEN 16 with
       triggers 18 cycles apart (17 of 18 cycles held, no cut, no bar), holds over an acquisition interval
       at LEN 255 and 16, and the bar after a cut with ``B`` high throughout or with one dip.
     - none
     - None needed. The bound limits each hold and not the share of held cycles, which the README lists
       as a known issue.
     - scripted ``burst_`` cases of ``make test-itr``; holds over an acquisition interval only at random
       in ``burst_hold``
   * - L1
     - Upper limits alone cannot keep the loop stable, because a proportional gain that is too small for
       its integral gain fails as well. With every other field at reset, TRK_KP 0, 3 and 6 gave 35, 33 and
       23 track-2 slips against the channel's 12 in three reads at +5x10^-4, and TRK_KP 7 a steady RMS
       phase error of 0.094 to 0.121 bit. Each extra slip repeats or drops a track-2 bit.
     - serious
     - The proportional fields have lower bounds as well (ACQ_KP 12, TRK_KP 9), so the weakest damping
       that the register admits is the integral fields at their largest with the proportional fields at
       their smallest, and that corner is run.
     - ``make loop-gains`` (proportional fields written as zero, integral fields as all ones),
       ``config_values`` (the clamped LOOP and GEAR read back against the model), ``a_loop_gain_range``
       in the csr checker
   * - L2
     - The usable gains that the interface manual gave failed alone. TRK_KI 10 gave an RMS phase error of
       0.30 bit and slips of both tracks in the data field, TRK_KI 4 gave 0.055 to 0.07 bit, TRK_KI2 12 and
       above passed 0.1 bit in the slow gear long after lock, TRK_KP 11 passed 0.1 bit late in a read, and
       TRK_KP 12 slipped.
     - serious
     - The ranges come from a sweep of the bit-exact model: ACQ_KP 12 to 13, ACQ_KI 0 to 5, TRK_KP 9 to 10,
       TRK_KI 0 to 3 and TRK_KI2 0 to 10. TRK_KI2 11 with TRK_KP 10 passed 0.1 bit in the second data field
       of one read. The lock time is taken from the last bit with a phase error above 0.1 bit, so an
       excursion in the slow gear fails it, and so does a slip after lock, whose phase error passes half a
       bit.
     - ``make loop-gains``; ``acq_max_gain_top`` (every gain field written all ones, every bit once, in
       order and right)
   * - L3
     - The ranges are in shift units, but the tracking gain also scales with the own-tap energy of the
       target and the acquisition gain with PREEQ. A target of a quarter of the default energy with TRK_KP
       10 acts as TRK_KP 8 on the default target, which misses the phase error limit, and one of four times
       the energy acts as TRK_KP 12, which slips. Worked from the scaling rule of the architecture manual.
     - serious
     - Open. The interface manual states that the ranges hold for the default target and PREEQ. A loop
       gain that does not depend on the target needs a change of the loop, listed in the README.
     - none yet; ``make loop-hangup`` with banks of scaled targets (planned)
   * - L4
     - ACQ_LEN takes every value. With ACQ_LEN 1023, ACQ_KI 5 and ACQ_KP 0 or 4 the acquisition error runs
       over the preamble, the mark and the data, the RMS phase error is 0.10 to 0.15 bit, and in one read
       a track-2 slip in the data field never came, so every later track-2 bit was one place off.
     - serious
     - The lower bound of ACQ_KP removes these gains. ACQ_LEN itself is not limited. With ACQ_LEN 1023 at
       the largest gains and at the weakest damping of the ranges the steady RMS phase error stays at most
       0.0385 bit with no fall of T2_LOCK, but the interval of 2,046 bits keeps the phase error above 0.1
       bit until up to bit 2,138, so the lock time is met only with ACQ_LEN within the bound of the
       architecture manual (``ACQ_LEN + LOCK_ON + PRE_DET / 2`` at most 256). Whether the slips stay right
       at ACQ_LEN 1023 was not counted. Open, listed in the README.
     - ``make loop-gains`` (corners with ACQ_LEN 184)
   * - L5
     - GEAR_LEN 0 puts a whole read in the slow gear, so the TRK_KI2 limit must also lock on the first
       preamble alone. The single gear (TRK_KI2 = TRK_KI + 8) needs the TRK_KI2 limit to be the TRK_KI
       limit plus 8.
     - minor
     - GEAR_LEN 0 with TRK_KI2 at its limit is a corner of the sweep. The TRK_KI2 limit of 10 allows the
       single gear for TRK_KI up to 2 only, because TRK_KI2 11 failed in the slow gear, and the interface
       manual says so.
     - ``make loop-gains`` (GEAR_LEN 0, weakest damping)
   * - L6
     - With every gain field at its smallest value and TRK_KI 0, the fast gear is too slow to take out the
       frequency error that the acquisition interval leaves, and two of the 24 reads of ``make
       loop-lock`` (seeds 56 and 60 at +5x10^-4) locked only after 716 and 1,088 bits.
     - serious
     - TRK_KI has a lower bound of 1, with which the worst of those reads locks in 110 bits.
     - ``make loop-gains`` (every field written as zero)
   * - H1
     - Zero noise at +2x10^-4 (``all_transition``, ``long_runs_t1``). The 81 units at the first 1010 field
       were read at its first bit, but the tracking errors of the preamble's end and the sync mark are
       applied 16 cycles later, in the fast gear, so the field coasts on +209 to +221 units against the
       bound of 114. The hold alone keeps that value into the second field (+230 and +240 units), whose
       phase passes half a bit, and 512 and 576 pass-1 track-2 bits stay wrong.
     - serious
     - Open (README). ``make loop-freq`` also reads ``I`` at bit 64 of each 1010 field. A correction of
       ``I`` by the kick, which took the phase found at a later preamble for the coast of one sector, made
       the second fields coast on +23 to +35 units, but it was removed after rows N1 and N2. The first
       field of a read is left at +209 to +221 units, because the fast gear is still moving when the last
       tracking errors of the header are applied, and the hold carries that value into the second field.
     - ``make loop-freq`` (fails on the 1010 fields), ``make twin-alltrans``; ``all_transition`` and
       ``long_runs_t1`` still fail (README)
   * - H2
     - T2_LOCK of the start cycle cannot be read when the loop learns of a later start, and T2_LOCK can
       change in ``s`` to ``s + 9`` from tracking errors of cycles before ``s``. At a read start the
       lock register still holds the previous read's value.
     - serious
     - The choice is made from T2_LOCK after the tracking errors applied up to ``s - 1``. The loop learns
       of the start only when its first acquisition error falls due in ``s + 10``, so it keeps the last
       eight values of T2_LOCK, and clears them at a read start. The interval of a read start and a start
       reported late from the read before therefore always acquire the frequency.
     - ``a_fhold_choice`` and ``a_fhold_read_start`` in the timing-loop checker; ``make test-itr``
       (``reacq_restart``, ``lock_rule``, ``fhold_reacq``, ``gear_short_hold``, loop word per cycle against
       the model)
   * - H3
     - A restart inside an interval can change the choice, and the proposal left open which choice the
       acquisition errors of the first start take and how the gear count moves, where the RTL's rule
       (cleared in every acquisition cycle) and the model's (restarted at an interval's end) differed.
     - serious
     - Every acquisition error follows the choice of the latest start at or before its own intake cycle.
       The gear count is cleared at a read start and in every cycle in which an acquisition error of an
       interval without the hold falls due, in the manual, the model and the RTL.
     - ``make test-itr`` (``reacq_restart``, ``gear_short_hold`` and ``gear_short_open``, ACQ_LEN 4 to 9,
       other GEAR values, FHOLD 1 and 0), ``make test-model`` (gear rule against a separate
       implementation with the hold)
   * - H4
     - FHOLD at GEAR[28] with reset 1 is cleared by every existing writer of GEAR: the register header's
       helper, the timing-loop testbench, the model's write mask and ``run_twin``.
     - serious
     - The helper takes FHOLD, the model mask is 0x13FF001F, and the testbench, ``run_twin`` and the
       register table take the reset value 0x13FF0005. ``config_values`` writes 0x012C0008 and so runs
       the top level with the hold off.
     - ``regs`` and ``config_values`` top-level tests, ``make test-model`` (GEAR reset and write mask),
       ``make test-itr`` with both values of FHOLD
   * - H5
     - After a loss T2_LOCK can rise again before the next preamble, so that interval holds the
       frequency instead of acquiring it.
     - none
     - Stated in the manual. The slow gear leaves ``I`` near its value before the loss, and ACQ_KP and
       the kick pull in the phase.
     - ``lock_loss_pos``, ``lock_loss_neg``, ``reacq_pos``, ``reacq_neg``, ``make loop-lock``,
       ``make loop-hangup``
   * - N1
     - The correction of ``I`` by a kick on an interval with the frequency hold (``-7 e`` units, the
       frequency error of a one-sector coast whose phase ends ``e/64`` bit off) took a phase step for a
       coast. A half-bit step at bit 16 of a later preamble at zero noise and +2x10^-4, seeds 101 to 104,
       with a 1010 track-2 field after it: every estimate was -31, ``I`` moved by 217 units to +152 to +229
       units off, and the field's phase reached 0.43 to 0.50 bit by its end, past half a bit on two seeds,
       against 0.03 to 0.12 bit without the correction. With the default noise at +5x10^-4 and random data
       ``I`` went from within 40 units to up to 385 units off and was still outside 114 units 8,000 bits
       into the field.
     - serious
     - The correction was removed from the RTL, the model and the manual. The kick corrects the phase
       alone, as before. A sector written on its own can start with such a step, so the estimate cannot
       tell a coast from a step.
     - ``make test-itr`` (loop word against the model), ``make loop-freq``, ``make twin-alltrans``
   * - N2
     - A coast that passes half a bit folds the estimate, and the correction then drove ``I`` away from
       the offset. On the ``all_transition`` read at -2x10^-4, +5x10^-4 and -5x10^-4 the first field
       coasted on +699, -745 and +1,241 units, and the correction moved ``I`` 119 to 189 units the wrong
       way, so the second field coasted further than without it (1.89 bits against 1.48 at -2x10^-4).
     - serious
     - The correction was removed (N1). The first field's coast at every offset stays open: the 1010 reads
       at offsets other than +2x10^-4 lose bits in both fields (README).
     - planned: ``make loop-freq`` and ``all_transition`` at -2x10^-4 and plus or minus 5x10^-4
   * - M1
     - Zero noise at +5x10^-4 with PRE_DET 0, SYNC_WIN 0 and SYNC_TOL 0, a track-2 mark that is never
       written, ACQ_LEN 0 and the tone estimate off. Every second track-2 bit is a miss, and a slip cycle
       decides three bits, which can hold a miss, a preamble bit and a second miss. The framing gave one
       miss pulse per cycle, so MISSCNT2 and the known-data discard count took one step for such a cycle,
       and a miss followed by a mark found in the same cycle was not counted at all.
     - moderate
     - The framing passes the number of misses of the cycle (at most one on track 1 and two on track 2).
       MISSCNT1 and MISSCNT2 add it with saturation, and the discard count adds it and holds at 15. A cycle
       holds at most one sector end, and one mark found because 36,864 data bits follow it. The framing
       checker asserts both miss bounds and the sector-end bound. The preamble pulse to the loop stays one
       per cycle, which starts one acquisition interval.
     - ``sync_miss_slip`` top-level test (MISSCNT1, MISSCNT2 and the discard count against the model and
       against the framing rule applied to the written bits)
   * - P1
     - With 1010 on both tracks near half a bit the rounding of the Farrow and of y2 favours the inverse
       track-2 pattern in every step. The inverse state starts in effect only 3 ``WARM_PEN`` above the early
       decisions' state, not 4, because its oldest track-2 bit reaches the first forward warm-up step only
       through the small reader-1 cross tap. A detector probe with a set bias per step inverts an inner window
       above 3 ``WARM_PEN`` / 128 per step (1.09 to 1.12 at 48, 1.47 to 1.50 at 63).
     - serious
     - ``WARM_PEN`` resets to 63, the top of its 6-bit field. On 96 forced-phase reads of the narrow channel 25
       were wrong at 48 and 1 at 63. A wider field keeps the spread figures (127 gives a start spread of 508)
       but was not taken.
     - ``alltrans_both``, ``alltrans_late_neg`` (pass at 63), model runs outside the make targets (README)
   * - P2
     - In a read's last window ``D(64w + 96)`` is state 0 and the padding steps have zero branch metrics, so
       the backward warm-up gives no start metric at any ``WARM_PEN``. Only the forward start remains, and the
       probe inverts a full last window above 0.66 to 0.75 per step at 63. This is the one forced read of the
       96 that stays wrong.
     - serious
     - open (README known issues)
     - planned: a top-level read with 1010 on both tracks that ends in the half-bit band
   * - P3
     - When the last window holds fewer than 32 real steps, the backward warm-up of the window before it also
       runs over padding, and the probe inverts that window whole at 0.62 per step at 63.
     - serious
     - open (README known issues)
     - planned: the read of P2 ending 8 to 24 steps into its last window
   * - P4
     - Noisy random data. From 48 to 63 a start metric rises by at most 60, so an LLR moves by at most 120
       (3.75 output steps at LLR_SCALE 8). On seed 41 at 26, 28 and 30 dB the pass-1 LLRs of the model are
       identical at 0, 48 and 63.
     - minor
     - none needed
     - ``make ber`` at 63: every count equal to that at 48
   * - P5
     - A burst of slicer errors at a warm-up start now weighs up to 252 instead of 192. Inside the band, wrong
       early decisions at both starts of a window invert it below the limit of P1, so a larger penalty makes
       wrong decisions count for more there.
     - moderate
     - none; the slicer's error rate inside the band at 26 dB was not measured
     - planned: a detector test with the track-2 early decisions flipped on the steps of both warm-up starts
   * - P6
     - Metric spread and 12-bit arithmetic at 63: 252, then at most 763, 1274 and 1533, below 2048, and the
       8-bit term of 3 ``WARM_PEN`` and the LLR sums fit.
     - none
     - none needed
     - ``make test-model`` (random records at 63), ``make test-det``
   * - P7
     - Figures at penalties of 160 and 255 cannot come from the make targets, which mask ``WARM_PEN`` to 6
       bits.
     - moderate
     - The README gives them as runs with the model's field widened.
     - model runs outside the make targets
   * - P8
     - ``alltrans_late_neg`` left the known failures, but its errors at 48 (0.163 to 0.342 bit) came from the
       coasting loop, which is unchanged, and the test does not check the phase error.
     - moderate
     - open (README known issues)
     - planned: a phase-error check in ``alltrans_late_neg`` like that of ``make loop-late``
   * - P9
     - The waived counts of ``all_transition`` and ``long_runs_t1`` change with the penalty.
     - minor
     - known failures tightened to 0/448/0/469 and 0/192/0/319
     - ``make test-top`` at 63
   * - P10
     - The register table, the twin default and the ``make ber`` figures assumed 48.
     - minor
     - DET resets to 0x003F0408 in the RTL, the model, the twin, the register header and the manual
     - ``make ber`` (counts unchanged), ``make test-csr``, ``make test-model``
   * - P11
     - The manual requires every zero-noise decision to be right inside the band, which P2 and P3 still break.
     - serious
     - open (README known issues)
     - planned with P2 and P3
