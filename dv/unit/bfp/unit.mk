# BFP encoder and decoder unit test

UNIT_TESTS += test-bfp

BFP_BUILD := $(BUILD)/bfp
BFP_DIR   := dv/unit/bfp
BFP_MODEL := $(BUILD)/top/libmrs_model.so
BFP_FILES := $(RTL_SHARED) $(ASSERT_SHARED) dv/unit/common/mrs_tb_stream_src.sv \
             $(BFP_DIR)/tb_bfp_enc_port.sv $(BFP_DIR)/tb_bfp.sv

.PHONY: test-bfp

test-bfp: $(BFP_MODEL)
	@echo "== test-bfp: stimulus"
	@mkdir -p $(BFP_BUILD)
	$(PYTHON) $(BFP_DIR)/bfp_test.py gen dv/tests/cases/bfp.json $(BFP_BUILD)/stim.txt
	@echo "== test-bfp: build"
	$(VERILATOR) $(VL_SIM) --top-module tb_bfp -Mdir $(BFP_BUILD)/obj -o tb_bfp \
	  $(BFP_FILES) > $(BFP_BUILD)/build.log 2>&1 || (cat $(BFP_BUILD)/build.log; exit 1)
	@echo "== test-bfp: run"
	$(BFP_BUILD)/obj/tb_bfp $(VL_RUN) +stim=$(BFP_BUILD)/stim.txt \
	  +out=$(BFP_BUILD)/dump.txt +seed=$(SEED)
	@echo "== test-bfp: check against the reference model"
	$(PYTHON) $(BFP_DIR)/bfp_test.py check $(BFP_BUILD)/stim.txt $(BFP_BUILD)/dump.txt $(BFP_MODEL)
