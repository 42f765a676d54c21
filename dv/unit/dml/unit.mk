# DML1 and DML2 unit testbench and accuracy runs

DML_DIR   := dv/unit/dml
DML_BUILD := $(BUILD)/dml
DML_SIM   := $(DML_BUILD)/obj/tb_dml
DML_SRC   := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/dml/dml.f) \
             $(ASSERT_SHARED) $(shell cat rtl/dml/assert.f) \
             $(DML_DIR)/tb_dml.sv
DML_PY    := $(PYTHON) $(DML_DIR)/dml_scenes.py

UNIT_TESTS += test-dml

.PHONY: lint-dml test-dml dml-psnr dml-single dml-pair dml-sweep dml-measure dml-thresholds

lint-dml:
	$(call lint_unit,dml)

$(DML_SIM): $(DML_SRC)
	@echo "== dml: building the testbench"
	@mkdir -p $(DML_BUILD)/obj
	$(VERILATOR) $(VL_SIM) -Wno-MULTITOP --top-module tb_dml -Mdir $(DML_BUILD)/obj -o tb_dml \
	  $(DML_SRC)

$(DML_BUILD)/tbl5.txt: $(DML_DIR)/dml_tables.py $(DML_DIR)/dml_model.py dv/tests/cases/dml.json
	@mkdir -p $(DML_BUILD)
	$(PYTHON) $(DML_DIR)/dml_tables.py --dir-out $(DML_BUILD)/tbl5.txt \
	  --pair-out $(DML_BUILD)/tbl6.txt

# Run one scene set: $(1) kind, $(2) testbench options
define dml_run
	@mkdir -p $(DML_BUILD)/$(1)
	$(DML_PY) build $(1) --out $(DML_BUILD)/$(1)
	cp $(DML_BUILD)/tbl5.txt $(DML_BUILD)/tbl6.txt $(DML_BUILD)/$(1)/
	$(DML_SIM) $(VL_RUN) +dir=$(DML_BUILD)/$(1) $(2)
endef

# The run ends near 361,000 cycles, and a watchdog of 1,000,000 cycles stops a
# hung copy of the design long before the default of 5,000,000
test-dml: $(DML_SIM) $(DML_BUILD)/tbl5.txt
	@echo "== test-dml: bit-exact run with backpressure"
	$(call dml_run,unit,+elem_gap=20 +res1_stall=30 +res2_stall=50 +reset_after=2000 +timeout=1000000)
	@echo "== test-dml: passed"

dml-psnr: $(DML_SIM) $(DML_BUILD)/tbl5.txt
	$(call dml_run,psnr,+dump)
	$(DML_PY) measure psnr --out $(DML_BUILD)/psnr

dml-single: $(DML_SIM) $(DML_BUILD)/tbl5.txt
	$(call dml_run,single,+dump)
	$(DML_PY) measure single --out $(DML_BUILD)/single

dml-pair: $(DML_SIM) $(DML_BUILD)/tbl5.txt
	$(call dml_run,pair,+dump)
	$(DML_PY) measure pair --out $(DML_BUILD)/pair

dml-sweep: $(DML_SIM) $(DML_BUILD)/tbl5.txt
	$(call dml_run,sweep,+dump)
	$(DML_PY) measure sweep --out $(DML_BUILD)/sweep

dml-measure: dml-psnr dml-single dml-pair dml-sweep

dml-thresholds:
	$(PYTHON) $(DML_DIR)/dml_thresholds.py
