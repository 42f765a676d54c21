# Velocity disambiguation: model check and accuracy figures from the reference model

VEL_MODEL := $(TOP_BUILD)/libmrs_model.so
VEL_PY    := OPENBLAS_NUM_THREADS=1 $(PYTHON)

# Runs in CI with the other model checks, outside the coverage builds
TOP_TESTS += vel-model-check

.PHONY: vel-model-check

vel-model-check: $(VEL_MODEL)
	@echo "== vel-model-check: model against the integer NumPy version"
	$(VEL_PY) dv/model/vel_check.py $<

# Accuracy figures from the model, outside CI
VEL_TRIALS ?= 2000

.PHONY: vel-wrap vel-wrap-bfp vel-strong vel-dml-single vel-dml-pair vel-figures

vel-wrap vel-wrap-bfp vel-strong vel-dml-single vel-dml-pair: vel-%: $(VEL_MODEL)
	@echo "== vel-$*: velocity disambiguation accuracy"
	$(VEL_PY) dv/model/vel_accuracy.py $* $< --trials $(VEL_TRIALS)

vel-figures: vel-wrap vel-wrap-bfp vel-strong vel-dml-single vel-dml-pair
