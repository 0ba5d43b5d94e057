SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

TOP := sid_foc_top
RTL_F := rtl/sid_foc.f
SVA_F := rtl/sid_foc_sva.f
BUILD := build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang test elab synth clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@mkdir -p $(BUILD)
	verilator --lint-only -Wall -Wno-fatal --top-module $(TOP) -f $(RTL_F) lint/verilator.vlt 2>&1 | tee $(BUILD)/lint_verilator.log
	@! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_verilator.log

# a unique case keeps its default so that synthesis gives defined outputs for unreached codes
lint-slang:
	@mkdir -p $(BUILD)
	slang --top $(TOP) -f $(RTL_F) -Wextra -Wno-case-redundant-default 2>&1 | tee $(BUILD)/lint_slang.log
	@grep -q 'Build succeeded: 0 errors, 0 warnings' $(BUILD)/lint_slang.log

test:
	python3 dv/run_tests.py --seed $(SEED) --jobs $(JOBS) --build $(BUILD)/test $(if $(ONLY),--only $(ONLY)) $(if $(WRITE_TIMES),--write-times $(WRITE_TIMES)) $(if $(SIM_ONLY),--no-verilator)

elab:
	@mkdir -p $(BUILD)
	$(ELAB_CMD) 2>&1 | tee $(BUILD)/elab.log

synth:
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) >$(SYNTH_DIR)/synth.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep '^synth:' $(SYNTH_DIR)/synth.log

# layout, equivalence proofs, gate-level runs and the report check; every step runs, and the
# target fails if any step fails or cannot run
.PHONY: pnr pnr-check
pnr: tools-check
	@mkdir -p $(PNR_DIR) && rm -f $(PNR_DIR)/failed
	@for step in $(PNR_STEPS); do \
		start=$$SECONDS; \
		$(MAKE) --no-print-directory $$step || echo $$step >>$(PNR_DIR)/failed; \
		echo "pnr: $$step took $$((SECONDS - start)) s"; \
	done
	@if test -s $(PNR_DIR)/failed; then echo "pnr: failed: $$(tr '\n' ' ' <$(PNR_DIR)/failed)"; exit 1; fi
	@echo "pnr: passed"

pnr-check:
	python3 pnr/check_reports.py --reports $(PNR_REPORTS) --macros 4

clean:
	rm -rf $(BUILD)

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) $(if $(UNITS),--units $(UNITS))

FORMAL_DIR := $(BUILD)/formal
FORMAL_RUNS := sched-safety sched-pick sched-progress cordic-queue prot-gates pm-enables cap-safety hyst-limits rdc-service angle-park
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_RUNS))

.PHONY: formal $(FORMAL_TARGETS)
formal: $(FORMAL_TARGETS)

# sby exits non-zero on a failed, undecided or timed-out proof
$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_DIR)
	TMPDIR=/tmp sby -f formal/sid_$(word 1,$(subst -, ,$*)).sby -d $(FORMAL_DIR)/$* $(word 2,$(subst -, ,$*)) \
		>$(FORMAL_DIR)/$*.log 2>&1 || { tail -n 20 $(FORMAL_DIR)/$*.log; exit 1; }
	@grep -E 'DONE|summary: (engine|Elapsed clock)' $(FORMAL_DIR)/$*.log

# equivalence proofs of surviving mutants, outside the per-landing run
.PHONY: mutants-equiv
mutants-equiv:
	TMPDIR=/tmp python3 dv/mutants/equiv.py --build $(BUILD)/mutants_equiv --jobs $(JOBS)

# line, branch and cover-point coverage from the Verilator runs of the test list
.PHONY: coverage
coverage:
	python3 dv/coverage.py --seed $(SEED) --jobs $(JOBS) --build $(BUILD)/coverage $(if $(ONLY),--only $(ONLY))

# the same report from the data of a `COVERAGE=1 make test` run
.PHONY: coverage-report
coverage-report:
	python3 dv/coverage.py --no-run --build $(BUILD)/test $(if $(ONLY),--only $(ONLY))
