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

# layout of one unit or sub-unit to the routed design at both corners with reset timing, outside ci
PNR_TOP ?= als_out
PNR_WORK ?= /tmp/pnr-$(PNR_TOP)
PNR_CORES ?= 4
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL -u BUILD ALS_TIME_RESETS=1 $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk SYNTH_TOP=$(PNR_TOP) NUM_CORES=$(PNR_CORES)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(PNR_WORK)
	@start=$$(date +%s); \
	cd $(PNR_WORK) && $(PNR_FLOW) finish > $(PNR_WORK)/flow.log 2>&1; status=$$?; \
	echo "pnr run time: $$(( $$(date +%s) - start )) s, log $(PNR_WORK)/flow.log"; \
	[ $$status -eq 0 ] || { tail -n 20 $(PNR_WORK)/flow.log; exit 1; }
	syn/pnr_report.py $(PNR_WORK) $(PNR_TOP)
