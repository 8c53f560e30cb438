BUILD ?= build
VERILATOR ?= verilator

DET_BUILD := $(BUILD)/det
DET_TB_SRC := dv/tb/det/als_det_tb.sv
DET_TESTS := dv/tb/det/det_tests.txt
DET_MODEL_C := $(filter-out dv/model/test_% dv/model/run_% dv/model/%_test.c,$(wildcard dv/model/*.c))
DET_MODEL_O := $(patsubst dv/model/%.c,$(DET_BUILD)/model/%.o,$(DET_MODEL_C))
DET_BIN := $(DET_BUILD)/obj/Vals_det_tb
DET_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -O2 -j $(VJOBS) \
	--top-module als_det_tb -Idv/model -CFLAGS -O2 -LDFLAGS -lm

.PHONY: test-det

$(DET_BUILD)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CC) -std=c99 -D_DEFAULT_SOURCE -O2 -Idv/model -c -o $@ $<

$(DET_BUILD)/libals_det_model.a: $(DET_MODEL_O)
	rm -f $@
	ar rcs $@ $^

$(DET_BIN): $(DET_TB_SRC) $(DET_BUILD)/libals_det_model.a rtl/det/det.f dv/sva/als_det_sva.sv \
            dv/model/als_model_dpi.svh $(wildcard rtl/det/*.v rtl/common/*.v rtl/include/*.vh)
	$(VERILATOR) $(DET_VFLAGS) -Mdir $(DET_BUILD)/obj rtl/common/als_ram_1r1w.v -f rtl/det/det.f \
	  dv/sva/als_det_sva.sv $(DET_TB_SRC) $(abspath $(DET_BUILD)/libals_det_model.a) -o Vals_det_tb

# each line of the list is a test name and a seed; a run passes only on its own SUMMARY PASS line
test-det: $(DET_BIN)
	@total=0; failed=0; \
	while read -r name seed rest; do \
	  case "$$name" in ''|\#*) continue ;; esac; \
	  total=$$((total + 1)); \
	  if $(DET_BIN) +test=$$name +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	       > $(DET_BUILD)/$$name.log 2>&1 && grep -q "^SUMMARY PASS $$name " $(DET_BUILD)/$$name.log; then \
	    result=PASS; else result=FAIL; failed=$$((failed + 1)); fi; \
	  grep "^SUMMARY" $(DET_BUILD)/$$name.log || echo "SUMMARY missing for $$name"; \
	  echo "$$result $$name seed=$$seed log=$(DET_BUILD)/$$name.log"; \
	done < $(DET_TESTS); \
	echo "test-det: $$((total - failed)) of $$total passed"; \
	[ $$total -gt 0 ] && [ $$failed -eq 0 ]
