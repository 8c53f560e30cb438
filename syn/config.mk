export PLATFORM = asap7
export DESIGN_NAME = als_top
export DESIGN_NICKNAME = als_top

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

# per-unit paths and register counts for syn/report.sh
export ALS_UNITS = u_eq u_itr u_frm u_det1 u_det2 u_nnp u_out u_csr
export POST_SYNTH_TCL = $(ALS_ROOT)/syn/paths.tcl
