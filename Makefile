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
	@echo "ci     lint, coverage, elab, formal and mutants"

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
-include dv/model/vel.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

unit: $(UNIT_TESTS)

top: $(TOP_TESTS)

test: unit top
	@echo "== test: all passed"

# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy
MUTANT_JOBS ?= 4

mutants:
	@echo "== mutants: each row applied to a copy and run against its test"
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

# Everything that CI runs
ci: lint coverage elab formal mutants
	@echo "== ci: all passed"

clean:
	rm -rf $(BUILD)
