# Memory engine unit test

MEM_BUILD := $(BUILD)/mem
MEM_SIM   := $(MEM_BUILD)/obj/Vtb_mem
MEM_CASES := dv/tests/cases/mem_seeds.txt
MEM_SRCS  := $(RTL_SHARED) $(RTL_MACROS) $(shell cat rtl/mem/mem.f) \
             $(ASSERT_SHARED) $(shell cat rtl/mem/assert.f) \
             dv/unit/mem/mem_tb_pkg.sv dv/unit/mem/mem_axi_model.sv \
             dv/unit/mem/mem_wr_client.sv dv/unit/mem/mem_rd_client.sv \
             dv/unit/mem/tb_mem.sv

UNIT_TESTS += test-mem

.PHONY: test-mem soak-mem lint-mem

$(MEM_SIM): $(MEM_SRCS) dv/unit/mem/unit.mk
	@echo "== mem: build"
	@mkdir -p $(MEM_BUILD)
	$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps --top-module tb_mem -Mdir $(MEM_BUILD)/obj \
	  $(MEM_SRCS)

# Each line of the case file runs one test on its own seed; the refusal, reset
# and signature tests of both formats turn off the assertion that flags refused
# requests
test-mem: $(MEM_SIM)
	@echo "== mem: run"
	@grep -v '^#' $(MEM_CASES) | while read test seed cycles; do \
	  extra=""; \
	  case "$$test" in *refusal|*reset|*signature) extra=+mrs_mem_refusal_expected;; esac; \
	  echo "== mem: $$test, seed $$seed, $$cycles cycles"; \
	  $(MEM_SIM) $(VL_RUN) +verilator+seed+$$seed +test=$$test +cycles=$$cycles $$extra \
	    || exit 1; \
	done

# Longer runs on more seeds, outside the CI set
MEM_SOAK_SEEDS  ?= 11 12 13 14 15 16 17 18
MEM_SOAK_CYCLES ?= 400000

soak-mem: $(MEM_SIM)
	@echo "== mem: soak"
	@for seed in $(MEM_SOAK_SEEDS); do \
	  for test in traffic refusal reset bfp_traffic bfp_refusal bfp_reset; do \
	    extra=""; \
	    case "$$test" in *refusal|*reset|*signature) extra=+mrs_mem_refusal_expected;; esac; \
	    echo "== mem: $$test, seed $$seed, $(MEM_SOAK_CYCLES) cycles"; \
	    $(MEM_SIM) $(VL_RUN) +verilator+seed+$$seed +test=$$test +cycles=$(MEM_SOAK_CYCLES) \
	      $$extra || exit 1; \
	  done; \
	done

# Lint of the engine in its place in the top
lint-mem:
	$(call lint_unit,mem)
