CSR_BUILD := $(BUILD)/csr
CSR_TB_SRC := dv/tb/csr/als_csr_tb.sv
CSR_TESTS := dv/tb/csr/csr_tests.txt
CSR_SVA := dv/sva/als_csr_sva.sv
CSR_RTL := rtl/common/als_ram_sp.v -f rtl/csr/csr.f
CSR_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -O2 -j 2 \
	--top-module als_csr_tb -Irtl/include
CSR_DEPS := $(CSR_TB_SRC) $(CSR_SVA) $(SVA_F) $(wildcard rtl/csr/*.v rtl/csr/*.f rtl/common/*.v rtl/include/*.vh)

.PHONY: test-csr

# plain arrays, and the macro models behind the same wrapper
$(CSR_BUILD)/array/Vals_csr_tb: $(CSR_DEPS)
	@grep -qx "$(CSR_SVA)" $(SVA_F) || { echo "$(CSR_SVA) is not listed in $(SVA_F)"; exit 1; }
	@mkdir -p $(@D)
	$(VERILATOR) $(CSR_VFLAGS) -Mdir $(@D) $(CSR_RTL) $(CSR_SVA) $(CSR_TB_SRC) -o Vals_csr_tb

$(CSR_BUILD)/macro/Vals_csr_tb: $(CSR_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(CSR_VFLAGS) +define+ALS_MACRO_RAM -Mdir $(@D) rtl/common/fakeram7_2048x39.v \
	  rtl/common/fakeram7_256x32.v $(CSR_RTL) $(CSR_SVA) $(CSR_TB_SRC) -o Vals_csr_tb

# every test of the list on both builds; a run passes only on its own SUMMARY PASS line
test-csr: $(CSR_BUILD)/array/Vals_csr_tb $(CSR_BUILD)/macro/Vals_csr_tb
	@total=0; failed=0; \
	for ram in array macro; do \
	  while read -r name seed rest; do \
	    case "$$name" in ''|\#*) continue ;; esac; \
	    total=$$((total + 1)); \
	    log=$(CSR_BUILD)/$$ram-$$name-$$seed.log; \
	    if $(CSR_BUILD)/$$ram/Vals_csr_tb +test=$$name +seed=$$seed +verilator+rand+reset+2 \
	         +verilator+seed+$$seed > $$log 2>&1 && grep -q "^SUMMARY PASS $$name " $$log; then \
	      result=PASS; else result=FAIL; failed=$$((failed + 1)); fi; \
	    grep "^SUMMARY" $$log || grep -m 3 "%Error\|%Fatal" $$log || echo "SUMMARY missing for $$name"; \
	    echo "$$result $$ram $$name seed=$$seed log=$$log"; \
	  done < $(CSR_TESTS); \
	done; \
	echo "test-csr: $$((total - failed)) of $$total passed"; \
	[ $$total -gt 0 ] && [ $$failed -eq 0 ]
