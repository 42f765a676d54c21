# Motueka-RSP build and test entry points

BUILD      ?= build
SEED       ?= 1
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
PYTHON     ?= python3

RTL_F      := rtl/mrs.f
MACROS_F   := rtl/macros.f
ASSERT_F   := rtl/assert.f
TOP        := mrs_top

# Package, interfaces and common blocks of the shipped list, for every unit build
RTL_SHARED    := $(filter rtl/pkg/% rtl/if/% rtl/common/%,$(shell cat $(RTL_F)))

# Simulation models of the macros, for every simulation build
RTL_MACROS    := $(filter %.sv,$(shell cat $(MACROS_F)))

# Checkers of the common blocks and links
ASSERT_SHARED := $(filter rtl/assert/%,$(shell cat $(ASSERT_F)))

# Verilator options for simulation: assertions on, random initial state
VL_SIM     := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -j $(JOBS) \
              rtl/lint/waivers.vlt
VL_RUN     := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS :=
TOP_TESTS  :=

.PHONY: all lint test elab unit top mutants ci clean help

all: lint test elab

help:
	@echo "lint   Verilator -Wall and slang on the shipped build"
	@echo "test   unit and top-level tests"
	@echo "elab   design read whole by synthesis"
	@echo "formal proofs of the shared blocks and units"
	@echo "coverage  the tests once more with line, branch and cover-point coverage"
	@echo "mutants  deliberate test bugs against their tests"
	@echo "ci     lint, coverage, elab, formal and mutants side by side, logs in $(BUILD)/ci"

# Verilator and slang need a definition of every module, so lint reads the
# macro models for their ports, although the shipped list leaves them out
lint:
	@echo "== lint: verilator -Wall"
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(MACROS_F) -f $(RTL_F) --top-module $(TOP)
	@echo "== lint: slang"
	$(SLANG) -q -f $(MACROS_F) -f $(RTL_F) --top $(TOP)
	@echo "== lint: done"

# Lint of one unit in its place in mrs_top, which sets the widths of its
# interfaces. The whole design and every checker are read. An error anywhere
# fails, and a warning fails only in the unit's own folder.
LINT_UNIT_FILES := -f $(MACROS_F) -f $(RTL_F) -f $(ASSERT_F)

define lint_unit
	@echo "== lint-$(1): verilator -Wall and slang on $(1) inside $(TOP)"
	@mkdir -p $(BUILD)/lint
	@$(VERILATOR) --lint-only -Wall -Wno-fatal rtl/lint/waivers.vlt $(LINT_UNIT_FILES) --top-module $(TOP) \
	  >$(BUILD)/lint/$(1).verilator.log 2>&1 || { grep -A4 '^%Error' $(BUILD)/lint/$(1).verilator.log; exit 1; }
	@! grep -A4 -E '^%(Warning|Error)[^:]*: rtl/$(1)/' $(BUILD)/lint/$(1).verilator.log
	@$(SLANG) -q $(LINT_UNIT_FILES) --top $(TOP) \
	  >$(BUILD)/lint/$(1).slang.log 2>&1 || { cat $(BUILD)/lint/$(1).slang.log; exit 1; }
	@! grep -A3 -E '^rtl/$(1)/[^:]*:[0-9]+:[0-9]+: (warning|error)' $(BUILD)/lint/$(1).slang.log
	@echo "== lint-$(1): clean"
endef

include tools/tools.mk
-include dv/unit/*/unit.mk
-include dv/top/top.mk
include dv/model/dmle.mk
include dv/model/vel.mk
include dv/model/tone.mk
include dv/mutants/selftest.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

unit: $(UNIT_TESTS)

top: $(TOP_TESTS)

test: unit top
	@echo "== test: all passed"

# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy. The
# time limit only catches a test that hangs. It is set well above the longest
# row, because in CI the rows share the cores with the other stages
MUTANT_JOBS    ?= 4
MUTANT_TIMEOUT ?= 1800

mutants:
	@echo "== mutants: each row applied to a copy and run against its test"
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

# Everything that CI runs. The stages share no build and run side by side, each
# with its output also in $(BUILD)/ci. Coverage, formal and mutants close on a
# count of their checks and fail without one. Lint and elab count as one check each
CI_STAGES  := lint coverage elab formal mutants
CI_COUNTED := coverage formal mutants
CI_LOGS    := $(BUILD)/ci

# Shares of the cores. Coverage holds the longest tests and its top-level build,
# so it gets a slot for every core at the normal priority. The mutant rows and
# proofs run a step lower and take the cores that it leaves
CI_SHARES     := COV_JOBS=$(JOBS) MUTANT_JOBS=$(JOBS) \
                 FORMAL_PARALLEL=$(shell echo $$(( ($(JOBS) + 3) / 4 )))
CI_BACKGROUND := formal mutants

.PHONY: $(addprefix ci-,$(CI_STAGES))

ci:
	@rm -rf $(CI_LOGS)
	@mkdir -p $(CI_LOGS)
	@echo "== ci: $(CI_STAGES) side by side on $(JOBS) cores ($(CI_SHARES))"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(words $(CI_STAGES)) $(addprefix ci-,$(CI_STAGES)) $(CI_SHARES); \
	echo "== ci: stages done in $$(( $$(date +%s) - start )) s"; \
	printf '%-10s %-7s %6s %7s %7s\n' stage result time passed failed; \
	passed=0; failed=0; \
	for stage in $(CI_STAGES); do \
	  set -- $$(cat $(CI_LOGS)/$$stage.result 2>/dev/null || echo FAILED - 0 1); \
	  printf '%-10s %-7s %5ss %7s %7s\n' $$stage $$1 $$2 $$3 $$4; \
	  passed=$$((passed + $$3)); failed=$$((failed + $$4)); \
	done; \
	echo "$$passed passed, $$failed failed" > $(CI_LOGS)/total.txt; \
	echo "ci: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# One stage with its output shown and kept in its log. A stage that fails with
# no failed check in its count adds one, so that the failure is counted
$(addprefix ci-,$(CI_STAGES)): SHELL := /bin/bash
$(addprefix ci-,$(CI_STAGES)): ci-%:
	@set -o pipefail; start=$$(date +%s); result=passed; \
	$(if $(filter $*,$(CI_BACKGROUND)),nice -n 2) $(MAKE) --no-print-directory $* 2>&1 \
	  | tee $(CI_LOGS)/$*.log || result=FAILED; \
	$(if $(filter $*,$(CI_COUNTED)),\
	count=$$(grep -E '^$*: [0-9]+ passed, [0-9]+ failed$$' $(CI_LOGS)/$*.log | tail -1),\
	count="$*: $$([ $$result = passed ] && echo 1 || echo 0) passed, 0 failed"); \
	passed=$$(echo "$$count" | awk '{print $$2 + 0}'); failed=$$(echo "$$count" | awk '{print $$4 + 0}'); \
	if [ -z "$$count" ] || [ $$failed -gt 0 ]; then result=FAILED; fi; \
	if [ $$result = FAILED ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "$$result $$seconds $$passed $$failed" > $(CI_LOGS)/$*.result; \
	echo "== ci: $* $$result in $$seconds s, $$passed passed, $$failed failed"; \
	test $$result = passed

clean:
	rm -rf $(BUILD)
