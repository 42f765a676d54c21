# CFAR unit test

CFAR_BUILD := $(BUILD)/cfar
CFAR_SIM   := $(CFAR_BUILD)/obj/Vtb_cfar
CFAR_SRCS  := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/cfar/cfar.f) \
              $(ASSERT_SHARED) $(shell cat rtl/cfar/assert.f) \
              dv/unit/cfar/tb_cfar.sv

UNIT_TESTS += test-cfar

.PHONY: lint-cfar test-cfar test-cfar-full

lint-cfar:
	$(call lint_unit,cfar)

$(CFAR_SIM): $(CFAR_SRCS) dv/unit/cfar/unit.mk
	@echo "== cfar: build"
	@mkdir -p $(CFAR_BUILD)
	$(VERILATOR) $(VL_SIM) --top-module tb_cfar -Mdir $(CFAR_BUILD)/obj $(CFAR_SRCS)

$(CFAR_BUILD)/%.frames: dv/tests/cases/cfar_%.json dv/unit/cfar/cfar_cases.py dv/unit/cfar/cfar_model.py
	@echo "== cfar: frames and expected lists for $*"
	@mkdir -p $(CFAR_BUILD)
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/cfar/cfar_cases.py $< $@

# Frames with velocity disambiguation off, then frames with the feature on
# against a stand-in of the velocity unit, then frames with the tone on
test-cfar: $(CFAR_SIM) $(CFAR_BUILD)/ci.frames $(CFAR_BUILD)/vel.frames $(CFAR_BUILD)/tone.frames
	@echo "== cfar: run"
	$(CFAR_SIM) +frames=$(CFAR_BUILD)/ci.frames $(VL_RUN)
	@echo "== cfar: velocity pass run"
	$(CFAR_SIM) +frames=$(CFAR_BUILD)/vel.frames $(VL_RUN)
	@echo "== cfar: tone cell and generated frame run"
	$(CFAR_SIM) +frames=$(CFAR_BUILD)/tone.frames $(VL_RUN)

# Full-size maps and overflow, outside the CI set
test-cfar-full: $(CFAR_SIM) $(CFAR_BUILD)/full.frames
	@echo "== cfar: full-size run"
	$(CFAR_SIM) +frames=$(CFAR_BUILD)/full.frames $(VL_RUN)
