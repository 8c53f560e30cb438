Formal proofs
=============

The FIFOs, the output streams, the bank ownership, the LMS update path and the slip spacing of the timing
loop are proved with SymbiYosys on harnesses that drive one unit through its own ports. Every proof is
unbounded (abc pdr, or k-induction where the table says so), cover runs show that the LMS harness reaches
its updates and the NCO harness its slips and clamps, and each runs on the RTL text as shipped, at a
reduced size where a header value is replaced for the run. ``make formal`` runs them two at a time and
fails on a proof that fails or does not finish within 1,200 s, except a proof listed in
``dv/tests/known_failures.txt``. Each property is also written as a concurrent assertion in a bound
checker under ``dv/sva``, which every top-level test runs in Verilator at full size. The input rules of
the LMS, detector and due harnesses are asserted there as well, so the rules under which those proofs hold
are checked wherever the design runs.

Scoreboard
----------

A harness pushes one freely chosen word as 1 and every other word as 0, and checks that the chosen word
leaves exactly at its own place among the words that leave. Because the units never look at the data,
this covers every word, so a word lost, duplicated, reordered or read from a stale entry fails the
proof. The counters of the harness are two bits wider than the capacity needs, so a stale entry from an
earlier lap never lines up with the chosen place.

LMS bank
--------

An LMS update adapts the coefficients of the bank that the filters used for the samples of its window.
The harness records, for each of the four window slots of als_eq_lms, the bank bit that the intake
attached to the captured cycle and the cycles since the capture. When an error is taken, its window must
have been captured exactly 10 cycles earlier with the error's bank, no capture may replace that window
until the last of the four filters has read it, and the update that follows must carry the same bank. A
second task proves that an accumulator changes only by an APB write to its own address or by an update of
its own bank, so LMS never changes the other bank.

That the bank of the samples is still active or draining when the update lands, and so never free for
firmware, also needs the drain rule of als_csr and the depth of the pipeline. That part is checked by the
assertion ``a_lms_bank_in_use`` in every top-level test and has no proof.

Slip spacing
------------

The harness drives als_itr_nco at full size with a free loop word within ``W_MAX``, free read and
start-of-read flags and a reset at any time. It counts the track-1 bits of read cycles from the last slip,
restarting at each start of a read, and checks every decision of the NCO against that count: a slip on
either lane at least ``ALS_SLIP_GAP`` bits after the one before, at most one slip a cycle, no decision
outside a read, a sample count that matches the kinds and the picks of the normal samples. Every sample
must lie between 1 and ``1 - w`` bits after the one before it, in its own cycle and across cycles of a
read, with ``w`` the word of the earlier sample's cycle, so no track-2 bit is skipped or sampled twice,
guard and clamp included. ``tau`` must stay within -3/8 and 11/8 - 2^-24. The proof is by k-induction at
depth 3, with two further assertions that make it inductive: the guard count equals what the bit count
implies, and the position of the next read cycle's first sample, ``-tau``, keeps the sample step from the
last sample. A cover task shows that slips exactly 64 bits after the previous one, on either lane, and a
guard held at both bounds of the range are reached within 48 cycles.

Proofs
------

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - properties
   * - als_frm_align
     - ``als_frm_fifo`` as the alignment FIFO (two push lanes, two banks of two words, no bypass)
     - order, nothing lost or duplicated, head flags never ahead of the words held, a held word at the
       head within 2 cycles, a second word within 2 cycles without a pop
   * - als_frm_step
     - ``als_frm_fifo`` as the step FIFO (three push lanes, four banks of two words, bypass)
     - the same, with both bounds 1 cycle
   * - als_out_stream
     - ``als_out_stream`` with a 4-beat buffer, free time count and due times
     - order of the kept beats, nothing lost or duplicated, keep and last bits of every beat, tvalid,
       tdata, tkeep and tlast held while tready is low, at most the buffer plus three beats held, a beat
       dropped only with a full buffer or after a held sector end before the next kept first beat
   * - als_csr_bank
     - ``als_csr`` at full size, APB requester holding each access, PENABLE included, to PREADY
     - an APB write accepted, a coefficient write or a change of a target, shift or the first or last
       perceptron byte only in a free bank, a full write to a target word of a free bank accepted
       whatever the output streams hold, one bank draining at most
   * - als_eq_lms_window
     - ``als_eq`` at full size with free samples, errors, kinds and register values
     - an error meets the window captured 10 cycles earlier with its own bank, the window is not replaced
       before the last filter has read it, the update carries that bank
   * - als_eq_lms_coef
     - ``als_eq`` at full size, k-induction at depth 1
     - an accumulator changes only by an APB write to it or by an update of its own bank
   * - als_eq_lms_reach
     - the LMS harness in cover mode, bounded at 60 cycles
     - an update of each bank is reached under the input rules, so the LMS proofs are not vacuous
   * - als_itr_nco
     - ``als_itr_nco`` at full size, free loop word, read flags and reset, k-induction at depth 3
     - slips of either sign at least 64 track-1 bits apart, one slip a cycle at most, sample count and
       picks of every decision, each sample 1 to ``1 - w`` bits after the one before, ``tau`` within
       its range
   * - als_itr_nco_reach
     - the NCO harness in cover mode, bounded at 48 cycles
     - a slip exactly 64 bits after the last on each lane and a guard held at each bound are reached

The harnesses assume what the users of the units guarantee: push lanes filled from lane 0, no push
beyond the capacity of the banks (als_frm holds at most 512 steps), pops only of valid head words,
lane 1 only with lane 0, and an APB requester that keeps its access stable until PREADY. A bank drains,
in the harness, until a step of the new bank leaves pass 2 or the read gate has been low for 16 cycles
with no unit up to pass 2 busy. The
LMS harness takes the interpolator flags six cycles and the errors of als_frm sixteen cycles behind the
intake flags, with their bank, errors only on captured cycles and at least four cycles apart, as the
checker of als_eq asserts (``a_itr_rd``, ``a_itr_sor``, ``a_itr_bank``, ``a_lms_group``,
``a_lms_spacing``, ``a_lms_bank``).

Open harnesses
--------------

Three harnesses under ``dv/formal/open`` have no proof, because neither abc pdr nor a bounded search
finished on them. ``make formal`` does not run them, and ``dv/formal/run.sh open/NAME`` runs one by
hand. Their properties run as assertions in ``test-det`` and in every top-level test instead.

``als_det_buffer`` and ``als_det_progress`` drive one pass of als_det at full size with steps that carry
only their framing flags. The input rule is the read shape that als_frm delivers: the first step after
reset starts a read, and a read ends with position 31 of the first block after its end-of-read step that
starts no window, so it holds ``64 W + 32`` steps (``a_read_shape0`` and ``a_read_shape1``). Whenever a
unit reads the step buffer, every step of its job must have arrived and none may be more than 352 steps
behind the arrival count (``a_step_buffer_word``). The jobs are the forward warm-up over ``s0 - 32`` to
``s0 - 1``, the backward warm-up over ``s0 + 64`` to ``s0 + 95``, and the forward and backward units over
``s0`` to ``s0 + 63``. Each buffer copy serves one reader a cycle (``a_step_buffer_one_reader``). Every
step must leave the pass within 200 cycles after the last step it waits for has arrived, which is step
``64 w + 95`` for a step of window ``w`` and the read's last step for the 32 steps after the last window
(``a_pass_progress``). abc pdr ran 40 minutes on the buffer property without a result, and bounded
searches with abc bmc3 and with smtbmc and bitwuzla reached only 16 and 11 cycles in a few minutes, far
short of the 176 cycles to the first wrap of the buffer. The invariants of the window schedule are
counting relations between the arrival count, the window descriptors and the unit indices. The detector
checker prints the least margin of any read to the arrival that overwrites its job's oldest step at the
end of a run, which is 6 steps (3 cycles) in the full-arrival tests of ``make test-det``. The bound from a step's entry
into pass 1 to its exit from pass 2 is not proved either. It also depends on the arrival rate at pass 1.

``als_out_due`` states the due rule of the output section of the architecture manual for the output
stream with the due time of each beat free, so a proof would hold for any rule that sets the due times. It picks
one beat freely among those written straight into the buffer with their due time at least the 5-cycle
write lead ahead (beats that are not late). From the cycle in which the time count equals that due time,
the beat must be on the port in every cycle in which all earlier beats have left. The beat so reaches the
port at its due time, or in the cycle after the previous beat left, while the sink is ready
(``a_due_on_port``). It runs at a 4-beat buffer and a 5-bit time count. The time count advances by one a
cycle (``a_now_step``), a beat that arrives while the stream holds one is due no earlier than the beat
before it (``a_due_order``), and a beat arrives at most a quarter of the stamp range before or after its
due time (``a_due_window``). Without the order rule the proof fails, because a beat whose due time has
passed by more than half the stamp range while it waits behind a beat due later is taken for an early
one. That cannot happen in the block, where stamps rise along a track. With the rules, abc pdr ran 40
minutes without a result, at this 4-beat buffer and at a 2-beat one.

Mutant equivalence
------------------

``make mutant-proofs`` proves the surviving mutants of ``dv/mutants/equivalent.tsv`` equivalent to the
shipped RTL with a miter per module under ``dv/mutants/proofs``. Where a miter compares datapath values
that agree only under a condition, the proof is split into sby tasks, because a solver call that sees
multiplier operands equal only under a condition does not finish. A first task proves the flops equal
under their conditions with abc pdr, and each product and the outputs follow in later tasks that assume
only what an earlier task proved. The M22 proof of ``als_eq_te`` is built this way.

The M30 proof of ``als_frm_ted`` is built the same way. The mutant resets the old track-2 samples at s2
to all ones, and that value only meets new-sample weights that are zero, because the weights leave
reset in the same cycle. A single k-induction on the whole miter ran 15 minutes without a result on
the module with the cross-track part, whose samples are 10 bits wide instead of 8. Split into five
tasks, it is proved in 5 min 52 s, of which the new-sample products take 138 s and the old-sample
products 198 s.

Results
-------

The run times below were measured with ``make formal`` on a shared machine under heavy load, two proofs
at a time, 645 s in all. The two NCO tasks were timed on their own with ``dv/formal/run.sh``, which
``make formal`` calls, two at a time.

.. list-table::
   :header-rows: 1

   * - proof
     - result
     - run time
   * - als_frm_align
     - proved
     - 67 s
   * - als_frm_step
     - proved
     - 269 s
   * - als_out_stream
     - proved
     - 270 s
   * - als_csr_bank
     - proved; before the swap waited through both access cycles it failed in 6 cycles, because a swap
       applied in the first access cycle of a write to the free bank let the write land in the bank it had
       just activated
     - 100 s
   * - als_eq_lms_window
     - proved
     - 325 s
   * - als_eq_lms_coef
     - proved
     - 41 s
   * - als_eq_lms_reach
     - both updates reached
     - 9 s
   * - als_itr_nco
     - proved
     - 73 s
   * - als_itr_nco_reach
     - all four covers reached, in 5 to 37 cycles
     - 29 s

The window of als_nnp has no proof yet.
