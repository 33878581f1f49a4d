# Gate-level simulation on the simulator (Poppy): the netlist that synthesis left in the flow's
# results folder, the kit's RVT cell models and the project's own RAM models.
GLS_DIR = $(BUILD)/gls
GLS_NETLIST = $(SYNTH_DIR)/flow/results/asap7/lntl_attn/base/1_2_yosys.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_STEP ?= all
GLS_CMD = $(ROOT)/tools/run_gls.sh $(GLS_DIR) $(GLS_NETLIST) $(GLS_CELL_DIR) $(GLS_STEP)

# Lintel-AFC from the netlist of make afc-synth, with no RAM model
AFC_GLS_DIR = $(BUILD)/afc-gls
AFC_GLS_NETLIST = $(AFC_SYNTH_DIR)/flow/results/asap7/lntl_afc/base/1_2_yosys.v
AFC_GLS_STEP ?= all
AFC_GLS_CMD = $(ROOT)/tools/run_gls.sh $(AFC_GLS_DIR) $(AFC_GLS_NETLIST) $(GLS_CELL_DIR) $(AFC_GLS_STEP) afc
