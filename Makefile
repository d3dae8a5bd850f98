# Kedainiai-PHY receiver

BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
VARIANTS := ap sta
JOBS ?= $(shell nproc)

-include tools/tools.mk

.PHONY: all lint test elab mutants mutants-ci model cases formal clean $(addprefix lint-,$(VARIANTS)) $(addprefix elab-,$(VARIANTS))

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

# Structural checks of the whole design by the synthesis front end
elab: $(addprefix elab-,$(VARIANTS))

$(addprefix elab-,$(VARIANTS)): elab-%:
	@test -n "$(SYNTH_LINT)" || { echo "elab: tools/tools.mk defines no SYNTH_LINT"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@echo "elab: kd_rx_$*"
	$(SYNTH_LINT) --top kd_rx_$* -f rtl/kd_rx_$*.f > $(BUILD)/elab/kd_rx_$*.log 2>&1 || { cat $(BUILD)/elab/kd_rx_$*.log; exit 1; }
	@echo "elab: kd_rx_$* has no latch, loop, undriven or multiply driven net"

# Formal proofs
formal:
	@mkdir -p $(BUILD)/formal
	for proof in dv/formal/*/*.sby; do sby -f -d $(BUILD)/formal/$$(basename $$proof .sby) $$proof || exit 1; done

# Mutation runs: the table is drawn once and committed
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --all

mutants-ci:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --ci

# Reference model and generated cases
model:
	$(PYTHON) dv/model/test_model.py

cases:
	$(PYTHON) dv/model/gen_cases.py

clean:
	rm -rf $(BUILD)
