# pundit_vfd on ASAP7 with the OpenROAD flow scripts: one 400 MHz clock, setup at the slow
# corner (WC) and hold at the fast corner (BC), standard cells only (the display memory is
# 320 bits of flops). Read by $(FLOW_HOME)/Makefile through DESIGN_CONFIG.
PVFD_FLOW_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PVFD_ROOT := $(abspath $(PVFD_FLOW_DIR)/../..)
# The most grids give the widest decoder, bank muxes and grid outputs, so that is laid out.
PVFD_GRIDS ?= 16

export PLATFORM = asap7
export DESIGN_NAME = pundit_vfd
export DESIGN_NICKNAME = pundit_vfd

export VERILOG_FILES = $(addprefix $(PVFD_ROOT)/,$(shell grep -v -e '^\s*\#' -e '^\s*$$' $(PVFD_ROOT)/rtl/vfd/files.f))
export VERILOG_INCLUDE_DIRS = $(PVFD_ROOT)/rtl
export VERILOG_TOP_PARAMS = GRIDS $(PVFD_GRIDS)
export SDC_FILE = $(PVFD_FLOW_DIR)/constraint.sdc

# The SystemVerilog front end reads the interfaces and packages; -noabc skips the generic
# ABC pass inside synth (the flow's own ABC mapping to ASAP7 cells still runs) and the
# platform's adder map is emptied, as for pundit_calc.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

# No macro, so the core follows the synthesized area: a square at 40% utilisation leaves
# room for the routing of the bank muxes and enough edge for the 120-odd pins.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
