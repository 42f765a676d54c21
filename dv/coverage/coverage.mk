# Line and branch coverage of the RTL from the unit and top-level tests

COV_BUILD := build/coverage
COV_UNITS := $(patsubst test-%,%,$(UNIT_TESTS))
COV_JOBS  := 2
COV_TOP   ?= 1
COV_SIM    = $(subst -j $(JOBS),-j $(COV_JOBS),$(VL_SIM)) --coverage-line \
             dv/coverage/mrs_cov_file.sv dv/coverage/mrs_cov_file.cpp

.PHONY: coverage coverage-units coverage-top coverage-top-run coverage-report

coverage: coverage-units coverage-top
	@$(MAKE) --no-print-directory coverage-report

# Each unit test rebuilt with coverage in a folder of its own. A failing test
# is noted and the run goes on
coverage-units:
	@rm -rf $(COV_BUILD)/data $(COV_BUILD)/failed.txt
	@mkdir -p $(COV_BUILD)/data
	@for unit in $(COV_UNITS); do \
	  echo "== coverage: test-$$unit"; \
	  echo "bind tb_$$unit mrs_cov_file u_cov_file ();" > $(COV_BUILD)/bind_$$unit.sv; \
	  $(MAKE) --no-print-directory test-$$unit BUILD=$(COV_BUILD)/units JOBS=$(COV_JOBS) \
	    VL_SIM='$(COV_SIM) $(COV_BUILD)/bind_'$$unit'.sv' \
	    VL_RUN='$(VL_RUN) +verilator+coverage+file+$(CURDIR)/$(COV_BUILD)/data/'$$unit'.dat' \
	    || echo "test-$$unit" >> $(COV_BUILD)/failed.txt; \
	done

# Top-level testbench rebuilt with line coverage alone, and the CI tests on it.
# The set-up code, which registers every coverage point, is compiled without
# optimization, because at -O1 and -O2 it alone took more than 25 minutes.
coverage-top:
ifeq ($(COV_TOP),1)
	@echo "== coverage: top-level tests"
	@mkdir -p $(COV_BUILD)/data
	@$(MAKE) --no-print-directory coverage-top-run BUILD=$(COV_BUILD) \
	  || echo "top-build" >> $(COV_BUILD)/failed.txt
else
	@echo "== coverage: top-level tests left out (COV_TOP=$(COV_TOP))"
endif

COV_TOP_SCENES = $(foreach test,$(sort $(patsubst late_config,resets,$(TOP_CI_TESTS))),\
                   $(TOP_SCENES)/$(test)/scene.txt)

coverage-top-run: $(COV_TOP_SCENES)
	@mkdir -p $(TOP_BUILD)/line
	@echo "== coverage: building the top-level testbench"
	$(VERILATOR) $(subst -O2,,$(TOP_VL_FLAGS)) --coverage-line -MAKEFLAGS "OPT_SLOW=-O0" \
	  -Mdir $(TOP_BUILD)/line -o mrs_top_tb \
	  $(abspath $(TOP_HARNESS_SRC) $(TOP_MODEL_SRC)) >$(TOP_BUILD)/line.log 2>&1 || \
	  (tail -30 $(TOP_BUILD)/line.log; exit 1)
	@for test in $(TOP_CI_TESTS); do \
	  scene=$$test; [ $$test = late_config ] && scene=resets; \
	  echo "== coverage: top-$$test"; \
	  $(TOP_BUILD)/line/mrs_top_tb +test=$$test +scene=$(TOP_SCENES)/$$scene $(TOP_RUN_FLAGS) \
	    +coverage=$(CURDIR)/$(COV_BUILD)/data/top_$$test.dat >$(TOP_BUILD)/$$test.log 2>&1 \
	    || echo "top-$$test" >> $(CURDIR)/$(COV_BUILD)/failed.txt; \
	  tail -1 $(TOP_BUILD)/$$test.log; \
	done

coverage-report:
	@echo "== coverage: merging $$(ls $(COV_BUILD)/data/*.dat 2>/dev/null | wc -l) data files"
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat
	verilator_coverage --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat >/dev/null
	$(PYTHON) dv/coverage/report.py $(COV_BUILD)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --sources $(RTL_F) \
	  --failed $(COV_BUILD)/failed.txt --out $(COV_BUILD)/report.txt
