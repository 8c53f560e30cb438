SHELL := /bin/bash
BUILD ?= build
TOP := als_top
RTL_F := rtl/als.f
SVA_F := dv/sva/sva.f
VERILATOR ?= verilator
VFLAGS := -O2
# verilator build jobs, 0 for every core
VJOBS ?= 0
export BUILD VERILATOR

.PHONY: all ci lint elab test mutants mutants-ci mutant-proofs clean synth pnr coverage

all: ci

ci: lint test elab formal mutants-ci coverage

# verilator -Wall and slang on the shipped build
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	slang -f $(RTL_F) --top $(TOP) --error-limit=50

# no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p "read_slang -f $(RTL_F) --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  flatten; check -assert"

include dv/model/chan.mk
include dv/model/model.mk
include dv/tb/det/det.mk
include dv/tb/itr/itr.mk
include dv/tb/top/top.mk
include dv/tb/nnp/nnp.mk
include dv/tb/csr/csr.mk
include dv/cov/cov.mk
include dv/formal/formal.mk
include dv/tb/gate/gate.mk

test: test-chan test-model test-det test-itr test-top test-nnp test-csr

# deliberate test bugs, see dv/mutants/mutants.tsv
mutants:
	dv/scripts/mutants.sh run all

mutants-ci:
	dv/scripts/mutants.sh run ci

clean:
	rm -rf $(BUILD)

# unbounded equivalence proofs of surviving mutants, outside ci
mutant-proofs:
	@set -e; for id in $$(grep -o '^M[0-9]*' dv/mutants/equivalent.tsv); do dv/mutants/proofs/prove.sh $$id; done

# synthesis and timing on ASAP7 at the slow corner, of the block or of one unit, outside ci
SYNTH_TOP ?= als_top
SYNTH_WORK ?= /tmp/syn-$(SYNTH_TOP)
SYNTH_FLOW = env -u MAKEFLAGS -u MAKELEVEL -u BUILD $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk SYNTH_TOP=$(SYNTH_TOP)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYNTH_WORK)
	cd $(SYNTH_WORK) && $(SYNTH_FLOW) clean_synth > /dev/null
	@start=$$(date +%s); \
	cd $(SYNTH_WORK) && $(SYNTH_FLOW) synth; status=$$?; \
	echo "synth run time: $$(( $$(date +%s) - start )) s"; [ $$status -eq 0 ]
	syn/report.py $(SYNTH_WORK) $(SYNTH_TOP)

# layout of every block, outside ci: als_itr, als_frm and als_csr whole, and als_out, als_eq, als_det
# and als_nnp by their sub-units at the widest instance (syn/config.mk)
PNR_LIST := als_itr als_frm als_csr als_out_stream als_out_pack als_out_scale \
	als_eq_intake als_eq_coef als_eq_lms als_eq_fir als_eq_te \
	als_det_bm als_det_acs als_det_llr als_det_stepbuf als_nnp_layer als_nnp_window
PNR_TOP ?= $(PNR_LIST)
comma := ,
PNR_DIR ?= /tmp
PNR_CORES ?= $(shell nproc)
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL -u BUILD ALS_TIME_RESETS=1 $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(PNR_CORES)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(strip $(PNR_TOP))" || { echo "pnr: PNR_TOP is empty"; exit 1; }
	@failed=""; \
	for layout in $(PNR_TOP); do \
	  work=$(PNR_DIR)/pnr-$$layout; \
	  mkdir -p $$work; start=$$(date +%s); \
	  (cd $$work && $(PNR_FLOW) SYNTH_TOP=$$layout clean_all > /dev/null && \
	    $(PNR_FLOW) SYNTH_TOP=$$layout finish > flow.log 2>&1); status=$$?; \
	  echo "$$layout: run time $$(( $$(date +%s) - start )) s, log $$work/flow.log"; \
	  if [ $$status -ne 0 ]; then tail -n 20 $$work/flow.log; failed="$$failed $$layout"; continue; fi; \
	  syn/pnr_report.py $$work $$layout || failed="$$failed $$layout"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: $(words $(PNR_TOP)) layouts passed$(if $(filter-out $(PNR_TOP),$(PNR_LIST)),$(comma) not run: $(filter-out $(PNR_TOP),$(PNR_LIST)))"
