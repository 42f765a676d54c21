# Snapshot fetch unit test

SNAP_BUILD := $(BUILD)/snap
SNAP_SIM   := $(SNAP_BUILD)/obj/Vtb_snap
SNAP_SRCS  := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/snap/snap.f) \
              $(ASSERT_SHARED) $(shell cat rtl/snap/assert.f) \
              dv/unit/snap/tb_snap.sv
SNAP_GEN   := dv/unit/snap/snap_cases.py dv/unit/snap/snap_model.py
SNAP_CASES := dv/tests/cases/snap.json dv/tests/cases/snap_vel.json dv/tests/cases/snap_tone.json
SNAP_LIB   := $(BUILD)/top/libmrs_model.so

UNIT_TESTS += test-snap

.PHONY: lint-snap test-snap

lint-snap:
	$(call lint_unit,snap)

$(SNAP_SIM): $(SNAP_SRCS) dv/unit/snap/unit.mk
	@echo "== snap: build"
	@mkdir -p $(SNAP_BUILD)
	$(VERILATOR) $(VL_SIM) --top-module tb_snap -Mdir $(SNAP_BUILD)/obj $(SNAP_SRCS)

# Expected elements come from the reference model's BFP decoder, DDM
# demultiplexer and calibration, and from the unit's own model of the velocity
# rotation. The frames of both case files run in one simulation.
$(SNAP_BUILD)/vectors/script.txt: $(SNAP_CASES) $(SNAP_GEN) $(SNAP_LIB)
	@echo "== snap: frames and expected elements"
	$(PYTHON) dv/unit/snap/snap_cases.py $(SNAP_CASES) $(SNAP_BUILD)/vectors $(SNAP_LIB)

test-snap: lint-snap $(SNAP_SIM) $(SNAP_BUILD)/vectors/script.txt
	@echo "== snap: run"
	$(SNAP_SIM) +dir=$(SNAP_BUILD)/vectors $(VL_RUN)
