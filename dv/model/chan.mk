CHAN_SRC := dv/model
CHAN_BUILD := $(BUILD)/chan
CHAN_CFLAGS := -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Wextra -I$(CHAN_SRC)
CHAN_LIBS := -lm
CHAN_MODEL_C := $(wildcard $(CHAN_SRC)/als_model*.c)

.PHONY: test-chan twin-loop twin-ber train-nnp twin-alltrans loop-freq loop-lock loop-hangup lms-alltrans loop-burst loop-gains loop-late freq-bound

$(CHAN_BUILD):
	mkdir -p $@

$(CHAN_BUILD)/test_chan: $(CHAN_SRC)/test_chan.c $(CHAN_SRC)/als_chan.c $(CHAN_SRC)/als_chan.h | $(CHAN_BUILD)
	$(CC) $(CHAN_CFLAGS) -o $@ $(filter %.c,$^) $(CHAN_LIBS)

$(CHAN_BUILD)/libals_chan.so: $(CHAN_SRC)/als_chan.c $(CHAN_SRC)/als_chan.h | $(CHAN_BUILD)
	$(CC) $(CHAN_CFLAGS) -fPIC -shared -o $@ $(filter %.c,$^) $(CHAN_LIBS)

# the training dump runs the bit-exact model, so the twin driver links it
$(CHAN_BUILD)/run_twin: $(CHAN_SRC)/run_twin.c $(CHAN_SRC)/als_twin.c $(CHAN_SRC)/als_chan.c $(CHAN_MODEL_C) \
                        $(wildcard $(CHAN_SRC)/*.h) | $(CHAN_BUILD)
	$(CC) $(CHAN_CFLAGS) -o $@ $(filter %.c,$^) $(CHAN_LIBS)

test-chan: $(CHAN_BUILD)/test_chan
	$(CHAN_BUILD)/test_chan

twin-loop: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin loop dv/tests/cases/bank_default.txt

# pass 1 and pass 2 on the reads of the rtl ber tests (dv/tests/ber_tests.txt), twin and bit-exact model
BER_READS := 41:26 42:28 43:30

twin-ber: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin ber dv/tests/cases/bank_default.txt noiseless 26 24 22
	$(CHAN_BUILD)/run_twin media-ber-model dv/tests/cases/nnp_bank.txt dv/tests/cases/bank_default.txt \
	  dv/tests/cases/nnp_float.txt 6 $(BER_READS)

# perceptron bank and float weights in dv/tests/cases, from bit-exact pass-1 steps of the training seeds
train-nnp: $(CHAN_BUILD)/run_twin
	python3 dv/scripts/train_nnp.py --build $(BUILD)

# long runs against 1010 (the reads of long_runs_t1 and long_runs_t2): bit-exact model against the twin on the
# channel's true phase, every bit the twin decides right and the model wrong, and the loop's phase and integrator
twin-alltrans: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin alltrans dv/tests/cases/bank_default.txt dv/tests/cases/nnp_bank.txt \
	  dv/tests/cases/nnp_float.txt 63:1 64:2 23:0

# the loop integrator's frequency error at the end of every preamble of three-sector reads, on the seeds,
# offsets and phases of make lock
LOCK_SEEDS = $(shell awk '$$1 == "lock_pos" { printf " %s:5e-4", $$2 } $$1 == "lock_neg" { printf " %s:-5e-4", $$2 }' \
  dv/tests/lock_tests.txt)

# and at the start of every data field of the zero-noise reads of all_transition, long_runs_t1 and long_runs_t2 and
# 64 bits into it
LOOP_RUNS := 23:2e-4:0 63:2e-4:1 64:2e-4:2

# LOOP_GEAR and LOOP_TONE set the GEAR and TONE registers of the loop-freq and loop-lock reads
LOOP_GEAR_ARG = $(if $(LOOP_GEAR),gear=$(LOOP_GEAR)) $(if $(LOOP_TONE),tone=$(LOOP_TONE))

loop-freq: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin loop-freq dv/tests/cases/bank_default.txt 3 $(LOOP_GEAR_ARG) $(LOCK_SEEDS) $(LOOP_RUNS)

# reads that start 300 to 512 bits before track 1's mark, track 2 1010 from data bit 0 and its preamble 20 to 120
# bits later, 7,000 cycles at zero noise without perceptron weights (seed:offset:start:delay:track 1 1010), at the
# standing offsets and at the limits of the offset range; fails on any wrong data bit of either track and on a
# track-2 phase error that reaches half a bit after data bit 0
LATE_READS_STD := 1:2e-4:20:20:1 2:2e-4:66:20:0 3:2e-4:112:20:1 4:2e-4:212:20:0 5:2e-4:70:70:1 6:2e-4:116:70:0 \
  7:2e-4:162:70:1 8:2e-4:212:70:0 9:2e-4:120:120:1 10:2e-4:166:120:0 11:2e-4:212:120:1 12:2e-4:212:120:0 \
  13:-2e-4:20:20:1 14:-2e-4:66:20:0 15:-2e-4:112:20:1 16:-2e-4:212:20:0 17:-2e-4:70:70:1 18:-2e-4:116:70:0 \
  19:-2e-4:162:70:1 20:-2e-4:212:70:0 21:-2e-4:120:120:1 22:-2e-4:166:120:0 23:-2e-4:212:120:1 \
  24:-2e-4:212:120:0
LATE_READS_FAST := 25:5e-4:20:20:1 26:5e-4:66:20:0 27:5e-4:112:20:1 28:5e-4:212:20:0 29:5e-4:70:70:1 30:5e-4:116:70:0 \
  31:5e-4:162:70:1 32:5e-4:212:70:0 33:5e-4:120:120:1 34:5e-4:166:120:0 35:5e-4:212:120:1 36:5e-4:212:120:0 \
  37:-5e-4:20:20:1 38:-5e-4:66:20:0 39:-5e-4:112:20:1 40:-5e-4:212:20:0 41:-5e-4:70:70:1 42:-5e-4:116:70:0 \
  43:-5e-4:162:70:1 44:-5e-4:212:70:0 45:-5e-4:120:120:1 46:-5e-4:166:120:0 47:-5e-4:212:120:1 \
  48:-5e-4:212:120:0
# three reads of a wider scan on which the phase of a 1010 field is hardest to hold
LATE_READS_SLIP := 349:2e-4:195:34:0 61:-2e-4:154:21:0 131:2e-4:42:95:0
LATE_READS := $(LATE_READS_STD) $(LATE_READS_FAST) $(LATE_READS_SLIP)

loop-late: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin loop-late dv/tests/cases/bank_default.txt gain:51:5e-4 gain:71:-5e-4 $(LATE_READS)

# lock from phase errors around the hang-up point, 32 seeds each at a read start and after a track-2 step at
# bit 16 of the second preamble; LOOP_TONE sets the TONE register
HANGUP_ERRORS := 0.375 0.4375 0.5 0.5625 0.625

loop-hangup: $(CHAN_BUILD)/run_twin
	@status=0; for scenario in start reacq; do for offset in 5e-4 -5e-4; do for error in $(HANGUP_ERRORS); do \
	  out=$$($(CHAN_BUILD)/run_twin loop-hangup dv/tests/cases/bank_default.txt $$scenario 101 32 $$offset $$error \
	    $(if $(LOOP_TONE),reg=38:$(LOOP_TONE))) || status=1; \
	  echo "$$out" | grep summary; \
	done; done; done; exit $$status

# known-data lms over two sectors of 1010 (all_transition_lms's channel) and of random data, at zero noise
lms-alltrans: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin lms dv/tests/cases/bank_default.txt dv/tests/cases/nnp_bank.txt 56:0 56:1

# the figures of make lock on the bit-exact model, three-sector reads on the seeds, offsets and phases of make lock
loop-lock: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin loop-lock dv/tests/cases/bank_default.txt 3 $(LOOP_GEAR_ARG) $(LOCK_SEEDS)

# the burst hold on the bit-exact model: the tracking errors and their decaying sums, and the holds, on the reads
# of make lock and make ber, the reads of wrap_noise_burst replayed on ten seeds with bursts of sigma 10 and 40, and
# the lock_loss reads (a half-bit step at bit 300 of the second preamble) on four seeds
LOCK_READS = $(shell awk '$$1 == "lock_pos" { printf " lock:%s:5e-4", $$2 } $$1 == "lock_neg" { printf " lock:%s:-5e-4", $$2 }' \
  dv/tests/lock_tests.txt)
WRAP_READS := $(foreach s,99 11 13 15 17 19,wrap:$(s):5e-4:10 wrap:$(s):5e-4:40) \
  $(foreach s,12 14 16 18,wrap:$(s):-5e-4:10 wrap:$(s):-5e-4:40)
LOSS_READS := loss:93:5e-4 loss:94:-5e-4 loss:201:5e-4 loss:203:-5e-4

loop-burst: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin loop-burst dv/tests/cases/bank_default.txt dv/tests/cases/nnp_bank.txt \
	  $(foreach r,$(BER_READS),ber:$(r)) $(LOCK_READS) $(WRAP_READS) $(LOSS_READS)

# the loop at the corners of the gain ranges, on the make loop-lock reads and 32 half-bit starts and steps: LOOP
# and GEAR written with every gain field all ones, each field alone all ones and the others at reset, the
# integral fields all ones and the proportional fields zero (the weakest damping), every field zero, the first
# and the weakest damping again with ACQ_LEN 184 (the largest that the bound of the architecture manual allows
# with the reset LOCK and FRAME), and the weakest damping with GEAR_LEN 0; the register clamps each written
# field into its range
GAIN_CORNERS := 0x004BFFFF:0x03FF001F 0x004B29FD:0x03FF0005 0x004B2F4D:0x03FF0005 0x004BF94D:0x03FF0005 \
  0x004B294D:0x03FF001F 0x004BF0F0:0x03FF001F 0x004B0000:0x03FF0000 0x00B8FFFF:0x03FF001F 0x00B8F0F0:0x03FF001F \
  0x004BF0F0:0x0000001F

loop-gains: $(CHAN_BUILD)/run_twin
	@status=0; for corner in $(GAIN_CORNERS); do loop=$${corner%%:*}; gear=$${corner##*:}; \
	  echo "LOOP $$loop GEAR $$gear"; \
	  out=$$($(CHAN_BUILD)/run_twin loop-lock dv/tests/cases/bank_default.txt 3 loop=$$loop gear=$$gear \
	    $(LOCK_SEEDS)) || status=1; \
	  echo "$$out" | tail -1; \
	  for scenario in start reacq; do for offset in 5e-4 -5e-4; do \
	    out=$$($(CHAN_BUILD)/run_twin loop-hangup dv/tests/cases/bank_default.txt $$scenario 101 8 $$offset 0.5 \
	      reg=24:$$loop reg=34:$$gear) || status=1; \
	    echo "$$out" | grep summary; \
	  done; done; \
	done; exit $$status

# the track-2 offset that estimators outside the model read from the samples of the loop-late reads at 2x10^-4, from the
# read start to track 2's preamble end and over its whole preamble
freq-bound: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin freq-bound $(LATE_READS_STD)
