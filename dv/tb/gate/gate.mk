# A synthesized netlist of the block or of one unit, put in place of its rtl in the top level. The
# netlist is the flow's 1_2_yosys.v from make synth, or any netlist given by NETLIST.
NETLIST_UNIT ?= als_top
NETLIST_WORK ?= /tmp/syn-$(NETLIST_UNIT)
NETLIST ?= $(NETLIST_WORK)/results/asap7/$(NETLIST_UNIT)/base/1_2_yosys.v
NETLIST_TEST ?= reads
GATE_BUILD := $(BUILD)/gate_$(NETLIST_UNIT)
GATE_BIN := $(GATE_BUILD)/obj/Vals_top_tb

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
GATE_LIBS = $(sort $(filter-out %FAKE.lib,$(wildcard $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_*.lib*)))
GATE_CELLS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_MACROS := $(wildcard rtl/common/fake*.v)

# rtl lists and instances replaced by the netlist
GATE_DIR := $(patsubst als_%,%,$(NETLIST_UNIT))
ifeq ($(NETLIST_UNIT),als_top)
GATE_DROP := $(shell sed -n 's/^-f //p' $(RTL_F))
GATE_INSTANCES :=
else
GATE_DROP := rtl/$(GATE_DIR)/$(GATE_DIR).f
GATE_INSTANCES := $(if $(filter det,$(GATE_DIR)),u_det1 u_det2,u_$(GATE_DIR))
endif
GATE_RTL := $(foreach list,$(filter-out $(GATE_DROP),$(shell sed -n 's/^-f //p' $(RTL_F))),$(filter %.v,$(shell cat $(list))))
GATE_MODULES := $(shell sed -n 's/^module \([a-z0-9_]*\).*/\1/p' $(foreach list,$(GATE_DROP),$(filter %.v,$(shell cat $(list)))))
GATE_DEFINE := ALS_GATES_$(shell echo $(GATE_DIR) | tr a-z A-Z)

.PHONY: netlist-test netlist-reset gate-netlist

gate-netlist:
	@test -n "$(FLOW_HOME)" || { echo "netlist: FLOW_HOME is not set"; exit 1; }
	@test "$(NETLIST_UNIT)" != als_top -o "$(filter netlist-test,$(MAKECMDGOALS))" = "" || \
	  { echo "netlist-test: the testbench reads pass-1 steps inside als_top, give a unit"; exit 1; }
	@test -f "$(NETLIST)" || { echo "netlist: no netlist $(NETLIST), run make synth SYNTH_TOP=$(NETLIST_UNIT) first"; exit 1; }

# Cell functions come from the Liberty files, so the netlist becomes plain gates and flops that
# verilator takes. Bound checkers of the replaced modules, and of the top where they reach into a
# replaced instance, are left out.
$(GATE_BUILD)/gates.v: $(NETLIST) | gate-netlist
	@mkdir -p $(@D)
	yosys -q -l $(GATE_BUILD)/gates.log -p "read_liberty -ignore_miss_func $(GATE_LIBS); \
	  read_verilog -lib $(GATE_MACROS); read_verilog $(NETLIST); hierarchy -top $(NETLIST_UNIT); \
	  flatten; hierarchy -top $(NETLIST_UNIT); write_verilog -noattr $@"

$(GATE_BUILD)/sva.f: $(SVA_F) $(shell cat $(SVA_F))
	@mkdir -p $(GATE_BUILD)/sva
	@rm -f $@
	@for file in $$(cat $(SVA_F)); do \
	  awk -v modules=" $(GATE_MODULES) " -v instances="$(GATE_INSTANCES)" -v all=$(if $(GATE_INSTANCES),0,1) ' \
	    function drop(text, n, i, list) { \
	      if (all || index(modules, " " target " ")) return 1; \
	      n = split(instances, list, " "); \
	      for (i = 1; i <= n; i++) if (index(text, list[i] ".")) return 1; \
	      return 0 } \
	    /^bind / { bind = 1; text = ""; target = $$2 } \
	    bind { text = text $$0 "\n"; if ($$0 ~ /\);[ \t]*$$/) { bind = 0; if (!drop(text)) printf "%s", text }; next } \
	    { print }' $$file > $(GATE_BUILD)/sva/$$(basename $$file); \
	  echo $(GATE_BUILD)/sva/$$(basename $$file) >> $@; \
	done

# warnings of the generated gate file are not fatal
$(GATE_BIN): $(GATE_BUILD)/gates.v $(GATE_BUILD)/sva.f $(TOP_TB_SRC) $(TOP_TB_INC) $(TOP_BUILD)/libals_top_model.a \
             $(GATE_RTL) $(GATE_MACROS)
	$(VERILATOR) $(TOP_VFLAGS) -Wno-fatal +define+$(GATE_DEFINE) -Mdir $(GATE_BUILD)/obj +incdir+rtl/include \
	  $(GATE_RTL) $(GATE_MACROS) $(GATE_BUILD)/gates.v -f $(GATE_BUILD)/sva.f $(TOP_TB_SRC) \
	  $(abspath $(TOP_BUILD)/libals_top_model.a) -o Vals_top_tb

# One top-level test with the netlist in place, outside ci. The testbench compares the pass-1 steps
# inside the top, so a netlist of the whole block is taken by netlist-reset only.
netlist-test: $(GATE_BIN)
	@line=$$(awk -v t="$(NETLIST_TEST)" '$$1 == t' $(TOP_TESTS)); \
	if [ -z "$$line" ]; then echo "test $(NETLIST_TEST) is not in $(TOP_TESTS)"; exit 1; fi; \
	set -- $$line; name=$$1; seed=$$2; budget=$$3; \
	if $(GATE_BIN) +test=$$name +seed=$$seed +budget=$$budget +verilator+rand+reset+2 +verilator+seed+$$seed \
	     > $(GATE_BUILD)/$$name.log 2>&1 && grep -q "^SUMMARY PASS $$name " $(GATE_BUILD)/$$name.log; then \
	  result=PASS; else result=FAIL; fi; \
	grep "^SUMMARY" $(GATE_BUILD)/$$name.log || grep -m 3 "%Error\|%Fatal" $(GATE_BUILD)/$$name.log; \
	echo "$$result netlist-test $(NETLIST_UNIT) $(NETLIST) test=$$name log=$(GATE_BUILD)/$$name.log"; \
	[ $$result = PASS ]

# The netlist with the asap7 cell models in icarus, every register starting at x, outside ci. A few
# counters in the rtl are regs driven by instance ports, which icarus takes only as SystemVerilog.
netlist-reset: gate-netlist dv/tb/gate/als_gate_reset_tb.v
	@mkdir -p $(GATE_BUILD)
	iverilog -g2012 -o $(GATE_BUILD)/reset.vvp -s als_gate_reset_tb -I rtl/include \
	  $(GATE_RTL) $(GATE_MACROS) $(NETLIST) $(GATE_CELLS) dv/tb/gate/als_gate_reset_tb.v
	@vvp -n $(GATE_BUILD)/reset.vvp > $(GATE_BUILD)/reset.log 2>&1; \
	grep "^ERROR\|^SUMMARY" $(GATE_BUILD)/reset.log; \
	if grep -q "^SUMMARY PASS" $(GATE_BUILD)/reset.log; then result=PASS; else result=FAIL; fi; \
	echo "$$result netlist-reset $(NETLIST_UNIT) $(NETLIST) log=$(GATE_BUILD)/reset.log"; \
	[ $$result = PASS ]
