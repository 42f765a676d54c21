# Point-cloud writer: lint of the unit alone and its testbench

UNIT_TESTS += test-pcw

PCW_BUILD := $(BUILD)/pcw
PCW_SEEDS := $(shell cat dv/tests/cases/pcw_seeds.txt)
PCW_SRCS  := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/pcw/pcw.f) \
             $(ASSERT_SHARED) $(shell cat rtl/pcw/assert.f) dv/unit/pcw/tb_pcw.sv

.PHONY: lint-pcw test-pcw

lint-pcw:
	$(call lint_unit,pcw)

$(PCW_BUILD)/Vtb_pcw: $(PCW_SRCS) dv/unit/pcw/unit.mk
	@mkdir -p $(PCW_BUILD)
	$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps $(PCW_SRCS) --top-module tb_pcw \
	  --Mdir $(PCW_BUILD) -o Vtb_pcw >$(PCW_BUILD)/build.log 2>&1 || \
	  (tail -40 $(PCW_BUILD)/build.log; exit 1)

test-pcw: lint-pcw $(PCW_BUILD)/Vtb_pcw
	@for seed in $(PCW_SEEDS); do \
	  echo "== test-pcw: seed $$seed"; \
	  $(PCW_BUILD)/Vtb_pcw $(filter-out +verilator+seed+%,$(VL_RUN)) +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
