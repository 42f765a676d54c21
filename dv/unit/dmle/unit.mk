# Elevation DML unit testbench

DMLE_DIR   := dv/unit/dmle
DMLE_BUILD := $(BUILD)/dmle
DMLE_SIM   := $(DMLE_BUILD)/obj/tb_dmle
DMLE_LIB   := $(BUILD)/top/libmrs_model.so
DMLE_CASES := dv/tests/cases/dmle_unit.json
DMLE_SRC   := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/dml/dml.f rtl/dmle/dmle.f) \
              $(ASSERT_SHARED) $(shell cat rtl/dml/assert.f rtl/dmle/assert.f) \
              $(DMLE_DIR)/tb_dmle.sv
DMLE_GEN   := $(DMLE_DIR)/dmle_cases.py dv/scenes/mrs_dmle_tables.py $(DMLE_CASES)

# Full rate with a reset in the random frames, then output stalls, gaps in the
# element stream and a reset about 55 detections in
DMLE_ARGS_FULL  := +elem_gap=0 +res_stall=0 +reset_after=30000
DMLE_ARGS_STALL := +elem_gap=10 +res_stall=30 +reset_after=4000

UNIT_TESTS += test-dmle

.PHONY: lint-dmle test-dmle

lint-dmle:
	$(call lint_unit,dmle)

$(DMLE_SIM): $(DMLE_SRC) $(DMLE_DIR)/unit.mk
	@echo "== dmle: building the testbench"
	@mkdir -p $(DMLE_BUILD)/obj
	$(VERILATOR) $(VL_SIM) -Wno-MULTITOP --top-module tb_dmle -Mdir $(DMLE_BUILD)/obj -o tb_dmle \
	  $(DMLE_SRC)

# Expected results come from the reference model
$(DMLE_BUILD)/unit/exp.txt: $(DMLE_GEN) $(DMLE_LIB)
	@echo "== dmle: cases and expected results"
	$(PYTHON) $(DMLE_DIR)/dmle_cases.py --model $(DMLE_LIB) --cases $(DMLE_CASES) \
	  --out $(DMLE_BUILD)/unit

# Both runs write the same coverage file, so the run with stalls goes last and
# its coverage is the one kept
test-dmle: $(DMLE_SIM) $(DMLE_BUILD)/unit/exp.txt
	@echo "== test-dmle: bit-exact run at full rate with a late reset"
	$(DMLE_SIM) $(VL_RUN) +dir=$(DMLE_BUILD)/unit $(DMLE_ARGS_FULL)
	@echo "== test-dmle: bit-exact run with stalls and a reset"
	$(DMLE_SIM) $(VL_RUN) +dir=$(DMLE_BUILD)/unit $(DMLE_ARGS_STALL)
	@echo "== test-dmle: passed"
