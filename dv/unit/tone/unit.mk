# Tone generator unit testbench

TONE_DIR   := dv/unit/tone
TONE_BUILD := $(BUILD)/tone
TONE_SIM   := $(TONE_BUILD)/obj/tb_tone
TONE_CASES := dv/tests/cases/tone_unit.json
TONE_LISTS := $(wildcard rtl/tone/tone.f rtl/tone/assert.f)
TONE_RTL   := $(if $(wildcard rtl/tone/tone.f),$(shell cat rtl/tone/tone.f))
TONE_CHK   := $(if $(wildcard rtl/tone/assert.f),$(shell cat rtl/tone/assert.f))
TONE_SRC   := $(RTL_SHARED) $(RTL_MACROS) $(TONE_RTL) $(ASSERT_SHARED) $(TONE_CHK) \
              $(TONE_DIR)/tb_tone.sv
TONE_GEN   := $(TONE_DIR)/tone_cases.py dv/model/tone_ref.py $(TONE_CASES)

# Table writes on every cycle, then with gaps so that they spread over the frames
TONE_ARGS_FULL := +write_pct=100
TONE_ARGS_GAPS := +write_pct=30

UNIT_TESTS += test-tone

.PHONY: lint-tone test-tone tone-rtl

# The unit's file lists must exist, or the test fails here rather than build without them
tone-rtl:
	@test -f rtl/tone/tone.f || { echo "test-tone: FAILED, rtl/tone/tone.f is missing"; exit 1; }
	@test -f rtl/tone/assert.f || { echo "test-tone: FAILED, rtl/tone/assert.f is missing"; exit 1; }

# Lint in mrs_top once the unit is part of it, and inside the testbench before that
lint-tone: tone-rtl
	@if grep -q 'rtl/tone/tone.f' $(RTL_F); then \
	  $(MAKE) --no-print-directory lint-tone-top; \
	else \
	  $(MAKE) --no-print-directory lint-tone-tb; \
	fi

.PHONY: lint-tone-top lint-tone-tb

lint-tone-top:
	$(call lint_unit,tone)

lint-tone-tb:
	@echo "== lint-tone: verilator -Wall and slang on tone inside tb_tone, as $(TOP) does not hold it yet"
	@mkdir -p $(BUILD)/lint
	@$(VERILATOR) --lint-only -Wall -Wno-fatal --timing rtl/lint/waivers.vlt $(TONE_SRC) \
	  --top-module tb_tone >$(BUILD)/lint/tone.verilator.log 2>&1 || \
	  { grep -A4 '^%Error' $(BUILD)/lint/tone.verilator.log; exit 1; }
	@! grep -A4 -E '^%(Warning|Error)[^:]*: rtl/tone/' $(BUILD)/lint/tone.verilator.log
	@$(SLANG) -q $(TONE_SRC) --top tb_tone >$(BUILD)/lint/tone.slang.log 2>&1 || \
	  { cat $(BUILD)/lint/tone.slang.log; exit 1; }
	@! grep -A3 -E '^rtl/tone/[^:]*:[0-9]+:[0-9]+: (warning|error)' $(BUILD)/lint/tone.slang.log
	@echo "== lint-tone: clean"

$(TONE_SIM): $(TONE_SRC) $(TONE_LISTS) $(TONE_DIR)/unit.mk | tone-rtl
	@echo "== tone: building the testbench"
	@mkdir -p $(TONE_BUILD)/obj
	$(VERILATOR) $(VL_SIM) -Wno-MULTITOP --top-module tb_tone -Mdir $(TONE_BUILD)/obj -o tb_tone \
	  $(TONE_SRC)

# Expected sums come from the NumPy integer version
$(TONE_BUILD)/unit/beats.txt: $(TONE_GEN)
	@echo "== tone: operations and expected sums"
	$(PYTHON) $(TONE_DIR)/tone_cases.py --cases $(TONE_CASES) --out $(TONE_BUILD)/unit

# Both runs write the same coverage file, so the run with gaps goes last and its
# coverage is the one kept
test-tone: $(TONE_SIM) $(TONE_BUILD)/unit/beats.txt
	@echo "== test-tone: table writes on every cycle"
	$(TONE_SIM) $(VL_RUN) +dir=$(TONE_BUILD)/unit $(TONE_ARGS_FULL)
	@echo "== test-tone: table writes with gaps"
	$(TONE_SIM) $(VL_RUN) +dir=$(TONE_BUILD)/unit $(TONE_ARGS_GAPS)
	@echo "== test-tone: passed"
