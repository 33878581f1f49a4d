export DESIGN_NAME = lntl_attn
export PLATFORM = asap7

export SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/lntl_attn.f))
export SDC_FILE = $(SYN_DIR)/constraints.sdc
export SYNTH_HDL_FRONTEND = slang

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export SYNTH_BLACKBOXES = fakeram7_256x256 fakeram7_256x32

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export SYNTH_HIERARCHICAL = 1
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# The 56 RAM macros take about 88,000 um2 of the core, so the die is given
# outright; a utilization target alone leaves the placer no room to line them up.
export DIE_AREA = 0 0 480 400
export CORE_AREA = 5 5 475 395
export PLACE_DENSITY = 0.60

# TIMING REPAIR
# Hold is repaired 15 ps past zero after the clock tree and after global
# routing, because detailed routing moved RAM write-data pins up to 3.2 ps
# back into violation at BC.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 15
