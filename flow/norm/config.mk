# pundit_norm on ASAP7 with the OpenROAD flow scripts: one 400 MHz clock, setup at the slow
# corner (WC) and hold at the fast corner (BC), no macros. Read by $(FLOW_HOME)/Makefile
# through DESIGN_CONFIG.
PNORM_FLOW_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PNORM_ROOT := $(abspath $(PNORM_FLOW_DIR)/../..)
# The widest legal configuration has the deepest count, shift and increment, so it is the
# one laid out.
PNORM_IN_DIGITS ?= 32
PNORM_OUT_DIGITS ?= 16

export PLATFORM = asap7
export DESIGN_NAME = pundit_norm
export DESIGN_NICKNAME = pundit_norm

export VERILOG_FILES = $(addprefix $(PNORM_ROOT)/,$(shell grep -v -e '^\s*\#' -e '^\s*$$' $(PNORM_ROOT)/rtl/norm/files.f))
export VERILOG_INCLUDE_DIRS = $(PNORM_ROOT)/rtl/norm
export VERILOG_TOP_PARAMS = IN_DIGITS $(PNORM_IN_DIGITS) OUT_DIGITS $(PNORM_OUT_DIGITS)
export SDC_FILE = $(PNORM_FLOW_DIR)/constraint.sdc

# The SystemVerilog front end reads the interfaces and packages; ABC is left out of the
# coarse pass and the platform's adder map is emptied, so synthesis keeps the RTL's own
# trees (leading-zero count, shifter stages, increment prefix).
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A square core sized from the cell area: no macro to place, and 40% leaves the
# shifter's and the wide ranks' wiring room to route.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
