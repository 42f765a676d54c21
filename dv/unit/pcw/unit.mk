# Point-cloud writer: lint of the unit alone and its testbench

UNIT_TESTS += test-pcw

PCW_BUILD := $(BUILD)/pcw
PCW_SEEDS := $(shell cat dv/tests/cases/pcw_seeds.txt)
PCW_LINT_F := rtl/pkg/mrs_pkg.sv rtl/if/mrs_hs_if.sv rtl/if/mrs_stage_if.sv \
              rtl/if/mrs_cfg_if.sv rtl/if/mrs_evt_if.sv rtl/if/mrs_wr_if.sv \
              rtl/common/mrs_fifo.sv -f rtl/pcw/pcw.f dv/unit/pcw/mrs_pcw_lint_top.sv

.PHONY: lint-pcw test-pcw

lint-pcw:
	@echo "== lint-pcw: verilator -Wall and slang"
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt $(PCW_LINT_F) --top-module mrs_pcw_lint_top
	$(SLANG) -q $(PCW_LINT_F) --top mrs_pcw_lint_top

$(PCW_BUILD)/Vtb_pcw: rtl/pcw/*.sv rtl/pcw/*.f rtl/pkg/mrs_pkg.sv rtl/if/*.sv rtl/common/mrs_fifo.sv \
                      rtl/assert/*.sv dv/unit/pcw/*
	@mkdir -p $(PCW_BUILD)
	$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps -f dv/unit/pcw/tb.f --top-module tb_pcw \
	  --Mdir $(PCW_BUILD) -o Vtb_pcw >$(PCW_BUILD)/build.log 2>&1 || \
	  (tail -40 $(PCW_BUILD)/build.log; exit 1)

test-pcw: lint-pcw $(PCW_BUILD)/Vtb_pcw
	@for seed in $(PCW_SEEDS); do \
	  echo "== test-pcw: seed $$seed"; \
	  $(PCW_BUILD)/Vtb_pcw $(filter-out +verilator+seed+%,$(VL_RUN)) +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
