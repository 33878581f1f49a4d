ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(ROOT)/build

include $(ROOT)/tools/tools.mk

RTL_LIST := rtl/lntl_attn.f
MACRO_LIST := dv/sim/macros.f
PYTEST := python3 -m pytest -q -p no:cacheprovider

UNIT_BENCHES := mac smax kvpage
TOP_MODULES := test_top test_top_abort test_top_accuracy test_top_errors test_top_regs test_top_review \
               test_top_review_deadline test_top_weight_errors test_top_recovery_kv_early \
               test_top_recovery_kv_late test_top_recovery_reload test_top_recovery_deadline test_top_cover \
               test_top_deadline_boundary test_top_extremes test_top_review2 test_top_coverage test_top_stress test_top_errors_in_flight
# Under Verilator the top-level tests run on the block, with the clock driven from Python.
AFC_RTL_LIST := rtl/lntl_afc.f
AFC_UNIT_BENCHES := lane
AFC_TOP_MODULES := test_afc_top test_afc_corners test_afc_review test_afc_startup test_afc_cover
# Under Verilator the top-level tests run on the block, with the clock driven from Python.
TOP_BENCH := lntl_attn
SIM_TOP_BENCH := lntl_attn_tb  # clock generated in the simulator, about twice as fast as from Python
COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_RUN := $(ROOT)/dv/coverage/run_verilator.sh

.PHONY: test-afc afc-accuracy test-afc-units test-afc-top $(addprefix test-afc-unit-,$(AFC_UNIT_BENCHES)) \
        $(addprefix test-afc-top-,$(AFC_TOP_MODULES))
.PHONY: lint-afc-verilator lint-afc-slang elab-afc afc-synth afc-pnr afc-gls
.PHONY: flow-home ci formal mutants mutants-proofs lint lint-verilator lint-slang elab synth pnr gls coverage \
        coverage-runs test test-model accuracy test-units test-top $(addprefix test-unit-,$(UNIT_BENCHES)) \
        $(addprefix test-top-,$(TOP_MODULES)) clean

# TIERS
# make ci runs on every landing. make regress runs make ci and then the cases of dv/regress_only.txt,
# which make ci leaves out. A block adds its per-landing tests to CI_TESTS and its regress-only
# targets to REGRESS_TESTS, and lists its regress-only cases in dv/regress_only.txt.
# Each target of CI_PARTS runs in a make of its own, so that its CPU seconds and those of every target
# below it are written to $(CPU_FILE).
CPU_FILE = $(BUILD)/cpu-seconds.txt
CPU_LOG = mkdir -p $(BUILD) && /usr/bin/time -a -o $(CPU_FILE) -f "$@ %e s wall %U s user %S s system"
TIER := python3 $(ROOT)/dv/tiers.py run
REGRESS_ONLY := $(shell sed -n 's/^\(test_[A-Za-z0-9_]*\)\..*/\1/p' $(ROOT)/dv/regress_only.txt | sort -u)
CI_PARTS := mutants coverage test formal elab lint tiers-check

.PHONY: regress tiers-check $(addprefix ci-,$(CI_PARTS))

# The longest targets first, so that make -j starts them before the short ones.
ci: $(addprefix ci-,$(CI_PARTS))

$(addprefix ci-,$(CI_PARTS)): ci-%:
	$(CPU_LOG) $(MAKE) --no-print-directory $*

# The lists are complete only once the whole Makefile is read, hence the second expansion.
.SECONDEXPANSION:
test: $$(CI_TESTS)
regress: ci $$(REGRESS_TESTS)

# no regress-only case is run by a mutant row or named by the design review, and every module keeps one
tiers-check:
	python3 dv/tiers.py check

# LINT
lint: lint-verilator lint-slang lint-afc-verilator lint-afc-slang lint-bf-verilator lint-bf-slang

lint-verilator:
	verilator --lint-only -Wall --top-module lntl_attn dv/lint/waivers.vlt \
	  -F $(RTL_LIST) -F $(MACRO_LIST)

lint-slang:
	slang --quiet --top lntl_attn -F $(RTL_LIST) -F $(MACRO_LIST)

lint-afc-verilator:
	verilator --lint-only -Wall --top-module lntl_afc dv/lint/waivers.vlt -F $(AFC_RTL_LIST)

lint-afc-slang:
	slang --quiet --top lntl_afc -F $(AFC_RTL_LIST)

# ELABORATION
$(BUILD)/elab.f: $(RTL_LIST)
	mkdir -p $(BUILD)
	sed 's|^|$(ROOT)/rtl/|' $(RTL_LIST) > $@

# The elaboration check and synthesis read the ASAP7 platform of the OpenROAD
# flow scripts, found through FLOW_HOME in the environment.
flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }

elab: flow-home $(BUILD)/elab.f elab-afc elab-bf
	$(ELAB_CMD)

$(BUILD)/elab-afc.f: $(AFC_RTL_LIST)
	mkdir -p $(BUILD)
	sed 's|^|$(ROOT)/rtl/|' $(AFC_RTL_LIST) > $@

# The AFC has no macros, so its check needs no platform.
elab-afc: $(BUILD)/elab-afc.f
	$(ELAB_AFC_CMD)

# SYNTHESIS
synth: flow-home
	$(SYNTH_CMD)

afc-synth: flow-home
	$(AFC_SYNTH_CMD)

# LAYOUT
# Synthesis, layout and the report check, then the equivalence proof of the routed netlist. The
# proof runs even when the check fails, and the target fails if either does.
pnr: flow-home
	$(PNR_SYNTH_CMD)
	$(PNR_LAYOUT_CMD)
	status=0; \
	python3 syn/pnr_check.py --reports $(PNR_REPORTS) --out $(PNR_DIR) || status=1; \
	$(PNR_EQUIVALENCE_CMD) || status=1; \
	exit $$status

# The same for Lintel-AFC, from syn/afc_config.mk and syn/afc_constraints.sdc.
afc-pnr: flow-home
	$(AFC_PNR_SYNTH_CMD)
	$(AFC_PNR_LAYOUT_CMD)
	status=0; \
	python3 syn/pnr_check.py --reports $(AFC_PNR_REPORTS) --out $(AFC_PNR_DIR) || status=1; \
	$(AFC_PNR_EQUIVALENCE_CMD) || status=1; \
	exit $$status

# GATE-LEVEL SIMULATION
# The netlist of the last synthesis run, started from X: the reset check, then one top-level test
# with a full window (GLS_STEP=reset or test runs one of them). Not part of CI.
gls: flow-home
	$(GLS_CMD)

# The netlist of the last make afc-synth: the reset check, then test_afc_top's first test
# (AFC_GLS_STEP=reset or test runs one of them). Not part of CI.
afc-gls: flow-home
	$(AFC_GLS_CMD)

# TESTS
# The longest runs first, measured on a clean clone, so that make -j does not end on one of them alone.
TOP_LONGEST := test_top test_top_recovery_kv_early test_top_recovery_kv_late test_top_recovery_reload \
               test_top_stress test_top_errors test_top_recovery_deadline test_top_accuracy test_top_review \
               test_top_abort

ATTN_TESTS := $(addprefix test-top-,$(TOP_LONGEST)) test-unit-kvpage test-top test-units test-model accuracy
ATTN_REGRESS := $(addprefix regress-top-,$(filter $(TOP_LONGEST),$(REGRESS_ONLY))) \
                $(addprefix regress-top-,$(filter $(TOP_MODULES),$(REGRESS_ONLY))) \
                $(addprefix regress-unit-,$(filter $(UNIT_BENCHES),$(REGRESS_ONLY:test_%=%)))
CI_TESTS += $(ATTN_TESTS)
REGRESS_TESTS += $(ATTN_REGRESS)

.PHONY: regress-attn $(ATTN_REGRESS)

# the regress-only cases of one block, before a change to its RTL lands
regress-attn: $(ATTN_REGRESS)

test-model:
	$(PYTEST) dv/model/tests

# model-level mask error against float32, failing above the target
accuracy:
	python3 dv/model/accuracy.py

test-units: $(addprefix test-unit-,$(UNIT_BENCHES))

$(addprefix test-unit-,$(UNIT_BENCHES)): test-unit-%:
	$(CPU_LOG) $(TIER) ci test_$* $(SIM_COCOTB) $(BUILD)/unit-$* tb_$* test_$* $(ROOT)/dv/units/$* \
	  dv/units/$*/tb_$*.f

$(addprefix regress-unit-,$(UNIT_BENCHES)): regress-unit-%:
	$(CPU_LOG) $(TIER) regress test_$* $(SIM_COCOTB) $(BUILD)/regress-unit-$* tb_$* test_$* \
	  $(ROOT)/dv/units/$* dv/units/$*/tb_$*.f

test-top: $(addprefix test-top-,$(TOP_MODULES))

$(addprefix test-top-,$(TOP_MODULES)): test-top-%:
	$(CPU_LOG) $(TIER) ci $* $(SIM_COCOTB) $(BUILD)/top-$* $(SIM_TOP_BENCH) $* $(ROOT)/dv/top dv/top/top.f

$(addprefix regress-top-,$(TOP_MODULES)): regress-top-%:
	$(CPU_LOG) $(TIER) regress $* $(SIM_COCOTB) $(BUILD)/regress-top-$* $(SIM_TOP_BENCH) $* $(ROOT)/dv/top \
	  dv/top/top.f

# AFC TESTS
AFC_REGRESS := $(addprefix regress-afc-top-,$(filter $(AFC_TOP_MODULES),$(REGRESS_ONLY))) \
               $(addprefix regress-afc-unit-,$(filter $(AFC_UNIT_BENCHES),$(REGRESS_ONLY:test_afc_%=%)))
CI_TESTS += test-afc
REGRESS_TESTS += $(AFC_REGRESS)

.PHONY: regress-afc $(AFC_REGRESS)

test-afc: afc-accuracy test-afc-units test-afc-top

regress-afc: $(AFC_REGRESS)

# model-level misalignment, convergence and bias contrast of the open-loop sets
afc-accuracy:
	python3 dv/model/afc_accuracy.py

test-afc-units: $(addprefix test-afc-unit-,$(AFC_UNIT_BENCHES))

$(addprefix test-afc-unit-,$(AFC_UNIT_BENCHES)): test-afc-unit-%:
	$(CPU_LOG) $(TIER) ci test_afc_$* $(SIM_COCOTB) $(BUILD)/afc-unit-$* tb_afc_$* test_afc_$* \
	  $(ROOT)/dv/afc/$*:$(ROOT)/dv/tests/cases dv/afc/$*/tb_afc_$*.f

$(addprefix regress-afc-unit-,$(AFC_UNIT_BENCHES)): regress-afc-unit-%:
	$(CPU_LOG) $(TIER) regress test_afc_$* $(SIM_COCOTB) $(BUILD)/regress-afc-unit-$* tb_afc_$* test_afc_$* \
	  $(ROOT)/dv/afc/$*:$(ROOT)/dv/tests/cases dv/afc/$*/tb_afc_$*.f

test-afc-top: $(addprefix test-afc-top-,$(AFC_TOP_MODULES))

$(addprefix test-afc-top-,$(AFC_TOP_MODULES)): test-afc-top-%:
	$(CPU_LOG) $(TIER) ci $* $(SIM_COCOTB) $(BUILD)/afc-top-$* lntl_afc $* $(ROOT)/dv/afc:$(ROOT)/dv/tests/cases \
	  dv/afc/afc_top.f

$(addprefix regress-afc-top-,$(AFC_TOP_MODULES)): regress-afc-top-%:
	$(CPU_LOG) $(TIER) regress $* $(SIM_COCOTB) $(BUILD)/regress-afc-top-$* lntl_afc $* \
	  $(ROOT)/dv/afc:$(ROOT)/dv/tests/cases dv/afc/afc_top.f

# LINTEL-BF
BF_RTL_LIST := rtl/lntl_bf.f
BF_MACRO_MODEL := dv/sim/fakeram7_256x32.sv
BF_UNIT_BENCHES := lane jbuf
BF_TOP_MODULES := test_bf_top
BF_PAIR_MODULES := test_bf_pair test_bf_review test_bf_corners
BF_PYTHONPATH := $(ROOT)/dv/bf:$(ROOT)/dv/tests/cases
# Lintel-BF has no regress-only case, so make regress adds nothing for it.
CI_TESTS += test-bf

.PHONY: lint-bf-verilator lint-bf-slang elab-bf bf-synth model test-bf bf-accuracy bf-sync-sweep test-bf-units \
        test-bf-top $(addprefix test-bf-unit-,$(BF_UNIT_BENCHES)) \
        $(addprefix test-bf-top-,$(BF_TOP_MODULES)) $(addprefix test-bf-pair-,$(BF_PAIR_MODULES))

lint-bf-verilator:
	verilator --lint-only -Wall --top-module lntl_bf dv/lint/waivers.vlt -F $(BF_RTL_LIST) $(BF_MACRO_MODEL)

lint-bf-slang:
	slang --quiet --top lntl_bf -F $(BF_RTL_LIST) $(BF_MACRO_MODEL)

$(BUILD)/elab-bf.f: $(BF_RTL_LIST)
	mkdir -p $(BUILD)
	sed 's|^|$(ROOT)/rtl/|' $(BF_RTL_LIST) > $@

elab-bf: flow-home $(BUILD)/elab-bf.f
	$(ELAB_BF_CMD)

# synthesis of the whole block at 533 MHz, outside CI
bf-synth: flow-home
	$(BF_SYNTH_CMD)

# the Murphi models of the agreement and the jitter buffer, outside CI
model:
	dv/murphi/run_models.sh $(BUILD)/murphi

test-bf: bf-accuracy test-bf-units test-bf-top

# noise reduction, synchronization and packet loss of the two-ear scene at model level
bf-accuracy:
	python3 dv/model/bf_accuracy.py

# synchronization at model level over a drawn set of rates, latencies and phases, outside CI
# SWEEP_JOBS empty runs one process per core.
SWEEP_CASES ?= 288
SWEEP_SEED ?= 1
SWEEP_JOBS ?=
bf-sync-sweep:
	python3 dv/model/bf_sync_sweep.py --cases $(SWEEP_CASES) --seed $(SWEEP_SEED) $(if $(SWEEP_JOBS),--jobs $(SWEEP_JOBS))

test-bf-units: $(addprefix test-bf-unit-,$(BF_UNIT_BENCHES))

$(addprefix test-bf-unit-,$(BF_UNIT_BENCHES)): test-bf-unit-%:
	$(CPU_LOG) $(TIER) ci test_bf_$* $(SIM_COCOTB) $(BUILD)/bf-unit-$* tb_bf_$* test_bf_$* \
	  $(ROOT)/dv/bf/$*:$(ROOT)/dv/tests/cases dv/bf/$*/tb_bf_$*.f

test-bf-top: $(addprefix test-bf-top-,$(BF_TOP_MODULES)) $(addprefix test-bf-pair-,$(BF_PAIR_MODULES))

$(addprefix test-bf-top-,$(BF_TOP_MODULES)): test-bf-top-%:
	$(CPU_LOG) $(TIER) ci $* $(SIM_COCOTB) $(BUILD)/bf-top-$* lntl_bf $* $(BF_PYTHONPATH) dv/bf/bf_top.f

$(addprefix test-bf-pair-,$(BF_PAIR_MODULES)): test-bf-pair-%:
	$(CPU_LOG) $(TIER) ci $* $(SIM_COCOTB) $(BUILD)/bf-pair-$* lntl_bf_pair_tb $* $(BF_PYTHONPATH) \
	  dv/bf/bf_pair.f

# COVERAGE
# Every unit bench and top-level module runs as its own target under Verilator, the top-level ones
# of each block on one shared model. The runs go on past a failure (make -k), so that the report
# shows what was reached, and the target then fails.
# make test runs every unit bench and every module of TOP_MODULES and AFC_TOP_MODULES. Coverage runs
# only the benches and modules named here, the cheapest set of the measured runs that keeps the
# figures and every cover point of both blocks (the verification notes give the measurement). Like
# make test, it leaves out the regress-only cases.
COVERAGE_MODULES := test_smax test_top_cover test_top_coverage test_top_regs test_top_review2 \
                    test_top_review_deadline test_top_errors test_afc_lane test_afc_corners test_afc_cover
COVERAGE_ATTN_MODULES := $(filter $(TOP_MODULES),$(COVERAGE_MODULES))
COVERAGE_AFC_MODULES := $(filter $(AFC_TOP_MODULES),$(COVERAGE_MODULES))
COVERAGE_UNIT_BENCHES := $(filter $(UNIT_BENCHES),$(COVERAGE_MODULES:test_%=%))
COVERAGE_AFC_UNIT_BENCHES := $(filter $(AFC_UNIT_BENCHES),$(COVERAGE_MODULES:test_afc_%=%))
COVERAGE_UNITS := $(addprefix coverage-unit-,$(UNIT_BENCHES))
COVERAGE_TOPS := $(addprefix coverage-top-,$(TOP_MODULES))
COVERAGE_AFC_UNITS := $(addprefix coverage-afc-unit-,$(AFC_UNIT_BENCHES))
COVERAGE_AFC_TOPS := $(addprefix coverage-afc-top-,$(AFC_TOP_MODULES))
COVERAGE_TOP_MODEL = $(COVERAGE_DIR)/top-model
COVERAGE_AFC_TOP_MODEL = $(COVERAGE_DIR)/afc-top-model
.PHONY: coverage-afc-runs $(COVERAGE_UNITS) $(COVERAGE_TOPS) $(COVERAGE_AFC_UNITS) $(COVERAGE_AFC_TOPS)
COVERAGE_SOURCES := dv/coverage/public.vlt $(wildcard rtl/*.sv rtl/*.f dv/checkers/*.sv dv/checkers/*.f dv/sim/*.sv dv/sim/*.f dv/top/*.sv dv/top/*.f)
COVERAGE_AFC_SOURCES := $(wildcard rtl/*.sv rtl/*.f dv/checkers/lntl_afc_*.sv dv/checkers/lntl_afc_*.f dv/afc/*.f dv/coverage/*.f)

coverage:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k coverage-runs || status=1; \
	python3 dv/coverage/report.py --exclude dv/coverage/exclusions.txt --known dv/known_issues.txt \
	  --out $(COVERAGE_DIR)/report --model $(COVERAGE_TOP_MODEL) --model $(COVERAGE_AFC_TOP_MODEL) \
	  --block attn $(RTL_LIST) dv/coverage/points.txt u_attn_cov total \
	  --block afc $(AFC_RTL_LIST) dv/coverage/afc_points.txt u_afc_cov every-file \
	  --runs attn $(foreach u,$(COVERAGE_UNIT_BENCHES),$(COVERAGE_DIR)/unit-$(u)) \
	    $(foreach m,$(COVERAGE_ATTN_MODULES),$(COVERAGE_DIR)/top-$(m)) \
	  --runs afc $(foreach u,$(COVERAGE_AFC_UNIT_BENCHES),$(COVERAGE_DIR)/afc-unit-$(u)) \
	    $(foreach m,$(COVERAGE_AFC_MODULES),$(COVERAGE_DIR)/afc-top-$(m)) || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s wall time" | tee -a $(COVERAGE_DIR)/report/summary.txt; \
	exit $$status

# The shared models first, since every top-level run waits for one, then the longest runs.
coverage-runs: $(COVERAGE_TOP_MODEL)/Vtop $(COVERAGE_AFC_TOP_MODEL)/Vtop \
               $(addprefix coverage-top-,$(filter $(COVERAGE_ATTN_MODULES),$(TOP_LONGEST))) \
               $(addprefix coverage-top-,$(COVERAGE_ATTN_MODULES)) \
               $(addprefix coverage-afc-top-,$(COVERAGE_AFC_MODULES)) \
               $(addprefix coverage-unit-,$(COVERAGE_UNIT_BENCHES)) \
               $(addprefix coverage-afc-unit-,$(COVERAGE_AFC_UNIT_BENCHES))

$(COVERAGE_UNITS): coverage-unit-%:
	$(COVERAGE_RUN) build $(COVERAGE_DIR)/unit-$*/obj tb_$* dv/units/$*/tb_$*.f --public-flat-rw
	$(TIER) ci test_$* $(COVERAGE_RUN) run $(COVERAGE_DIR)/unit-$*/obj $(COVERAGE_DIR)/unit-$* tb_$* test_$* \
	  $(ROOT)/dv/units/$*

$(COVERAGE_TOP_MODEL)/Vtop: $(COVERAGE_SOURCES)
	$(COVERAGE_RUN) build $(COVERAGE_TOP_MODEL) $(TOP_BENCH) dv/top/top.f $(ROOT)/dv/coverage/public.vlt

$(COVERAGE_TOPS): coverage-top-%: $(COVERAGE_TOP_MODEL)/Vtop
	$(TIER) ci $* $(COVERAGE_RUN) run $(COVERAGE_TOP_MODEL) $(COVERAGE_DIR)/top-$* $(TOP_BENCH) $* $(ROOT)/dv/top

# the AFC alone, for a look at its coverage (the report of make coverage needs both blocks)
coverage-afc-runs: $(COVERAGE_AFC_TOP_MODEL)/Vtop $(addprefix coverage-afc-top-,$(COVERAGE_AFC_MODULES)) \
                   $(addprefix coverage-afc-unit-,$(COVERAGE_AFC_UNIT_BENCHES))

$(COVERAGE_AFC_UNITS): coverage-afc-unit-%:
	$(COVERAGE_RUN) build $(COVERAGE_DIR)/afc-unit-$*/obj tb_afc_$* dv/afc/$*/tb_afc_$*.f --public-flat-rw
	$(TIER) ci test_afc_$* $(COVERAGE_RUN) run $(COVERAGE_DIR)/afc-unit-$*/obj $(COVERAGE_DIR)/afc-unit-$* \
	  tb_afc_$* test_afc_$* $(ROOT)/dv/afc/$*:$(ROOT)/dv/tests/cases

# The file list adds the AFC's cover module to the bench, since only this model counts it.
$(COVERAGE_AFC_TOP_MODEL)/Vtop: $(COVERAGE_AFC_SOURCES)
	$(COVERAGE_RUN) build $(COVERAGE_AFC_TOP_MODEL) lntl_afc dv/coverage/afc_top_cov.f

$(COVERAGE_AFC_TOPS): coverage-afc-top-%: $(COVERAGE_AFC_TOP_MODEL)/Vtop
	$(TIER) ci $* $(COVERAGE_RUN) run $(COVERAGE_AFC_TOP_MODEL) $(COVERAGE_DIR)/afc-top-$* lntl_afc $* \
	  $(ROOT)/dv/afc:$(ROOT)/dv/tests/cases

# FORMAL
# Every task is a run of its own, so that make -j can run them side by side. A task that is not
# proved, or a cover that is not reached, ends with a non-zero status and fails the target.
FORMAL_KVPAGE_TASKS := passes begin drain cover
FORMAL_TABLE_TASKS := prove cover
FORMAL_POST_TASKS := prove cover
FORMAL_AFC_IO_TASKS := prove cover
FORMAL_AFC_PASS_TASKS := prove cover
FORMAL_AFC_PW_TASKS := square sum cover
FORMAL_RUNS := $(addprefix kvpage-,$(FORMAL_KVPAGE_TASKS)) $(addprefix table-,$(FORMAL_TABLE_TASKS)) \
               $(addprefix post_mask-,$(FORMAL_POST_TASKS)) $(addprefix afc_io-,$(FORMAL_AFC_IO_TASKS)) \
               $(addprefix afc_pass-,$(FORMAL_AFC_PASS_TASKS)) $(addprefix afc_pw-,$(FORMAL_AFC_PW_TASKS))

.PHONY: $(addprefix formal-,$(FORMAL_RUNS))

formal: $(addprefix formal-,$(FORMAL_RUNS))

$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f -d $(BUILD)/formal/$* $(firstword $(subst -, ,$*)).sby $(lastword $(subst -, ,$*))

# MUTANTS (deliberate test bugs, each applied to a copy)
MUTANT_UNITS ?=
MUTANT_JOBS ?= 3

mutants:
	python3 dv/mutants/run.py $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) --jobs $(MUTANT_JOBS) --build $(BUILD)

# The equivalence proofs of the mutant table alone, every one run again. A proof that passes is
# recorded in dv/mutants/proofs.txt, which make mutants reads to reuse it while its files are unchanged.
mutants-proofs:
	python3 dv/mutants/run.py --proofs --rerun-proofs --jobs $(MUTANT_JOBS) --build $(BUILD)

clean:
	rm -rf $(BUILD)
