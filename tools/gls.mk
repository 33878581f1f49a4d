# Gate-level simulation on the simulator (Poppy): the netlist that synthesis left in the flow's
# results folder, the kit's RVT cell models and the project's own RAM models.
GLS_DIR = $(BUILD)/gls
GLS_NETLIST = $(SYNTH_DIR)/flow/results/asap7/lntl_attn/base/1_2_yosys.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_STEP ?= all
GLS_CMD = $(ROOT)/tools/run_gls.sh $(GLS_DIR) $(GLS_NETLIST) $(GLS_CELL_DIR) $(GLS_STEP)
