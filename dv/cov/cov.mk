COV_BUILD := $(BUILD)/cov
COV_VFLAGS := --coverage-line --coverage-user -j 2 $(abspath dv/cov/cov_main.cpp)
COV_MAIN := dv/cov/cov_main.cpp
COV_EXCLUDE := dv/cov/exclusions.txt
COV_REPORT := dv/cov/cov_report.py

# verilator's own main aborts on a failed assertion before writing coverage, so the builds take this one
cov_flags = $(subst --binary,--cc --exe --build,$(1)) $(COV_VFLAGS) -CFLAGS -DCOV_TOP=$(2)

COV_TOP_BIN := $(COV_BUILD)/top/obj/Vals_top_tb
COV_DET_BIN := $(COV_BUILD)/det/obj/Vals_det_tb
COV_ITR_BIN := $(COV_BUILD)/itr/obj/Vals_itr_tb
COV_NNP_BIN := $(COV_BUILD)/nnp/obj/Vals_nnp_tb

.PHONY: coverage cov-build

# same sources and flags as the plain testbenches
$(COV_TOP_BIN): $(COV_MAIN) $(TOP_TB_SRC) $(TOP_TB_INC) $(TOP_BUILD)/libals_top_model.a $(RTL_F) $(SVA_F) dv/model/als_model_dpi.svh \
                $(wildcard rtl/*/*.v rtl/*/*.f rtl/include/*.vh dv/sva/*.sv)
	@mkdir -p $(COV_BUILD)/top/obj
	$(VERILATOR) $(call cov_flags,$(TOP_VFLAGS),Vals_top_tb) -Mdir $(COV_BUILD)/top/obj -f $(RTL_F) -f $(SVA_F) $(TOP_TB_SRC) \
	  $(abspath $(TOP_BUILD)/libals_top_model.a) -o Vals_top_tb

$(COV_DET_BIN): $(COV_MAIN) $(DET_TB_SRC) $(DET_BUILD)/libals_det_model.a rtl/det/det.f dv/sva/als_det_sva.sv \
                dv/model/als_model_dpi.svh $(wildcard rtl/det/*.v rtl/common/*.v rtl/include/*.vh)
	@mkdir -p $(COV_BUILD)/det/obj
	$(VERILATOR) $(call cov_flags,$(DET_VFLAGS),Vals_det_tb) -Mdir $(COV_BUILD)/det/obj rtl/common/als_ram_1r1w.v -f rtl/det/det.f \
	  dv/sva/als_det_sva.sv $(DET_TB_SRC) $(abspath $(DET_BUILD)/libals_det_model.a) -o Vals_det_tb

$(COV_ITR_BIN): $(COV_MAIN) $(ITR_TB_SRC) $(ITR_BUILD)/libals_itr_model.a rtl/itr/itr.f dv/sva/als_itr_sva.sv \
                dv/model/als_model_dpi.svh $(wildcard rtl/itr/*.v rtl/include/*.vh)
	@mkdir -p $(COV_BUILD)/itr/obj
	$(VERILATOR) $(call cov_flags,$(ITR_VFLAGS),Vals_itr_tb) -Mdir $(COV_BUILD)/itr/obj -f rtl/itr/itr.f dv/sva/als_itr_sva.sv \
	  $(ITR_TB_SRC) $(abspath $(ITR_BUILD)/libals_itr_model.a) -o Vals_itr_tb

$(COV_NNP_BIN): $(COV_MAIN) $(NNP_TB_SRC) $(NNP_BUILD)/libals_nnp_model.a $(SVA_F) \
                $(wildcard $(NNP_RTL_F) rtl/nnp/*.v rtl/common/*.v rtl/include/*.vh $(NNP_SVA))
	@mkdir -p $(COV_BUILD)/nnp/obj
	$(VERILATOR) $(call cov_flags,$(NNP_VFLAGS),Vals_nnp_tb) -Mdir $(COV_BUILD)/nnp/obj -f rtl/common/common.f -f $(NNP_RTL_F) \
	  $(NNP_SVA) $(NNP_TB_SRC) $(abspath $(NNP_BUILD)/libals_nnp_model.a) -o Vals_nnp_tb

cov-build: $(COV_TOP_BIN) $(COV_DET_BIN) $(COV_ITR_BIN) $(COV_NNP_BIN)

# one data file per test; a failing test still counts, and its pass or fail is kept beside its data
define COV_RUN
	@rm -f $@ $(basename $@).result
	@start=$$(date +%s); \
	if $(1) +verilator+coverage+file+$@ > $(basename $@).log 2>&1 && grep -q "$(2)" $(basename $@).log; then \
	  result=PASS; else result=FAIL; fi; \
	echo "$$result $(3)" > $(basename $@).result; \
	echo "$$result $(3) time=$$(( $$(date +%s) - start ))s log=$(basename $@).log"; \
	test -s $@ || { echo "coverage: $(3) wrote no coverage data"; exit 1; }
endef

list_names = $(shell awk '$$1 !~ /^\#/ && NF {print $$1}' $(1))
list_field = $$(awk -v t=$(1) '$$1 == t {print $$$(3)}' $(2))

COV_TOP_DAT := $(patsubst %,$(COV_BUILD)/top/%.dat,$(call list_names,$(TOP_TESTS)))
COV_DET_DAT := $(patsubst %,$(COV_BUILD)/det/%.dat,$(call list_names,$(DET_TESTS)))
COV_NNP_DAT := $(patsubst %,$(COV_BUILD)/nnp/%.dat,$(call list_names,$(NNP_TESTS)))
COV_ITR_DAT := $(COV_BUILD)/itr/all.dat $(patsubst %,$(COV_BUILD)/itr/%.dat,$(ITR_ALONE))
COV_DAT := $(COV_TOP_DAT) $(COV_DET_DAT) $(COV_NNP_DAT) $(COV_ITR_DAT)

$(COV_BUILD)/top/%.dat: $(COV_TOP_BIN) $(TOP_TESTS)
	$(call COV_RUN,$(COV_TOP_BIN) +test=$* +seed=$(call list_field,$*,$(TOP_TESTS),2) \
	  +budget=$(call list_field,$*,$(TOP_TESTS),3) +verilator+rand+reset+2 \
	  +verilator+seed+$(call list_field,$*,$(TOP_TESTS),2),^SUMMARY PASS $* ,top $*)

$(COV_BUILD)/det/%.dat: $(COV_DET_BIN) $(DET_TESTS)
	$(call COV_RUN,$(COV_DET_BIN) +test=$* +seed=$(call list_field,$*,$(DET_TESTS),2) +verilator+rand+reset+2 \
	  +verilator+seed+$(call list_field,$*,$(DET_TESTS),2),^SUMMARY PASS $* ,det $*)

$(COV_BUILD)/nnp/%.dat: $(COV_NNP_BIN) $(NNP_TESTS)
	$(call COV_RUN,$(COV_NNP_BIN) +test=$* +seed=$(call list_field,$*,$(NNP_TESTS),2) +verilator+rand+reset+2 \
	  +verilator+seed+$(call list_field,$*,$(NNP_TESTS),2),^SUMMARY PASS $* ,nnp $*)

$(COV_BUILD)/itr/all.dat: $(COV_ITR_BIN)
	$(call COV_RUN,$(COV_ITR_BIN) +verilator+rand+reset+2 +verilator+seed+7,^test-itr PASSED,itr all)

$(COV_BUILD)/itr/%.dat: $(COV_ITR_BIN)
	$(call COV_RUN,$(COV_ITR_BIN) +verilator+rand+reset+2 +verilator+seed+7 +case=$*,^test-itr PASSED,itr $*)

# every failure must be a known one; the figures and cover points come from the merged data
coverage: $(COV_DAT)
	@failed=0; \
	for result in $(patsubst %.dat,%.result,$(COV_DAT)); do \
	  read -r status name < $$result; \
	  [ $$status = PASS ] && continue; \
	  if grep -qxF "$$name" <(sed -e 's/[[:space:]]*#.*$$//' -e 's/[[:space:]]*$$//' -e 's/[[:space:]][a-z0-9_]*=[0-9/]*$$//' dv/tests/known_failures.txt); then \
	    echo "KNOWN FAIL $$name"; else echo "FAIL $$name"; failed=1; fi; \
	done; \
	verilator_coverage -write $(COV_BUILD)/merged.dat $(COV_DAT) || failed=1; \
	python3 $(COV_REPORT) $(COV_BUILD)/merged.dat $(COV_EXCLUDE) --known dv/tests/known_failures.txt || failed=1; \
	exit $$failed
