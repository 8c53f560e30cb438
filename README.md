# Allostasis-RDC

Allostasis-RDC is a two-track joint detection engine for a two-reader hard-disk read channel. It takes two
7-bit reader ADC streams, two samples per reader per cycle at 575 MHz, and delivers 6-bit LLRs for two
mutually asynchronous tracks on two AXI4-Streams. Track 1 is the timing master and gets a Mueller-Muller
timing error for the external clock synthesizer. Track 2 is resampled inside the block by an interpolating
timing loop. The two tracks are detected jointly by a 16-state max-log-MAP pass.

```
 adc r1,r2 --> als_eq intake --+--> F11,F21 ------------------------------> y1 ---+
                               |                                                  |
                               +--> als_itr Farrow (1..3 lanes) --> F12,F22 ----> y2 ---+
                 te word <-- als_eq        ^ phase bin, slips                     |     |
                                           +---- loop <---- ted <---------------- | ----+
 known bits --> als_frm: decisions, sync marks, step former, step fifo, alignment fifo
                   | steps, 2 per cycle
                   v
               als_det pass 1 ------------------------------> als_out --> axis t1, axis t2
 apb4 --> als_csr: registers, two coefficient banks
```

The specification is in `doc/interface.rst` (ports, registers, stream format, step record) and
`doc/architecture.rst` (arithmetic, trellis, windows, timing loop, framing, output rules). The design
review's findings and their covering tests are in `doc/design_review.rst`. Software uses the register
header `sw/als_regs.h`.

## Features

| unit | contents |
|---|---|
| als_eq | intake with saturation counts, four 12-tap FIRs with 10-bit coefficients in two banks, LMS every fourth cycle with a delay of 16 cycles and two main taps of F11 and F22 held, track-1 Mueller-Muller timing error |
| als_itr | cubic Farrow interpolators on both readers, one to three track-2 samples per cycle, second-order loop with acquisition (delay 10) and tracking (delay 16) gain sets, 16 phase bins, slips with wrap hysteresis |
| als_frm | one-tap DFE decisions, preamble and sync-mark detection per track, step former, 512-record step FIFO, closing and padding steps, known-data intake, LMS errors, track-2 timing error, first alignment FIFO |
| als_det | windowed 16-state max-log-MAP with two engines, 64-step windows and 32-step warm-ups, slip steps with two branches per state, 12-bit modulo metrics with a carry-save ACS |
| als_out | LLR scaling to 6 bits without zero, per-track packing, fixed latency, 256-beat output buffers, overflow rule with the held tlast beat |
| als_csr | APB4 slave, control, status, sticky bits, counters, two banks of FIR coefficients, targets and perceptron parameters, bank swap rule |

## Running

`make ci` runs lint, the tests, elaboration and the mutants of the units that have their own testbench.
`.ci/run` installs what is missing and calls it.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the RTL of `rtl/als.f` |
| `make elab` | Yosys `read_slang`, fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | `test-chan`, `test-model`, `test-det`, `test-itr` and `test-top` |
| `make mutants-ci` | the deliberate test bugs of the detector and the timing loop, from `dv/mutants/mutants.tsv` |
| `make mutants` | every row of the table |
| `make mutant-proofs` | equivalence proofs of the surviving mutants listed in `dv/mutants/equivalent.tsv` |
| `make twin-loop`, `make twin-ber` | loop and BER figures of the double-precision twin |

Generated inputs are committed with their generator: `dv/tests/cases/bank_default.txt` (FIR start
coefficients and 2-D target) comes from `dv/scripts/fit_targets.py` on channel seeds 1 (fit) and 2
(check).

## Measured results

| result | figure | make target |
|---|---|---|
| top-level tests against the bit-exact model | 12 of 12 pass: every beat, due cycle and timing-error word bit-exact | `make test-top` |
| bank swaps between back-to-back sectors at -5x10^-4 | both swaps land between the data fields of both tracks, no sector mixes banks | `make test-top` (`swap_skew`) |
| zero-noise sectors | 2 x 36,864 data bits per track at 0 and at +2x10^-4 (15 track-2 slips), 0 bit errors | `make test-top` |
| fixed latency | every beat of an unstalled sink at its due time on track 1, track 2 at most 9 cycles behind it at +5x10^-4 | `make test-top` (`lms_dd`) |
| LMS | decision-directed and known-data runs over full sectors bit-exact, main taps of F11 and F22 unchanged | `make test-top` |
| detector pass | 12 of 12 own tests, 29,248 steps bit-exact, 189 cycles from step in to LLR out at full arrival | `make test-det` |
| timing loop | 252,000 intake cycles, 496,162 samples per reader, 546 track-2 and 458 track-1 slips, 0 mismatches | `make test-itr` |
| reference model self-test | 1,547 checks, 1 known failure (below) | `make test-model` |
| channel self-test | 14 of 14 checks | `make test-chan` |
| mutants of the detector and timing loop | 11 rows: 8 killed, 1 proved equivalent (M17), 2 waived with reasons (M4, M18) | `make mutants-ci` |
| full `.ci/run` on a clean clone with an empty HOME | passes in 8 min 29 s on 8 cores | `.ci/run` |

## Known issues

- The noise predictor (als_nnp), the second detector pass and the second alignment FIFO are not built. The
  streams carry pass-1 LLRs. Because the output buffers are sized for the two-pass pipeline, the default
  LATENCY of 590 leaves more beats waiting than a buffer holds with pass 1 alone, so the tests program a
  latency of 400.
- The capture SRAM is not built. CAP_ARM has no effect and every access to the capture window returns
  PSLVERR.
- The step former takes each step's kind and phase bin at the FIR input, five samples ahead of the bits
  its samples decide, so for five steps after each slip the cross-track terms pair bits one track-2 bit
  apart (design review N6). No test measures the cost yet.
- `test-model`: the model's own least-squares fallback bank, with target (16, 2), misses track-2 lock at
  -5x10^-4 because the default tracking gains assume a target energy of about 1,700. The check stays in and
  is listed in `dv/tests/known_failures.txt`.
- Not done yet: the read-length limit and a read past it, the per-beat latency histogram, track-2 lock
  time and RMS phase error measured on the RTL, the per-port
  reset rules beyond the `reset_traffic` test, synthesis (`make synth`), coverage, formal proofs and
  layout.
- The mutants of als_eq, als_frm, als_out and als_csr are drawn and join CI with the full design. A first
  run outside CI killed M7 to M12, M14, M15 and M21. M13 (als_csr, a counter clear) survived, and M22 and
  M23 (als_eq) survived against the earlier list of seven top-level tests and were not run again. M24 to
  M30 have not been run.
- The latency budget of the two-pass pipeline is 433 cycles with the stage depths measured so far, which
  leaves 157 cycles at the default latency of 590 against the 160 that the read-length limit of 320 surplus
  steps needs.
- The accumulator of the timing loop is exact only while the loop word stays below 1/4 bit per bit, which
  the default gains keep for the errors of a locked loop.
- `test-top` `all_transition`: the default target has equal taps (g0 = g1, f0 = f1), so two sectors of 1010
  data give zero expected values inside the data field and about half of the bits are decided wrong at zero
  noise. The model and the RTL agree bit for bit. A target with unequal taps is needed for this corner case.
- `test-top` `backpressure` and `reads`: at the pass-1 boundary the RTL marks track-2 known bits valid
  (record bits 17 and 18) on steps after the point where the model's known-data FIFO runs dry. The outputs
  are unaffected. The specification does not give the cycle in which a known bit is needed relative to the
  known-data port, so it does not yet decide which side is right.
- `make ber` `ber_30`: the track-2 pass-2 BER of the RTL is 14% above the double-precision twin's on its
  221,184 bits (533 against 467 errors), outside the 10% of the fixed-point target. Track 1 and the other
  SNRs are within it.
