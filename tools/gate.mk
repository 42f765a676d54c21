# Gate-level simulation of the synthesized block with Poppy

GATE_DIR          ?= $(BUILD)/gate
GATE_NETLIST      ?= $(SYNTH_DIR)/$(TOP)/$(TOP).v
GATE_CELL_DIR     ?= $(PLATFORM_DIR)/verilog/stdcell
GATE_CELLS        := $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
                     asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
                     asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_MACROS       := $(RAM_MACROS:%=rtl/common/%.sv)
GATE_JOBS         ?= $(TOP_JOBS)
GATE_SEED         ?= $(SEED)
GATE_TEST         ?= frames
GATE_SCENES       ?= gate gate_bfp gate_ddm gate_dmle gate_vel
GATE_ARGS         ?= +cube_check=1
GATE_ARGS_gate_bfp ?= +random_fill=1
GATE_ARGS_gate_dmle ?= +el_pairs=1
GATE_RUNS         ?= 3
GATE_PROGRESS     ?= 100000
GATE_RESET_CYCLES ?= 1 4

GATE_HARNESS_SRC  := dv/harness/mrs_tb.cpp dv/top/mrs_top_test.cpp dv/top/mrs_top_tone.cpp \
                     dv/top/mrs_top_selftest.cpp $(wildcard dv/model/mrs_*.cpp)
GATE_HEADERS      := $(wildcard dv/model/*.h dv/harness/*.h)
GATE_VL_FLAGS      = --cc --exe --build -j $(GATE_JOBS) --x-assign unique --x-initial unique \
                     -Wno-fatal -Wno-lint -Wno-style --top-module $(TOP) \
                     -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/harness)"
GATE_RUN_FLAGS     = +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) +seed=$(GATE_SEED) \
                     +progress=$(GATE_PROGRESS)

.PHONY: gate-inputs gate-build gate-test gate-xstart

# A missing netlist, cell model or simulator fails the check
$(GATE_NETLIST):
	@echo "== gate: FAIL: no netlist at $@ (run make synth first)"; exit 1

gate-inputs: $(GATE_NETLIST)
	@command -v $(POPPY) >/dev/null || { echo "== gate: FAIL: $(POPPY) not found"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "== gate: FAIL: FLOW_HOME is not set"; exit 1; }
	@for file in $(GATE_CELLS) $(GATE_MACROS); do \
	  test -s $$file || { echo "== gate: FAIL: missing $$file"; exit 1; }; done
	@mkdir -p $(GATE_DIR)
	@printf '%s\n' $(abspath $(GATE_NETLIST)) $(GATE_CELLS) $(abspath $(GATE_MACROS)) \
	  > $(GATE_DIR)/netlist.f

# Netlist under the top-level C++ harness, built by poppy verilate
$(GATE_DIR)/obj/mrs_gate_tb: $(GATE_NETLIST) $(GATE_HARNESS_SRC) $(GATE_HEADERS) $(GATE_MACROS)
	@$(MAKE) --no-print-directory gate-inputs
	@mkdir -p $(GATE_DIR)/obj
	@echo "== gate-build: netlist and harness, log in $(GATE_DIR)/build.log"
	$(POPPY) verilate $(GATE_VL_FLAGS) -f $(GATE_DIR)/netlist.f -Mdir $(GATE_DIR)/obj \
	  -o mrs_gate_tb $(abspath $(GATE_HARNESS_SRC)) >$(GATE_DIR)/build.log 2>&1 || \
	  (tail -40 $(GATE_DIR)/build.log; echo "== gate-build: FAILED"; exit 1)

gate-build: $(GATE_DIR)/obj/mrs_gate_tb

# The top-level test on the netlist, checked against the model like the RTL.
# Each scene is a target of its own, and gate-test runs GATE_RUNS of them at
# once with -k, so that every scene reports even when one fails.
GATE_TEST_TARGETS := $(addprefix gate-test-,$(GATE_SCENES))

.PHONY: $(GATE_TEST_TARGETS)

gate-test: gate-build $(GATE_SCENES:%=$(BUILD)/top/scenes/%/scene.txt)
	@$(MAKE) --no-print-directory -k -j $(GATE_RUNS) $(GATE_TEST_TARGETS)
	@echo "gate-test: $(GATE_TEST) passed with the scenes $(GATE_SCENES)"

$(GATE_TEST_TARGETS): gate-test-%: gate-build $(BUILD)/top/scenes/%/scene.txt
	@echo "== gate-test: $(GATE_TEST) with scene $* on the netlist, seed $(GATE_SEED)"
	@log=$(GATE_DIR)/$(GATE_TEST)_$*.log; start=$$(date +%s); \
	if $(GATE_DIR)/obj/mrs_gate_tb +test=$(GATE_TEST) +scene=$(BUILD)/top/scenes/$* \
	    $(GATE_RUN_FLAGS) $(GATE_ARGS) $(GATE_ARGS_$*) >$$log 2>&1 && grep -q '^1 passed, 0 failed$$' $$log; then \
	  grep -v "^  ok:\|^progress:" $$log | tail -25 | sed 's/^/$*: /'; \
	  echo "gate-test: $(GATE_TEST) with scene $* passed in $$(( $$(date +%s) - start )) s"; \
	else \
	  grep -E "ERROR|FAIL" $$log | head -20; sed -n '/^entry fields/,$$p' $$log; tail -3 $$log; \
	  echo "gate-test: $(GATE_TEST) with scene $* FAILED (log in $$log)"; exit 1; \
	fi

# Netlist from X in four states with the cell models, no timing, once for each reset length
gate-xstart: gate-inputs
	@cp $(GATE_DIR)/netlist.f $(GATE_DIR)/xstart.f
	@echo $(abspath dv/gate/tb_gate_xstart.sv) >> $(GATE_DIR)/xstart.f
	@for cycles in $(GATE_RESET_CYCLES); do \
	  echo "== gate-xstart: netlist from X, resets low for $$cycles cycle(s)"; \
	  log=$(GATE_DIR)/xstart_$$cycles.log; start=$$(date +%s); \
	  if $(POPPY) sim -f $(GATE_DIR)/xstart.f -nospecify --top tb_gate_xstart --seed $(GATE_SEED) \
	      +reset_cycles=$$cycles >$$log 2>&1 && grep -q '^1 passed, 0 failed$$' $$log; then \
	    grep "^gate-xstart\|^read" $$log; \
	    echo "gate-xstart: $$cycles-cycle reset passed in $$(( $$(date +%s) - start )) s"; \
	  else \
	    grep -iE "error|fail" $$log | head -40; tail -3 $$log; \
	    echo "gate-xstart: FAILED (log in $$log)"; exit 1; \
	  fi; \
	done
