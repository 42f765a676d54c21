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

.PHONY: all lint test elab unit top clean help

all: lint test elab

help:
	@echo "lint   Verilator -Wall and slang on the shipped build"
	@echo "test   unit and top-level tests"
	@echo "elab   design read whole by synthesis"

lint:
	@echo "== lint: verilator -Wall"
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module $(TOP)
	@echo "== lint: slang"
	$(SLANG) -q -f $(RTL_F) --top $(TOP)
	@echo "== lint: done"

include tools/tools.mk
-include dv/unit/*/unit.mk
-include dv/top/top.mk

unit: $(UNIT_TESTS)

top: $(TOP_TESTS)

test: unit top
	@echo "== test: all passed"

clean:
	rm -rf $(BUILD)
