# Ingest, range FFT and Doppler chain: unit tests and SQNR measurement

CHAIN_BUILD := $(BUILD)/chain
CHAIN_SIM   := $(CHAIN_BUILD)/Vtb_chain
CHAIN_SRC   := $(RTL_SHARED) $(RTL_MACROS) \
               $(shell cat rtl/ingest/ingest.f) $(shell cat rtl/range_fft/range_fft.f) \
               $(shell cat rtl/doppler/doppler.f) \
               $(ASSERT_SHARED) $(shell cat rtl/ingest/assert.f) \
               $(shell cat rtl/range_fft/assert.f) $(shell cat rtl/doppler/assert.f) \
               dv/unit/common/mrs_tb_pkg.sv dv/unit/common/mrs_tb_stream_src.sv \
               dv/unit/common/mrs_tb_mem.sv dv/unit/chain/tb_chain.sv

UNIT_TESTS += test-chain

.PHONY: sqnr test-chain

$(CHAIN_SIM): $(CHAIN_SRC)
	@echo "== chain: build testbench"
	@mkdir -p $(CHAIN_BUILD)
	$(VERILATOR) $(VL_SIM) --top-module tb_chain -Mdir $(CHAIN_BUILD)/obj -o ../Vtb_chain \
	  $(CHAIN_SRC)

# Samples at the stream port, through ingest at its reset settings, the range FFT and Doppler
sqnr: $(CHAIN_SIM)
	@echo "== chain: SQNR of a full-scale tone"
	$(PYTHON) dv/unit/chain/sqnr.py --sim $(CHAIN_SIM) --work $(CHAIN_BUILD)/run --run-args "$(VL_RUN)"

# BFP cases take their expected blocks from the reference model's encoder and
# decoder. The range-cube SQNR of full-scale tones through ingest follows the cases
test-chain: $(CHAIN_SIM) $(BUILD)/top/libmrs_model.so
	@echo "== chain: unit test"
	$(PYTHON) dv/unit/chain/chain_test.py --sim $(CHAIN_SIM) --work $(CHAIN_BUILD)/test \
	  --cases dv/tests/cases/chain.json --run-args "$(VL_RUN)" --model $(BUILD)/top/libmrs_model.so
	@echo "== chain: range-cube SQNR of full-scale tones through ingest"
	$(PYTHON) dv/unit/chain/range_sqnr.py --sim $(CHAIN_SIM) --work $(CHAIN_BUILD)/range_sqnr \
	  --run-args "$(VL_RUN)"
