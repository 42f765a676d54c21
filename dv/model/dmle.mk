# Elevation DML: model check and accuracy figures from the reference model

DMLE_MODEL := $(TOP_BUILD)/libmrs_model.so
DMLE_PY    := OPENBLAS_NUM_THREADS=1 $(PYTHON)

UNIT_TESTS += dmle-model-check

.PHONY: dmle-tables dmle-model-check dmle-psnr dmle-single dmle-pair dmle-single-bfp \
        dmle-pair-bfp dmle-single-ddm dmle-pair-ddm dmle-thresholds dmle-figures

dmle-tables:
	@echo "== dmle-tables: gains and degenerate pairs of the shipped columns"
	$(PYTHON) dv/scenes/mrs_dmle_tables.py

dmle-model-check: $(DMLE_MODEL)
	@echo "== dmle-model-check: model against the integer NumPy datapath"
	$(DMLE_PY) dv/model/dmle_check.py $<

dmle-psnr dmle-single dmle-pair dmle-single-bfp dmle-pair-bfp dmle-single-ddm dmle-pair-ddm \
dmle-thresholds: dmle-%: $(DMLE_MODEL)
	@echo "== dmle-$*: elevation DML accuracy"
	$(DMLE_PY) dv/model/dmle_accuracy.py $* $<

dmle-figures: dmle-psnr dmle-single dmle-pair dmle-single-bfp dmle-pair-bfp dmle-single-ddm \
              dmle-pair-ddm dmle-thresholds
