Verification
============

The design is verified by self-checking Verilator testbenches that compare the RTL with the bit-exact C
reference model over DPI. The model is written from the specification and not from the RTL, so expected
values never come from the design. Every test starts from a random initial state drawn from its seed
(``+verilator+rand+reset+2``) and runs with assertions on. Concurrent assertions and cover properties
sit in checkers under ``dv/sva`` that are bound to the units and never placed inside the RTL.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 14 22 44 20

   * - testbench
     - design under test
     - checks
     - test list
   * - top
     - als_top with every unit
     - every beat, its due cycle, every timing-error word and every pass-1 step with its samples and early
       decisions against the model, written bits against the delivered bits, APB read data and responses against the software header
     - ``dv/tests/top_tests.txt`` (``make test-top``), ``dv/tests/ber_tests.txt`` (``make ber``)
   * - det
     - one detector pass (als_det)
     - LLRs and records of every step against the model's pass, order and latency
     - ``dv/tb/det/det_tests.txt`` (``make test-det``)
   * - nnp
     - the noise predictor (als_nnp)
     - cleaned steps against the model, order, exactly-once and depth
     - ``dv/tb/nnp/nnp_tests.txt`` (``make test-nnp``)
   * - itr
     - the timing loop (als_itr)
     - interpolated samples, kinds, bins, slips and the loop word of every read cycle after the first
       against the model, case by case
     - cases inside the testbench; ``acq_max_gain``, ``tone_restart`` and ``lock_rule_tone`` run alone
       (``make test-itr``). ``burst_hold`` tracks with bursts of large errors, also over the end of every
       read, and must start as many holds as the model, with reads started in a running hold and holds cut
       at ``4 MAX``. The scripted ``burst_`` cases drive set shapes of the decaying sum (a trigger right
       after a hold's last cycle, LEN 0, MAX 0 and 64, the sum at the threshold in the cut cycle, a gate
       fall in a hold, MAX lowered in a hold) and compare the held cycles and HOLDCNT pulses of every
       cycle with the model and with a count worked out from the rule. ``gear_len_write``,
       ``burst_max_write`` and ``acq_len_write`` lower GEAR_LEN, MAX and ACQ_LEN between reads, which no
       checker may flag

``make lock`` runs ``lock_pos`` and ``lock_neg``, one read of 8,000 data bits with the default noise from
a random phase, ``lock_phase_pos`` and ``lock_phase_neg``, the same read from a set start phase, and
``lock_later_pos`` and ``lock_later_neg``, reads of three full sectors. The loop starts every read at
tau = 1/2, and the plusarg ``+start_error`` of the set-phase reads places the channel's track-2 phase so
that the loop's phase error at the read's first bit has the given value. The list runs the errors 0,
0.125, 0.25, 0.375, 0.4375, 0.5, 0.5625, 0.625, 0.75 and 0.875 bit on seed 51 at +5x10^-4 and on seed 71
at -5x10^-4, and 0.5 bit also on seed 75 at -5x10^-4, where the model without the preamble tone
estimate took 484 bits to lock from that error. A read that starts with another error fails. The
later-sector reads include seed 61 at +5x10^-4 and seeds 77 and 79 at -5x10^-4, on which the model
without the tone estimate and the crosstalk-free acquisition error showed T2_LOCK falling in a later
preamble.

Every read takes the loop's phase of each cycle's first track-1 bit from the position of its partner
sample and checks that it equals the model's phase in every cycle, at the lag of at most 48 cycles
that gives the most equal cycles. The phase register alone cannot be compared so, because it holds
the phase from before a track-2 slip on that bit. The read reports the lock time of the first sector
from the read's start (the first bit from which the loop's phase stays within 0.1 bit of the channel's
true phase) and of every later sector
from its preamble's first bit, the steady RMS phase error after bit 400, and the falls of T2_LOCK after
its first rise. The limits are 400 bits for every lock time, 0.04 bit for the steady RMS phase error of a
read of one sector, and no fall. The summary ends with the worst case of
each figure and the read that gave it, and lists every read in which T2_LOCK fell. A later-sector read
also gives the sector and preamble bit of its first fall.

``make loop-lock`` takes the same figures on the bit-exact model alone, over three-sector reads on the
seeds, offsets and random phases of ``lock_pos`` and ``lock_neg``, and fails when one misses its limit.
It runs in a few minutes. Where the two share a sector, its lock times are mostly within a few bits of
those of ``make lock``, but they can differ more where the phase error stays close to 0.1 bit (112 against
184 bits on the first sector of seed 77 at -5x10^-4), and it places each fall of T2_LOCK 16 bits earlier.
Its falls of T2_LOCK cover all three sectors of every read, more than ``make lock`` checks.

``make loop-gains`` runs the reads of ``make loop-lock`` and 32 reads of ``make loop-hangup`` at half a
bit (8 seeds for each of a read start and a step at bit 16 of the second preamble, at each offset) at the
corners of the gain ranges: every gain field at its largest value, each field alone at its largest value,
the integral fields at their largest with the proportional fields at their smallest values, and every
field at its smallest value. It writes each corner out of range, so the register's clamp sets it, and
fails when a read misses a limit.

Each line of a test list gives the test name and its seed, and the top-level list also a cycle budget,
which plusargs for the testbench may follow. A test passes only on its own ``SUMMARY PASS`` line. A
failing test that is listed in ``dv/tests/known_failures.txt`` is reported as a known failure, and every
other failure fails the target. A line there names a test, which covers every read of it, or one read of
a test that a list runs several times, by its name, seed and plusargs (``top lock_later_neg 77``).

A line can instead waive one kind of error of a test up to listed counts, by a field of its SUMMARY line
(``top all_transition t2_1010_wrong=0/576/1822/2836``). The test counts those errors apart and prints the
errors of every other check as ``other_errors``. The runner fails the test when ``other_errors`` is not
zero, when a count is above the listed one, or when the field cannot be read, and otherwise reports it as
a known failure. A lower count is reported so that the line can be tightened, and a test whose counts are
all zero passes and is reported so that the line can be removed. ``all_transition`` and ``long_runs_t1``
are listed so, with the wrong track-2 data bits of their two 1010 sectors in pass 1 and at the port
(``t2_1010_wrong``, pass 1 by sector, then the port by sector). ``make coverage`` and the mutant runs
still take such a line as naming the whole test.

Top-level tests
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - stimulus
   * - ``zero_noise``
     - two full sectors back to back at zero noise and zero offset
   * - ``zero_noise_offset``
     - two full sectors back to back at zero noise and +2x10^-4
   * - ``random_noise``
     - one full sector with the default noise at +2x10^-4
   * - ``backpressure``
     - two reads truncated after 4,000 data bits, random stalls on track 1, bursts on track 2, gaps in
       the known data
   * - ``overflow``
     - four truncated reads with the sinks stalled past the output buffers
   * - ``reads``
     - four reads truncated after 2,000 data bits, 200 cycles apart
   * - ``reset_traffic``
     - reset in the data field of the first of three truncated reads
   * - ``reset_sector``
     - reset in the data field of a truncated read, a second reset before the next read, then a full
       sector. An APB write to LATENCY is held through each reset until PREADY, one reset asserted after
       its setup cycle and the other after its first access cycle. The outputs must be low from the cycle
       the reset falls in until the release is synchronized, each held write must complete in intake
       cycle 1 without PSLVERR and take effect, and the next access must follow it with one wait state
   * - ``lms_dd``
     - decision-directed LMS over two full sectors with noise at +5x10^-4
   * - ``lms_kd_miss``
     - known-data LMS over three sectors, track 1 misses the mark of the second
   * - ``kd_underrun``
     - known-data LMS with the track-2 known data stalled in mid-sector
   * - ``regs``
     - register and bank accesses with every PSLVERR case of the register map
   * - ``swap_skew``
     - three sectors at -5x10^-4 with swaps in track 1's data field and in the skew between the tracks
   * - ``zero_bank``
     - one sector with an all-zero perceptron
   * - ``all_transition``
     - two sectors of 1010 data at zero noise. Track 1 must be right in pass 1 and at the port, and the
       wrong track-2 bits are counted per sector in pass 1 and at the port
   * - ``ber_short``
     - two sectors of the media-noise channel at 30 dB
   * - ``slip_pairing_pos``, ``slip_pairing_neg``
     - zero noise at +5x10^-4 and -5x10^-4 with strong cross taps
   * - ``wrap_parked``
     - one sector with track 2 parked on the wrap boundary at zero offset
   * - ``reads_limit``
     - 16 full sectors in one read at +5x10^-4, then two one-sector reads
   * - ``sat_counts``, ``sat_deep``
     - one truncated read with the reader gain into the ADC limits
   * - ``swap_meet``
     - a swap written twice in the data field of a truncated read, a bank-0 write completing in the cycle
       the gate falls, a write to bank 1 while it drains and a swap back that waits for the drain
   * - ``lms_bank0``
     - decision-directed LMS on bank 0 over two full sectors at +5x10^-4, updates of the free bank 1
       counted as errors
   * - ``stall_tlast``
     - both sinks stalled for 50 cycles from the cycle in which the model's tlast beat of a truncated
       read leaves
   * - ``kd_underrun_t1``
     - known-data LMS with the track-1 known data stalled in mid-sector
   * - ``config_values``
     - LOOP written as zero (ACQ_KP, TRK_KP and TRK_KI below their ranges), then with the proportional
       gains below and the integral gains above their ranges, and GEAR above its range, each read back as
       the model's; then LATENCY, DET, LOOP, PREEQ, LMS and GEAR written to other legal values and read
       back before a truncated read with decision-directed LMS
   * - ``long_runs_t1``, ``long_runs_t2``
     - runs of 200 to 400 equal bits between bursts of 4 to 16 random bits on track 1 (track 2) against
       1010 on the other track, two full sectors in one read at zero noise and +2x10^-4, then a read of one
       sector of random data. The runs track and the random sector must be exact in both passes,
       STATUS.T2_LOCK is polled every 64 cycles and must stay set from each read's first track-2 mark to
       its gate fall, and every bit of the first read that the double-precision twin, on the channel's true
       phase and in the detector windows of the architecture manual, decides right must be right in the
       same pass of the design
   * - ``alltrans_late_neg``
     - one read of 7,000 cycles at zero noise and -2x10^-4 that starts 300 bits before the end of track 1's
       preamble, with track 2's preamble starting 60 bits after track 1's. Track 1 holds random data and
       track 2 holds 1010 from data bit 0, and both sectors end with the read. The perceptron weights are
       zero and the default bank is loaded on the default channel. Every delivered data bit of both tracks
       must be right in pass 1, in pass 2 and at the port. Wrong bits are reported per track and place with
       the first one, the range of their relative phase and the number outside 0.40 to 0.60 bit
   * - ``alltrans_late_pos``
     - the same read at +2x10^-4
   * - ``alltrans_both``
     - the read of ``alltrans_late_pos`` with 1010 on both tracks, on a channel with pw50 of 1.05 bit,
       crosstalk 0.25 of track 1 into reader 2 and 0.05 of track 2 into reader 1 and the track-2 phase at
       0.68341. The read starts 396 bits before the end of track 1's preamble, track 2's preamble starts 69
       bits after track 1's, and ``bank_narrow.txt`` is loaded. The checks are those of
       ``alltrans_late_neg``
   * - ``reacq_pos``, ``reacq_neg``
     - three full sectors in one read at zero noise and +5x10^-4 or -5x10^-4, track 2 delayed by half a bit
       from bit 16 of the third preamble on, so that no data bit is written across the step. The phase
       error of every later sector must stay within 0.1 bit from its preamble bit 400 on, and every bit
       must be decided right
   * - ``lock_loss_pos``, ``lock_loss_neg``
     - two full sectors with the default noise at +5x10^-4 or -5x10^-4, track 2 delayed by half a bit from
       bit 300 of the second preamble on. T2_LOCK must be set at the step and fall within 256 bits of it,
       and LOCKLOSS must be set at the second sector's mark
   * - ``kd_miss_pending``
     - track 1 misses the mark of sector 0 and gets no known-data beat until after data bit 0 of sector
       1, so sector 1 is counted while sector 0's first beat is still to be discarded
   * - ``swap_gap``
     - two sectors at -5x10^-4, SWAP written once STATUS shows both tracks out of their data fields,
       banks that differ in FIR taps, targets and perceptron weights, and the first step on the new bank
       stamped with the intake cycle that the swap rule gives
   * - ``capture_1010``
     - a capture of 1010 data at zero noise and +5x10^-4, pass 1 repeated from the records and
       CAPPOS against the model, and again with the windows moved by 32 steps, which must change some
       LLRs. This test, ``capture_slip`` and ``capture_rearm`` run with WARM_PEN 0, the only setting at
       which the records repeat pass 1
   * - ``kd_count_reset``
     - track-2 known data withheld through the first of two truncated reads, so that read ends with a
       sector counted for discard, and every track-2 known bit of the second read valid
   * - ``all_transition_lms``
     - two sectors of 1010 data at zero noise and +2x10^-4 with known-data LMS at MU 6, taps 7 to 10 of F12
       and F22 moved by 20 in alternating signs from the fitted bank. Every coefficient of the active bank is
       read back against the model, LMS must change some, and T2_LOCK must stay set in the data fields. On
       1010 data the errors see each filter only through its response at half the bit rate, so a tap need
       not return to its fit, and the half-rate response of F12 and of F22 must end nearer the fit's. Single updates are not compared, but a coefficient that
       differs from the model's changes later samples and so the pass-1 LLRs, which are compared on every
       step. MU 10 is not used, because on this pattern the samples stay within 3 codes, and no move of the
       taps makes ``e x`` reach its dead band of 512 without a missed mark
   * - ``tail_slip_trunc``
     - six reads at zero noise and +5x10^-4, each truncated 1 to 5 track-1 bits after a track-2 slip in
       track 2's data field (every distance at least once), so that each read ends with a tail slip step.
       The slips are found beforehand by a model of its own running each read on the same samples. Every
       beat's due cycle and every LLR's latency against the model's stamps, and the step before each closing
       step must be a tail slip step with track 2's last bit
   * - ``tail_slip1_trunc``
     - the same at -5x10^-4 after a track-1 slip, so that each read ends with the step of bit ``N - 6``
       formed as a slip1 step. The step before each closing step must be that step with track 1's last bit,
       and the model must end every read in this way
   * - ``acq_after_miss``
     - three full sectors in one read at zero noise and +5x10^-4, a corrupted track-2 mark on the second
       sector and track 2 delayed by half a bit from bit 16 of the third preamble. Exactly one acquisition
       interval of the loop must start in the third preamble after its first 64 bits and none from the
       missed sector's data, the third sector must lock within 400 preamble bits and be delivered with no bit
       error, and the loop's phase must equal the model's phase in every cycle of the read
   * - ``acq_len_lock``
     - two full sectors at zero noise and +5x10^-4 with ACQ_LEN 184, the largest that ACQ_LEN + LOCK_ON +
       PRE_DET / 2 <= 256 allows, and track 2 delayed by half a bit 400 bits before the end of the first
       data field. T2_LOCK must fall before that field ends, the second mark must find it set and LOCKLOSS
       clear, and every interval must last ACQ_LEN cycles
   * - ``acq_max_gain_top``
     - two full sectors at zero noise and +5x10^-4 with every gain field of LOOP and GEAR written all ones,
       so the register holds each at its largest value, and track 2 delayed by half a bit from bit 16 of the
       second preamble; LOOP and GEAR read back as the model's, every written bit once, in order and right,
       T2_LOCK set and the second sector locked within 400 preamble bits
   * - ``wrap_noise_burst``
     - two full sectors at zero noise and +5x10^-4 with reader noise of sigma 40 codes on both readers over
       320 samples from 32 bits before a wrap of track 2's true phase, which cover the loop's hysteresis of
       1/8 bit. Decisions
       from 128 bits before the burst to 128 (track 1) or 2,048 (track 2) bits after it may be wrong, and
       every other bit must be right, which a bit lost or repeated under the burst would break. HOLDCNT
       must be nonzero at the end and equal to the model's
   * - ``wrap_noise_burst_low``
     - the same read on seed 11 with a burst of sigma 10 codes, which the loop must still hold on
   * - ``holdcnt_clear``
     - two full sectors at zero noise and +5x10^-4 with 13 bursts of sigma 40 codes over 320 samples in the
       data fields. A second model instance runs ahead over the read and gives the cycle ``h`` in which
       HOLDCNT counts each burst's hold. For burst ``i`` a write to HOLDCNT completes in cycle ``h + i - 3``
       (offsets -3 to +9), and HOLDCNT is read at once and 16 cycles after the write. Each read must equal
       the model's and the number of holds counted from the write's last cycle to the read's first access
       cycle, so the late read is 1 for offsets up to 0 and 0 after
   * - ``sync_miss_slip``
     - one read of 8,000 cycles at zero noise and +5x10^-4 with PRE_DET, SYNC_WIN and SYNC_TOL 0, marks
       that are never written, ACQ_LEN 0 and the tone estimate off, so every second decision is a miss and
       some slip cycles hold two track-2 misses. The loop starts on the true phase, and both ends of the
       read lie at least 1/4 bit from the wrap, so the track-2 decisions of the read follow from the
       written bit positions. MISSCNT1 and MISSCNT2 must equal the model's and the count that the framing
       rule gives on the written bits, at least one cycle must hold two track-2 misses, and the track-2
       discard count must only rise, to 15 in the RTL and in the model
   * - ``sync_miss_mark``
     - one read at zero noise and +5x10^-4 with PRE_DET 0 and SYNC_TOL 0, ACQ_LEN 0 and the tone estimate
       off, track 1 in the usual layout and the track-2 mark written to end two decisions after a sync
       window ends in the read's first slip cycle (decision 1,234, five windows of SYNC_WIN 246). That
       cycle must hold the miss and the found mark in the model, MISSCNT1 and MISSCNT2, the MISS sticky
       bits and both discard counts must equal the model's and those that the framing rule gives on the
       written bits, and the sector of that mark must arrive whole and equal to the written bits
   * - ``kd_drop_two_at_14``
     - one read at zero noise and +5x10^-4 with PRE_DET 1, SYNC_WIN 0 and SYNC_TOL 0, ACQ_LEN 0 and the
       tone estimate off. Track 2 is written as 1010 up to its mark, so that few misses come before its
       data field, then 380 bits of 1010 and a 1100 field, so that the misses there take the discard count
       to 14 just before a slip cycle whose two misses meet it. That cycle must count two discards from 14
       in the model, the count must stop at 15 and take the same values in the RTL as in the model,
       MISSCNT2 and the MISS sticky bits must equal the model's and the framing rule's, and both sectors
       must arrive whole. MISSCNT1 is compared with the model only, because with PRE_DET 1 it depends on
       the first decisions of the read, which do not follow the written bits
   * - ``drain_stall``
     - a read truncated after 1,900 data bits, the track-1 sink stalled for 2,500 cycles from 300 cycles
       after the gate falls, SWAP written 700 and 1,100 cycles after the fall and writes to the drained
       bank every 50 cycles. Both bank states of every STATUS read, PSLVERR and the effect of every write
       and the cycle in which the second SWAP is applied must equal the model's, the stalled track's
       drops, held sector end and counters follow the overflow rule, and every track-2 beat equals the
       model's

The tests with a long read at the read-length limit (``reads_limit``, ``reads_limit_neg``,
``reads_limit_std``, ``reads_min_gap`` and the limit tests below) measure the latency of every LLR from
the stamp that the model gives its step. A track-1 stamp must be the intake cycle of the LLR's own
written bit, and a track-2 stamp must lie within two cycles of that of its bit's true instant. The earlier
LLR of every track-1 beat must leave at exactly ``LATENCY``, that of a track-2 beat at most 10 cycles
later, and no LLR above 600 cycles. ``make latency-hist`` prints the histograms and the largest latency per
track of ``reads_limit`` and ``reads_limit_neg``, and fails above 600.

Long tests
~~~~~~~~~~

``make test-slip`` runs the long reads of ``dv/tests/slip_tests.txt`` outside ``make ci``. Their sinks
are always ready, and the tests past the limit compare the cycle in which every beat leaves with the
model's departure, failing a beat that leaves earlier as well as one that leaves later.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - stimulus
   * - ``reads_limit_gap``
     - two reads of 16 full sectors and one of one sector at +5x10^-4, each after the minimum gap
   * - ``read_late``, ``read_past_limit``
     - one read of 24 (28) full sectors at +5x10^-4, then one sector, late beats (and the overrun) against
       the model
   * - ``read_at_limit``
     - one read at +5x10^-4 that holds exactly 320 track-2 slips, in 17 full sectors and a last sector cut
       by the read gate, then one full sector after a gap of 210 cycles; no late or overrun bit
   * - ``read_at_limit_neg``
     - the same at -5x10^-4 with exactly 320 track-1 slips and a gap of 50 cycles
   * - ``read_over_budget``
     - the same read at +5x10^-4 with 338 track-2 slips, one more than the 169 cycles of backlog admit at the
       read's issue parity, whose steps take 394 cycles from issue to the exit of pass 2; every departure and
       the late bits against the model, and the first late beat after the 337th or 338th slip

Coverage
--------

``make coverage`` builds the four testbenches again with Verilator line and user coverage
(``--coverage-line --coverage-user``) under ``$(BUILD)/cov``, runs every test of the four lists, known
failures included, and merges the data files with ``verilator_coverage``. A test that fails still counts
towards coverage, and its pass or fail is reported as in the plain test targets. The BER list is not run.
The coverage builds are separate from the plain ones, so ``make ci`` runs every test list twice, once in
``make test`` and once here.

Verilator keeps lines and branches apart. A line point marks a block of procedural statements or a case
item, and it names the source lines it spans. A branch point marks one arm of an ``if`` or of a
conditional operator. Continuous assignments carry no line point, so their conditional operators are
counted as branches only. ``dv/cov/cov_report.py`` reads the merged file and counts only files under
``rtl/``. A line is covered when every block that spans it ran at least once in some instance, and a
branch is covered when its arm was taken in some instance. Points of the testbenches, the model and the
checkers are not counted.

The report gives the figures per file, per unit (the folder under ``rtl/``) and in total, and
``--list-missed`` adds every line and branch that was not covered. The target fails when lines or branches
are below 90% in total, when a data file is missing, when a line of the merged file cannot be parsed,
when a test failure is not a known one, or when a cover point was never hit.

Exclusions are listed in ``dv/cov/exclusions.txt``, one per line with its reason. A line exclusion
removes every line and branch point of that source line, and a cover exclusion removes the cover points
of that name. Only code that no legal stimulus can reach is excluded, such as the body of a constant
function that runs only at elaboration or the default arm of a case that lists every value. An exclusion
that no longer matches a point fails the target.

The coverage builds use their own ``main`` (``dv/cov/cov_main.cpp``) in place of Verilator's. Verilator's
main aborts on a failed assertion or ``$fatal`` before it writes the coverage data, so a failing test
would lose its data. The replacement ends the run at the same point, writes the data and returns a
non-zero status.

Cover points
------------

The cover properties of ``dv/sva/als_cover.sv`` name the cases that the requirements and the design
review single out. They are bound to the units and read their ports and a few internal signals. A point
of the detector counts when either pass hits it, and a point that is instantiated per lane counts when
either lane hits it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - cover point
     - hit when
   * - ``slip2_mid_window``, ``slip1_mid_window``
     - a track-2 (track-1) slip step enters the detector at window positions 1 to 62
   * - ``slip2_window_edge``, ``slip1_window_edge``
     - a slip step is the first or the last step of a window
   * - ``slip2_last_bit``, ``slip1_last_bit``
     - a slip step carries its advancing track's last bit of a sector
   * - ``slip2_warm_up``, ``slip1_warm_up``
     - a slip step lies in the first 32 steps of a window other than the first of its read, which the
       previous window's engine runs in its backward warm-up
   * - ``cross_place_late``, ``cross_place_slip``, ``cross_place_early``
     - a track-2 sample takes the place of bit ``n - 6`` behind a track-1 slip, a slip place, or a normal
       place whose newest track-1 decision comes one cycle later (its cross-track term is dropped)
   * - ``three_steps_formed``
     - the step former forms three steps in one cycle
   * - ``step_fifo_high_water``
     - the step FIFO holds at least 320 records, the surplus that the read-length limit allows
   * - ``step_fifo_overrun``
     - the step FIFO overruns
   * - ``sync_miss_track1``, ``sync_miss_track2``
     - a sync mark is not found in its window
   * - ``truncated_track1``, ``truncated_track2``
     - the read gate falls inside a sector
   * - ``kd_underrun_track1``, ``kd_underrun_track2``
     - the known-data FIFO is empty when a bit is needed with known-data LMS enabled
   * - ``lock_loss``
     - the track-2 loop is not locked at the sync mark
   * - ``stall_track1``, ``stall_track2``
     - a stream holds tvalid while tready is low
   * - ``stall_tlast_track1``, ``stall_tlast_track2``
     - the stalled beat carries tlast
   * - ``late_track1``, ``late_track2``
     - a beat leaves late
   * - ``drop_track1``, ``drop_track2``
     - a beat is dropped by the overflow rule
   * - ``end_drop_track1``, ``end_drop_track2``
     - a sector end is counted while a tlast beat is held
   * - ``error_unmapped_read``, ``error_unmapped_write``
     - an access to an unmapped address outside the capture window
   * - ``error_partial_write``
     - a write with any strobe low
   * - ``error_write_active_bank``, ``error_write_draining_bank``
     - a full write to a bank word of the active or of the draining bank
   * - ``error_capture_write``, ``error_capture_read``
     - a write or a read of the capture window
   * - ``error_returned``
     - PSLVERR is returned
   * - ``swap_between_reads``, ``swap_in_read``
     - a swap is applied with the read gate low, or in a read where both tracks' framings are in idle or preamble
   * - ``swap_written_while_pending``
     - SWAP is written while a swap is pending
   * - ``swap_waits_for_drain``
     - a swap is pending while the other bank drains
   * - ``swap_held_by_write``
     - a swap that could apply waits for an APB write to the other bank
   * - ``drain_ends_new_bank``, ``drain_ends_idle``
     - draining ends on the first step of the new bank leaving pass 2, or on the empty pipeline
   * - ``lms_update_bank0``, ``lms_update_bank1``
     - the equalizer applies an LMS update to bank 0 or bank 1
   * - ``reset_in_read``
     - reset is asserted while the read gate is high
   * - ``apb_first_cycle_after_reset``, ``kd_first_cycle_after_reset``, ``samples_first_cycle_after_reset``
     - an APB access, known data or a reader sample arrives in the first cycle after the synchronized
       reset is released

The unit checkers add ``c_lms_step`` (an LMS update), ``c_three_samples`` and ``c_one_sample`` (three or
one track-2 samples in an intake cycle) of the equalizer and ``c_slip2``, ``c_slip1`` and
``c_three_samples`` of the timing loop.

Synthesis and layout
--------------------

The block is synthesized and laid out with the stock OpenROAD flow on ASAP7, from ``syn/config.mk`` and
``syn/als_top.sdc``. The same configuration takes the whole block or one unit or sub-unit, named by
``SYNTH_TOP`` in ``make synth`` or by ``PNR_TOP`` in ``make pnr``. Both targets run outside ``ci`` and
need ``FLOW_HOME``. ``make pnr`` runs the flow to the routed and extracted design in ``PNR_WORK`` on
``PNR_CORES`` cores (4 unless set) and then reads its reports with ``syn/pnr_report.py``.

The clock period is 1,739 ps. Setup and hold are timed at the slow (WC) and the fast (BC) corner, and a
layout run also times reset recovery and removal (``ALS_TIME_RESETS``). Before placement the
synchronized reset reaches every flop unbuffered, so synthesis alone drops those checks. Every port
carries a minimum and a maximum delay.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - ports
     - input max
     - input min
     - output max
     - output min
   * - block top (SoC side)
     - 520 ps
     - 50 ps
     - 520 ps
     - 0 ps
   * - unit or sub-unit top
     - 200 ps
     - 50 ps
     - 200 ps
     - 0 ps

The ports of a unit or sub-unit face registers of its neighbours, so their maximum delay is a
clock-to-output and a short wire. Sub-units that are repeated inside a unit are laid out alone where the
unit is too large for one run. The first layer of the noise predictor is taken with its 20 inputs
(``IN_NUM``), because it holds the deepest adder tree, and the detector's LLR stage with the 7-bit tag of
the engine.

``syn/pnr_checks.tcl`` runs in the flow's final report step, after RC extraction, and writes
``6_signoff.rpt``: cells and area, signal nets and any net without a wire, and the worst setup and hold
slack at each corner, with the worst recovery and removal slack of the reset pins. ``syn/pnr_report.py``
prints these figures and fails when a report or a section is missing, when a line cannot be parsed, when
a net is unrouted, when the router lists a DRC violation or its last iteration counts one, or when any
slack is negative at either corner.

Netlist tests
-------------

``make netlist-test NETLIST_UNIT=<unit> NETLIST=<file>`` puts a synthesized netlist in place of the unit's
RTL in the top-level testbench and runs one top-level test (``NETLIST_TEST``, ``reads`` unless set). The
netlist defaults to the flow's ``1_2_yosys.v`` under ``NETLIST_WORK``. Yosys reads the cell functions
from the ASAP7 Liberty files, flattens the netlist and writes it as plain gates and flops for Verilator.
Bound checkers of the replaced modules, and those of the top that reach into a replaced instance, are
left out of that build, and the testbench counts that read a replaced unit's cover checker stay at zero.
The testbench compares the pass-1 steps inside the top, so the target takes a unit and not the whole
block.

``make netlist-reset`` runs the netlist of the block (``NETLIST_UNIT=als_top``) or of a unit in Icarus
with the ASAP7 cell models and the RTL of the other units. Every register starts at X, the reset is held for 8 cycles with idle inputs and both streams
ready, and the control outputs (``t1_tvalid_o``, ``t1_tlast_o``, ``t2_tvalid_o``, ``t2_tlast_o``,
``pready_o``, ``pslverr_o``, ``kd1_ready_o``, ``kd2_ready_o`` and ``te_valid_o``) must be 0 or 1 at every
cycle from the second reset cycle to 400 cycles after the release. Either target fails when the netlist
is missing.
