# Ingest unit test

UNIT_TESTS += test-ingest

INGEST_BUILD := $(BUILD)/ingest
INGEST_DIR   := dv/unit/ingest
INGEST_FILES := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/ingest/ingest.f) \
                $(ASSERT_SHARED) $(shell cat rtl/ingest/assert.f) \
                $(INGEST_DIR)/tb_ingest.sv

.PHONY: test-ingest

test-ingest:
	@echo "== test-ingest: stimulus"
	@mkdir -p $(INGEST_BUILD)
	$(PYTHON) $(INGEST_DIR)/ingest_test.py gen dv/tests/cases/ingest.json $(INGEST_BUILD)/stim.txt \
	  $(INGEST_BUILD)/configs.txt
	@echo "== test-ingest: build"
	$(VERILATOR) $(VL_SIM) --top-module tb_ingest -Mdir $(INGEST_BUILD)/obj -o tb_ingest \
	  $(INGEST_FILES) > $(INGEST_BUILD)/build.log 2>&1 || (cat $(INGEST_BUILD)/build.log; exit 1)
	@echo "== test-ingest: run"
	$(INGEST_BUILD)/obj/tb_ingest $(VL_RUN) +stim=$(INGEST_BUILD)/stim.txt +cfg=$(INGEST_BUILD)/configs.txt \
	  +out=$(INGEST_BUILD)/dump.txt +seed=$(SEED)
	@echo "== test-ingest: check"
	$(PYTHON) $(INGEST_DIR)/ingest_test.py check $(INGEST_BUILD)/stim.txt $(INGEST_BUILD)/configs.txt \
	  $(INGEST_BUILD)/dump.txt
