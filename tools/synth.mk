# gatesyn in the flow's --orfs mode, loaded after the flow's Makefile so that every flow
# variable of syn/config.mk and the platform is in the environment.
TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

SYNTH_LOG = $(LOG_DIR)/1_2_yosys.log
SYNTH_REPORTS = $(SYNTH_DIR)/reports

.PHONY: synth-gatesyn
synth-gatesyn:
	rm -rf $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR) $(SYNTH_REPORTS)
	mkdir -p $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR) $(SYNTH_REPORTS)
	SYNTH_GATESYN_TCL=$(TOOLS_DIR)/synth_reports.tcl SYNTH_REPORT_DIR=$(SYNTH_REPORTS) \
	  gatesyn --orfs > $(SYNTH_LOG) 2>&1 || { tail -n 30 $(SYNTH_LOG); exit 1; }
	cp $(SDC_FILE) $(RESULTS_DIR)/1_2_yosys.sdc
	cp $(SYNTH_LOG) $(SYNTH_DIR)/synth.log
	cp $(REPORTS_DIR)/synth_stat.txt $(REPORTS_DIR)/synth_estimate.txt \
	   $(REPORTS_DIR)/synth_memories.txt $(SYNTH_REPORTS)/
	python3 $(TOOLS_DIR)/synth_summary.py --log $(SYNTH_LOG) --sdc $(SDC_FILE) \
	  --reports $(SYNTH_REPORTS) --out $(SYNTH_DIR) $(if $(strip $(SYNTH_BLACKBOXES)),,--no-macros)
