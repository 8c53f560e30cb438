TOP_BUILD := $(BUILD)/top
TOP_TESTS := dv/tests/top_tests.txt
TOP_TB_SRC := dv/tb/top/als_top_pkg.sv dv/tb/top/als_top_tb.sv
TOP_TB_INC := $(wildcard dv/tb/top/*.svh)
TOP_MODEL_C := $(filter-out dv/model/test_% dv/model/run_% dv/model/%_test.c,$(wildcard dv/model/*.c))
TOP_MODEL_O := $(patsubst dv/model/%.c,$(TOP_BUILD)/model/%.o,$(TOP_MODEL_C))
TOP_TB_C := $(wildcard dv/tb/top/*.c)
TOP_TB_O := $(patsubst dv/tb/top/%.c,$(TOP_BUILD)/tb/%.o,$(TOP_TB_C))
TOP_BIN := $(TOP_BUILD)/obj/Vals_top_tb
TOP_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -O2 -j $(VJOBS) --output-split 4000 \
	--output-split-cfuncs 500 --top-module als_top_tb -Idv/model -Idv/tb/top -CFLAGS -O1 -LDFLAGS -lm

.PHONY: test-top test-top-one ber

$(TOP_BUILD)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CC) -std=c99 -D_DEFAULT_SOURCE -O2 -Idv/model -c -o $@ $<

# the register table is taken from the software header, not from the model
$(TOP_BUILD)/tb/%.o: dv/tb/top/%.c sw/als_regs.h
	@mkdir -p $(@D)
	$(CC) -std=c99 -O2 -Isw -c -o $@ $<

$(TOP_BUILD)/libals_top_model.a: $(TOP_MODEL_O) $(TOP_TB_O)
	rm -f $@
	ar rcs $@ $^

# the model is compiled as c and linked as a library because verilator compiles listed .c files as c++
$(TOP_BIN): $(TOP_TB_SRC) $(TOP_TB_INC) $(TOP_BUILD)/libals_top_model.a $(RTL_F) $(SVA_F) dv/model/als_model_dpi.svh \
            $(wildcard rtl/*/*.v rtl/*/*.f rtl/include/*.vh dv/sva/*.sv)
	$(VERILATOR) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/obj -f $(RTL_F) -f $(SVA_F) $(TOP_TB_SRC) \
	  $(abspath $(TOP_BUILD)/libals_top_model.a) -o Vals_top_tb

# one test from the list, from a random initial state drawn from its seed
define TOP_RUN
	start=$$(date +%s); \
	if $(TOP_BIN) +test=$$name +seed=$$seed +budget=$$budget +verilator+rand+reset+2 +verilator+seed+$$seed \
	     > $(TOP_BUILD)/$$name.log 2>&1 && grep -q "^SUMMARY PASS $$name " $(TOP_BUILD)/$$name.log; then \
	  result=PASS; else result=FAIL; fi; \
	grep "^SUMMARY" $(TOP_BUILD)/$$name.log || grep -m 3 "%Error\|%Fatal" $(TOP_BUILD)/$$name.log; \
	echo "$$result $$name seed=$$seed budget=$$budget time=$$(( $$(date +%s) - start ))s log=$(TOP_BUILD)/$$name.log"
endef

# every test of a list, failures listed in the known failures pass as known
define TOP_LIST
	@total=0; failed=0; known=0; \
	while read -r name seed budget rest; do \
	  case "$$name" in ''|\#*) continue ;; esac; \
	  total=$$((total + 1)); \
	  $(TOP_RUN); \
	  if [ $$result != PASS ]; then \
	    if grep -qx "top $$name" <(sed -e 's/[[:space:]]*#.*$$//' dv/tests/known_failures.txt); then \
	      echo "KNOWN FAIL top $$name"; known=$$((known + 1)); else failed=$$((failed + 1)); fi; \
	  fi; \
	done < $(1); \
	echo "$@: $$((total - failed - known)) of $$total passed, $$known known failures"; \
	[ $$total -gt 0 ] && [ $$failed -eq 0 ]
endef

test-top: $(TOP_BIN)
	$(call TOP_LIST,$(TOP_TESTS))

# fixed-point and noise-cancellation targets on the rtl, about two minutes once the testbench is built
ber: $(TOP_BIN)
	@start=$$(date +%s); $(MAKE) --no-print-directory ber-list; status=$$?; \
	echo "ber: run time $$(( $$(date +%s) - start )) s"; exit $$status

.PHONY: ber-list
ber-list: $(TOP_BIN)
	$(call TOP_LIST,dv/tests/ber_tests.txt)

test-top-one: $(TOP_BIN)
	@line=$$(awk -v t="$(TEST)" '$$1 == t' $(TOP_TESTS) dv/tests/ber_tests.txt); \
	if [ -z "$$line" ]; then echo "test $(TEST) is not in $(TOP_TESTS)"; exit 1; fi; \
	set -- $$line; name=$$1; seed=$$2; budget=$$3; \
	$(TOP_RUN); \
	[ $$result = PASS ]

# slip, latency and lock tests
$(TOP_BIN): dv/tb/top/als_top_slip.svh
TOP_VFLAGS += -Idv/tb/top
SLIP_TESTS := dv/tests/slip_tests.txt
LOCK_TESTS := dv/tests/lock_tests.txt

.PHONY: test-slip slip-list lock lock-list latency-hist

# long gap and overrun tests, outside ci
test-slip: $(TOP_BIN)
	$(call TOP_LIST,$(SLIP_TESTS))

# track-2 lock time of first and later sectors, steady rms phase error and T2_LOCK falls over seeds
lock: $(TOP_BIN)
	@$(MAKE) --no-print-directory lock-list | tee $(TOP_BUILD)/lock.txt; status=$${PIPESTATUS[0]}; \
	awk '/^SUMMARY/ { \
	  for (i = 1; i <= NF; i++) { split($$i, kv, "="); gsub(/[),]/, "", kv[2]); \
	    if (kv[1] == "lock_bits") { runs++; if (kv[2] + 0 > lock) lock = kv[2] + 0 } \
	    if (kv[1] == "later_bits") { later_runs++; if (kv[2] + 0 > later) later = kv[2] + 0 } \
	    if (kv[1] == "t2_lock_drops" && kv[2] + 0 > drops) drops = kv[2] + 0; \
	    if (kv[1] == "rms" && kv[2] + 0 > rms) rms = kv[2] + 0 } } \
	  END { if (runs == 0 || later_runs == 0) { print "lock: no lock figure found"; exit 1 } \
	    printf "lock: %d runs, worst lock time %d bits (limit 400), worst steady rms %.4f bit (limit 0.04)\n", \
	      runs, lock, rms; \
	    printf "lock: %d reads of later sectors, worst lock time %d preamble bits (limit 400)\n", \
	      later_runs, later; \
	    printf "lock: at most %d falls of T2_LOCK after its first rise in a read (limit 0)\n", drops }' \
	  $(TOP_BUILD)/lock.txt && exit $$status

lock-list: $(TOP_BIN)
	$(call TOP_LIST,$(LOCK_TESTS))

# per-llr latency histograms of full sectors at +5e-4 and -5e-4, and the largest latency per track
latency-hist: $(TOP_BIN)
	@status=0; for name in reads_limit reads_limit_neg; do \
	  set -- $$(awk -v t=$$name '$$1 == t' $(TOP_TESTS)); seed=$$2; budget=$$3; \
	  $(TOP_RUN); \
	  grep "^HIST" $(TOP_BUILD)/$$name.log | sed "s/^/$$name /"; \
	  grep "^LATENCY track" $(TOP_BUILD)/$$name.log | sed "s/^/$$name /"; \
	  awk '/^LATENCY track/ { n++; split($$4, v, "="); split($$5, l, "="); if (v[2] + 0 > l[2] + 0) bad++ } \
	    END { exit !(n == 2 && bad == 0) }' $(TOP_BUILD)/$$name.log || { echo "latency-hist: $$name above the limit or unmeasured"; status=1; }; \
	  [ $$result = PASS ] || status=1; \
	done; exit $$status
