# Commands of the team's synthesis, simulation and equivalence tools

GATESYN ?= gatesyn
POPPY   ?= poppy

SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_THREADS ?= 4
SYNTH_EFFORT  ?= high
UNIT_TOP       = $(if $(filter mrs_%,$(UNIT)),$(UNIT),mrs_$(UNIT))

include syn/asap7.mk

.PHONY: synth synth-unit

# Design read whole; refuses latches, loops and undriven or multiply driven nets.
# The macro models only declare the library cells (--ours), and are not judged.
elab:
	@echo "== elab: gatesyn lint"
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches $(addprefix --ours ,$(RTL_MACROS)) -f $(RTL_F)
	@echo "== elab: done"

# Synthesis at the slow corner, logged with gatesyn's own notes
synth synth-unit: SHELL := /bin/bash
synth synth-unit: export SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(RAM_MACRO_LIBS)
synth synth-unit: export SYNTH_LEFS = $(TECH_LEF) $(SC_LEF) $(RAM_MACRO_LEFS)
synth synth-unit: export DONT_USE_CELLS := $(DONT_USE_CELLS)
synth synth-unit: export SYNTH_SDC := $(SYNTH_SDC)

synth:
	@mkdir -p $(SYNTH_DIR)/$(TOP)
	set -o pipefail; $(GATESYN) tools/synth.tcl $(TOP) $(SYNTH_DIR)/$(TOP) $(SYNTH_THREADS) $(SYNTH_EFFORT) 2>&1 \
	  | tee $(SYNTH_DIR)/$(TOP)/synth.log

synth-unit:
	@test -n "$(UNIT)" || { echo "== synth: name a unit, as in UNIT=cfar"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$(UNIT_TOP)
	set -o pipefail; $(GATESYN) tools/synth.tcl $(UNIT_TOP) $(SYNTH_DIR)/$(UNIT_TOP) $(SYNTH_THREADS) $(SYNTH_EFFORT) 2>&1 \
	  | tee $(SYNTH_DIR)/$(UNIT_TOP)/synth.log

# Layout of one unit: synthesis with the unit kept whole, the router's flow, sign-off figures
LAYPNR        ?= laypnr
EQCHECK       ?= eqcheck
PNR_DIR       ?= $(BUILD)/pnr
PNR_CORES     ?= 4
PNR_UNIT       = $(patsubst mrs_%,%,$(UNIT))
PNR_UNIT_DIR   = $(PNR_DIR)/$(PNR_UNIT)
PNR_CONFIG    := syn/layout/config.mk
PNR_FLOW       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) UNIT=$(PNR_UNIT) \
                 UNIT_NETLIST=$(abspath $(PNR_UNIT_DIR)/netlist/unit.v) \
                 WORK_HOME=$(abspath $(PNR_UNIT_DIR)/flow) \
                 OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-netlist pnr-signoff equiv

pnr-netlist pnr equiv: SHELL := /bin/bash
pnr-netlist pnr equiv: export SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(RAM_MACRO_LIBS)
pnr-netlist pnr: export SYNTH_LEFS = $(TECH_LEF) $(SC_LEF) $(RAM_MACRO_LEFS)
pnr-netlist pnr: export DONT_USE_CELLS := $(DONT_USE_CELLS)
pnr-netlist pnr: export SYNTH_SDC := $(SYNTH_SDC)

pnr-netlist:
	@test -n "$(UNIT)" || { echo "== pnr: name a unit, as in UNIT=pcw"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "== pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_UNIT_DIR)/netlist
	set -o pipefail; $(GATESYN) tools/pnr_netlist.tcl mrs_$(PNR_UNIT) $(PNR_UNIT_DIR)/netlist $(SYNTH_THREADS) 2>&1 \
	  | tee $(PNR_UNIT_DIR)/netlist/synth.log

pnr-signoff:
	@rm -f $(PNR_UNIT_DIR)/signoff.txt
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/layout/signoff.tcl) RUN_LOG_NAME_STEM=signoff \
	  SIGNOFF_REPORT=$(abspath $(PNR_UNIT_DIR)/signoff.txt) >/dev/null
	@test -s $(PNR_UNIT_DIR)/signoff.txt || { echo "== pnr: FAIL: no sign-off figures for $(PNR_UNIT)"; exit 1; }
	@cat $(PNR_UNIT_DIR)/signoff.txt | sed 's/^/== pnr: /'
	@python3 syn/layout/signoff_check.py $(PNR_UNIT_DIR)/signoff.txt \
	  $(PNR_UNIT_DIR)/flow/reports/asap7/$(PNR_UNIT)/base || { echo "== pnr: FAIL: $(PNR_UNIT)"; exit 1; }

pnr: pnr-netlist
	@echo "== pnr: $(PNR_UNIT) through layout on $(PNR_CORES) cores, log in $(PNR_UNIT_DIR)/flow.log"
	@rm -rf $(PNR_UNIT_DIR)/flow $(PNR_UNIT_DIR)/signoff.txt
	@set -o pipefail; status=0; \
	$(PNR_FLOW) 2>&1 | tee $(PNR_UNIT_DIR)/flow.log \
	  | { grep --line-buffered -E '^[0-9]_[0-9a-z_]+ +[0-9]+ +[0-9]+' || true; } \
	  | sed -u 's/^/== pnr: stage /' || status=$$?; \
	test $$status -eq 0 || grep -E '^(Error|\[ERROR)' $(PNR_UNIT_DIR)/flow.log | tail -n 3 | sed 's/^/== pnr: /'; \
	$(MAKE) --no-print-directory pnr-signoff UNIT=$(PNR_UNIT) && test $$status -eq 0

# Routed unit against the RTL, in its place in the top with the other units as boxes
equiv:
	@test -n "$(UNIT)" || { echo "== equiv: name a unit, as in UNIT=pcw"; exit 1; }
	GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) tools/pnr_eqcheck.sh $(PNR_UNIT) $(PNR_UNIT_DIR)

# Formal properties as concurrent SVA in Poppy, over the proof harnesses with
# random stimulus. The CFAR harnesses need the reduced package of the proofs.
FORMAL_SIM := fifo div snap select cfar guard ring bfp pick row esched vel own

.PHONY: formal-sim

formal-sim:
	@mkdir -p $(FORMAL_BUILD)
	@for name in $(FORMAL_SIM); do \
	  echo "== formal-sim: $$name, seed $(SEED)"; \
	  $(POPPY) sim -f dv/formal/$$name/sim.f --top tb_$${name}_formal --seed $(SEED) \
	    > $(FORMAL_BUILD)/sim_$$name.log 2>&1 || { tail -20 $(FORMAL_BUILD)/sim_$$name.log; \
	    echo "== formal-sim: $$name FAILED (log in $(FORMAL_BUILD)/sim_$$name.log)"; exit 1; }; \
	  tail -1 $(FORMAL_BUILD)/sim_$$name.log; \
	done
	@echo "== formal-sim: all passed"

include tools/gate.mk
