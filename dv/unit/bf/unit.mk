# Beamformer unit test

BF_BUILD := $(BUILD)/bf
BF_SIM   := $(BF_BUILD)/obj/Vtb_bf
BF_SRCS  := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/bf/bf.f) \
            $(ASSERT_SHARED) $(shell cat rtl/bf/assert.f) \
            dv/unit/bf/tb_bf.sv
BF_GEN   := dv/unit/bf/bf_cases.py dv/unit/bf/bf_model.py

UNIT_TESTS += test-bf

.PHONY: lint-bf test-bf test-bf-log2

lint-bf:
	$(call lint_unit,bf)

$(BF_SIM): $(BF_SRCS) dv/unit/bf/unit.mk
	@echo "== bf: build"
	@mkdir -p $(BF_BUILD)
	$(VERILATOR) $(VL_SIM) --top-module tb_bf -Mdir $(BF_BUILD)/obj $(BF_SRCS)

$(BF_BUILD)/vectors/params.txt: dv/tests/cases/bf.json $(BF_GEN)
	@echo "== bf: detections and expected results"
	$(PYTHON) dv/unit/bf/bf_cases.py $< $(BF_BUILD)/vectors

test-bf: $(BF_SIM) $(BF_BUILD)/vectors/params.txt
	@echo "== bf: run"
	$(BF_SIM) +dir=$(BF_BUILD)/vectors $(VL_RUN)
	@echo "== bf: double-precision checks"
	$(PYTHON) dv/unit/bf/bf_check.py $(BF_BUILD)/vectors

# Log2 table of the SNR against the model, both widths in use
BF_LOG2_SIM  := $(BF_BUILD)/log2_obj/Vtb_log2
BF_LOG2_SRCS := rtl/pkg/mrs_pkg.sv rtl/common/mrs_log2.sv dv/unit/bf/tb_log2.sv

$(BF_LOG2_SIM): $(BF_LOG2_SRCS) dv/unit/bf/unit.mk
	@echo "== bf: log2 build"
	@mkdir -p $(BF_BUILD)
	$(VERILATOR) $(VL_SIM) --top-module tb_log2 -Mdir $(BF_BUILD)/log2_obj $(BF_LOG2_SRCS)

$(BF_BUILD)/log2/log2.txt: dv/unit/bf/log2_cases.py dv/unit/bf/bf_model.py
	@echo "== bf: log2 values and expected logs"
	$(PYTHON) dv/unit/bf/log2_cases.py $(BF_BUILD)/log2

test-bf-log2: $(BF_LOG2_SIM) $(BF_BUILD)/log2/log2.txt
	@echo "== bf: log2 run"
	$(BF_LOG2_SIM) +dir=$(BF_BUILD)/log2 $(VL_RUN)

test-bf: test-bf-log2
