# Range FFT unit test

UNIT_TESTS += test-range_fft

RANGE_FFT_BUILD := $(BUILD)/range_fft
RANGE_FFT_DIR   := dv/unit/range_fft
RANGE_FFT_FILES := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/range_fft/range_fft.f) \
                   $(ASSERT_SHARED) $(shell cat rtl/range_fft/assert.f) \
                   dv/unit/common/mrs_tb_stream_src.sv $(RANGE_FFT_DIR)/tb_range_fft.sv

.PHONY: lint-range_fft test-range_fft

# Lint of the unit in its place in the top
lint-range_fft:
	$(call lint_unit,range_fft)

test-range_fft: lint-range_fft $(BUILD)/top/libmrs_model.so
	@echo "== test-range_fft: stimulus"
	@mkdir -p $(RANGE_FFT_BUILD)
	$(PYTHON) $(RANGE_FFT_DIR)/range_fft_test.py gen dv/tests/cases/range_fft.json $(RANGE_FFT_BUILD)/stim.txt
	@echo "== test-range_fft: build"
	$(VERILATOR) $(VL_SIM) --top-module tb_range_fft -Mdir $(RANGE_FFT_BUILD)/obj -o tb_range_fft \
	  $(RANGE_FFT_FILES) > $(RANGE_FFT_BUILD)/build.log 2>&1 || (cat $(RANGE_FFT_BUILD)/build.log; exit 1)
	@echo "== test-range_fft: run"
	$(RANGE_FFT_BUILD)/obj/tb_range_fft $(VL_RUN) +stim=$(RANGE_FFT_BUILD)/stim.txt \
	  +out=$(RANGE_FFT_BUILD)/dump.txt +seed=$(SEED)
	@echo "== test-range_fft: check"
	$(PYTHON) $(RANGE_FFT_DIR)/range_fft_test.py check $(RANGE_FFT_BUILD)/stim.txt $(RANGE_FFT_BUILD)/dump.txt \
	  $(BUILD)/top/libmrs_model.so
