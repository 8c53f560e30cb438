# Allostasis-RDC

Allostasis-RDC is a two-track joint detection engine for a two-reader hard-disk read channel. It takes two
7-bit reader ADC streams, two samples per reader per cycle at 575 MHz, and delivers 6-bit LLRs for two
mutually asynchronous tracks on two AXI4-Streams. Track 1 is the timing master and gets a Mueller-Muller
timing error for the external clock synthesizer. Track 2 is resampled inside the block by an interpolating
timing loop. The two tracks are detected jointly by a 16-state max-log-MAP pass. A perceptron noise
predictor estimates the noise in every sample from the samples and pass-1 LLRs of five neighbouring steps,
and a second max-log-MAP pass detects the cleaned samples.

```
 adc r1,r2 --> als_eq intake --+--> F11,F21 ------------------------------> y1 ---+
                               |                                                  |
                               +--> als_itr Farrow (1..3 lanes) --> F12,F22 ----> y2 ---+
                 te word <-- als_eq        ^ phase bin, slips                     |     |
                                           +---- loop <---- ted <---------------- | ----+
 known bits --> als_frm: decisions, sync marks, step former, step fifo, alignment fifo
                   | steps, 2 per cycle
                   v
               als_det pass 1 --> als_nnp (y - n) --> als_det pass 2 --> als_out --> axis t1, axis t2
 apb4 --> als_csr: registers, two banks of coefficients, targets and perceptron parameters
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
| als_frm | one-tap DFE decisions, preamble and sync-mark detection per track, step former that pairs each step with the loop decision of its own bit and a track-2 sample queue, 512-record step FIFO, closing and padding steps, known-data intake, LMS errors, track-2 timing error, first alignment FIFO |
| als_det | windowed 16-state max-log-MAP with two engines, 64-step windows and 32-step warm-ups, slip steps with two branches per state, 12-bit modulo metrics with a carry-save ACS, 186 cycles from step in to LLR out; instantiated as pass 1 and pass 2 |
| als_nnp | 20-8-8-8-8-2 perceptron in two fully unrolled lanes (736 multipliers), 8-bit weights and activations, 21-bit accumulators, 32-segment piecewise-linear tanh from a generated table, bank chosen per step, 21 cycles deep |
| als_out | LLR scaling to 6 bits without zero, per-track packing, fixed latency, 256-beat output buffers, overflow rule with the held tlast beat |
| als_csr | APB4 slave with partial writes refused, control, status, sticky bits, counters, two banks of FIR coefficients, targets, perceptron weights, biases and shifts, bank swap rule with draining through pass 2 |

## Running

`make ci` runs lint, the tests, elaboration and the mutants of every unit in the table.
`.ci/run` installs what is missing and calls it.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the RTL of `rtl/als.f` |
| `make elab` | Yosys `read_slang`, fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | `test-chan`, `test-model`, `test-nnp`, `test-det`, `test-itr` and `test-top` |
| `make mutants-ci` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against the one test its row names |
| `make mutants` | every row of the table |
| `make mutant-proofs` | equivalence proofs of the rows listed in `dv/mutants/equivalent.tsv` |
| `make ber` | pass-1, pass-2 and twin BER of the RTL at three SNRs over six sectors per track, outside `ci` |
| `make train-nnp` | perceptron training, which rewrites `dv/tests/cases/nnp_bank.txt` and `nnp_float.txt` |
| `make synth` | ORFS synthesis on ASAP7 at the slow corner of the block, or of one unit with `SYNTH_TOP=als_nnp` and the like, in `/tmp/syn-<top>`, outside `ci` (needs `FLOW_HOME`) |
| `make twin-loop`, `make twin-ber` | loop and BER figures of the double-precision twin |

Generated inputs are committed with their generator: `dv/tests/cases/bank_default.txt` (FIR start
coefficients and 2-D target) comes from `dv/scripts/fit_targets.py` on channel seeds 1 (fit) and 2
(check).

## Measured results

Every figure below was measured on this design. The top-level tests compare every beat, due cycle,
timing-error word and pass-1 step with the bit-exact model.

| result | figure | make target |
|---|---|---|
| top-level tests | 17 of 21 pass, 4 known failures (below) | `make test-top` |
| zero-noise sectors | 2 x 36,864 data bits per track at 0 and at +2x10^-4 (15 track-2 slips), 0 bit errors | `make test-top` (`zero_noise`, `zero_noise_offset`) |
| slips against strong cross taps | zero noise at +5x10^-4 and -5x10^-4, cross taps of half the own main tap into y1, 37 slips of each kind, one in mid-window and one on a sector's last bit, 0 bit errors | `make test-top` (`slip_pairing_pos`, `slip_pairing_neg`) |
| read-length limit | 16 full sectors in one read at +5x10^-4, then two one-sector reads, 663,552 bits per track, 336 track-2 slips, 0 bit errors, every track-1 beat at its due time, track-2 beats at most 10 cycles behind theirs | `make test-top` (`reads_limit`) |
| phase parked on the wrap boundary | one sector with default noise at zero offset, no slip in the data field | `make test-top` (`wrap_parked`) |
| bank swaps between back-to-back sectors at -5x10^-4 | both swaps land between the data fields of both tracks, no sector mixes banks | `make test-top` (`swap_skew`) |
| noise cancellation, pass-2 over pass-1 errors | track 1: 0.436, 0.335, 0.272; track 2: 0.610, 0.506, 0.373 at 26, 28, 30 dB, against the limit of 0.75 | `make ber` |
| fixed-point accuracy, RTL pass-2 errors against the twin | track 1: 607/633 (-4.1%), 351/336 (+4.5%), 250/248 (+0.8%); track 2: 1,151/1,136 (+1.3%), 740/740 (0.0%), 487/496 (-1.8%) at 26, 28, 30 dB, 221,184 bits per track each, against the limit of 10% | `make ber` (66 s once built) |
| noise predictor | 19 of 19 own tests, 43,456 steps bit-exact, 21 cycles from the window move to the output | `make test-nnp` |
| detector pass | 12 of 12 own tests, 186 cycles from step in to LLR out at full arrival | `make test-det` |
| timing loop | 252,000 intake cycles, 496,162 samples per reader, 546 track-2 and 458 track-1 slips, 0 mismatches, 1 known failure | `make test-itr` |
| reference model self-test | 1,605 checks, 1 known failure | `make test-model` |
| channel self-test | 14 of 14 checks | `make test-chan` |
| mutants, deliberate test bugs applied to copies | 30 rows: 22 killed, 4 proved equivalent (M17, M18, M23, M30), 2 waived with reasons (M4, M27), 2 open survivors (M21, M22) | `make mutants-ci`, `make mutant-proofs` |
| synthesis of the design without the noise predictor and pass 2 | 876,660 cells, 118,068 um2, worst setup slack +135.5 ps at the slow corner before placement, 2 h 10 min | the flow of `make synth`, started by hand |
| synthesis of als_nnp alone | 451,227 cells, 56,027 um2, worst setup slack +530.8 ps at the slow corner before placement (from a 200 ps port budget into a tanh stage register), 54 min; before the adder trees were split 431,580 cells and -2.0 ps | `make synth SYNTH_TOP=als_nnp` |
| full `.ci/run` on a clean clone with an empty HOME | passes in 12 min 48 s on 8 cores (lint, test, elab, 30 mutants) | `.ci/run` |

The BER tests use the media-noise channel (jitter 0.10, AR 0.5, +2x10^-4) on evaluation seeds 41, 42 and
43. The perceptron was trained on seeds 1001 to 1005 and its choices were made on seed 1006 (`make
train-nnp`). The double-precision twin runs the trained bank's own weights with exact tanh and unrounded
arithmetic, so the accuracy figure measures the fixed-point datapath and not the quantization of a
separately trained float network. With float weights taken before the quantization-aware tuning, as in a
first training run, the twin made 467 track-2 errors at 30 dB against the RTL's 532 (+13.9%).

Generated inputs are committed with their generator: `dv/tests/cases/bank_default.txt` from
`dv/scripts/fit_targets.py`, `bank_xtalk.txt` from `dv/scripts/fit_xtalk_bank.py`, `nnp_bank.txt` and
`nnp_float.txt` from `dv/scripts/train_nnp.py`, and `rtl/nnp/als_nnp_tanh_table.v` from
`dv/scripts/gen_tanh.py`.

## Known issues

- All-transition data at zero noise (`all_transition`) decides about half of the bits wrong in both passes,
  in the model as in the RTL. The fitted default target has equal taps (g0 = g1, f0 = f1), so a 1010
  pattern has zero expected samples and cannot be told from its shifted copy. The default target needs a
  refit without that null.
- `backpressure` and `reads` fail on the pass-1 step check that was added with the second pass. The RTL
  marks track-2 known bits valid on a few steps where the model's known-data FIFO has already run dry. The
  specification does not give the cycle at which a known bit is taken, so it does not decide between
  them yet. Beats, LLRs and delivered bits match.
- `sat_deep`: with the reader gain at 64 the ADC clips hard, the track-2 loop slips faster than the
  64-bit spacing that its checker asserts, and track-2 bits come out wrong. `acq_max_gain` (timing-loop
  testbench): with ACQ_KP and ACQ_KI at 15 the loop slips within a few bits. The specification sets no
  upper limit on the gains.
- Cross taps into y2 of half the own main tap make the track-2 loop lose lock at -5x10^-4, so the
  strong-crosstalk tests use half the main tap into y1 and 12/29 into y2.
- Design review V3: a step FIFO overrun in a cycle that forms three steps drops the third, so the
  truncated sector's last received bit loses its tlast. No test reads past the limit yet, and the model
  does not model the late and overrun bits. V2: back-to-back reads at the limit (which need a 210-cycle
  gap) are not tested.
- Mutants M21 and M22 survive with neither a test nor a proof (`dv/mutants/open.tsv`, reported as known
  survivors), and the waivers of M4 and M27 rest on unproved reasoning. The table was drawn before
  als_nnp existed, so it holds no row of that unit.
- The capture SRAM is not built. CAP_ARM has no effect and every access to the capture window returns
  PSLVERR.
- Synthesis of the full design with the noise predictor and pass 2 has not finished yet. The block
  figures above leave out both, and als_det and als_eq have been timed only in that earlier run. The
  noise predictor was timed on its own (`make synth SYNTH_TOP=als_nnp`), where the ports of a unit top get
  a budget of 200 ps instead of the block's 520 ps. No placement, hold or fast-corner timing has been run.
- The latency budget of 417 cycles (architecture manual) comes from stage depths measured with a probe
  outside the make targets; `reads_limit` shows every beat on time at the limit with the default LATENCY.
- `reset_traffic` spaces its reads 1,600 cycles apart, because reloading a bank with the perceptron after
  a reset takes about 1,400 cycles of APB writes.
- `test-model`: the model's own least-squares fallback bank, with target (16, 2), misses track-2 lock at
  -5x10^-4 because the default tracking gains assume a target energy of about 1,700.
- Not done yet: a read past the read-length limit, a per-beat latency histogram, track-2 lock time and
  RMS phase error measured on the RTL, the per-port reset rules beyond `reset_traffic`, coverage, formal
  proofs and layout.
