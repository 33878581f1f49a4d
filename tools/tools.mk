# Commands of the simulator (Poppy) and synthesis tool (gatesyn) used by the Makefile.

SIM_COCOTB := $(ROOT)/tools/run_cocotb.sh

MACRO_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x256.sv \
                $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x32.sv

# elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top lntl_attn --rules chip --no-latches \
           $(foreach m,$(MACRO_MODELS),--ours $(m)) --empty-blackboxes \
           -f $(BUILD)/elab.f
