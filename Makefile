# Kedainiai-PHY receiver

BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
VARIANTS := ap sta
JOBS ?= $(shell nproc)

-include tools/tools.mk

.PHONY: all lint test selftest selftest-ci test-sim test-sim-ci coverage elab mutants model cases formal clean $(addprefix lint-,$(VARIANTS)) $(addprefix elab-,$(VARIANTS))

all: lint test elab

# Lint each build with both front ends
lint: $(addprefix lint-,$(VARIANTS))

$(addprefix lint-,$(VARIANTS)): lint-%:
	@echo "lint: kd_rx_$* with Verilator -Wall"
	$(VERILATOR) --lint-only -Wall rtl/kd_lint.vlt -f rtl/kd_rx_$*.f --top-module kd_rx_$*
	@echo "lint: kd_rx_$* with slang"
	@mkdir -p $(BUILD)/lint
	$(SLANG) --quiet -f rtl/kd_rx_$*.f --top kd_rx_$* > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }
	@if grep -q "warning" $(BUILD)/lint/slang_$*.log; then cat $(BUILD)/lint/slang_$*.log; exit 1; fi
	@echo "lint: kd_rx_$* clean"

# Unit benches and top-level tests
test:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS)

# Top-level tests in the four-state simulator, all of them or the subset that CI runs
test-sim:
	@$(if $(SIM4_TESTS),true,echo "test-sim: tools/tools.mk defines no SIM4_TESTS"; exit 1)
	@mkdir -p $(BUILD)/sim4
	$(SIM4_TESTS) $(BUILD)/sim4 $$(grep -v '^#' dv/tests/tests.txt | awk 'NF {print $$1}')

test-sim-ci:
	@$(if $(SIM4_TESTS),true,echo "test-sim-ci: tools/tools.mk defines no SIM4_TESTS"; exit 1)
	@mkdir -p $(BUILD)/sim4
	$(SIM4_TESTS) $(BUILD)/sim4 $$(grep -v '^#' dv/tests/sim4_ci.txt | awk 'NF {print $$1}')

# Structural checks of the whole design by the synthesis front end
elab: $(addprefix elab-,$(VARIANTS))

$(addprefix elab-,$(VARIANTS)): elab-%:
	@test -n "$(SYNTH_LINT)" || { echo "elab: tools/tools.mk defines no SYNTH_LINT"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@echo "elab: kd_rx_$*"
	$(SYNTH_LINT) --top kd_rx_$* -f rtl/kd_rx_$*.f > $(BUILD)/elab/kd_rx_$*.log 2>&1 || { cat $(BUILD)/elab/kd_rx_$*.log; exit 1; }
	@echo "elab: kd_rx_$* has no latch, loop, undriven or multiply driven net"

# Synthesis of each build, outside CI
.PHONY: synth pnr gate-sim $(addprefix synth-,$(VARIANTS)) $(addprefix gate-sim-,$(VARIANTS))

synth: $(addprefix synth-,$(VARIANTS))

# SYNTH_DETAIL names the units whose instances are printed too
SYNTH_DETAIL ?= u_ldpc

$(addprefix synth-,$(VARIANTS)): synth-%:
	@$(if $(SYNTH_BY_INSTANCE),true,echo "synth: tools/tools.mk defines no SYNTH_BY_INSTANCE"; exit 1)
	@rm -rf $(BUILD)/synth/$*
	@mkdir -p $(BUILD)/synth
	@echo "synth: kd_rx_$*, log in $(BUILD)/synth/$*.log"
	@$(SYNTH_BY_INSTANCE) kd_rx_$* rtl/kd_rx_$*.f syn/kd_rx.sdc $(BUILD)/synth/$* > $(BUILD)/synth/$*.log 2>&1 || { tail -20 $(BUILD)/synth/$*.log; exit 1; }
	@$(SYNTH_REPORT) --by-instance $(addprefix --detail ,$(SYNTH_DETAIL)) $(BUILD)/synth/$*

# Top-level tests of each build's synthesized netlist in four states, outside CI: one LDPC test
# with repetition and one BCC test
GATE_TEST_ap := ldpc_w4_repeat mcs0_clean
GATE_TEST_sta := sta_ldpc_w4_repeat sta_mcs0_clean

gate-sim: $(addprefix gate-sim-,$(VARIANTS))

$(addprefix gate-sim-,$(VARIANTS)): gate-sim-%:
	@$(if $(GATE_SIM),true,echo "gate-sim: tools/tools.mk defines no GATE_SIM"; exit 1)
	@failed=0; for test in $(GATE_TEST_$*); do \
		$(GATE_SIM) $* $(BUILD)/synth/$*/kd_rx_$*.v $$test $(BUILD)/gate/$*/$$test || failed=1; \
	done; exit $$failed

# Layout and equivalence of each unit on its own, outside CI.
# PNR_BLOCK picks one block; the blocks are written by syn/gen_blocks.py. The flow runs
# serially inside each block, as its makefile does not take parallel jobs.
include syn/blocks/blocks.mk
PNR_BLOCK ?=
PNR_SELECTED = $(or $(PNR_BLOCK),$(PNR_BLOCKS))
PNR_CORES ?= 4
PNR_DIR = $(abspath $(BUILD)/pnr)
# PNR_OVERSIZE=1 lays out a block past the cell limit whole; the block still fails the target.
# syn/block_settings.mk holds the settings that single blocks need beside syn/config.mk.
# PNR_FLOW_ARGS overrides settings of both for a further attempt, such as CORE_UTILIZATION,
# PLACE_DENSITY or MACRO_PLACE_HALO, never the clock.
include syn/block_settings.mk
PNR_OVERSIZE ?=
PNR_FLOW_ARGS ?=

# pnr-status says which blocks were last laid out on other sources than the current ones, and
# pnr-summary prints the summary of make pnr over the last runs without running anything
.PHONY: pnr-status pnr-summary

pnr-status:
	@$(PYTHON) syn/pnr_summary.py --status $(PNR_DIR) $(PNR_SELECTED)

pnr-summary:
	@$(PYTHON) syn/pnr_summary.py --table $(addprefix $(PNR_DIR)/,$(PNR_SELECTED))

pnr:
	@$(if $(filter-out $(PNR_BLOCKS),$(PNR_SELECTED)),echo "pnr: unknown block $(filter-out $(PNR_BLOCKS),$(PNR_SELECTED))"; exit 1,true)
	-@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_SELECTED))
	@$(PYTHON) syn/pnr_summary.py --table $(addprefix $(PNR_DIR)/,$(PNR_SELECTED))

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@$(if $(and $(SYNTH),$(ROUTER_EXE),$(EQUIV)),true,echo "pnr: tools/tools.mk defines no SYNTH, ROUTER_EXE or EQUIV"; exit 1)
	@rm -rf $(PNR_DIR)/$*
	@$(PYTHON) syn/pnr_summary.py --stamp $(PNR_DIR)/$* $*
	@echo "pnr: synthesizing $*, log in $(PNR_DIR)/$*/synth.log"
	@$(SYNTH) $* syn/blocks/$*.f syn/kd_rx.sdc $(PNR_DIR)/$*/synth > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -20 $(PNR_DIR)/$*/synth.log; exit 1; }
	@$(SYNTH_REPORT) $(PNR_DIR)/$*/synth
	@$(PYTHON) syn/pnr_summary.py --size $(PNR_DIR)/$* || \
		$(if $(PNR_OVERSIZE),echo "pnr: laid out whole as PNR_OVERSIZE asks",{ echo "pnr: $* is not laid out"; exit 1; })
	@echo "pnr: placing and routing $*, log in $(PNR_DIR)/$*/flow.log"
	@$(if $(strip $(BLOCK_SETTINGS_$*) $(PNR_FLOW_ARGS)),echo "pnr: flow settings $(strip $(BLOCK_SETTINGS_$*) $(PNR_FLOW_ARGS))" | tee $(PNR_DIR)/$*/flow_args.txt)
	@cd $(PNR_DIR)/$* && MAKEFLAGS= TMPDIR=/tmp make -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		DESIGN_NAME=$* SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/synth/$*.v \
		OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) $(BLOCK_SETTINGS_$*) $(PNR_FLOW_ARGS) > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	@$(PYTHON) syn/pnr_summary.py $(PNR_DIR)/$*
	@$(EQUIV) $* syn/blocks/$*.f $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v > $(PNR_DIR)/$*/equiv.out 2>&1; \
		status=$$?; cat $(PNR_DIR)/$*/equiv.out; exit $$status
	@$(PYTHON) syn/pnr_summary.py --size $(PNR_DIR)/$*

# Synthesis of layout blocks alone, as make pnr synthesizes them, outside CI. It stops after
# synthesis and fails a block past the cell limit of one layout run or with negative slack.
# PNR_BLOCK picks one block, or a unit's blocks by a pattern such as kd_ldpc_%.
SYNTH_BLOCK_DIR = $(BUILD)/synth-blocks
SYNTH_BLOCKS = $(filter $(or $(PNR_BLOCK),%),$(PNR_BLOCKS))

.PHONY: synth-blocks $(addprefix synth-,$(PNR_BLOCKS))

synth-blocks:
	@$(if $(SYNTH_BLOCKS),true,echo "synth-blocks: no block matches $(PNR_BLOCK)"; exit 1)
	-@$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_BLOCKS))
	@$(PYTHON) syn/pnr_summary.py --cells $(addprefix $(SYNTH_BLOCK_DIR)/,$(SYNTH_BLOCKS))

$(addprefix synth-,$(PNR_BLOCKS)): synth-%:
	@$(if $(SYNTH),true,echo "synth: tools/tools.mk defines no SYNTH"; exit 1)
	@rm -rf $(SYNTH_BLOCK_DIR)/$*
	@mkdir -p $(SYNTH_BLOCK_DIR)/$*
	@echo "synth: $*, log in $(SYNTH_BLOCK_DIR)/$*/synth.log"
	@$(SYNTH) $* syn/blocks/$*.f syn/kd_rx.sdc $(SYNTH_BLOCK_DIR)/$*/synth > $(SYNTH_BLOCK_DIR)/$*/synth.log 2>&1 || { tail -20 $(SYNTH_BLOCK_DIR)/$*/synth.log; exit 1; }
	@$(SYNTH_REPORT) $(SYNTH_BLOCK_DIR)/$*/synth
	@$(PYTHON) syn/pnr_summary.py --size $(SYNTH_BLOCK_DIR)/$*

# Customer targets, measured at the top level outside CI
TARGET_ARGS ?=

.PHONY: targets targets-ci sensitivity listen-power false-detect latency throughput random-long

# Builds of the listen-power run, and builds of the sensitivity points that they can receive
LISTEN_BUILDS ?= sta ap
SENSITIVITY_BUILDS ?= sta ap

targets: sensitivity listen-power false-detect latency throughput

sensitivity:
	$(PYTHON) dv/targets/sensitivity.py --build $(BUILD)/targets --builds $(SENSITIVITY_BUILDS) $(TARGET_ARGS)

listen-power:
	$(PYTHON) dv/targets/listen_power.py --build $(BUILD)/targets --builds $(LISTEN_BUILDS) $(TARGET_ARGS)

false-detect:
	$(PYTHON) dv/targets/false_detect.py --build $(BUILD)/targets $(TARGET_ARGS)

latency:
	$(PYTHON) dv/targets/latency.py --build $(BUILD)/targets $(TARGET_ARGS)

throughput:
	$(PYTHON) dv/targets/throughput.py --build $(BUILD)/targets $(TARGET_ARGS)

# Reduced target runs on both builds
targets-ci:
	$(PYTHON) dv/targets/latency.py --build $(BUILD)/targets --builds sta ap --widths 2 --coding bcc $(TARGET_ARGS)
	$(PYTHON) dv/targets/false_detect.py --build $(BUILD)/targets --builds sta ap --samples 20000 --reuse-bench $(TARGET_ARGS)

# Longer random seed set, outside CI
random-long:
	$(PYTHON) dv/model/gen_random.py --long --out $(BUILD)/random/cases --list $(BUILD)/random/tests.txt
	$(PYTHON) dv/run_tests.py --build $(BUILD)/random --jobs $(JOBS) --only '^top/' --tests $(BUILD)/random/tests.txt --cases $(BUILD)/random/cases

# Testbench self-checks against the behavioural receiver, each deliberate test bug caught by its
# check
selftest:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/selftest --jobs $(JOBS) --only '^top/' --tests dv/tb/selftest.txt

# The self-checks that CI runs, named in dv/tb/selftest_ci.txt, on the top-level benches that
# make coverage compiled, so run it after make coverage
SELFTEST_BENCHES ?= $(BUILD)/coverage/run

selftest-ci:
	@mkdir -p $(BUILD)/selftest-ci
	@awk 'FNR == NR {if ($$1 !~ /^#/ && NF) wanted[$$1] = 1; next} \
		($$1 in wanted) {print; delete wanted[$$1]} \
		END {for (name in wanted) {print "selftest-ci: " name " is not in dv/tb/selftest.txt" > "/dev/stderr"; failed = 1} exit failed}' \
		dv/tb/selftest_ci.txt dv/tb/selftest.txt > $(BUILD)/selftest-ci/tests.txt
	$(PYTHON) dv/run_tests.py --build $(BUILD)/selftest-ci --jobs $(JOBS) --only '^top/' --coverage \
		--top-builds $(SELFTEST_BENCHES) --tests $(BUILD)/selftest-ci/tests.txt

# Line and branch coverage of the RTL
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS)

# Formal proofs, each followed by its method and depth
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*/*.sby)))

.PHONY: $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@test -n "$(FORMAL_PROOFS)" || { echo "formal: no proof found in dv/formal"; exit 1; }
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs passed"

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@echo "formal: $*, log in $(BUILD)/formal/$*.log"
	@sby -f -d $(BUILD)/formal/$* $(wildcard dv/formal/*/$*.sby) > $(BUILD)/formal/$*.log 2>&1 || { tail -20 $(BUILD)/formal/$*.log; exit 1; }
	@awk -v name=$* '/^mode/ {mode = $$2} /^depth/ {depth = $$2} /pdr/ {pdr = 1} \
		END {if (mode == "cover") print "formal: " name " passed, every cover reached within depth " depth; \
		else if (mode == "bmc") print "formal: " name " passed, bounded at depth " depth; \
		else if (pdr) print "formal: " name " passed, unbounded (PDR)"; \
		else print "formal: " name " passed, unbounded (k-induction at depth " depth ")"}' $(wildcard dv/formal/*/$*.sby)

# Mutation runs: the table is drawn once and committed
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS) --all

# Reference model and generated cases
model:
	$(PYTHON) dv/model/test_model.py

cases:
	$(PYTHON) dv/model/gen_cases.py
	$(PYTHON) dv/model/gen_levels.py
	$(PYTHON) dv/model/gen_random.py
	$(PYTHON) dv/model/gen_decode.py
	$(PYTHON) dv/model/gen_listen.py
	$(PYTHON) dv/model/gen_stress.py
	$(PYTHON) dv/model/gen_steps.py
	$(PYTHON) dv/model/gen_tone_steps.py
	$(PYTHON) dv/model/gen_gaps.py

clean:
	rm -rf $(BUILD)
