# Motueka-RSP build and test entry points

BUILD      ?= build
SEED       ?= 1
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
PYTHON     ?= python3

RTL_F      := rtl/mrs.f
ASSERT_F   := rtl/assert.f
TOP        := mrs_top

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
	@echo "coverage  line and branch coverage of the RTL"
	@echo "mutants  deliberate test bugs against their tests"
	@echo "ci     lint, test, elab, formal and mutants"

lint:
	@echo "== lint: verilator -Wall"
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module $(TOP)
	@echo "== lint: slang"
	$(SLANG) -q -f $(RTL_F) --top $(TOP)
	@echo "== lint: done"

include tools/tools.mk
-include dv/unit/*/unit.mk
-include dv/top/top.mk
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
ci: lint test elab formal mutants
	@echo "== ci: all passed"

clean:
	rm -rf $(BUILD)
