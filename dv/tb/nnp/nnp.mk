NNP_BUILD := $(BUILD)/nnp
NNP_TB_SRC := dv/tb/nnp/als_nnp_tb.sv
NNP_TESTS := dv/tb/nnp/nnp_tests.txt
NNP_MODEL_C := dv/model/als_model_nnp.c
NNP_MODEL_O := $(patsubst dv/model/%.c,$(NNP_BUILD)/model/%.o,$(NNP_MODEL_C))
NNP_CHECK := $(NNP_BUILD)/als_nnp_model_test
NNP_BIN := $(NNP_BUILD)/obj/Vals_nnp_tb
NNP_RTL_F := rtl/nnp/nnp.f
NNP_SVA := dv/sva/als_nnp_sva.sv
NNP_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -O2 -j $(VJOBS) --output-split 4000 --output-split-cfuncs 500 \
	--top-module als_nnp_tb -Irtl/include -CFLAGS -O2 -LDFLAGS -lm

.PHONY: test-nnp test-nnp-model

$(NNP_BUILD)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CC) -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Wextra -Idv/model -c -o $@ $<

$(NNP_BUILD)/libals_nnp_model.a: $(NNP_MODEL_O)
	rm -f $@
	ar rcs $@ $^

$(NNP_CHECK): dv/tb/nnp/als_nnp_model_test.c $(NNP_MODEL_O)
	$(CC) -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Wextra -Idv/model -o $@ $^ -lm

# the unit's checker must be the one that dv/sva/sva.f lists
$(NNP_BIN): $(NNP_TB_SRC) $(NNP_BUILD)/libals_nnp_model.a $(SVA_F) \
            $(wildcard $(NNP_RTL_F) rtl/nnp/*.v rtl/common/*.v rtl/include/*.vh $(NNP_SVA))
	@grep -qx "$(NNP_SVA)" $(SVA_F) || { echo "$(NNP_SVA) is not listed in $(SVA_F)"; exit 1; }
	@mkdir -p $(NNP_BUILD)/obj
	$(VERILATOR) $(NNP_VFLAGS) -Mdir $(NNP_BUILD)/obj -f rtl/common/common.f -f $(NNP_RTL_F) $(NNP_SVA) \
	  $(NNP_TB_SRC) $(abspath $(NNP_BUILD)/libals_nnp_model.a) -o Vals_nnp_tb

test-nnp-model: $(NNP_CHECK)
	$(NNP_CHECK)

# each line of the list is a test name and a seed; a run passes only on its own SUMMARY PASS line
test-nnp: test-nnp-model $(NNP_BIN)
	@total=0; failed=0; known=0; \
	while read -r name seed rest; do \
	  case "$$name" in ''|\#*) continue ;; esac; \
	  total=$$((total + 1)); \
	  if $(NNP_BIN) +test=$$name +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	       > $(NNP_BUILD)/$$name.log 2>&1 && grep -q "^SUMMARY PASS $$name " $(NNP_BUILD)/$$name.log; then \
	    result=PASS; else result=FAIL; fi; \
	  grep "^SUMMARY" $(NNP_BUILD)/$$name.log || grep -m 3 "%Error\|%Fatal" $(NNP_BUILD)/$$name.log || \
	    echo "SUMMARY missing for $$name"; \
	  echo "$$result $$name seed=$$seed log=$(NNP_BUILD)/$$name.log"; \
	  if [ $$result != PASS ]; then \
	    if grep -qx "nnp $$name" <(sed -e 's/[[:space:]]*#.*$$//' dv/tests/known_failures.txt); then \
	      echo "KNOWN FAIL nnp $$name"; known=$$((known + 1)); else failed=$$((failed + 1)); fi; \
	  fi; \
	done < $(NNP_TESTS); \
	echo "test-nnp: $$((total - failed - known)) of $$total passed, $$known known failures"; \
	[ $$total -gt 0 ] && [ $$failed -eq 0 ]
