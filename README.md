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
 apb4 --> als_csr: registers, two banks of coefficients, targets and perceptron parameters, capture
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
| als_nnp | 20-8-8-8-8-2 perceptron in two fully unrolled lanes (736 multipliers), 8-bit weights and activations, 21-bit accumulators, 32-segment piecewise-linear tanh from a generated table, bank chosen per step, 16 cycles deep |
| als_out | LLR scaling to 6 bits without zero, per-track packing, fixed latency, 256-beat output buffers, overflow rule with the held tlast beat |
| als_csr | APB4 slave with partial writes refused, control, status, sticky bits, counters, two banks of FIR coefficients, targets, perceptron weights, biases and shifts, bank swap rule with draining through pass 2, 4,096-step capture SRAM in two single-port 2,048 x 39 macros |

## Running

`make ci` runs lint, the tests, elaboration, the mutants of every unit in the table and coverage.
`.ci/run` installs what is missing and calls it.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the RTL of `rtl/als.f` |
| `make elab` | Yosys `read_slang`, fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | `test-chan`, `test-model`, `test-nnp`, `test-det`, `test-itr`, `test-top` and `test-csr` |
| `make mutants-ci` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against the one test its row names |
| `make mutants` | every row of the table |
| `make mutant-proofs` | equivalence proofs of the rows listed in `dv/mutants/equivalent.tsv` |
| `make coverage` | coverage builds of the four testbenches, every test of their lists, line, branch and cover-point figures of `rtl/` (`doc/verification.rst`) |
| `make ber` | pass-1, pass-2 and twin BER of the RTL at three SNRs over six sectors per track, outside `ci` |
| `make train-nnp` | perceptron training, which rewrites `dv/tests/cases/nnp_bank.txt` and `nnp_float.txt` |
| `make synth` | ORFS synthesis of the full design on ASAP7 at the slow corner, outside `ci` (needs `FLOW_HOME`) |
| `make twin-loop`, `make twin-ber` | loop and BER figures of the double-precision twin |

Generated inputs are committed with their generator: `dv/tests/cases/bank_default.txt` (FIR start
coefficients and 2-D target) comes from `dv/scripts/fit_targets.py` on channel seeds 1 (fit) and 2
(check). The free fit gives equal own taps, which null the target at the Nyquist frequency, so the second
own tap is held to at most 0.85 times the first and both targets are scaled to an own-tap energy of 1,700
(g = 31, 27 and f = 31, 27), the energy that the default tracking gains assume. A first refit at 0.6 missed
the noise-cancellation limit on track 1 in `make ber` (0.966, 0.930, 0.853), because the track-1 noise
is less predictable with unequal taps, and 0.85 was then chosen over 0.75 and 0.8 on seed 1006.

## Measured results

Every figure below was measured on this design. The top-level tests compare every beat, due cycle,
timing-error word and pass-1 step with the bit-exact model.

| result | figure | make target |
|---|---|---|
| top-level tests | 22 of 26 pass, 4 known failures (below), 153 s on a shared machine once built | `make test-top` |
| swap rules, LMS on bank 0, tlast stalls, track-1 known-data underrun, configuration off reset | `swap_meet`, `lms_bank0`, `stall_tlast`, `kd_underrun_t1` and `config_values` pass in 1 s, 6 s, 1 s, 7 s and 1 s; in the coverage build they hit the 8 cover points of the swap rows, `error_write_draining_bank`, `lms_update_bank0`, `stall_tlast_track1`, `stall_tlast_track2` and `kd_underrun_track1` | `make test-top` |
| zero-noise sectors | 2 x 36,864 data bits per track at 0 and at +2x10^-4 (15 track-2 slips), 0 bit errors | `make test-top` (`zero_noise`, `zero_noise_offset`) |
| slips against strong cross taps | zero noise at +5x10^-4 and -5x10^-4, cross taps of half the own main tap into y1, 37 slips of each kind, one in mid-window and one on a sector's last bit, 0 bit errors | `make test-top` (`slip_pairing_pos`, `slip_pairing_neg`) |
| read-length limit | 16 full sectors in one read at +5x10^-4, then two one-sector reads, 663,552 bits per track, 335 track-2 slips, 0 bit errors, every track-1 beat at its due time, track-2 beats at most 10 cycles behind theirs | `make test-top` (`reads_limit`) |
| phase parked on the wrap boundary | one sector with default noise at zero offset, no slip in the data field | `make test-top` (`wrap_parked`) |
| bank swaps between back-to-back sectors at -5x10^-4 | both swaps land between the data fields of both tracks, no sector mixes banks | `make test-top` (`swap_skew`) |
| noise cancellation, pass-2 over pass-1 errors | track 1: 598/1,350 (0.443), 322/1,024 (0.314), 244/901 (0.271); track 2: 1,143/1,770 (0.646), 721/1,432 (0.503), 516/1,252 (0.412) at 26, 28, 30 dB, against the limit of 0.75 | `make ber` |
| fixed-point accuracy, RTL pass-2 errors against the twin | track 1: 598/605 (-1.2%), 322/348 (-7.5%), 244/244 (0.0%); track 2: 1,143/1,131 (+1.1%), 721/712 (+1.3%), 516/537 (-3.9%) at 26, 28, 30 dB, 221,184 bits per track each, against the limit of 10% | `make ber` (118 s once built, on a loaded machine) |
| noise predictor | 19 of 19 own tests, 43,456 steps bit-exact, 16 cycles from the window move to the output | `make test-nnp` |
| detector pass | 12 of 12 own tests, 186 cycles from step in to LLR out at full arrival | `make test-det` |
| timing loop | 252,000 intake cycles, 496,162 samples per reader, 546 track-2 and 458 track-1 slips, 0 mismatches, 1 known failure | `make test-itr` |
| reference model self-test | 1,605 checks, 0 failures | `make test-model` |
| channel self-test | 14 of 14 checks | `make test-chan` |
| capture SRAM at the csr level | 6 tests on plain arrays and 6 on the macro models, 12 of 12 pass; every capture word read back against the steps sent, start, restart, arm and read timing at the cycle | `make test-csr` |
| mutants, deliberate test bugs applied to copies | 30 rows: 22 killed, 4 proved equivalent (M17, M18, M23, M30), 2 waived with reasons (M4, M27), 2 open survivors (M21, M22) | `make mutants-ci`, `make mutant-proofs` |
| synthesis of the design without the noise predictor and pass 2 | 876,660 cells, 118,068 um2, worst setup slack +135.5 ps at the slow corner before placement, 2 h 10 min | the flow of `make synth`, started by hand |
| coverage of `rtl/`, every test of the top, det, nnp and itr lists, known failures included | lines 1,144 of 1,167 (98.0%), branches 764 of 770 (99.2%), against 90%; 45 of 55 cover points hit (known issues); per unit: csr 95.9% / 97.9%, det 99.3% / 100%, eq 95.6% / 100%, frm 98.8% / 98.3%, itr 95.1% / 100%, nnp 100% / 100%, out 100% / 98.5%, common 100% / 100% (lines / branches); run time on 2 cores of a shared machine: 11 min 38 s for the four builds one at a time, 2 min 52 s for the 54 runs at `-j2` | `make coverage` |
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

- All-transition data at zero noise (`all_transition`): track 1 is decided without errors, but track 2
  decides 30,099 of 73,728 bits wrong in pass 2 (31,198 in pass 1), in the model as in the RTL. The
  Mueller-Muller error is exactly zero for a 1010 pattern, so the track-2 loop coasts through the data
  field on the frequency it acquired, and in the twin its phase error grows by about 0.03 bit per 1,000
  bits until it passes half a bit and the decisions move to the shifted copy. Near a relative phase of half
  a bit the track-2 pattern also shrinks to about one ADC step in the samples of both readers. The target
  cannot fix either, and the loop would need a rule for data without timing information.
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
- The capture SRAM is tested at the csr level only. The model and no top-level test capture yet.
- Synthesis has not been run on the full design. The figures above leave out the noise predictor (about
  307,000 cells in a separate estimate) and pass 2, the detector pass alone is about 626,000 cells, and no
  placement, hold or fast-corner timing has been run. The committed `make synth` target was not run end to
  end; the figures come from the same flow started by hand.
- The latency budget of 417 cycles (architecture manual) comes from stage depths measured with a probe
  outside the make targets; `reads_limit` shows every beat on time at the limit with the default LATENCY.
- `reset_traffic` spaces its reads 1,600 cycles apart, because reloading a bank with the perceptron after
  a reset takes about 1,400 cycles of APB writes.
- `make coverage`, and with it `make ci`, fails on 2 cover points that no test hits.
  `step_fifo_high_water`: the long read of `reads_limit` never leaves 320 records in the step FIFO, the
  surplus of the read-length limit. `step_fifo_overrun`: no test reads past the limit. The swap,
  bank-0 LMS, tlast-stall and track-1 underrun points are hit by `swap_meet`, `lms_bank0`, `stall_tlast`
  and `kd_underrun_t1`, which was checked on the coverage build of the top with those tests only. The
  full `make coverage` has not been run with them.
- `swap_meet` holds a swap with a bank-0 write in the cycle the read gate falls, so the one-cycle delay of
  the swap is seen only by the bound cover checker and not at the ports. The write itself completes
  without PSLVERR and its value reads back. The case of a write in the gap between both tracks' data
  fields within a read is not tested.
- Not covered by any test: the clamp arms of the timing-error words in als_eq_te, als_frm_ted and
  als_itr_ted and of the loop word in als_itr_loop, counter saturation, a read whose last step is a window's first, the track-2 queue clamp in
  als_frm_form, one spill case in als_out_pack and a backward warm-up start from idle in als_det_engine
  (`dv/cov/cov_report.py --list-missed` on `$(BUILD)/cov/merged.dat` lists them).
- Not done yet: a read past the read-length limit, a per-beat latency histogram, track-2 lock time and
  RMS phase error measured on the RTL, the per-port reset rules beyond `reset_traffic`, formal
  proofs and layout.
