export DESIGN_NAME = lntl_bf
export PLATFORM = asap7

export SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/lntl_bf.f))
export SDC_FILE = $(SYN_DIR)/bf_constraints.sdc
export SYNTH_HDL_FRONTEND = slang

# The delay store is the only array past 4,096 bits and takes one macro.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export SYNTH_BLACKBOXES = fakeram7_256x32

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export SYNTH_HIERARCHICAL = 1
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# TIMING REPAIR
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 15
