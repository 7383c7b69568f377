# pundit_calc on ASAP7 with the OpenROAD flow scripts: one 400 MHz clock, setup at the slow
# corner (WC) and hold at the fast corner (BC), the program store on the platform's
# fakeram7_256x32 macro. Read by $(FLOW_HOME)/Makefile through DESIGN_CONFIG.
PCALC_FLOW_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PCALC_ROOT := $(abspath $(PCALC_FLOW_DIR)/../..)
# The widest legal configuration has the longest carry path, so it is the one laid out.
PCALC_DIGITS ?= 16

export PLATFORM = asap7
export DESIGN_NAME = pundit_calc
export DESIGN_NICKNAME = pundit_calc

export VERILOG_FILES = $(addprefix $(PCALC_ROOT)/,$(shell grep -v -e '^\s*\#' -e '^\s*$$' $(PCALC_ROOT)/rtl/files.f))
export VERILOG_INCLUDE_DIRS = $(PCALC_ROOT)/rtl
export VERILOG_DEFINES = -DPCALC_ASAP7_MACROS
export VERILOG_TOP_PARAMS = DIGITS $(PCALC_DIGITS)
export SDC_FILE = $(PCALC_FLOW_DIR)/constraint.sdc

# The SystemVerilog front end reads the interfaces and packages; -noabc skips the generic
# ABC pass inside synth (the flow's own ABC mapping to ASAP7 cells still runs) and the
# platform's adder map is emptied, so synthesis keeps the RTL's own carry structure.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macro ships one Liberty view, used at both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib

# A fixed square core: the 42 um tall macro plus its halo must fit whatever the standard
# cell count, which a utilisation-derived core does not promise for a small block.
export DIE_AREA = 0 0 80 80
export CORE_AREA = 4 4 76 76
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.50
