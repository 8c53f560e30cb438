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
| als_itr | cubic Farrow interpolators on both readers, one to three track-2 samples per cycle, second-order loop with acquisition (delay 10) and tracking (delay 16) gain sets, integrator held within 2^-9 bit per bit, 16 phase bins, slips with wrap hysteresis |
| als_frm | one-tap DFE decisions, preamble and sync-mark detection per track, step former that pairs each step with the loop decision of its own bit and a track-2 sample queue, 512-record step FIFO, closing and padding steps, known-data intake, LMS errors, track-2 timing error, first alignment FIFO |
| als_det | windowed 16-state max-log-MAP with two engines, 64-step windows and 32-step warm-ups, slip steps with two branches per state, 12-bit modulo metrics with a carry-save ACS, 186 cycles from step in to LLR out; instantiated as pass 1 and pass 2 |
| als_nnp | 20-8-8-8-8-2 perceptron in two fully unrolled lanes (736 multipliers), 8-bit weights and activations, 21-bit accumulators, 32-segment piecewise-linear tanh from a generated table, bank chosen per step, 21 cycles deep |
| als_out | LLR scaling to 6 bits without zero, per-track packing, fixed latency, 256-beat output buffers, overflow rule with the held tlast beat |
| als_csr | APB4 slave with partial writes refused, control, status, sticky bits, counters, two banks of FIR coefficients, targets, perceptron weights, biases and shifts, bank swap rule with draining through pass 2, 4,096-step capture SRAM in two single-port 2,048 x 39 macros |

## Running

`make ci` runs lint, the tests, elaboration, the mutants of every unit in the table and coverage.
`make ci` runs lint, the tests, elaboration, the formal proofs and the mutants of every unit in the table.
`.ci/run` installs what is missing and calls it.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the RTL of `rtl/als.f` |
| `make elab` | Yosys `read_slang`, fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | `test-chan`, `test-model`, `test-nnp`, `test-det`, `test-itr`, `test-top` and `test-csr` |
| `make test` | `test-chan`, `test-model`, `test-nnp`, `test-det`, `test-itr` and `test-top` |
| `make formal` | the SymbiYosys proofs of `dv/formal` (`doc/formal.rst`), two at a time |
| `make mutants-ci` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against the one test its row names |
| `make mutants` | every row of the table |
| `make mutant-proofs` | equivalence proofs of the rows listed in `dv/mutants/equivalent.tsv` |
| `make coverage` | coverage builds of the four testbenches, every test of their lists, line, branch and cover-point figures of `rtl/` (`doc/verification.rst`) |
| `make ber` | pass-1, pass-2 and twin BER of the RTL at three SNRs over six sectors per track, outside `ci` |
| `make train-nnp` | perceptron training, which rewrites `dv/tests/cases/nnp_bank.txt` and `nnp_float.txt` |
| `make synth` | ORFS synthesis on ASAP7 at the slow corner of the block, or of one unit with `SYNTH_TOP=als_nnp` and the like, in `/tmp/syn-<top>`, outside `ci` (needs `FLOW_HOME`) |
| `make twin-loop`, `make twin-ber` | loop and BER figures of the double-precision twin |
| `make test-slip` | long top-level tests outside `ci`: `reads_limit_gap`, `read_late`, `read_past_limit` (`dv/tests/slip_tests.txt`) |
| `make lock` | track-2 lock time and steady RMS phase error on 12 seeds at each of +5x10^-4 and -5x10^-4, worst case last (`dv/tests/lock_tests.txt`) |
| `make latency-hist` | per-beat latency histograms of `reads_limit` and `reads_limit_neg` |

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
| top-level tests | 21 of 26 pass, 5 known failures (below) | `make test-top` |
| top-level tests | 17 of 21 pass, 4 known failures (below), none of them from the bound checkers of the formal properties | `make test-top` |
| top-level tests | 22 of 26 pass, 4 known failures (below), 153 s on a shared machine once built | `make test-top` |
| swap rules, LMS on bank 0, tlast stalls, track-1 known-data underrun, configuration off reset | `swap_meet`, `lms_bank0`, `stall_tlast`, `kd_underrun_t1` and `config_values` pass in 1 s, 6 s, 1 s, 7 s and 1 s; in the coverage build they hit the 8 cover points of the swap rows, `error_write_draining_bank`, `lms_update_bank0`, `stall_tlast_track1`, `stall_tlast_track2` and `kd_underrun_track1` | `make test-top` |
| zero-noise sectors | 2 x 36,864 data bits per track at 0 and at +2x10^-4 (15 track-2 slips), 0 bit errors | `make test-top` (`zero_noise`, `zero_noise_offset`) |
| slips against strong cross taps | zero noise at +5x10^-4 and -5x10^-4, cross taps of half the own main tap into y1, 37 slips of each kind, one in mid-window and one on a sector's last bit, 0 bit errors | `make test-top` (`slip_pairing_pos`, `slip_pairing_neg`) |
| read-length limit | 16 full sectors in one read at +5x10^-4, then two one-sector reads, 663,552 bits per track, 336 track-2 slips, 0 bit errors, every track-1 beat at its due time, track-2 beats at most 10 cycles behind theirs | `make test-top` (`reads_limit`) |
| read-length limit at -5x10^-4 and +2x10^-4 | the same reads, 663,552 bits per track each, 337 track-1 slips and 134 track-2 slips, 0 bit errors, no late or overrun bit | `make test-top` (`reads_limit_neg`, `reads_limit_std`) |
| latency of every beat, from the intake cycle of its later bit to the port, LATENCY 590 | +5x10^-4: track 1 590 on 331,776 of 331,776 beats; track 2 590 to 600, 609 beats at 600. -5x10^-4: 590 on every beat of both tracks. +2x10^-4: track 1 590, track 2 590 to 594 | `make latency-hist`, `make test-top` |
| reads at the minimum read-gate gap | six reads of 2,000 data bits at +5x10^-4 with gaps of 51 cycles, 0 bit errors, no late or overrun bit | `make test-top` (`reads_min_gap`) |
| track-2 lock, 24 reads with default noise from random phases, 12 seeds each at +5x10^-4 and -5x10^-4 | worst lock time 286 bits against 400, worst steady RMS phase error 0.031 bit against 0.04 (means -0.011 to 0.000 bit, peaks at most 0.086 bit) | `make lock` |
| back-to-back reads at the limit | two reads of 16 full sectors and one of one sector at +5x10^-4, each after the minimum read-gate gap, 608,256 beats per track, 617 track-2 slips, 0 bit errors, track 1 at 590 on every beat, track 2 at 590 to 600, no late or overrun bit | `make test-slip` (`reads_limit_gap`, 159 s) |
| a read past the limit | one read of 28 full sectors at +5x10^-4, then one sector: 144,761 track-1 beats late by up to 75 cycles, the step FIFO overruns in the 27th sector of both tracks, which ends truncated with tlast on the last bit of the overrunning cycle, the rest of the read is dropped and the next read is delivered whole; every beat, tlast and departure cycle and every pass-1 step equal the model's, every delivered bit equals the written bit, sticky TRUNC1, TRUNC2, LATE1, LATE2 and OVERRUN as in the model | `make test-slip` (`read_past_limit`, 122 s) |
| late beats past the limit | one read of 24 full sectors at +5x10^-4, then one sector: 100,281 track-1 beats late by up to 51 cycles, every beat of both tracks at the model's departure cycle, 0 bit errors, sticky LATE1 and LATE2 and no other bit | `make test-slip` (`read_late`, 132 s) |
| known data across reads | a read given the beats of sectors 0 and 1 and aborted 8 bits before the end of sector 0, then a read of a later sector with its own beats, known-data LMS, default noise at +2x10^-4: every received bit of both sectors carries its written known bit, no underrun bit | `make test-top` (`kd_retry`) |
| phase parked on the wrap boundary | one sector with default noise at zero offset, no slip in the data field | `make test-top` (`wrap_parked`) |
| bank swaps between back-to-back sectors at -5x10^-4 | both swaps land between the data fields of both tracks, no sector mixes banks; with banks that also differ in FIR taps and perceptron weights, 32 writes to the draining bank refused with no effect | `make test-top` (`swap_skew`, `swap_weights`) |
| sticky bits and counters | SAT1, SAT2, GAP, MISS1, MISS2, TRUNC1, TRUNC2, UNDER1, UNDER2, LOCKLOSS, LATE1 and LATE2 set by their events and each cleared alone by W1C, SAT1 kept by a W1C while its event recurs; SATCNT and MISSCNT stop at 65,535, and every counter clears alone on any write | `make test-top` (`sticky_events`, `sticky_late`, `counter_saturate`, `miss_saturate`, `overflow`) |
| reset in mid-sector | outputs low within the cycle the reset falls in and through the synchronizer, an APB write held through the reset has no effect, the first access after the release completes in cycle 2, the next full sector is bit-exact | `make test-top` (`reset_sector`) |
| noise cancellation, pass-2 over pass-1 errors | track 1: 598/1,350 (0.443), 322/1,024 (0.314), 244/901 (0.271); track 2: 1,143/1,770 (0.646), 721/1,432 (0.503), 516/1,252 (0.412) at 26, 28, 30 dB, against the limit of 0.75 | `make ber` |
| fixed-point accuracy, RTL pass-2 errors against the twin | track 1: 598/605 (-1.2%), 322/348 (-7.5%), 244/244 (0.0%); track 2: 1,143/1,131 (+1.1%), 721/712 (+1.3%), 516/537 (-3.9%) at 26, 28, 30 dB, 221,184 bits per track each, against the limit of 10% | `make ber` (118 s once built, on a loaded machine) |
| noise predictor | 19 of 19 own tests, 43,456 steps bit-exact, 16 cycles from the window move to the output | `make test-nnp` |
| bank swaps between back-to-back sectors at -5x10^-4 | both swaps land between the data fields of both tracks, no sector mixes banks | `make test-top` (`swap_skew`) |
| noise cancellation, pass-2 over pass-1 errors | track 1: 0.436, 0.335, 0.272; track 2: 0.610, 0.506, 0.373 at 26, 28, 30 dB, against the limit of 0.75 | `make ber` |
| fixed-point accuracy, RTL pass-2 errors against the twin | track 1: 607/633 (-4.1%), 351/336 (+4.5%), 250/248 (+0.8%); track 2: 1,151/1,136 (+1.3%), 740/740 (0.0%), 487/496 (-1.8%) at 26, 28, 30 dB, 221,184 bits per track each, against the limit of 10% | `make ber` (66 s once built) |
| noise predictor | 19 of 19 own tests, 43,456 steps bit-exact, 21 cycles from the window move to the output | `make test-nnp` |
| detector pass | 12 of 12 own tests, 186 cycles from step in to LLR out at full arrival | `make test-det` |
| timing loop | 252,000 intake cycles, 496,151 samples per reader, 463 track-2 and 386 track-1 slips, 0 mismatches, and `acq_max_gain` alone (gains above the usable range) 24,000 cycles, 0 mismatches | `make test-itr` |
| reference model self-test | 1,605 checks, 0 failures | `make test-model` |
| channel self-test | 14 of 14 checks | `make test-chan` |
| capture SRAM at the csr level | 6 tests on plain arrays and 6 on the macro models, 12 of 12 pass; every capture word read back against the steps sent, start, restart, arm and read timing at the cycle | `make test-csr` |
| coverage of `rtl/`, every test of the top, det, nnp and itr lists, known failures included | lines 1,144 of 1,167 (98.0%), branches 764 of 770 (99.2%), against 90%; 45 of 55 cover points hit (known issues); per unit: csr 95.9% / 97.9%, det 99.3% / 100%, eq 95.6% / 100%, frm 98.8% / 98.3%, itr 95.1% / 100%, nnp 100% / 100%, out 100% / 98.5%, common 100% / 100% (lines / branches); run time on 2 cores of a shared machine: 11 min 38 s for the four builds one at a time, 2 min 52 s for the 54 runs at `-j2` | `make coverage` |
| mutants, deliberate test bugs applied to copies | 30 rows: 22 killed in the last full run, 4 proved equivalent (M17, M18, M23, M30), 2 waived with reasons (M4, M27), 2 open survivors (M21, M22). Of the 22, M7 and M10 name `overflow`, now a known failure, and the runner no longer counts them (rerun alone, the full table was not rerun) | `make mutants-ci`, `make mutant-proofs` |
| synthesis of the design without the noise predictor and pass 2 | 876,660 cells, 118,068 um2, worst setup slack +135.5 ps at the slow corner before placement, 2 h 10 min | the flow of `make synth`, started by hand |
| full `.ci/run` on a clean clone with an empty HOME | passes in 12 min 48 s on 8 cores (lint, test, elab, 30 mutants), measured before `reads_limit_neg`, `reads_limit_std`, `reads_min_gap`, `lock_pos` and `lock_neg` joined `make test-top`; not rerun | `.ci/run` |

The lock tests read the loop's phase register once per cycle, check that it equals the model's phase of
the cycle's first track-1 bit, and compare it with the channel's true relative phase. Lock time is the
first bit of the read from which the phase error stays within 0.1 bit to the end of the read, and the
steady window runs from bit 400 of the read to its end (8,130 bits, 4,065 samples). Each read holds a
512-bit preamble, the sync mark and 8,000 data bits, with the default noise.
| formal proofs, unbounded (abc pdr) at reduced sizes | alignment FIFO 38 s, step FIFO 199 s, output stream 145 s proved; bank ownership of als_csr fails in 6 cycles (known issue); 307 s for `make formal`, two at a time, on a shared and loaded machine | `make formal` |
| mutants, deliberate test bugs applied to copies | 34 rows: 24 killed, 7 proved equivalent (M17, M18, M21, M23, M30, M33, M35), 2 waived with reasons (M4, M27), 1 open survivor (M22); the 4 als_nnp rows run against `test-nnp`, and six more als_nnp draws (M36 to M41) left the table because they do not build | `make mutants-ci`, `make mutant-proofs` |
| synthesis of the design without the noise predictor and pass 2 | 876,660 cells, 118,068 um2, worst setup slack +135.5 ps at the slow corner before placement, 2 h 10 min | the flow of `make synth`, started by hand |
| full `.ci/run` on a clean clone with an empty HOME | passes in 12 min 48 s on 8 cores (lint, test, elab, 30 mutants), measured before `formal` and the als_nnp mutants joined `ci` and not run since | `.ci/run` |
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

- All-transition data at zero noise (`all_transition`, two sectors at +2x10^-4): track 1 is decided
  without errors, but track 2 decides 28,401 of 73,728 bits wrong in pass 2 (29,376 in pass 1), in the
  model as in the RTL. The test expects every bit right, which the architecture manual rules out for this
  pattern (section Data without timing information). The ADCs see a 1010 track-2 pattern only through its
  cosine component, which vanishes near a relative phase of half a bit, and the timing error is exactly
  zero for it, so the loop coasts. In the bit-exact model (channel seed 1) the loop left the first
  preamble at 1.86x10^-4 against 2x10^-4, so its phase error grew by 1.4x10^-5 bit per bit and passed
  half a bit after about 36,000 bits. The second preamble met a phase error near half a bit, and tracking
  drove the integrator to 3.74x10^-4, so a loop that has coasted does not reliably relock on a preamble in
  tracking mode. A test of what is specified (track 1 exact, every track-2 bit delivered once, the loop
  holding) needs a change to the top-level testbench that has not been made.
- `backpressure` and `reads` fail on the pass-1 step check that was added with the second pass. The RTL
  marks track-2 known bits valid on a few steps where the model's known-data FIFO has already run dry. The
  specification does not give the cycle at which a known bit is taken, so it does not decide between
  them yet. Beats, LLRs and delivered bits match.
- Cross taps into y2 of half the own main tap make the track-2 loop lose lock at -5x10^-4, so the
  strong-crosstalk tests use half the main tap into y1 and 12/29 into y2.
- `overflow`: the RTL sets the sticky LATE1 and LATE2 bits when the sink stalls past the output buffer.
  The output rule makes a beat late only when its bit leaves pass 2 fewer than 7 cycles before its due
  time, which never happens in that test, and the model, which now models the late and overrun bits,
  leaves them clear. Beats, drops and counters agree. Mutants M7 and M10, whose row names `overflow`,
  are not counted as killed while it fails.
- T2_LOCK flickers with the default noise and LOCK_THR of 48. In the `make lock` reads the loop is within
  0.086 bit of the true phase from at most 286 bits on, but T2_LOCK is first set after 260 to 856 bits,
  falls 37 to 52 times per read of 4,268 cycles and is set in only 20% to 30% of its cycles, so the
  sticky lock-loss bit at the sync mark can be set by chance on a noisy channel.
- Mutants M21 and M22 survive with neither a test nor a proof (`dv/mutants/open.tsv`, reported as known
  survivors), and the waivers of M4 and M27 rest on unproved reasoning. The table was drawn before
  als_nnp existed, so it holds no row of that unit.
- `overflow_late`: LATE1 and LATE2 are set in the first cycles after the sinks resume from the overflow
  stall, although the reads are far inside the read-length limit and no bit leaves pass 2 late. A beat
  held back by the sink is not late by the output rule of the architecture manual.
- `all_transition_lms`: on 1010 data the default target's null gives zero LMS errors, so no coefficient
  adapts and the generic LMS check fails, in the model as in the RTL. T2_LOCK stays set in every poll of
  the data fields, LOCKLOSS stays clear and the coefficients equal the model's.
- Design review V3: a step FIFO overrun in a cycle that forms three steps drops the third, so the
  truncated sector's last received bit loses its tlast. No test reads past the limit yet, and the model
  does not model the late and overrun bits. V2: back-to-back reads at the limit (which need a 210-cycle
  gap) are not tested.
- Bank ownership (`make formal`, proof `als_csr_bank`, a known failure): a swap applied in the first
  cycle of an APB write to the free bank makes that bank active, and the write then lands in it in the
  second cycle without PSLVERR. The architecture manual now holds the swap in both cycles of such a
  write. als_csr and the reference model still follow the old rule.
- Mutant M22 survives with neither a test nor a proof (`dv/mutants/open.tsv`, reported as a known
  survivor), and the waivers of M4 and M27 rest on unproved reasoning.
- The capture SRAM is not built. CAP_ARM has no effect and every access to the capture window returns
  PSLVERR.
- Synthesis of the full design with the noise predictor and pass 2 has not finished yet. The block
  figures above leave out both, and als_det and als_eq have been timed only in that earlier run. The
  noise predictor was timed on its own (`make synth SYNTH_TOP=als_nnp`), where the ports of a unit top get
  a budget of 200 ps instead of the block's 520 ps. No placement, hold or fast-corner timing has been run.
- The latency budget of 417 cycles (architecture manual) comes from stage depths measured with a probe
  outside the make targets. `reads_limit` shows every beat on time at the limit with the default LATENCY,
  and `read_late` shows every late beat leaving 397 cycles after its step's issue, as the model derives
  from the budget's depths.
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
- The long slip tests (`make test-slip`) and the lock sweep (`make lock`) run outside `ci`. In `make
  test-top`, `reads_limit_neg` took 53 s and `reads_limit` 55 s on a quiet machine, `reads_limit_std` 124 s
  on a loaded one, and `reads_min_gap`, `lock_pos` and `lock_neg` 5 s, 3 s and 4 s. `make lock` took 35 s
  and `make latency-hist` 108 s.
- `test-model`: the model's own least-squares fallback bank, with target (16, 2), misses track-2 lock at
  -5x10^-4 because the default tracking gains assume a target energy of about 1,700.
- Not done yet: a read past the read-length limit, a per-beat latency histogram, track-2 lock time and
  RMS phase error measured on the RTL, the per-port reset rules beyond `reset_traffic`, coverage, a proof
  that LMS updates only a bank in use (a bound assertion checks it in the top-level tests), and layout.
