# Velocity disambiguation unit testbench

VEL_DIR   := dv/unit/vel
VEL_BUILD := $(BUILD)/vel
VEL_SIM   := $(VEL_BUILD)/obj/tb_vel
VEL_LIB   := $(BUILD)/top/libmrs_model.so
VEL_CASES := dv/tests/cases/vel_unit.json
VEL_LISTS := $(wildcard rtl/vel/vel.f rtl/vel/assert.f)
VEL_RTL   := $(if $(wildcard rtl/vel/vel.f),$(shell cat rtl/vel/vel.f))
VEL_CHK   := $(if $(wildcard rtl/vel/assert.f),$(shell cat rtl/vel/assert.f))
VEL_SRC   := $(RTL_SHARED) $(RTL_MACROS) $(VEL_RTL) $(ASSERT_SHARED) $(VEL_CHK) \
             $(VEL_DIR)/tb_vel.sv

# Lists at full rate with starts right behind each other, then gaps in the
# requests and between passes with the slot's own context changed after each start
VEL_ARGS_FULL := +req_gap=0 +start_gap=0
VEL_ARGS_GAPS := +req_gap=30 +start_gap=20 +scramble_own=1

UNIT_TESTS += test-vel

.PHONY: lint-vel test-vel vel-rtl

# The unit's file list must exist, or the test fails here rather than build without it
vel-rtl:
	@test -f rtl/vel/vel.f || { echo "test-vel: FAILED, rtl/vel/vel.f is missing"; exit 1; }

# Lint in mrs_top once the unit is part of it, and inside the testbench before that
lint-vel: vel-rtl
	@if grep -q 'rtl/vel/vel.f' $(RTL_F); then \
	  $(MAKE) --no-print-directory lint-vel-top; \
	else \
	  $(MAKE) --no-print-directory lint-vel-tb; \
	fi

.PHONY: lint-vel-top lint-vel-tb

lint-vel-top:
	$(call lint_unit,vel)

lint-vel-tb:
	@echo "== lint-vel: verilator -Wall and slang on vel inside tb_vel, as $(TOP) does not hold it yet"
	@mkdir -p $(BUILD)/lint
	@$(VERILATOR) --lint-only -Wall -Wno-fatal --timing rtl/lint/waivers.vlt $(VEL_SRC) \
	  --top-module tb_vel >$(BUILD)/lint/vel.verilator.log 2>&1 || \
	  { grep -A4 '^%Error' $(BUILD)/lint/vel.verilator.log; exit 1; }
	@! grep -A4 -E '^%(Warning|Error)[^:]*: rtl/vel/' $(BUILD)/lint/vel.verilator.log
	@$(SLANG) -q $(VEL_SRC) --top tb_vel >$(BUILD)/lint/vel.slang.log 2>&1 || \
	  { cat $(BUILD)/lint/vel.slang.log; exit 1; }
	@! grep -A3 -E '^rtl/vel/[^:]*:[0-9]+:[0-9]+: (warning|error)' $(BUILD)/lint/vel.slang.log
	@echo "== lint-vel: clean"

$(VEL_SIM): $(VEL_SRC) $(VEL_LISTS) $(VEL_DIR)/unit.mk | vel-rtl
	@echo "== vel: building the testbench"
	@mkdir -p $(VEL_BUILD)/obj
	$(VERILATOR) $(VL_SIM) -Wno-MULTITOP --top-module tb_vel -Mdir $(VEL_BUILD)/obj -o tb_vel \
	  $(VEL_SRC)

# Expected results come from the reference model
$(VEL_BUILD)/unit/exp.txt: $(VEL_DIR)/vel_cases.py $(VEL_CASES) $(VEL_LIB)
	@echo "== vel: cases and expected results"
	$(PYTHON) $(VEL_DIR)/vel_cases.py --model $(VEL_LIB) --cases $(VEL_CASES) \
	  --out $(VEL_BUILD)/unit

# Both runs write the same coverage file, so the run with gaps goes last and its
# coverage is the one kept
test-vel: $(VEL_SIM) $(VEL_BUILD)/unit/exp.txt
	@echo "== test-vel: bit-exact run at full rate"
	$(VEL_SIM) $(VL_RUN) +dir=$(VEL_BUILD)/unit $(VEL_ARGS_FULL)
	@echo "== test-vel: bit-exact run with gaps"
	$(VEL_SIM) $(VL_RUN) +dir=$(VEL_BUILD)/unit $(VEL_ARGS_GAPS)
	@echo "== test-vel: passed"
