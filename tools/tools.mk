# Commands of the simulator (Poppy) and synthesis tool (gatesyn) used by the Makefile.

SIM_COCOTB := $(ROOT)/tools/run_cocotb.sh

MACRO_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x256.sv \
                $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x32.sv

# elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top lntl_attn --rules chip --no-latches \
           $(foreach m,$(MACRO_MODELS),--ours $(m)) --empty-blackboxes \
           -f $(BUILD)/elab.f
ELAB_AFC_CMD = gatesyn lint --top lntl_afc --rules chip --no-latches -f $(BUILD)/elab-afc.f
ELAB_BF_CMD = gatesyn lint --top lntl_bf --rules chip --no-latches \
              --ours $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x32.sv --empty-blackboxes \
              -f $(BUILD)/elab-bf.f

# synthesis: the flow's Makefile supplies the variables of syn/config.mk, tools/synth.mk runs
# the tool, then the reports are summarised into $(SYNTH_DIR)
SYNTH_DIR = $(BUILD)/synth
SYNTH_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(ROOT)/tools/synth.mk \
            DESIGN_CONFIG=$(ROOT)/syn/config.mk FLOW_HOME=$(FLOW_HOME) \
            WORK_HOME=$(SYNTH_DIR)/flow SYNTH_DIR=$(SYNTH_DIR) NUM_CORES=4 synth-gatesyn
AFC_SYNTH_DIR = $(BUILD)/afc-synth
AFC_SYNTH_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(ROOT)/tools/synth.mk \
                DESIGN_CONFIG=$(ROOT)/syn/afc_config.mk FLOW_HOME=$(FLOW_HOME) \
                WORK_HOME=$(AFC_SYNTH_DIR)/flow SYNTH_DIR=$(AFC_SYNTH_DIR) NUM_CORES=4 synth-gatesyn
BF_SYNTH_DIR = $(BUILD)/bf-synth
BF_SYNTH_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(ROOT)/tools/synth.mk \
               DESIGN_CONFIG=$(ROOT)/syn/bf_config.mk FLOW_HOME=$(FLOW_HOME) \
               WORK_HOME=$(BF_SYNTH_DIR)/flow SYNTH_DIR=$(BF_SYNTH_DIR) NUM_CORES=4 synth-gatesyn
include $(ROOT)/tools/gls.mk

# layout and equivalence
include $(ROOT)/tools/pnr.mk
