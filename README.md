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
| als_itr | cubic Farrow interpolators on both readers, one to three track-2 samples per cycle, second-order loop with acquisition (delay 10) and tracking (delay 16) gain sets, an acquisition interval on every track-2 preamble, a preamble tone estimate that kicks the phase at the start of each interval and a crosstalk-free acquisition error (TONE), integrator with 8 fraction bits held within 2^-9 bit per bit and a fast and a slow tracking gear, a frequency hold for intervals on a locked loop (GEAR), a burst hold that lets the loop coast through bursts of large tracking errors (BURST, HOLDCNT), gain fields clamped on write to their stable ranges, 16 phase bins, slips with wrap hysteresis and a 64-bit guard after every slip, lock count with lock and loss thresholds |
| als_frm | one-tap DFE decisions, with the cross-track part estimated from the track-1 decisions removed before the track-2 slicer and in the track-2 timing error, preamble and sync-mark detection per track, step former that pairs each step with the loop decision of its own bit and a track-2 sample queue and gives each step the early decisions of its bits, 512-record step FIFO, closing and padding steps, known-data intake with a per-sector discard count, LMS errors, track-2 timing error, first alignment FIFO |
| als_det | windowed 16-state max-log-MAP with two engines, 64-step windows and 32-step warm-ups that start from the early decisions (WARM_PEN), slip steps with two branches per state, 12-bit modulo metrics with a carry-save ACS, 186 cycles from step in to LLR out; instantiated as pass 1 and pass 2 |
| als_nnp | 20-8-8-8-8-2 perceptron in two fully unrolled lanes (736 multipliers), 8-bit weights and activations, 21-bit accumulators, 32-segment piecewise-linear tanh from a generated table, bank chosen per step, 21 cycles deep |
| als_out | LLR scaling to 6 bits without zero, per-track packing, fixed latency with each beat due at its earlier LLR, 256-beat output buffers, overflow rule with the held tlast beat |
| als_csr | APB4 slave with partial writes refused, control, status, sticky bits, counters, two banks of FIR coefficients, targets, perceptron weights, biases and shifts, bank swap rule with draining through pass 2, 4,096-step capture SRAM in two single-port 2,048 x 39 macros with the window position of its first step (CAPPOS) |

## Running

`make ci` runs lint, the tests, elaboration, the formal proofs, the mutants of every unit in
`dv/mutants/ci_units` and coverage. `.ci/run` installs what is missing and calls it.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the RTL of `rtl/als.f` |
| `make elab` | Yosys `read_slang`, fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | `test-chan`, `test-model`, `test-nnp`, `test-det`, `test-itr`, `test-top` and `test-csr` |
| `make formal` | the SymbiYosys proofs of `dv/formal` (`doc/formal.rst`), two at a time |
| `make mutants-ci` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against the one test its row names |
| `make mutants` | every row of the table |
| `make mutant-proofs` | equivalence proofs of the rows listed in `dv/mutants/equivalent.tsv` |
| `make coverage` | coverage builds of the top, det, itr and nnp testbenches, every test of their lists, line, branch and cover-point figures of `rtl/` (`doc/verification.rst`) |
| `make test-slip` | long top-level tests outside `ci`: `reads_limit_gap`, `read_late`, `read_past_limit`, `read_at_limit`, `read_at_limit_neg`, `read_over_budget` (`dv/tests/slip_tests.txt`) |
| `make lock` | track-2 lock time and steady RMS phase error on 12 seeds at each of +5x10^-4 and -5x10^-4 from random phases, from ten set start errors at each offset, 0.5 bit among them, and from 0.5 bit on seed 75 at -5x10^-4, lock time of the later sectors of nine three-sector reads and falls of T2_LOCK, worst case last (`dv/tests/lock_tests.txt`) |
| `make latency-hist` | per-LLR latency histograms of `reads_limit` and `reads_limit_neg` and the largest latency per track, failing above 600 |
| `make ber` | pass-1, pass-2 and twin BER of the RTL at three SNRs over six sectors per track, outside `ci` |
| `make train-nnp` | perceptron training, which rewrites `dv/tests/cases/nnp_bank.txt` and `nnp_float.txt` |
| `make synth` | ORFS synthesis on ASAP7 at the slow corner, of the block or of one unit with `SYNTH_TOP`, outside `ci` (needs `FLOW_HOME`) |
| `make pnr PNR_TOP=<unit>` | layout of one unit or sub-unit by the stock flow to the routed, extracted design at WC and BC with reset timing, read by `syn/pnr_report.py`, outside `ci` (needs `FLOW_HOME`) |
| `make netlist-test`, `make netlist-reset` | a unit's synthesized netlist in place of its RTL in one top-level test, and a netlist from X in Icarus with every control output checked after reset, outside `ci` |
| `make twin-loop`, `make twin-ber` | loop and BER figures of the double-precision twin |
| `make twin-alltrans`, `make loop-freq`, `make lms-alltrans`, `make loop-lock`, `make loop-hangup`, `make loop-gains`, `make loop-late` | the model against the twin on the true phase for 1010 patterns, the loop integrator at every preamble end and data field, LMS updates on 1010 data, the `make lock` figures on the model, lock from phase errors around half a bit on the model, the `make lock` figures and half-bit lock at the corners of the loop gain ranges on the model, 51 zero-noise reads of 7,000 cycles with 1010 on track 2 that start late in the preamble, at plus and minus 2x10^-4 and 5x10^-4 |
| `make freq-bound` | the track-2 offset that estimators outside the model read from the samples of the 24 `loop-late` reads at plus or minus 2x10^-4 |
| `make loop-burst` | the burst hold on the model: tracking errors, their decaying sums and the holds on the reads of `make lock` and `make ber`, the read of `wrap_noise_burst` on ten seeds with bursts of sigma 10 and 40, and the `lock_loss` reads |

Generated inputs are committed with their generator: `dv/tests/cases/bank_default.txt` (FIR start
coefficients and 2-D target) from `dv/scripts/fit_targets.py` on channel seeds 1 (fit) and 2 (check),
`bank_xtalk.txt` from `dv/scripts/fit_xtalk_bank.py`, `bank_narrow.txt` from `dv/scripts/fit_targets.py
--ratio 0.55 --set pw50=1.05 --set xtalk_reader1=0.05 --out dv/tests/cases/bank_narrow.txt` (g = f = 36,
20), `nnp_bank.txt` and `nnp_float.txt` from
`dv/scripts/train_nnp.py`, and `rtl/nnp/als_nnp_tanh_table.v` from `dv/scripts/gen_tanh.py`. The free
target fit gives equal own taps, which null the target at the Nyquist frequency, so the second own tap is
held to at most 0.85 times the first and both targets are scaled to an own-tap energy of 1,700 (g = 31, 27
and f = 31, 27), the energy that the default tracking gains assume. A first refit at 0.6 missed the
noise-cancellation limit on track 1 in `make ber` (0.966, 0.930, 0.853), and 0.85 was then chosen over
0.75 and 0.8 on seed 1006. Before that choice, pass-1 errors on the evaluation seeds 41 to 43 were looked at
for several ratios, so those seeds were not kept fully unseen for the target.

## Measured results

Every figure below was measured on this design. The top-level tests compare every beat, due cycle,
timing-error word and pass-1 step with the bit-exact model, and their scoreboards compare the delivered
bits with the written ones.

| result | figure | make target |
|---|---|---|
| top-level tests | 68 tests, 66 pass, 2 known failures whose track-2 bit errors alone are waived (`all_transition`, `long_runs_t1`, below) | `make test-top` |
| zero-noise sectors | 2 x 36,864 data bits per track at 0 and at +2x10^-4, 0 bit errors | `make test-top` (`zero_noise`, `zero_noise_offset`) |
| slips against strong cross taps | zero noise at +5x10^-4 and -5x10^-4, cross taps of half the own main tap into y1 and y2, 37 track-2 and 38 track-1 slips, 9 and 7 of them in mid-window and one of each kind on a sector's last bit, 0 bit errors | `make test-top` (`slip_pairing_pos`, `slip_pairing_neg`) |
| reads up to the read-length limit | 16 full sectors in one read, then two one-sector reads, 663,552 bits per track at each offset, 0 bit errors, every written bit delivered once and in order: +5x10^-4 with 335 track-2 slips, -5x10^-4 with 340 track-1 slips, +2x10^-4 | `make test-top` (`reads_limit`, `reads_limit_neg`, `reads_limit_std`) |
| latency of every LLR from its own sample to the port, LATENCY 590 | largest per track: +5x10^-4 590 (track 1) and 600 (track 2), -5x10^-4 590 and 590, over 663,552 LLRs per track each, against the limit of 600 | `make latency-hist` |
| back-to-back reads at the minimum read-gate gap | six reads of 2,000 data bits with gaps of 51 cycles; two reads of 16 full sectors and one of one sector at +5x10^-4, each after the minimum gap, 0 bit errors, no late or overrun bit | `make test-top` (`reads_min_gap`), `make test-slip` (`reads_limit_gap`) |
| a read past the limit | 28 full sectors in one read at +5x10^-4, then one sector: late track-1 beats, the step FIFO overruns in the 27th sector of both tracks, which ends truncated with tlast on the last bit of the overrunning cycle, the rest of the read is dropped and the next read is delivered whole; every beat, tlast, departure cycle, pass-1 step and sticky bit equals the model's, which times each pass by the window start rule of the architecture manual ; one read holding 338 track-2 slips, one past the limit at its issue parity: the first late track-1 beat comes after the 338th slip, 368 late beats, every departure equal to the model's | `make test-slip` (`read_past_limit`, `read_late`, `read_over_budget`) |
| a read at exactly the read-length limit | one read of full sectors and a shorter last one holding exactly 320 track-2 slips at +5x10^-4, then one sector after a 210-cycle gap: 666,747 and 667,066 LLRs, 0 bit errors, every beat at its due cycle, no late or overrun bit, largest LLR latency 590 and 600; the same with exactly 320 track-1 slips at -5x10^-4 and a 50-cycle gap: 667,387 and 667,066 LLRs, 0 bit errors, every beat at its due cycle, largest LLR latency 590 and 590 | `make test-slip` (`read_at_limit`, `read_at_limit_neg`) |
| track-2 lock, 45 first-sector reads with default noise (24 from random phases on 12 seeds at each of +5x10^-4 and -5x10^-4, 21 from set start errors of 0 to 0.875 bit, exactly 0.5 among them) and nine three-sector reads (seeds 61, 77 and 79 among them) | worst lock time 262 bits against 400, worst steady RMS phase error 0.0260 bit against 0.04, later sectors locked from their first preamble bit, no fall of T2_LOCK after its first rise in any of the 54 reads | `make lock` |
| lock from phase errors near half a bit, bit-exact model | read starts and track-2 phase steps at bit 16 of a second preamble, errors 0.375 to 0.625 bit, 32 seeds each at +5x10^-4 and -5x10^-4 (640 reads): no read over 400 bits, worst lock 206 bits, worst steady RMS 0.0327 bit (209 bits and 0.0343 bit without the frequency hold); without the tone estimate and the hold 6 of the 640 took more than 400 bits (worst 608) | `make loop-hangup` |
| loop gain ranges, bit-exact model, on the design before the frequency hold | 10 corners of the LOOP and GEAR ranges (every field at its largest, each alone at its largest, integral fields largest with proportional fields smallest, every field smallest, two of them with ACQ_LEN 184, one with GEAR_LEN 0), each on the 24 three-sector reads of `make loop-lock` and 32 half-bit starts and steps: worst lock 218 bits (first sector) and 231 (later), worst steady RMS 0.0304 bit, no fall of T2_LOCK; half-bit reads worst lock 165 bits, worst RMS 0.0389 bit; with every field written all ones, `acq_max_gain_top` delivers both sectors with 0 bit errors and no late beat | `make loop-gains`, `make test-top` (`acq_max_gain_top`) |
| reacquisition | three full sectors at zero noise, track 2 delayed by half a bit from bit 16 of the third preamble: the third sector within 0.1 bit of the true phase from preamble bit 77 at +5x10^-4 and at -5x10^-4, 0 bit errors | `make test-top` (`reacq_pos`, `reacq_neg`) |
| lock loss | a half-bit track-2 step at bit 300 of the second preamble with default noise: T2_LOCK falls 86 and 85 bits after the step at +5x10^-4 and -5x10^-4, LOCKLOSS set at the next mark | `make test-top` (`lock_loss_pos`, `lock_loss_neg`) |
| phase parked on the wrap boundary | one sector with default noise at zero offset, no slip in the data field | `make test-top` (`wrap_parked`) |
| reader-noise bursts at the track-2 wrap | zero noise at +5x10^-4 with reader noise of sigma 40 (`wrap_noise_burst`) and sigma 10 (`wrap_noise_burst_low`) on 320 samples while track 2's phase crosses the wrap: one and two burst holds, no extra slip, every bit outside the spared span right, every beat on time; in the model, no hold on the 24 three-sector lock reads and the three reads of `make ber` (largest decaying sum 797 against the threshold of 896) and no slip change on ten seeds of each burst | `make test-top` (`wrap_noise_burst`, `wrap_noise_burst_low`), `make loop-burst` |
| long runs against 1010 | runs of 200 to 400 equal bits on one track against 1010 on the other, both ways round, two full sectors at +2x10^-4 and zero noise, then a random read: with the runs on track 2 (`long_runs_t2`) every bit of both tracks is right in both passes and every port LLR has the sign of its pass-2 LLR; with the 1010 on track 2 (`long_runs_t1`) pass 1 decides 0 and 192 track-2 bits of the two sectors wrong and pass 2 0 and 319, where the twin on the true phase gets every bit right in both passes (known issues) | `make test-top` (`long_runs_t1`, `long_runs_t2`), `make twin-alltrans` |
| loop integrator, the `make lock` seeds in three-sector reads and the zero-noise reads of `all_transition`, `long_runs_t1` and `long_runs_t2` | error against the offset: first preamble ends RMS 1.26x10^-4, worst 2.16x10^-4; later preamble ends RMS 3.8x10^-6 (64 units of 2^-24 bit per bit), worst 1.13x10^-5, against 6.9x10^-5 RMS before the frequency hold; data field ends RMS 1.8x10^-6, worst 4.5x10^-6; at zero noise the 1010 fields coast on +209 to +221 units (bit 64 of the first field) and +230 and +240 (second field), against the 114 units (6.8x10^-6) that a 1010 field needs | `make loop-freq` (fails on the 1010 fields) |
| bank swaps | swaps between back-to-back sectors at -5x10^-4 land between the data fields of both tracks; banks that differ in FIR taps, targets and perceptron weights are bit-exact on both sides; SWAP while pending, a swap waiting for the drain, a swap held by a write to the other bank, a refused write to the draining bank, and a SWAP written within a read while both tracks are between their data fields, applied in the next cycle; with a sink stalled for 2,500 cycles after a read, the drained bank freed once pass 2 is empty, 48 writes to it accepted and a second SWAP applied at once | `make test-top` (`swap_skew`, `swap_weights`, `swap_meet`, `swap_gap`, `drain_stall`) |
| capture SRAM | 4,096 steps with slip steps captured at +5x10^-4 and read back against the model, CAPPOS against the model, and with WARM_PEN 0 pass 1 repeated from the records and CAPPOS equal to the model's pass-1 LLRs on 3,968 steps; on 1010 data windows moved by 32 steps change 3,228 of them; a capture armed in mid-sector and carried over a short read; at the csr level every word of 12 captures on plain arrays and on the macro models | `make test-top` (`capture_slip`, `capture_rearm`, `capture_1010`), `make test-csr` |
| sticky bits, counters and APB errors | every STICKY bit set by its event and cleared alone by W1C, counters saturating at 65,535 and cleared alone, every PSLVERR case; MISSCNT1 8,000 and MISSCNT2 8,004 on a read with a miss at every second decision and four cycles of two track-2 misses, equal to the model and to the count from the written bits; a miss and a mark found in one slip cycle counted, and two discards in one cycle stopping the known-data discard count at 15; a clear of HOLDCNT completing from 3 cycles before to 9 cycles after each of 13 holds' count cycle, every read as the interface manual's rule and the model give | `make test-top` (`regs`, `sticky_events`, `sticky_late`, `counter_saturate`, `miss_saturate`, `overflow`, `sync_miss_slip`, `sync_miss_mark`, `kd_drop_two_at_14`, `holdcnt_clear`) |
| reset | reset in mid-sector and, in `reset_sector`, again before the next read, outputs low through each reset and its synchronizer; an APB write held through the reset until PREADY, once from after its setup cycle and once from after its first access cycle, completes in intake cycle 1 without PSLVERR and takes effect, and the next access follows with one wait state; the next sector bit-exact | `make test-top` (`reset_sector`, `reset_traffic`) |
| known data | underruns on either track, a missed sync mark, a read aborted 8 bits before a sector's end and the sector retried with every known bit valid and right, a sector counted while a missed sector's first beat is still to come, and the count cleared at a read's end | `make test-top` (`kd_underrun`, `kd_underrun_t1`, `lms_kd_miss`, `kd_retry`, `kd_miss_pending`, `kd_count_reset`) |
| noise cancellation, pass-2 over pass-1 errors | track 1: 535/1,357 (0.394), 258/1,021 (0.253), 197/897 (0.220); track 2: 1,061/1,768 (0.600), 627/1,408 (0.445), 497/1,237 (0.402) at 26, 28, 30 dB, against the limit of 0.75 | `make ber` |
| fixed-point accuracy, RTL pass-2 errors against the twin | track 1: 535/539 (-0.7%), 258/275 (-6.2%), 197/190 (+3.7%); track 2: 1,061/1,113 (-4.7%), 627/625 (+0.3%), 497/503 (-1.2%) at 26, 28, 30 dB, 221,184 bits per track each, against the limit of 10% | `make ber` |
| detector settings of `make ber` | BM_SHIFT 3 with WARM_PEN 48 and the bank's LLR_SHIFT raised by one: ratios 0.464/0.660, 0.333/0.500, 0.263/0.419 (track 1/track 2), RTL against twin within -2.9% and +5.5%; WARM_PEN 24 and 48 give the same counts at BM_SHIFT 4; on an earlier bank | `make ber TOP_PLUSARGS=...` (`+bm_shift`, `+warm_pen`) |
| noise predictor | 19 of 19 own tests, 21 cycles from the window move to the output | `make test-nnp` |
| detector pass | 13 of 13 own tests (`warm_start` among them, 1010 data that the samples cannot tell from 0101), 186 or 187 cycles from step in to LLR out at full arrival, by the window start rule of the architecture manual | `make test-det` |
| timing loop | 696,600 intake cycles in 168 case runs with TONE and GEAR drawn per case (FHOLD both ways, ACQ_LEN 4 and 7 among them), bursts of large tracking errors over read ends and starts, scripted burst-hold shapes at LEN 0 to 255 and MAX 0 to 64, and GEAR, BURST and ACQ_LEN written between reads, outputs and the loop word of every read cycle after the first and the held cycles and HOLDCNT pulses of every cycle against the model, 0 mismatches; `acq_max_gain` (every gain at 15 on the ports), `tone_restart` (framing starts near tone blocks) and `lock_rule_tone` alone, 0 mismatches | `make test-itr` |
| reference model self-test | 2,097 checks, 0 failures, among them the slip spacing on free loop words and on a full-scale tone at every gain 15, the gear rule with the frequency hold and the tone estimate against separate implementations, the clamped gain fields, and WARM_PEN 0 against the earlier detector | `make test-model` |
| formal proofs at reduced sizes | alignment FIFO, step FIFO, output stream, bank ownership, LMS window bank and LMS coefficient bank proved unbounded (abc pdr, k-induction); slip spacing of at least 64 track-1 bits, one slip per cycle, the sample step and the phase range of the NCO proved unbounded (k-induction) for every loop word; LMS updates of both banks and slips exactly 64 bits apart reached (covers, depth 60 and 48); 9 of 9 (`doc/formal.rst`) | `make formal` |
| coverage of `rtl/`, every test of the top, det, itr and nnp lists | lines 1,473 of 1,487 (99.1%), branches 1,003 of 1,010 (99.3%), against 90%; 73 of 75 cover points hit, the two step-FIFO points (high water, overrun) listed as known misses because only `make test-slip` reaches them | `make coverage` |
| mutants, deliberate test bugs applied to copies | 32 rows: 23 killed, 7 proved equivalent (M18, M21, M22, M23, M30, M33, M35), 2 waived with reasons (M4, M27); M16 and M17 left the table with their lines | `make mutants-ci`, `make mutant-proofs` |
| synthesis of units alone (ports of a unit top at 200 ps), slow corner before placement | on the current RTL: als_itr 37,388 cells, 4,673.0 um2, +150.1 ps (worst path from the tracking error to the integrator term), als_frm 39,246 cells, 7,085.0 um2, +102.9 ps (worst path from eq_bank into the track-2 slicer chain), als_csr 45,158 cells, 12,587.4 um2, +818.2 ps, als_eq 112,338 cells, 14,343.3 um2, +267.5 ps; on earlier RTL: als_out 79,845 cells, 10,907.7 um2, +565.9 ps, als_out_stream 39,736 cells +697.7 ps, als_eq_fir at 8 bits 15,616 +546.0 ps, als_det_unit 97,602 +334.8 ps, als_det_llr 20,114 +575.6 ps, als_nnp 451,227 +530.8 ps, als_itr_nco alone with the slip guard +841.0 ps; one unit at a time, 2 min 36 s (als_csr) to 10 min 37 s (als_eq), yosys at most 575 MB peak | `make synth SYNTH_TOP=<unit>` |
| synthesis of the full block with both passes and the noise predictor, before the capture SRAM and the split of the predictor's adder trees | 1,918,299 cells, 254,341 um2, worst setup slack +73.7 ps at the slow corner before placement, no negative slack; worst per unit: u_nnp +73.7 ps (product to adder-tree register), u_det2 +82.2 ps and u_det1 +87.2 ps (branch metric to ACS), u_eq +90.9 ps (LMS update), u_itr +109.8 ps (phase register), u_out +115.8 ps, u_frm +270.4 ps; 3 h 41 min on one core, 13.2 GB peak memory | `make synth` |
| layout of units and sub-units by the stock flow at 1,739 ps, WC and BC with reset timing | on the current RTL: als_itr whole (38,676 cells, 4,814.8 um2 in a core of 11,669.8 um2): setup +1.3 / +851.2 ps, hold +57.6 / +23.4 ps, recovery +920.0 / +1,260.8 ps, removal +150.5 / +78.0 ps on 2,080 reset pins, 1 h 20 min with 3 cores, 10.7 GB peak; als_eq_fir (one of four track-2 FIRs, 8-bit samples, 15,642 cells, 1,947.2 um2): setup +558.9 / +1,097.5 ps, hold +32.6 / +25.4 ps, no reset pins; als_det_llr (the LLR stage of a pass, 7-bit tag, 21,837 cells, 2,613.9 um2): setup +306.7 / +947.5 ps, hold +42.4 / +26.8 ps, recovery +1,458.8 / +1,517.3 ps, removal +44.9 / +32.0 ps on 60 reset pins; 1 h 13 min and 1 h 27 min with 3 cores, 5.1 and 6.8 GB peak; before the due-rule change and the spill flag of als_out_pack: als_out_scale (one of four, 800 cells): setup +576.0 / +1,106.8 ps, hold +32.8 / +39.7 ps; als_out_pack (one of two, 522 cells): setup +1,112.3 / +1,346.0 ps, hold +6.2 / +25.7 ps, recovery +1,440.4 / +1,498.7 ps, removal +21.8 / +33.3 ps; every net routed and 0 router DRC violations in all four | `make pnr PNR_TOP=als_itr`, `als_eq_fir`, `als_det_llr`, `als_out_scale`, `als_out_pack` |
| unit netlists in the top level | on the current RTL the synthesized netlists of als_itr (`reads`), als_frm (`reads`), als_csr (`regs`) and als_eq (`reads`), each in place of its RTL, pass; on commit 1f064c8 that of als_out (`zero_noise`) passed | `make netlist-test` |
| unit netlists from X, on the same RTL | als_out, als_itr, als_frm, als_csr and als_eq netlists in Icarus with the RTL of the other units, every register from X: the nine control outputs and both streams' tkeep known from the second reset cycle to 400 cycles after the release | `make netlist-reset` |
| full `.ci/run` on a clean clone with an empty HOME | on commit 4b0d0a7: lint, test (68 top-level tests, 66 pass, 2 known failures; test-itr, test-det, test-nnp, test-csr, test-chan and test-model pass), elab, formal (9 of 9 proved or reached), mutants-ci (32 rows, 23 killed, 7 proved equivalent, 2 waived) and coverage (73 of 75 cover points, the two step-FIFO points known misses) passed in 48 min on 8 cores that model runs shared | `.ci/run` |

The lock tests take the phase of each cycle's first track-1 bit from the position of its partner sample,
check that it equals the model's phase in every cycle of the read, and compare it with the channel's true
relative phase. The phase register itself holds the phase before a slip, so it is one bit off the model's
phase in each cycle whose first bit takes a track-2 slip. Lock time is the first bit of the read from which the
phase error stays within 0.1 bit to the end of the read, and the steady window runs from bit 400 of the
read to its end. Each read holds a 512-bit preamble, the sync mark and 8,000 data bits. The later sectors
of `lock_later_pos` and `lock_later_neg` are timed from their own preamble's first bit.

The BER tests use the media-noise channel (jitter 0.10, AR 0.5, +2x10^-4) on evaluation seeds 41, 42 and
43. The perceptron was trained on seeds 1001 to 1005 and on zero-noise reads of 1010 and long runs on
seeds 1011 and 1012, each from its own track-2 phase, and its choices were made on seeds 1006 and 1016
(`make train-nnp`). The zero-noise training reads carry the patterns of `all_transition`, `long_runs_t1`
and `long_runs_t2` at other track-2 phases (0.733 and 0.462, against 0.3 in the tests). A first variant
that also trained on those patterns with media noise was run on `make twin-ber` (seeds 41 to 43) and
`make twin-alltrans` before it was dropped on its seed-1006 figure, so the evaluation seeds were not kept
fully unseen for this bank. Its validation figures are below, as RMS noise per track in sample units.

| validation reads | track 1 | track 2 |
|---|---|---|
| seed 1006, media noise, noise | 10.561 | 10.963 |
| seed 1006, media noise, after the bank | 8.991 | 7.658 |
| seed 1016, 1010 and long runs at zero noise, noise | 1.721 | 5.988 |
| seed 1016, 1010 and long runs at zero noise, after the bank | 1.123 | 5.415 |

The double-precision twin runs the trained bank's own weights with exact tanh and unrounded
arithmetic, so the accuracy figure measures the fixed-point datapath and not the quantization of a
separately trained float network. The twin runs its loop with the default gains and acquires at the start
of a read only.

## Known issues

- Zero-noise 1010 data on track 2 is decided wrong where the loop coasts off the true phase, which a release
  may not carry. A 1010 field gives the loop no timing error, so it coasts on its integrator, and a full
  field of 36,864 bits stays within a quarter bit of the true phase only when the integrator is within 114
  units of 2^-24 bit per bit of the offset as the field begins. From `I = 0` at a read start, the
  acquisition interval and the tracked part of the preamble take only part of the offset into the integrator
  before track 2's preamble ends, and the frequency hold carries the first field's value into the second.
  `make loop-freq` fails on the 1010 fields, and `make loop-late` (51 zero-noise reads of 7,000 cycles that
  start 300 to 512 bits before track 1's mark, 1010 on track 2 from data bit 0: 24 at plus or minus
  2x10^-4, 24 at plus or minus 5x10^-4 and three more at 2x10^-4) fails on 36 of them, 14, 20 and 2 of the
  three groups. Two of the 14 decide every bit right but their phase slips by whole bits, which the target
  also fails. On the 12 others at 2x10^-4 the integrator is 643 to 1,603 units off at data bit 0, and over
  those 24 reads it is 946 units RMS off there (computed from the per-read lines). Every track-1 bit is
  right on these reads, and the twin on the true phase decides every bit
  right. The known failures waive only the track-2 counts, so every other check of these tests must pass and
  a higher count fails:

  - `all_transition` (two sectors of 1010 on both tracks at +2x10^-4): pass 1 decides 0 and 448 track-2
    bits of the two sectors wrong and the port 0 and 469 (`t2_1010_wrong=0/448/0/469`), in the second
    sector at a relative phase of 0.28 to 0.35 bit, where the loop is 0.45 to 0.52 bit off.
  - `long_runs_t1` (long runs on track 1 against 1010 on track 2): pass 1 0 and 192, pass 2 0 and 319
    (`t2_1010_wrong=0/192/0/319`). `long_runs_t2` passes.

  `alltrans_late_neg`, `alltrans_late_pos` and `alltrans_both` (one read of 7,000 cycles from late in
  the preamble with 1010 on track 2 from data bit 0) decide every bit right at the WARM_PEN reset value of
  63. At 48 `alltrans_late_neg` decided 608 of 13,600 track-2 bits wrong (relative phase 0.163 to 0.342
  bit) and `alltrans_both` one window of 64 (0.503 to 0.516 bit), so they pass on the start metrics of the
  warm-ups, not because the loop holds the phase.

  Neither the loop nor the estimators of `make freq-bound` get the offset to 114 units from the samples of
  such a read (architecture manual, section Data without timing information). A tone estimate on the reader
  codes is up to 780 units off and a least-squares fit of the known channel up to 511, because at zero noise
  the rounding of the 7-bit codes does not average out within a preamble. In model runs outside the make
  targets, a tone-phase fit over the tracked preamble and the mean loop word over it were 933 units RMS or
  more off, and finer tracking-error arithmetic, filtered or decaying-gain integrators and higher fast-gear
  gains left 12 to 24 of the 24 reads wrong. A mend needs a better estimate from the samples than these, or
  the frequency from outside the read, for example a start value of the integrator taken from an earlier
  read. The block has neither.
- With 1010 on both tracks the detector's start metrics carry the track-2 windows near half a bit of
  relative phase with a small margin, and not in every case. There the track-2 1010 part of every reader
  sample vanishes and y2 carries it only as about 16 cos^2(pi tau) (0.42 at 0.44 to 0.46 bit, 0.01 at
  0.48 to 0.52, on the channel of `alltrans_both`). The Farrow's shifts round down and leave y2 an offset of
  -0.3 to -0.46 there, and y2's own rounding turns a remaining alternation of about 0.1 into a full step
  that favours the inverse pattern. The early decisions stay right through such a stretch, and the inverse
  state starts in effect 3 x WARM_PEN above theirs (design review P1). In model runs outside the make
  targets, with the loop forced onto the true phase, on 96 reads of the channel of `alltrans_both` (seeds
  300 to 395 at plus and minus 2x10^-4 and 5x10^-4, 1010 on track 1) 25 reads had wrong track-2 windows at
  WARM_PEN 48 and 1 at 63, in the read's last window, and 96 further reads were right at 63. With the
  model's field widened for the run, penalties of 160 and 255 left no read wrong. A detector probe puts the
  limit of an inner window at a bias of 3 x WARM_PEN / 128 per step (1.48 at 63), and that of a read's last
  window, whose backward warm-up runs over padding, at about 0.66 per step (P2). When the last window holds
  fewer than 32 real steps the window before it is one-sided as well and inverted above 0.62 (P3). No
  top-level test ends a read in the band, and none covers P2 or P3. On the default channel no forced read
  was wrong at either value.
- `alltrans_late_neg` decides every bit right at WARM_PEN 63, but its loop still coasts off the phase, as
  `make loop-late` shows, and the test has no check of the phase error (design review P8).
- The test channel takes the crosstalk of track 2 into reader 1 from `xtalk_reader1` where that is set,
  and from `xtalk` otherwise. Only `alltrans_both` and `bank_narrow.txt` use it. In a probe outside the
  make targets with pw50 set to 1.05 bit and the crosstalk left at 0.25 into both readers, track 1
  missed its mark at -2x10^-4, and at +2x10^-4 533 track-1 bits were wrong with the default bank and
  655 with a bank fitted at that pw50.
- The burst hold cannot tell a burst from a real phase step. After a half-bit step in a preamble with
  default noise, holds start on the large errors near half a bit, and the phase returns within 0.1 bit
  1,291 to 1,497 bits after the step against 653 to 749 without the hold (`make loop-burst`, four seeds).
  T2_LOCK still falls as before, because a held error counts as one outside LOCK_THR.
- The bound of a burst hold limits each hold, not the share of held cycles, so a pattern of triggers can
  hold the loop most of the time. At LEN 0 with `B` above the threshold in every second tracking cycle
  half the errors are dropped for as long as the pattern lasts (`burst_alternate` in `make test-itr`), and
  at LEN 16 triggers 18 cycles apart hold 17 of every 18 cycles with no cut and no bar (`burst_apart_18`).
  No fix is planned.
- Holds over an acquisition interval are reached only at random in `burst_hold`.
- In `kd_drop_two_at_14` (PRE_DET 1) the track-1 miss count is compared with the model only. The
  framing rule worked on the written bits gives 488 track-1 misses, against 486 in the RTL and in the
  model, which pass over decisions 4 to 8 of the read. Whether the rule or the testbench's reading of the
  first decisions is at fault was not found.
- The reference model places the events of the sticky bits and of the counters other than HOLDCNT within
  windows of cycles (for example 13 to 24 cycles after the intake cycle for the miss counters), not at the
  exact cycles of the interface manual's table of status delays, and the testbench leaves a bit or count
  unchecked while an event's window is open. A delay that moved within its window would not be caught.
- After a read shorter than 12 cycles STATUS.READ_ACTIVE is clear from the fall of the read gate until 12
  cycles after its rise, while the read's samples are still on their way to als_frm (interface manual,
  register notes).
- Acquisition errors are never held, so a burst over a preamble can take extra track-2 slips before the
  mark and set LOCKLOSS for a sector whose bits all arrive (design review B2, model runs). The planned
  top-level test of that case was not written.
- `make ber` does not exercise WARM_PEN: its reads give the same counts at 24, 48 and 63, because the
  warm-ups converge on random data. A bank trained at BM_SHIFT 4 needs its LLR_SHIFT raised by one to run
  at BM_SHIFT 3, or pass 2 is worse than pass 1 (ratios 1.0 to 1.3).
- The capture records hold no early decisions, so firmware can repeat pass 1 from a capture only with
  WARM_PEN 0 (`capture_1010` runs so). Holding them would take 41-bit records and twice the capture
  macros.
- The twin has no preamble tone estimate and no crosstalk-free acquisition error (TONE), and it acquires
  at the start of a read only.
- CROSS of TONE (4/16) matches the default test channel. Other heads need it written, and the strong
  crosstalk bank was not run with the tone estimate in the lock tests.
- The lock count cannot see a reader whose samples stick at a constant, because the tracking error is then
  about zero. The loss tests use a phase step instead.
- The track-1 slicer has no cross-track term, because it would need track-2 decisions of the same or the
  next cycle. With the strong-crosstalk bank and default noise its early decisions were wrong on about 4%
  of bits in a twin probe outside the make targets.
- Known data: a count of 15 first beats to discard holds until the read ends. No test reaches that limit,
  which only the framing checker's assertions cover. The testbench's known-data driver drops its beats
  only at the gate fall of a planned read, not after the forced-gate bursts of `sat_counts` and
  `sat_deep`.
- On random data the detector's warm-ups converge, so the window position (CAPPOS) changes no pass-1 LLR
  there. Only 1010 data (`capture_1010`, `make test-model`) shows that CAPPOS is used.
- The loop gain ranges of the interface manual hold for the default target energy (about 1,700) and
  PREEQ. The tracking gain scales with the target's own-tap energy, so a target of a quarter or four times
  that energy moves the loop out of its stable set with gains inside the ranges (worked from the scaling
  rule, not run). ACQ_LEN is not limited: with ACQ_LEN 1023 the loop at the range corners keeps a steady
  RMS phase error of at most 0.0385 bit but meets the 400-bit lock time only within the bound of the
  architecture manual, and its slips were not counted there.
- The step FIFO's high-water and overrun cover points are reached only by `read_past_limit` and
  `reads_limit_gap` of `make test-slip`, which `make coverage` does not run, so they are listed as known
  misses. No short test of the CI lists overruns the step FIFO.
- Mutants: the waivers of M4 and M27 rest on unproved reasoning, because their miters were not written.
  M35 is proved at layer level at a reduced size.
- Formal: the detector's step buffer, the progress of a step through a pass and the due rule of the output
  stream have harnesses (`dv/formal/open`) on which neither pdr nor a bounded search finished, so they are
  checked only by assertions in `test-det` and every top-level test. The least step-buffer margin seen is
  6 steps at full arrival. The bound from pass 1 to pass 2, the LMS bank still being in use when an update
  lands, and the predictor's window have no proof.
- `reset_traffic` spaces its reads 1,600 cycles apart, because reloading a bank with the perceptron after
  a reset takes about 1,400 cycles of APB writes.
- Synthesis of the whole block: the figures come from `make synth` on an earlier design, before the capture
  SRAM, the per-read known data, the split of the predictor's adder trees and every loop change since. Two
  later runs gave no figures. The first, on the flat setting of `syn/config.mk`, had not left ABC mapping
  after 3 h 30 min on a shared machine. The second, with SYNTH_HIERARCHICAL=1 in the environment, was
  stopped after 1 h 40 min with 21 kept modules mapped (about ten minutes per branch-metric unit). The
  run takes about 4 hours and 13 GB on its own, so it could not share the machine with the layouts within
  the working time. This miss stays open with the earlier figures as the best: 1,918,299 cells, +73.7 ps
  before placement. The APB address path into the capture macros, placement, hold, the fast corner and
  reset timing of the whole block have not been run. The unit figures time the ports of a unit top at 200
  ps instead of the block's 520 ps.
- Layout: als_itr, als_eq_fir and als_det_llr on the current RTL, and als_out_scale and als_out_pack on
  earlier RTL, have been laid out. als_itr meets setup at the slow corner by 1.3 ps only. Not laid out:
  als_frm (39,246 cells), als_csr (45,158) and als_out_stream (39,736), to be laid out whole; als_frm_lms;
  als_det_unit (97,602), which needs a reduced size; and als_nnp_layer, not synthesized alone. A layout of
  15,000 to 39,000 cells took 1 h 13 min to 1 h 27 min with 3 cores here, and only one long flow runs at a
  time.
- Netlist tests: `make netlist-test` takes a unit only, because the testbench compares pass-1 steps inside
  the top, and the whole-block netlist has not been run in `make netlist-reset`. The netlists of als_det
  and als_nnp have not been run in either test, and that of als_out was last run on commit 1f064c8.
- Release 1.0 has not been made: `make synth` of the block and `make pnr` of every unit were not run on
  the final design, and the known issues above are open.
