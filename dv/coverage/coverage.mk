# Line, branch and cover point coverage of the RTL from the CI tests

COV_BUILD  := $(BUILD)/coverage
COV_UNITS  ?= $(patsubst test-%,%,$(UNIT_TESTS))
COV_TOP    ?= 1
COV_JOBS   ?= $(JOBS)
COV_DATA   := $(COV_BUILD)/data
COV_FAILED := $(COV_BUILD)/failed.txt
COV_COVERS := $(filter %_cover.sv,$(shell cat dv/coverage/cover.f))
COV_SRC    := $(wildcard dv/coverage/*.sv) dv/coverage/cover.f dv/coverage/coverage.vlt
COV_FLAGS  := --coverage-line --coverage-user --output-split-cfuncs 2000 \
              dv/coverage/coverage.vlt -f dv/coverage/cover.f

# Unit builds compile on one thread each, and the unit jobs share COV_JOBS
COV_SIM    = $(subst -j $(JOBS),-j 1,$(VL_SIM)) $(COV_FLAGS) \
             dv/coverage/mrs_cov_file.sv dv/coverage/mrs_cov_file.cpp

# Tests of "make test" with no RTL coverage of their own run as they are
COV_TOP_TESTS := $(if $(filter 1,$(COV_TOP)),$(TOP_CI_TESTS))
COV_PLAIN     := $(if $(filter 1,$(COV_TOP)),\
                   $(filter-out $(addprefix top-,$(TOP_CI_TESTS)),$(TOP_TESTS)))

COV_TOP_OBJ  := $(COV_BUILD)/top/obj
COV_TOP_SIM  := $(COV_TOP_OBJ)/mrs_top_tb
COV_TOP_SRC  := $(TOP_HARNESS_SRC) $(TOP_MODEL_SRC)

COV_JOBS_ALL := $(addprefix cov-top-,$(COV_TOP_TESTS)) $(addprefix cov-unit-,$(COV_UNITS)) \
                $(addprefix cov-plain-,$(COV_PLAIN))
COV_PASSED   := $(COV_BUILD)/passed
COV_KNOWN    := $(COV_BUILD)/known

# Measured jobs, longest first. The tests spend nearly all their time in the
# RTL, and a long one that starts late sets the end of the run. Jobs that are
# not listed, such as new tests, start after the longest ones, because their
# length is not known yet
COV_LONGEST := top-ddm_geometry top-resets top-bfp_geometry top-bfp_errors top-ddm_errors \
               top-dmle_errors top-dmle_frames top-dmle_lengths
COV_SHORTER := top-resets_ddm top-geometry top-resets_bfp top-resets_dmle unit-ctrl top-errors \
               top-frames top-ring_full top-dmle_switch top-late_config top-aborts \
               top-ddm_late_commit top-bfp_switch unit-doppler top-stall unit-pcw top-ddm_switch \
               unit-range_fft unit-dml unit-mem unit-chain unit-dmle unit-snap unit-bfp unit-cfar \
               unit-ingest unit-bf plain-top-model plain-dmle-model-check
COV_LISTED  := $(addprefix cov-,$(COV_LONGEST) $(COV_SHORTER))
COV_ORDER   := $(filter $(COV_JOBS_ALL),$(addprefix cov-,$(COV_LONGEST))) \
               $(filter-out $(COV_LISTED),$(COV_JOBS_ALL)) \
               $(filter $(COV_JOBS_ALL),$(addprefix cov-,$(COV_SHORTER)))

# Scenes and model libraries that the jobs share, made once before any job starts
COV_SCENES  := $(sort $(foreach test,$(COV_TOP_TESTS),\
                 $(TOP_SCENES)/$(or $(TOP_SCENE_$(test)),$(test))/scene.txt))
COV_MODEL   := $(COV_BUILD)/units/top/libmrs_model.so

.PHONY: coverage coverage-prepare coverage-run coverage-report coverage-top-build $(COV_JOBS_ALL)

# Every test runs once, in parallel, and the report decides. A job counts as
# passed only when it leaves its mark, so a job that never ran counts as failed
coverage:
	@echo "== coverage: units $(COV_UNITS), top-level tests $(or $(COV_TOP_TESTS),none), $(COV_JOBS) jobs"
	@rm -rf $(COV_DATA) $(COV_FAILED) $(COV_PASSED) $(COV_KNOWN) $(COV_BUILD)/units
	@mkdir -p $(COV_DATA) $(COV_PASSED) $(COV_KNOWN)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -j $(COV_JOBS) coverage-prepare || echo "coverage-prepare" >> $(COV_FAILED); \
	echo "== coverage: builds, scenes and models ready in $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory -k -j $(COV_JOBS) -O coverage-run || echo "coverage-run" >> $(COV_FAILED); \
	echo "== coverage: tests done in $$(( $$(date +%s) - start )) s"; \
	report=passed; $(MAKE) --no-print-directory coverage-report || report=failed; \
	jobs=$(words $(COV_JOBS_ALL)); passed=$$(ls $(COV_PASSED) | wc -l); known=$$(ls $(COV_KNOWN) | wc -l); \
	if [ $$report = passed ]; then passed=$$((passed + 1)); fi; \
	if [ $$known -gt 0 ]; then echo "coverage: $$known known failures, not counted"; fi; \
	echo "coverage: $$passed passed, $$((jobs + 1 - known - passed)) failed"; \
	test $$report = passed && test $$((passed + known)) -eq $$((jobs + 1))

coverage-prepare: $(if $(COV_TOP_TESTS),$(COV_TOP_SIM) $(COV_SCENES)) $(COV_MODEL) \
                  $(if $(COV_PLAIN),$(TOP_BUILD)/libmrs_model.so)

# Reference model for the unit tests, which would otherwise each build it in
# the same folder at the same time
$(COV_MODEL): $(TOP_MODEL_SRC) $(TOP_HEADERS)
	@$(MAKE) --no-print-directory BUILD=$(COV_BUILD)/units $@

coverage-run: $(COV_ORDER)

# One unit test rebuilt with coverage in a folder of its own. A failure is noted
# and the other tests go on
$(addprefix cov-unit-,$(COV_UNITS)): cov-unit-%:
	@echo "== coverage: test-$*"
	@mkdir -p $(COV_BUILD)/units
	@echo "bind tb_$* mrs_cov_file u_cov_file ();" > $(COV_BUILD)/units/bind_$*.sv
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory test-$* BUILD=$(COV_BUILD)/units JOBS=1 \
	     VL_SIM='$(COV_SIM) $(COV_BUILD)/units/bind_$*.sv' \
	     VL_RUN='$(VL_RUN) +verilator+coverage+file+$(CURDIR)/$(COV_DATA)/$*.dat' \
	     >$(COV_BUILD)/units/$*.log 2>&1; then \
	  echo "test-$*: passed in $$(( $$(date +%s) - start )) s"; touch $(COV_PASSED)/$@; \
	else \
	  tail -30 $(COV_BUILD)/units/$*.log; \
	  echo "test-$*: FAILED under coverage in $$(( $$(date +%s) - start )) s (log in $(COV_BUILD)/units/$*.log)"; \
	  echo "test-$*" >> $(COV_FAILED); \
	fi

# Top-level testbench with coverage of the RTL. Verilator only writes the C++
# here, in small files and functions, and the compile joins this make's job
# slots. Unsplit, a few functions of many thousand lines took the compiler
# minutes each at -O2. The set-up code, which registers every coverage point,
# is compiled without optimization, because it is large and runs once.
$(COV_TOP_SIM): $(TOP_RTL_SRC) $(COV_TOP_SRC) $(TOP_HEADERS) $(COV_SRC)
	@echo "== coverage: top-level testbench"
	@rm -rf $(COV_TOP_OBJ)
	@mkdir -p $(COV_TOP_OBJ)
	@start=$$(date +%s); \
	$(VERILATOR) $(filter-out --build -j $(TOP_JOBS) -O2,$(TOP_VL_FLAGS)) $(COV_FLAGS) \
	  --output-groups 16 -Mdir $(COV_TOP_OBJ) -o mrs_top_tb $(abspath $(COV_TOP_SRC)) \
	  >$(COV_BUILD)/top/build.log 2>&1 || (tail -30 $(COV_BUILD)/top/build.log; exit 1); \
	echo "== coverage: top-level testbench written in $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(COV_TOP_OBJ) -f Vmrs_top.mk mrs_top_tb \
	  OPT_SLOW=-O0 OPT_FAST=-O2 OPT_GLOBAL=-O2 >>$(COV_BUILD)/top/build.log 2>&1 || \
	  (tail -30 $(COV_BUILD)/top/build.log; exit 1); \
	echo "== coverage: top-level testbench compiled in $$(( $$(date +%s) - start )) s"

coverage-top-build: $(COV_TOP_SIM)

# One top-level test on the coverage build, with the scene and options of its
# CI target
$(foreach test,$(COV_TOP_TESTS),\
  $(eval cov-top-$(test): $(TOP_SCENES)/$(or $(TOP_SCENE_$(test)),$(test))/scene.txt))

$(addprefix cov-top-,$(COV_TOP_TESTS)): cov-top-%: $(COV_TOP_SIM)
	@echo "== coverage: top-$*"
	@start=$$(date +%s); \
	if $(COV_TOP_SIM) +test=$* +scene=$(TOP_SCENES)/$(or $(TOP_SCENE_$*),$*) $(TOP_RUN_FLAGS) \
	     $(TOP_ARGS_$*) +coverage=$(CURDIR)/$(COV_DATA)/top_$*.dat >$(COV_BUILD)/top/$*.log 2>&1; then \
	  tail -1 $(COV_BUILD)/top/$*.log; echo "top-$*: passed in $$(( $$(date +%s) - start )) s"; \
	  touch $(COV_PASSED)/$@; \
	elif echo " $(TOP_KNOWN_FAIL) " | grep -q " $* "; then \
	  grep -E "ERROR|FAIL" $(COV_BUILD)/top/$*.log | head -10; \
	  echo "top-$*: failed, listed as a known issue"; touch $(COV_KNOWN)/$@; \
	else \
	  grep -E "ERROR|FAIL" $(COV_BUILD)/top/$*.log | head -20; \
	  echo "top-$*: FAILED under coverage in $$(( $$(date +%s) - start )) s (log in $(COV_BUILD)/top/$*.log)"; \
	  echo "top-$*" >> $(COV_FAILED); \
	fi

# Tests of "make test" that measure no RTL, such as the model checks
$(addprefix cov-plain-,$(COV_PLAIN)): cov-plain-%:
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $*; then \
	  echo "$*: passed in $$(( $$(date +%s) - start )) s"; touch $(COV_PASSED)/$@; \
	else \
	  echo "$*: FAILED in $$(( $$(date +%s) - start )) s"; echo "$*" >> $(COV_FAILED); \
	fi

# Merge every data file and judge the figures and cover points
coverage-report:
	@echo "== coverage: merging $$(ls $(COV_DATA)/*.dat 2>/dev/null | wc -l) data files"
	@ls $(COV_DATA)/*.dat >/dev/null 2>&1 || (echo "coverage: FAILED: no data files"; exit 1)
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_DATA)/*.dat
	@rm -rf $(COV_BUILD)/annotated
	verilator_coverage --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat >/dev/null
	$(PYTHON) dv/coverage/report.py $(COV_BUILD)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --sources $(RTL_F) --covers $(COV_COVERS) \
	  --failed $(COV_FAILED) --out $(COV_BUILD)/report.txt
