# Control unit: lint of the unit inside the top and its testbench

UNIT_TESTS += test-ctrl

CTRL_BUILD := $(BUILD)/ctrl
CTRL_SEEDS := $(shell cat dv/tests/cases/ctrl_seeds.txt)
CTRL_SRCS   := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/ctrl/ctrl.f) \
               $(ASSERT_SHARED) $(shell cat rtl/ctrl/assert.f) dv/unit/ctrl/tb_ctrl.sv

.PHONY: lint-ctrl test-ctrl

lint-ctrl:
	$(call lint_unit,ctrl)

$(CTRL_BUILD)/Vtb_ctrl: $(CTRL_SRCS) dv/unit/ctrl/*
	@mkdir -p $(CTRL_BUILD)
	$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps +incdir+dv/unit/ctrl $(CTRL_SRCS) --top-module tb_ctrl \
	  --Mdir $(CTRL_BUILD) -o Vtb_ctrl >$(CTRL_BUILD)/build.log 2>&1 || \
	  (tail -40 $(CTRL_BUILD)/build.log; exit 1)

test-ctrl: lint-ctrl $(CTRL_BUILD)/Vtb_ctrl
	@for seed in $(CTRL_SEEDS); do \
	  echo "== test-ctrl: seed $$seed"; \
	  $(CTRL_BUILD)/Vtb_ctrl $(filter-out +verilator+seed+%,$(VL_RUN)) +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
