# Beamformer unit test

BF_BUILD := $(BUILD)/bf
BF_SIM   := $(BF_BUILD)/obj/Vtb_bf
BF_SRCS  := rtl/pkg/mrs_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
            $(sort $(wildcard rtl/common/*.sv)) \
            $(shell cat rtl/bf/bf.f) \
            rtl/assert/mrs_hs_chk.sv rtl/assert/mrs_fifo_chk.sv \
            rtl/assert/mrs_common_bind.sv $(shell cat rtl/bf/assert.f) \
            dv/unit/bf/tb_bf.sv
BF_GEN   := dv/unit/bf/bf_cases.py dv/unit/bf/bf_model.py

UNIT_TESTS += test-bf

.PHONY: test-bf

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
