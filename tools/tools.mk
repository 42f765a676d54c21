# Commands of the team's synthesis, simulation and equivalence tools

GATESYN ?= gatesyn
POPPY   ?= poppy

SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_THREADS ?= 4
UNIT_TOP       = $(if $(filter mrs_%,$(UNIT)),$(UNIT),mrs_$(UNIT))

include syn/asap7.mk

.PHONY: synth synth-unit

# Design read whole; refuses latches, loops and undriven or multiply driven nets
elab:
	@echo "== elab: gatesyn lint"
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(RTL_F)
	@echo "== elab: done"

# Synthesis at the slow corner, logged with gatesyn's own notes
synth synth-unit: SHELL := /bin/bash
synth synth-unit: export SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(RAM_MACRO_LIBS)
synth synth-unit: export SYNTH_LEFS = $(TECH_LEF) $(SC_LEF) $(RAM_MACRO_LEFS)
synth synth-unit: export DONT_USE_CELLS := $(DONT_USE_CELLS)
synth synth-unit: export SYNTH_SDC := $(SYNTH_SDC)

synth:
	@mkdir -p $(SYNTH_DIR)/$(TOP)
	set -o pipefail; $(GATESYN) tools/synth.tcl $(TOP) $(SYNTH_DIR)/$(TOP) $(SYNTH_THREADS) 2>&1 \
	  | tee $(SYNTH_DIR)/$(TOP)/synth.log

synth-unit:
	@test -n "$(UNIT)" || { echo "== synth: name a unit, as in UNIT=cfar"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$(UNIT_TOP)
	set -o pipefail; $(GATESYN) tools/synth.tcl $(UNIT_TOP) $(SYNTH_DIR)/$(UNIT_TOP) $(SYNTH_THREADS) 2>&1 \
	  | tee $(SYNTH_DIR)/$(UNIT_TOP)/synth.log
