# Injected tone: model check and SQNR from the NumPy integer version

TONE_MODEL := $(TOP_BUILD)/libmrs_model.so
TONE_PY    := OPENBLAS_NUM_THREADS=1 $(PYTHON)

# Runs in CI with the other model checks, outside the coverage builds
TOP_TESTS += tone-model-check

.PHONY: tone-model-check tone-sqnr

tone-model-check: $(TONE_MODEL)
	@echo "== tone-model-check: model tone, noise and CRC-32 against NumPy and zlib"
	$(TONE_PY) dv/model/tone_check.py $<

# Figure outside CI
tone-sqnr: $(TONE_MODEL)
	@echo "== tone-sqnr: generated tone against double precision"
	$(TONE_PY) dv/model/tone_sqnr.py $<
