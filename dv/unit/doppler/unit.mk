# Doppler unit test and throughput measurement

DOPPLER_BUILD := $(BUILD)/doppler
DOPPLER_SIM   := $(DOPPLER_BUILD)/Vtb_doppler
DOPPLER_SRC   := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/doppler/doppler.f) \
                 $(ASSERT_SHARED) $(shell cat rtl/doppler/assert.f) \
                 dv/unit/doppler/tb_doppler.sv

UNIT_TESTS += test-doppler

.PHONY: test-doppler doppler-rate

$(DOPPLER_SIM): $(DOPPLER_SRC)
	@echo "== doppler: build testbench"
	@mkdir -p $(DOPPLER_BUILD)
	$(VERILATOR) $(VL_SIM) --top-module tb_doppler -Mdir $(DOPPLER_BUILD)/obj \
	  -o ../Vtb_doppler $(DOPPLER_SRC)

test-doppler: $(DOPPLER_SIM)
	@echo "== doppler: unit test"
	$(PYTHON) dv/unit/doppler/test_doppler.py --sim $(DOPPLER_SIM) --work $(DOPPLER_BUILD)/test \
	  --cases dv/tests/cases/doppler_cases.json --seed $(SEED) --run-args "$(VL_RUN)"

doppler-rate: $(DOPPLER_SIM)
	@echo "== doppler: cycles per tile, reads and writes sharing one beat per cycle"
	$(PYTHON) dv/unit/doppler/test_doppler.py --sim $(DOPPLER_SIM) --work $(DOPPLER_BUILD)/rate \
	  --rate --bus shared --seed $(SEED) --run-args "$(VL_RUN)"
	@echo "== doppler: cycles per tile, one read and one write beat per cycle"
	$(PYTHON) dv/unit/doppler/test_doppler.py --sim $(DOPPLER_SIM) --work $(DOPPLER_BUILD)/rate \
	  --rate --bus split --seed $(SEED) --run-args "$(VL_RUN)"
