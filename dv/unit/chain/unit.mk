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

# The range-cube SQNR test has a build and a top module of its own, so that it
# can run beside test-chain in the coverage run
CHAIN_SQNR_BUILD := $(BUILD)/chain_sqnr
CHAIN_SQNR_SIM   := $(CHAIN_SQNR_BUILD)/Vtb_chain_sqnr

UNIT_TESTS += test-chain test-chain_sqnr

.PHONY: sqnr test-chain test-chain_sqnr

$(CHAIN_SIM): $(CHAIN_SRC)
	@echo "== chain: build testbench"
	@mkdir -p $(CHAIN_BUILD)
	$(VERILATOR) $(VL_SIM) --top-module tb_chain -Mdir $(CHAIN_BUILD)/obj -o ../Vtb_chain \
	  $(CHAIN_SRC)

$(CHAIN_SQNR_SIM): $(CHAIN_SRC) dv/unit/chain/tb_chain_sqnr.sv
	@echo "== chain_sqnr: build testbench"
	@mkdir -p $(CHAIN_SQNR_BUILD)
	$(VERILATOR) $(VL_SIM) --top-module tb_chain_sqnr -Mdir $(CHAIN_SQNR_BUILD)/obj \
	  -o ../Vtb_chain_sqnr $(CHAIN_SRC) dv/unit/chain/tb_chain_sqnr.sv

# Samples at the stream port, through ingest at its reset settings, the range FFT and Doppler
sqnr: $(CHAIN_SIM)
	@echo "== chain: SQNR of a full-scale tone"
	$(PYTHON) dv/unit/chain/sqnr.py --sim $(CHAIN_SIM) --work $(CHAIN_BUILD)/run --run-args "$(VL_RUN)"

# BFP cases take their expected blocks from the reference model's encoder and decoder
test-chain: $(CHAIN_SIM) $(BUILD)/top/libmrs_model.so
	@echo "== chain: unit test"
	$(PYTHON) dv/unit/chain/chain_test.py --sim $(CHAIN_SIM) --work $(CHAIN_BUILD)/test \
	  --cases dv/tests/cases/chain.json --run-args "$(VL_RUN)" --model $(BUILD)/top/libmrs_model.so

test-chain_sqnr: $(CHAIN_SQNR_SIM)
	@echo "== chain_sqnr: range-cube SQNR of full-scale tones through ingest"
	$(PYTHON) dv/unit/chain/range_sqnr.py --sim $(CHAIN_SQNR_SIM) --work $(CHAIN_SQNR_BUILD)/run \
	  --run-args "$(VL_RUN)"
