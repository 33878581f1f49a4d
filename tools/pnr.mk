# Layout with laypnr under the flow scripts, and the eqcheck proof of the routed netlist.
# Loaded by the project's Makefile, and again beside the flow's Makefile for the steps that read
# the flow's variables.
PNR_TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_PROJECT := $(abspath $(PNR_TOOLS_DIR)/..)

PNR_DIR = $(BUILD)/pnr
PNR_WORK = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_WORK)/results/asap7/lntl_attn/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/lntl_attn/base
PNR_LOGS = $(PNR_WORK)/logs/asap7/lntl_attn/base
PNR_STAGES = $(PNR_DIR)/stages
EQUIVALENCE_DIR = $(PNR_DIR)/equivalence

LAYPNR_EXE := $(shell command -v laypnr)

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(PNR_TOOLS_DIR)/synth.mk \
           -f $(PNR_TOOLS_DIR)/pnr.mk DESIGN_CONFIG=$(PNR_PROJECT)/syn/config.mk FLOW_HOME=$(FLOW_HOME) \
           WORK_HOME=$(PNR_WORK) PNR_TOOL=laypnr OPENROAD_EXE=$(LAYPNR_EXE)

# synthesis with the inner stages kept for the proof
PNR_SYNTH_CMD = rm -rf $(PNR_STAGES) && \
                $(PNR_FLOW) SYNTH_DIR=$(PNR_DIR)/synth NUM_CORES=4 SYNTH_GATESYN_STAGES=$(PNR_STAGES) \
                synth-gatesyn

# layout from the synthesized netlist; -o keeps the flow from synthesizing again
PNR_LAYOUT_CMD = $(PNR_FLOW) NUM_CORES=6 \
                 POST_FLOORPLAN_TCL=$(PNR_TOOLS_DIR)/pnr_floorplan.tcl \
                 POST_FINAL_REPORT_TCL=$(PNR_PROJECT)/syn/pnr_reports.tcl \
                 -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish

PNR_EQUIVALENCE_CMD = $(PNR_FLOW) EQUIVALENCE_DIR=$(EQUIVALENCE_DIR) PNR_STAGES=$(PNR_STAGES) \
                      pnr-equivalence

# LINTEL-AFC
# The same steps from syn/afc_config.mk, in a folder of their own.
AFC_PNR_DIR = $(BUILD)/afc-pnr
AFC_PNR_WORK = $(AFC_PNR_DIR)/flow
AFC_PNR_RESULTS = $(AFC_PNR_WORK)/results/asap7/lntl_afc/base
AFC_PNR_REPORTS = $(AFC_PNR_WORK)/reports/asap7/lntl_afc/base
AFC_PNR_STAGES = $(AFC_PNR_DIR)/stages
AFC_EQUIVALENCE_DIR = $(AFC_PNR_DIR)/equivalence

AFC_PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(PNR_TOOLS_DIR)/synth.mk \
               -f $(PNR_TOOLS_DIR)/pnr.mk DESIGN_CONFIG=$(PNR_PROJECT)/syn/afc_config.mk FLOW_HOME=$(FLOW_HOME) \
               WORK_HOME=$(AFC_PNR_WORK) PNR_TOOL=laypnr OPENROAD_EXE=$(LAYPNR_EXE)

AFC_PNR_SYNTH_CMD = rm -rf $(AFC_PNR_STAGES) && \
                    $(AFC_PNR_FLOW) SYNTH_DIR=$(AFC_PNR_DIR)/synth NUM_CORES=4 \
                    SYNTH_GATESYN_STAGES=$(AFC_PNR_STAGES) synth-gatesyn

AFC_PNR_LAYOUT_CMD = $(AFC_PNR_FLOW) NUM_CORES=6 \
                     POST_FLOORPLAN_TCL=$(PNR_TOOLS_DIR)/pnr_floorplan.tcl \
                     POST_FINAL_REPORT_TCL=$(PNR_PROJECT)/syn/pnr_reports.tcl \
                     -o $(AFC_PNR_RESULTS)/1_2_yosys.v -o $(AFC_PNR_RESULTS)/1_2_yosys.sdc finish

AFC_PNR_EQUIVALENCE_CMD = $(AFC_PNR_FLOW) EQUIVALENCE_DIR=$(AFC_EQUIVALENCE_DIR) PNR_STAGES=$(AFC_PNR_STAGES) \
                          pnr-equivalence

# EQUIVALENCE
# The checker refuses inputs in its working folder and paths through links, so the inputs are
# copied one folder below it. Only exit status 0 is a proof.
empty :=
space := $(empty) $(empty)
comma := ,
EQUIVALENCE_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
EQUIVALENCE_LIBS = $(addprefix in/lib/,$(patsubst %.gz,%,$(notdir $(EQUIVALENCE_LIB_FILES))))
EQUIVALENCE_LIB_LIST = $(subst $(space),$(comma)$(space),$(foreach lib,$(EQUIVALENCE_LIBS),'$(lib)'))

# the flow's Makefile defines RESULTS_DIR; the project's Makefile sees no target here
ifneq ($(RESULTS_DIR),)
.PHONY: pnr-equivalence
pnr-equivalence:
	rm -rf $(EQUIVALENCE_DIR)
	mkdir -p $(EQUIVALENCE_DIR)/in/lib
	$(foreach lib,$(EQUIVALENCE_LIB_FILES),$(if $(filter %.gz,$(lib)),gunzip -c $(lib),cat $(lib)) \
	  > $(EQUIVALENCE_DIR)/in/lib/$(notdir $(lib:.gz=)) &&) true
	cp $(RESULTS_DIR)/6_final.v $(EQUIVALENCE_DIR)/in/routed.v
	cp -r $(PNR_STAGES) $(EQUIVALENCE_DIR)/in/stages
	gatesyn --orfs -ref $(EQUIVALENCE_DIR)/in/reference.v > $(EQUIVALENCE_DIR)/reference.log 2>&1 \
	  || { tail -n 30 $(EQUIVALENCE_DIR)/reference.log; exit 1; }
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/reference.v', 'in/reference.v.boxes']" \
	  "  - ['in/routed.v', 'in/reference.v.boxes']" \
	  "verilog_design1_top: '$(DESIGN_NAME)'" \
	  "verilog_design2_top: '$(DESIGN_NAME)'" \
	  "liberty_files: [$(EQUIVALENCE_LIB_LIST)]" \
	  "mode: replace" \
	  "golden_x: dont_care" \
	  "coarse_cells: true" \
	  "clock: ['clk_i']" \
	  "hints: ['in/stages']" \
	  "threads: 4" \
	  "budget_wall_s: 3600" \
	  "report_json: report.json" \
	  "log_file: eqcheck.log" > $(EQUIVALENCE_DIR)/job.yaml
	cd $(EQUIVALENCE_DIR) && eqcheck --config job.yaml > run.log 2>&1; \
	  status=$$?; tail -n 20 run.log; echo "equivalence exit status $$status"; exit $$status
endif
