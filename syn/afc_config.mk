export DESIGN_NAME = lntl_afc
export PLATFORM = asap7

export SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/lntl_afc.f))
export SDC_FILE = $(SYN_DIR)/afc_constraints.sdc
export SYNTH_HDL_FRONTEND = slang

# The histories and coefficient banks stay in register files, so there is no macro.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

export SYNTH_HIERARCHICAL = 1

# FLOORPLAN
# About 10,200 um2 of cells, most of them flip-flops of the coefficient and
# history storage, so the core is sized from a low utilization to leave the
# router room over the register arrays.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# TIMING REPAIR
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 15
