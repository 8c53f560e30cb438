Formal proofs
=============

The FIFOs, the output streams and the bank ownership of the block are proved with SymbiYosys on harnesses
that drive the unit through its own ports only. Every proof is unbounded (abc pdr) and runs at a reduced
size of the same RTL text. ``make formal`` runs them two at a time and fails on a proof that fails or does
not finish within 1,200 s, except a proof listed in ``dv/tests/known_failures.txt``. Each property is
also written as a concurrent assertion in a bound checker under ``dv/sva``, which every top-level test
runs in Verilator at full size.

Scoreboard
----------

A harness pushes one freely chosen word as 1 and every other word as 0, and checks that the chosen word
leaves exactly at its own place among the words that leave. Because the units never look at the data,
this covers every word, so a word lost, duplicated, reordered or read from a stale entry fails the
proof. The counters of the harness are two bits wider than the capacity needs, so a stale entry from an
earlier lap never lines up with the chosen place.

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
       perceptron byte only in a free bank, one bank draining at most

The harnesses assume what the users of the units guarantee: push lanes filled from lane 0, no push
beyond the capacity of the banks (als_frm holds at most 512 steps), pops only of valid head words,
lane 1 only with lane 0, and an APB requester that keeps its access stable until PREADY. A bank drains,
in the harness, until a step of the new bank leaves pass 2 or the read gate is low with no unit busy.

The LMS side of bank ownership (an update only of a bank in use) is checked by a bound assertion in the
top-level tests and has no proof.

Results
-------

The run times below were measured with ``make formal`` on a shared machine under heavy load, two proofs
at a time, 307 s in all.

.. list-table::
   :header-rows: 1

   * - proof
     - result
     - run time
   * - als_frm_align
     - proved
     - 38 s
   * - als_frm_step
     - proved
     - 199 s
   * - als_out_stream
     - proved
     - 145 s
   * - als_csr_bank
     - proved (21 s when run alone); before the swap waited through both access cycles it failed in 6
       cycles, because a swap applied in the first access cycle of a write to the free bank let the write
       land in the bank it had just activated
     - 162 s for the failing run

The step buffer of als_det, the window of als_nnp and the progress of a due beat through als_out have no
proof yet.
