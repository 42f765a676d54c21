# Self-test fault detection

# Generated frames of every mode with expected signatures from the model. The
# test also runs in CI, where it must pass on the product
TOP_CI_TESTS += selftest
TOP_TESTS    += top-selftest

.PHONY: top-selftest fault-detect

$(TOP_SCENES)/selftest/scene.txt: $(TOP_CASES)/selftest.json $(TOP_TONE_SCENE_SRC)
	$(PYTHON) dv/scenes/mrs_tone_scene.py $< $(dir $@)

top-selftest: top-build $(TOP_SCENES)/selftest/scene.txt
	$(call top_run,selftest,selftest,)

# Mutant rows of the datapath units against the block's own self-test, outside
# CI. Each row builds the whole testbench, so a row takes minutes
FAULT_UNITS   ?= ingest range_fft doppler cfar snap bf dml dmle
FAULT_JOBS    ?= 2
FAULT_TIMEOUT ?= 1800

fault-detect:
	@echo "== fault-detect: units $(FAULT_UNITS), $(FAULT_JOBS) jobs"
	$(PYTHON) dv/mutants/selftest.py --units $(FAULT_UNITS) --jobs $(FAULT_JOBS) \
	  --timeout $(FAULT_TIMEOUT) --work $(BUILD)/fault-detect
