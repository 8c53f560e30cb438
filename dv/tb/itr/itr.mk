ITR_BUILD := $(BUILD)/itr
ITR_TB_SRC := dv/tb/itr/als_itr_tb.sv
ITR_MODEL_C := dv/model/als_model_itr.c
ITR_MODEL_O := $(patsubst dv/model/%.c,$(ITR_BUILD)/model/%.o,$(ITR_MODEL_C))
ITR_BIN := $(ITR_BUILD)/obj/Vals_itr_tb
ITR_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -O2 -j $(VJOBS) \
	--top-module als_itr_tb -Irtl/include -Idv/model -CFLAGS -O2

.PHONY: test-itr

$(ITR_BUILD)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CC) -std=c99 -D_DEFAULT_SOURCE -O2 -Idv/model -c -o $@ $<

$(ITR_BUILD)/libals_itr_model.a: $(ITR_MODEL_O)
	rm -f $@
	ar rcs $@ $^

$(ITR_BIN): $(ITR_TB_SRC) $(ITR_BUILD)/libals_itr_model.a rtl/itr/itr.f dv/sva/als_itr_sva.sv \
            dv/model/als_model_dpi.svh $(wildcard rtl/itr/*.v rtl/include/*.vh)
	$(VERILATOR) $(ITR_VFLAGS) -Mdir $(ITR_BUILD)/obj -f rtl/itr/itr.f dv/sva/als_itr_sva.sv $(ITR_TB_SRC) \
	  $(abspath $(ITR_BUILD)/libals_itr_model.a) -o Vals_itr_tb

ITR_ALONE := acq_max_gain tone_restart lock_rule_tone

# random initial state of every flop, fixed seed; the cases that run alone may be known failures
test-itr: $(ITR_BIN)
	$(ITR_BIN) +verilator+rand+reset+2 +verilator+seed+7 > $(ITR_BUILD)/test_itr.log 2>&1; status=$$?; \
	grep -E "^(CASE|SUMMARY|ERROR|test-itr)|Assertion|%Error" $(ITR_BUILD)/test_itr.log | head -80; \
	[ $$status -eq 0 ] && grep -q "^test-itr PASSED" $(ITR_BUILD)/test_itr.log; result=$$?; \
	for name in $(ITR_ALONE); do \
	  $(ITR_BIN) +verilator+rand+reset+2 +verilator+seed+7 +case=$$name > $(ITR_BUILD)/test_itr_$$name.log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q "^test-itr PASSED" $(ITR_BUILD)/test_itr_$$name.log; then \
	    echo "PASS itr $$name"; \
	  else \
	    grep -E "^(CASE|ERROR)|Assertion|%Error" $(ITR_BUILD)/test_itr_$$name.log | head -20; \
	    if grep -qx "itr $$name" <(sed -e 's/[[:space:]]*#.*$$//' dv/tests/known_failures.txt); then \
	      echo "KNOWN FAIL itr $$name"; else echo "FAIL itr $$name"; result=1; fi; \
	  fi; \
	done; \
	[ $$result -eq 0 ]
