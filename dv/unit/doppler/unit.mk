# Doppler unit test and throughput measurement

DOPPLER_BUILD := $(BUILD)/doppler
DOPPLER_SIM   := $(DOPPLER_BUILD)/Vtb_doppler
DOPPLER_MODEL := $(BUILD)/top/libmrs_model.so
DOPPLER_SRC   := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/doppler/doppler.f) \
                 $(ASSERT_SHARED) $(shell cat rtl/doppler/assert.f) \
                 dv/unit/common/mrs_tb_pkg.sv dv/unit/common/mrs_tb_mem.sv dv/unit/doppler/tb_doppler.sv

UNIT_TESTS += test-doppler

.PHONY: test-doppler doppler-rate doppler-rate-bfp

$(DOPPLER_SIM): $(DOPPLER_SRC)
	@echo "== doppler: build testbench"
	@mkdir -p $(DOPPLER_BUILD)
	$(VERILATOR) $(VL_SIM) --top-module tb_doppler -Mdir $(DOPPLER_BUILD)/obj \
	  -o ../Vtb_doppler $(DOPPLER_SRC)

# BFP frames take their expected blocks from the reference model's encoder and decoder
test-doppler: $(DOPPLER_SIM) $(DOPPLER_MODEL)
	@echo "== doppler: unit test"
	$(PYTHON) dv/unit/doppler/test_doppler.py --sim $(DOPPLER_SIM) --work $(DOPPLER_BUILD)/test \
	  --cases dv/tests/cases/doppler_cases.json --seed $(SEED) --run-args "$(VL_RUN)" \
	  --model $(DOPPLER_MODEL)

doppler-rate: $(DOPPLER_SIM)
	@echo "== doppler: cycles per tile, reads and writes sharing one beat per cycle"
	$(PYTHON) dv/unit/doppler/test_doppler.py --sim $(DOPPLER_SIM) --work $(DOPPLER_BUILD)/rate \
	  --rate --bus shared --seed $(SEED) --run-args "$(VL_RUN)"
	@echo "== doppler: cycles per tile, one read and one write beat per cycle"
	$(PYTHON) dv/unit/doppler/test_doppler.py --sim $(DOPPLER_SIM) --work $(DOPPLER_BUILD)/rate \
	  --rate --bus split --seed $(SEED) --run-args "$(VL_RUN)"

doppler-rate-bfp: $(DOPPLER_SIM)
	@echo "== doppler: BFP cycles per 4,096 samples, reads and writes sharing one beat per cycle"
	$(PYTHON) dv/unit/doppler/test_doppler.py --sim $(DOPPLER_SIM) --work $(DOPPLER_BUILD)/rate \
	  --rate --format bfp --bus shared --seed $(SEED) --run-args "$(VL_RUN)"
	@echo "== doppler: BFP cycles per 4,096 samples, one read and one write beat per cycle"
	$(PYTHON) dv/unit/doppler/test_doppler.py --sim $(DOPPLER_SIM) --work $(DOPPLER_BUILD)/rate \
	  --rate --format bfp --bus split --seed $(SEED) --run-args "$(VL_RUN)"

# Lint of the unit and its checker in their place in the top
.PHONY: lint-doppler

lint-doppler:
	$(call lint_unit,doppler)
