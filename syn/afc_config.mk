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
