# pundit_kam on ASAP7 with the OpenROAD flow scripts: one 400 MHz clock, setup at the slow
# corner (WC) and hold at the fast corner (BC), standard cells only (the storage is flops
# behind its wrapper). Read by $(FLOW_HOME)/Makefile through DESIGN_CONFIG.
PKAM_FLOW_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PKAM_ROOT := $(abspath $(PKAM_FLOW_DIR)/../..)
# The most words give the widest storage read mux and write-enable fan-out, the path from
# the read through the decoder to the write-back, so that is laid out.
PKAM_WORDS ?= 64

export PLATFORM = asap7
export DESIGN_NAME = pundit_kam
export DESIGN_NICKNAME = pundit_kam

export VERILOG_FILES = $(addprefix $(PKAM_ROOT)/,$(shell grep -v -e '^\s*\#' -e '^\s*$$' $(PKAM_ROOT)/rtl/kam/files.f))
export VERILOG_INCLUDE_DIRS = $(PKAM_ROOT)/rtl
export VERILOG_TOP_PARAMS = WORDS $(PKAM_WORDS)
export SDC_FILE = $(PKAM_FLOW_DIR)/constraint.sdc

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
# room for the routing of the 65-entry read mux and the write data fanned out to every entry.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
