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

# TOP_PLUSARGS adds plusargs to every read of a list or test-top-one, for example
# TOP_PLUSARGS="+bm_shift=3 +twin_windows" for make ber
TOP_PLUSARGS ?=

# one test from the list, from a random initial state drawn from its seed, with the plusargs after its budget
define TOP_RUN
	start=$$(date +%s); \
	log=$(TOP_BUILD)/$$name$$tag.log; \
	if $(TOP_BIN) +test=$$name +seed=$$seed +budget=$$budget $$args +verilator+rand+reset+2 +verilator+seed+$$seed \
	     > $$log 2>&1 && grep -q "^SUMMARY PASS $$name " $$log; then \
	  result=PASS; else result=FAIL; fi; \
	grep "^SUMMARY" $$log || grep -m 3 "%Error\|%Fatal" $$log; \
	echo "$$result $$name seed=$$seed$${args:+ $$args} budget=$$budget time=$$(( $$(date +%s) - start ))s log=$$log"
endef

# the counts of a test against the limits of its known-failures line, from its SUMMARY line
define TOP_COUNTS
	awk -v limit="$$limit" -v result=$$result -v name=$$name ' \
	  /^SUMMARY/ { status = $$2; for (i = 4; i <= NF; i++) if (split($$i, kv, "=") == 2 && !(kv[1] in f)) f[kv[1]] = kv[2] } \
	  END { split(limit, key, "="); n = split(key[2], want, "/"); seen = f[key[1]]; \
	    if (status == "" || f["other_errors"] !~ /^[0-9]+$$/ || seen !~ /^[0-9]+(\/[0-9]+)*$$/ || split(seen, got, "/") != n) { \
	      print "FAIL top " name ": no " key[1] " or other_errors in its SUMMARY line"; exit } \
	    if (f["other_errors"] > 0 || (result != "PASS" && status != "FAIL")) { \
	      print "FAIL top " name ": other checks failed (other_errors=" f["other_errors"] ")"; exit } \
	    for (i = 1; i <= n; i++) { over += (got[i] + 0 > want[i] + 0); under += (got[i] + 0 < want[i] + 0); sum += got[i] } \
	    text = "top " name " " key[1] "=" seen ", listed " key[2]; \
	    tighten = under ? ", below the listed counts, so its line can be tightened" : ""; \
	    if (over) print "FAIL " text ", above the listed counts"; \
	    else if (result == "PASS") print "PASS " text (sum ? tighten : ", so its known-failures line can be removed"); \
	    else if (sum == 0) print "FAIL " text ", failing with every count zero"; \
	    else print "KNOWN FAIL " text tighten }' $$log
endef

# Every test of a list, failures listed in the known failures pass as known. A known failure names a
# test ("top NAME"), or one read of a test that a list runs several times ("top NAME SEED PLUSARGS"), or
# limits the counts of one SUMMARY field of a test ("top NAME FIELD=A/B/..."), whose other checks must pass.
# A second argument gives every read a log of its own, named after its seed and plusargs.
define TOP_LIST
	@total=0; failed=0; known=0; \
	while read -r name seed budget args; do \
	  case "$$name" in ''|\#*) continue ;; esac; \
	  args="$$args$(if $(TOP_PLUSARGS), $(TOP_PLUSARGS))"; args="$${args# }"; \
	  total=$$((total + 1)); \
	  tag=; [ -z "$(2)$$args" ] || tag=-$$seed$$(printf '%s' "$$args" | tr -s '+= ' '_'); \
	  $(TOP_RUN); \
	  limit=$$(sed -e 's/[[:space:]]*#.*$$//' dv/tests/known_failures.txt | \
	    awk -v name="$$name" '$$1 == "top" && $$2 == name && NF == 3 && $$3 ~ /^[a-z0-9_]+=[0-9]+(\/[0-9]+)*$$/ { print $$3 }'); \
	  if [ -n "$$limit" ]; then \
	    counts=$$($(TOP_COUNTS)); echo "$$counts"; \
	    case "$$counts" in PASS*) ;; KNOWN*) known=$$((known + 1)) ;; *) failed=$$((failed + 1)) ;; esac; \
	  elif [ $$result != PASS ]; then \
	    read_key="top $$name $$seed$${args:+ $$args}"; \
	    if sed -e 's/[[:space:]]*#.*$$//' -e 's/[[:space:]]*$$//' dv/tests/known_failures.txt | \
	         grep -qxF -e "top $$name" -e "$$read_key"; then \
	      echo "KNOWN FAIL $$read_key"; known=$$((known + 1)); else failed=$$((failed + 1)); fi; \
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
	set -- $$line; name=$$1; seed=$$2; budget=$$3; args="$(TOP_PLUSARGS)"; \
	tag=; [ -z "$$args" ] || tag=-$$seed$$(printf '%s' "$$args" | tr -s '+= ' '_'); \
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

# track-2 lock time of first and later sectors, steady rms phase error and T2_LOCK falls over seeds and set
# start phases, each worst case with its read
lock: $(TOP_BIN)
	@$(MAKE) --no-print-directory lock-list | tee $(TOP_BUILD)/lock.txt; status=$${PIPESTATUS[0]}; \
	awk '/^SUMMARY/ { \
	  delete f; for (i = 4; i <= NF; i++) { split($$i, kv, "="); gsub(/[),]/, "", kv[2]); if (kv[2] != "") f[kv[1]] = kv[2] } \
	  read = $$3 " seed " f["seed"] ("start_error" in f && $$3 ~ /^lock_phase/ ? " start error " f["start_error"] : ""); \
	  if ("lock_bits" in f) { runs++; \
	    if (runs == 1 || f["lock_bits"] + 0 > lock) { lock = f["lock_bits"] + 0; lock_read = read } \
	    if (runs == 1 || f["rms"] + 0 > rms) { rms = f["rms"] + 0; rms_read = read } } \
	  if ("later_bits" in f) { later_runs++; \
	    if (later_runs == 1 || f["later_bits"] + 0 > later) { later = f["later_bits"] + 0; later_read = read } } \
	  if ($$3 ~ /^lock_phase/ && "lock_bits" in f) { set_runs++; \
	    if (set_runs == 1 || f["lock_bits"] + 0 > set_lock) { set_lock = f["lock_bits"] + 0; set_lock_read = read } \
	    if (set_runs == 1 || f["rms"] + 0 > set_rms) { set_rms = f["rms"] + 0; set_rms_read = read } } \
	  if ("t2_lock_drops" in f) { drop_runs++; \
	    if (f["t2_lock_drops"] + 0 > 0) { drops += f["t2_lock_drops"]; drop_reads = drop_reads " " read " (" f["t2_lock_drops"] ")" } } } \
	  END { if (runs == 0 || later_runs == 0 || set_runs == 0) { print "lock: no lock figure found"; exit 1 } \
	    printf "lock: %d reads from set start phases, worst lock time %d bits (limit 400) on %s, worst steady rms %.4f bit (limit 0.04) on %s\n", \
	      set_runs, set_lock, set_lock_read, set_rms, set_rms_read; \
	    printf "lock: %d reads of later sectors, worst lock time %d preamble bits (limit 400) on %s\n", \
	      later_runs, later, later_read; \
	    printf "lock: %d falls of T2_LOCK after its first rise in %d reads (limit 0)%s\n", \
	      drops, drop_runs, drops ? ":" drop_reads : ""; \
	    printf "lock: %d reads of a first sector, worst lock time %d bits (limit 400) on %s, worst steady rms %.4f bit (limit 0.04) on %s\n", \
	      runs, lock, lock_read, rms, rms_read }' \
	  $(TOP_BUILD)/lock.txt && exit $$status

lock-list: $(TOP_BIN)
	$(call TOP_LIST,$(LOCK_TESTS),each)

# per-llr latency histograms of full sectors at +5e-4 and -5e-4, and the largest latency per track
latency-hist: $(TOP_BIN)
	@status=0; for name in reads_limit reads_limit_neg; do \
	  set -- $$(awk -v t=$$name '$$1 == t' $(TOP_TESTS)); seed=$$2; budget=$$3; args=; tag=; \
	  $(TOP_RUN); \
	  grep "^HIST" $$log | sed "s/^/$$name /"; \
	  grep "^LATENCY track" $$log | sed "s/^/$$name /"; \
	  awk '/^LATENCY track/ { n++; split($$4, v, "="); split($$5, l, "="); if (v[2] + 0 > l[2] + 0) bad++ } \
	    END { exit !(n == 2 && bad == 0) }' $$log || { echo "latency-hist: $$name above the limit or unmeasured"; status=1; }; \
	  [ $$result = PASS ] || status=1; \
	done; exit $$status
