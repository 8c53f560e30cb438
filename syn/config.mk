export PLATFORM = asap7
# a unit can be timed on its own with SYNTH_TOP=als_nnp and the like
SYNTH_TOP ?= als_top
export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(SYNTH_TOP)

ALS_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
ALS_LISTS := $(shell sed -n 's/^-f //p' $(ALS_ROOT)/rtl/als.f)
ALS_MACROS := fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x32 fakeram7_2048x39

# sources of rtl/als.f, with the RAM wrappers mapped to macros
export VERILOG_FILES := $(foreach list,$(ALS_LISTS),$(addprefix $(ALS_ROOT)/,$(filter %.v,$(shell cat $(ALS_ROOT)/$(list)))))
export VERILOG_INCLUDE_DIRS = $(ALS_ROOT)/rtl/include
export VERILOG_DEFINES = -D ALS_MACRO_RAM
export SDC_FILE = $(ALS_ROOT)/syn/als_top.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# slow corner first, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS = $(foreach macro,$(ALS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ALS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# The register unit drives the perceptron banks on about 7,100 port bits, and at the common
# utilization the pins crowd the die edge so that global routing overflows there. Its die is sized
# for the pin edge instead.
ifeq ($(SYNTH_TOP),als_csr)
export CORE_UTILIZATION = 20
endif

# port budget of a unit top, see the SDC
ifneq ($(SYNTH_TOP),als_top)
export ALS_PORT_MAX = 200
endif

# Sub-units are taken as their widest instance. The first layer of the predictor has 20 inputs
# against 8 in the others, so it holds the deepest adder tree, and it is laid out with 4 of its 8
# neurons, because the whole layer needs more memory in detailed routing than the build machine has.
# The track-2 FIRs of the equalizer take 8-bit interpolated samples. The branch metrics of the
# detector carry the 9-bit tag of the acquisition unit, and its LLR stage the 7-bit tag of the engine.
ifeq ($(SYNTH_TOP),als_nnp_layer)
export VERILOG_TOP_PARAMS = IN_NUM 20 OUT_NUM 4 TANH 1
endif
ifeq ($(SYNTH_TOP),als_eq_fir)
export VERILOG_TOP_PARAMS = SAMPLE_W 8 SHIFT 8
endif
ifeq ($(SYNTH_TOP),als_det_bm)
export VERILOG_TOP_PARAMS = TAG_W 9
endif
ifeq ($(SYNTH_TOP),als_det_llr)
export VERILOG_TOP_PARAMS = TAG_W 7
endif

# per-unit paths and register counts for syn/report.py
ifeq ($(SYNTH_TOP),als_top)
export ALS_UNITS = u_eq u_itr u_frm u_det1 u_det2 u_nnp u_out u_csr
else
export ALS_UNITS =
endif
export POST_SYNTH_TCL = $(ALS_ROOT)/syn/paths.tcl

# hold repair of macro pins fed from ports
export PRE_CTS_TCL = $(ALS_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ALS_ROOT)/syn/hold_buffers.tcl

# figures of a layout for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(ALS_ROOT)/syn/pnr_checks.tcl
