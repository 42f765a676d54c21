# Top-level testbench, reference model checks and scenes

TOP_BUILD   := $(BUILD)/top
TOP_JOBS    ?= 2
TOP_SEED    ?= $(SEED)
TOP_CASES   := dv/tests/cases
TOP_SCENES  := $(TOP_BUILD)/scenes

TOP_MODEL_SRC   := $(wildcard dv/model/mrs_*.cpp)
TOP_HARNESS_SRC := dv/harness/mrs_tb.cpp dv/top/mrs_top_test.cpp dv/top/mrs_top_tone.cpp \
                   dv/top/mrs_top_selftest.cpp
TOP_HEADERS     := $(wildcard dv/model/*.h dv/harness/*.h)
TOP_RTL_SRC     := $(shell find rtl -name '*.sv' -o -name '*.f' -o -name '*.vlt' 2>/dev/null)
TOP_SCENE_SRC   := dv/scenes/mrs_scene.py dv/scenes/mrs_dml_tables.py dv/scenes/mrs_dmle_tables.py

TOP_VL_FLAGS := --cc --exe --build -j $(TOP_JOBS) --assert --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-lint -Wno-style rtl/lint/waivers.vlt \
                -f $(MACROS_F) -f $(RTL_F) -f $(ASSERT_F) --top-module $(TOP) \
                -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/harness)"
TOP_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) +seed=$(TOP_SEED)

# Tests that run in CI. A test listed in TOP_KNOWN_FAIL still runs and prints
# its result, but its failure does not stop the build
TOP_CI_TESTS   := frames geometry aborts errors ring_full stall resets late_config
TOP_KNOWN_FAIL ?=

# Scene and options of the CI tests that differ from the test's own name
TOP_SCENE_late_config := resets
TOP_ARGS_frames       := +cube_check=1
TOP_ARGS_geometry     := +cube_check=1
TOP_ARGS_resets       := +reset_cases=4

TOP_TESTS += top-model $(addprefix top-,$(TOP_CI_TESTS))

.PHONY: sqnr-bfp dml-single-bfp dml-pair-bfp
.PHONY: top-model top-model-full top-resets-all top-build top-latency top-overflow latency top-latency_cap latency-cap $(addprefix top-,$(TOP_CI_TESTS))

# Reference model library and its checks against double precision
$(TOP_BUILD)/libmrs_model.so: $(TOP_MODEL_SRC) $(TOP_HEADERS)
	@mkdir -p $(TOP_BUILD)
	g++ -std=c++17 -O2 -Wall -Wextra -fPIC -shared -o $@ $(TOP_MODEL_SRC)

top-model: $(TOP_BUILD)/libmrs_model.so
	@echo "== top-model: reference model against NumPy"
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/check_model.py $< --trials 50

# Accuracy targets at full trial counts (2,000 two-target trials), outside CI
top-model-full: $(TOP_BUILD)/libmrs_model.so
	@echo "== top-model-full: reference model accuracy"
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/check_model.py $< --trials 500

# Accuracy of the BFP cube format from the model, outside CI: chain SQNR from
# ingest's input over a sweep of tones, and the DML figures with snapshots through
# the Doppler-cube blocks
sqnr-bfp: $(TOP_BUILD)/libmrs_model.so
	@echo "== sqnr-bfp: range-Doppler chain SQNR from ingest's input in the BFP format"
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/sqnr_bfp.py $<

dml-single-bfp: $(TOP_BUILD)/libmrs_model.so
	@echo "== dml-single-bfp: single-target argmax in the BFP format"
	$(PYTHON) dv/model/dml_bfp.py single $<

dml-pair-bfp: $(TOP_BUILD)/libmrs_model.so
	@echo "== dml-pair-bfp: two-target decisions in the BFP format"
	$(PYTHON) dv/model/dml_bfp.py pair $<

# DML figures of DDM frames from the model, outside CI: slot snapshots through the
# demultiplexer, in the 16-bit format and through the Doppler-cube blocks
.PHONY: dml-single-ddm dml-pair-ddm ddm-rotation dml-psnr-ddm

dml-single-ddm: $(TOP_BUILD)/libmrs_model.so
	@echo "== dml-single-ddm: single-target argmax in DDM frames"
	$(PYTHON) dv/model/dml_ddm.py single $<

dml-pair-ddm: $(TOP_BUILD)/libmrs_model.so
	@echo "== dml-pair-ddm: two-target decisions in DDM frames"
	$(PYTHON) dv/model/dml_ddm.py pair $<

ddm-rotation: $(TOP_BUILD)/libmrs_model.so
	@echo "== ddm-rotation: demultiplexer rotation of single targets"
	$(PYTHON) dv/model/dml_ddm.py rotation $<

dml-psnr-ddm: $(TOP_BUILD)/libmrs_model.so
	@echo "== dml-psnr-ddm: scalar-product PSNR of DDM rows"
	$(PYTHON) dv/model/dml_ddm.py psnr $<

# Testbench around mrs_top
$(TOP_BUILD)/obj/mrs_top_tb: $(TOP_MODEL_SRC) $(TOP_HARNESS_SRC) $(TOP_HEADERS) $(TOP_RTL_SRC)
	@mkdir -p $(TOP_BUILD)/obj
	$(VERILATOR) $(TOP_VL_FLAGS) -Mdir $(TOP_BUILD)/obj -o mrs_top_tb \
	  $(abspath $(TOP_HARNESS_SRC) $(TOP_MODEL_SRC)) >$(TOP_BUILD)/build.log 2>&1 || \
	  (tail -40 $(TOP_BUILD)/build.log; exit 1)

top-build: $(TOP_BUILD)/obj/mrs_top_tb

# Scenes from their case files
$(TOP_SCENES)/%/scene.txt: $(TOP_CASES)/top_%.json $(TOP_SCENE_SRC)
	$(PYTHON) dv/scenes/mrs_scene.py $< $(dir $@)

# Run one test: name, scene, extra options
define top_run
	@echo "== top-$(1): seed $(TOP_SEED)"
	@if $(TOP_BUILD)/obj/mrs_top_tb +test=$(1) +scene=$(TOP_SCENES)/$(2) $(TOP_RUN_FLAGS) $(3) \
	    >$(TOP_BUILD)/$(1).log 2>&1; then \
	  grep -v "^  ok:" $(TOP_BUILD)/$(1).log | tail -25; echo "top-$(1): passed"; \
	elif echo " $(TOP_KNOWN_FAIL) " | grep -q " $(1) "; then \
	  grep -E "ERROR|FAIL" $(TOP_BUILD)/$(1).log | head -10; \
	  sed -n '/^entry fields/,$$p' $(TOP_BUILD)/$(1).log; \
	  echo "top-$(1): failed, listed as a known issue"; \
	else \
	  grep -E "ERROR|FAIL" $(TOP_BUILD)/$(1).log | head -20; \
	  sed -n '/^entry fields/,$$p' $(TOP_BUILD)/$(1).log; \
	  echo "top-$(1): FAILED (log in $(TOP_BUILD)/$(1).log)"; exit 1; \
	fi
endef

top-frames: top-build $(TOP_SCENES)/frames/scene.txt
	$(call top_run,frames,frames,$(TOP_ARGS_frames))

top-geometry: top-build $(TOP_SCENES)/geometry/scene.txt
	$(call top_run,geometry,geometry,$(TOP_ARGS_geometry))

top-aborts: top-build $(TOP_SCENES)/aborts/scene.txt
	$(call top_run,aborts,aborts,)

top-errors: top-build $(TOP_SCENES)/errors/scene.txt
	$(call top_run,errors,errors,)

top-ring_full: top-build $(TOP_SCENES)/ring_full/scene.txt
	$(call top_run,ring_full,ring_full,)

top-stall: top-build $(TOP_SCENES)/stall/scene.txt
	$(call top_run,stall,stall,)

top-resets: top-build $(TOP_SCENES)/resets/scene.txt
	$(call top_run,resets,resets,$(TOP_ARGS_resets))

# Every reset case, outside CI
top-resets-all: top-build $(TOP_SCENES)/resets/scene.txt
	$(call top_run,resets,resets,+reset_cases=6)

top-late_config: top-build $(TOP_SCENES)/resets/scene.txt
	$(call top_run,late_config,resets,)

# List overflow from a preloaded range cube
top-overflow: top-build $(TOP_SCENES)/overflow/scene.txt
	$(call top_run,overflow,overflow,+watchdog=1000000)

# Full-size latency run, outside CI
top-latency latency: top-build $(TOP_SCENES)/latency/scene.txt
	$(call top_run,latency,latency,+watchdog=2000000)

# Full-size latency run with list overflow and the two-target request cap reached, outside CI
top-latency_cap latency-cap: top-build $(TOP_SCENES)/latency_cap/scene.txt
	$(call top_run,latency_cap,latency_cap,+watchdog=2000000 +progress=1000000)

# Block-floating-point cube format. The CI tests fill the cube buffers with
# random bytes first, so a read of a block that the frame did not write shows
# up as a difference or a format error
TOP_BFP_CI_TESTS := bfp_geometry bfp_switch bfp_errors resets_bfp
TOP_CI_TESTS     += $(TOP_BFP_CI_TESTS)
TOP_TESTS        += $(addprefix top-,$(TOP_BFP_CI_TESTS))

TOP_ARGS_bfp_geometry := +cube_check=1 +random_fill=1
TOP_ARGS_bfp_switch   := +cube_check=1 +random_fill=1
TOP_ARGS_bfp_errors   := +random_fill=1
TOP_ARGS_resets_bfp   := +reset_list=0,4 +random_fill=1

.PHONY: $(addprefix top-,$(TOP_BFP_CI_TESTS)) top-overflow_bfp top-latency_bfp latency-bfp
.PHONY: top-latency_cap_bfp latency-cap-bfp

$(addprefix top-,$(TOP_BFP_CI_TESTS)): top-%: top-build $(TOP_SCENES)/%/scene.txt
	$(call top_run,$*,$*,$(TOP_ARGS_$*))

# List overflow from a preloaded range cube in the BFP format
top-overflow_bfp: top-build $(TOP_SCENES)/overflow_bfp/scene.txt
	$(call top_run,overflow_bfp,overflow_bfp,+watchdog=1000000)

# Full-size latency runs in the BFP format, outside CI
top-latency_bfp latency-bfp: top-build $(TOP_SCENES)/latency_bfp/scene.txt
	$(call top_run,latency_bfp,latency_bfp,+watchdog=2000000)

top-latency_cap_bfp latency-cap-bfp: top-build $(TOP_SCENES)/latency_cap_bfp/scene.txt
	$(call top_run,latency_cap_bfp,latency_cap_bfp,+watchdog=2000000 +progress=1000000)

# Doppler-division MIMO. The tests that read back BFP cubes start from random
# cube buffers, as the BFP tests do
TOP_DDM_CI_TESTS := ddm_geometry ddm_switch ddm_errors resets_ddm ddm_late_commit
TOP_CI_TESTS     += $(TOP_DDM_CI_TESTS)
TOP_TESTS        += $(addprefix top-,$(TOP_DDM_CI_TESTS))

TOP_ARGS_ddm_geometry    := +cube_check=1 +random_fill=1
TOP_ARGS_ddm_switch      := +cube_check=1 +random_fill=1
TOP_ARGS_ddm_errors      := +random_fill=1
TOP_ARGS_resets_ddm      := +reset_list=0,4 +random_fill=1
TOP_ARGS_ddm_late_commit := +cube_check=1

.PHONY: $(addprefix top-,$(TOP_DDM_CI_TESTS)) top-overflow_ddm top-ddm_sweep

$(addprefix top-,$(TOP_DDM_CI_TESTS)): top-%: top-build $(TOP_SCENES)/%/scene.txt
	$(call top_run,$*,$*,$(TOP_ARGS_$*))

# List overflow from a preloaded range cube in a DDM frame, outside CI
top-overflow_ddm: top-build $(TOP_SCENES)/overflow_ddm/scene.txt
	$(call top_run,overflow_ddm,overflow_ddm,+watchdog=1000000)

# Every sub-band count with one and M - 1 transmitters, in turn, outside CI
top-ddm_sweep: top-build $(TOP_SCENES)/ddm_sweep/scene.txt
	$(call top_run,ddm_sweep,ddm_sweep,+cube_check=1 +random_fill=1)

# Full-size latency runs of DDM frames (M = 12, N_ddm = 11), outside CI. The DDM
# range cube is written before the scene, because the scene generator preloads
# TDM cubes only
TOP_DDM_PRELOADED := latency_ddm latency_ddm_bfp latency_cap_ddm

.PHONY: top-latency_ddm latency-ddm top-latency_ddm_bfp latency-ddm-bfp
.PHONY: top-latency_cap_ddm latency-cap-ddm

$(TOP_DDM_PRELOADED:%=$(TOP_SCENES)/%/scene.txt): $(TOP_SCENES)/%/scene.txt: \
    $(TOP_CASES)/top_%.json $(TOP_SCENE_SRC) dv/model/ddm_range_cube.py
	$(PYTHON) dv/model/ddm_range_cube.py $< $(dir $@)
	$(PYTHON) dv/scenes/mrs_scene.py $< $(dir $@)

top-latency_ddm latency-ddm: top-build $(TOP_SCENES)/latency_ddm/scene.txt
	$(call top_run,latency_ddm,latency_ddm,+watchdog=2000000)

top-latency_ddm_bfp latency-ddm-bfp: top-build $(TOP_SCENES)/latency_ddm_bfp/scene.txt
	$(call top_run,latency_ddm_bfp,latency_ddm_bfp,+watchdog=2000000)

top-latency_cap_ddm latency-cap-ddm: top-build $(TOP_SCENES)/latency_cap_ddm/scene.txt
	$(call top_run,latency_cap_ddm,latency_cap_ddm,+watchdog=2000000 +progress=1000000)

# Elevation DML. The frames of these cases are small, so CFAR's noise estimate
# carries the leakage of their own targets, and the frames and errors cases
# give DMLE_TAU_NOISE below the value of the formula, as older cases do for
# DML_TAU_NOISE
TOP_DMLE_CI_TESTS := dmle_frames dmle_switch dmle_errors dmle_lengths resets_dmle
TOP_CI_TESTS      += $(TOP_DMLE_CI_TESTS)
TOP_TESTS         += $(addprefix top-,$(TOP_DMLE_CI_TESTS))

TOP_ARGS_dmle_frames  := +cube_check=1 +random_fill=1
TOP_ARGS_dmle_switch  := +random_fill=1
TOP_ARGS_dmle_errors  := +random_fill=1
TOP_ARGS_dmle_lengths :=
TOP_ARGS_resets_dmle  := +reset_list=6

.PHONY: $(addprefix top-,$(TOP_DMLE_CI_TESTS))

$(addprefix top-,$(TOP_DMLE_CI_TESTS)): top-%: top-build $(TOP_SCENES)/%/scene.txt
	$(call top_run,$*,$*,$(TOP_ARGS_$*))

# Velocity disambiguation. The interleaved frames come from the sequence of a
# case's velocity section (dv/scenes/mrs_vel_scene.py). The overflow and reset
# cases preload the range cubes of frames 0 and 1 into RC[0] and RC[1], and
# their detection stages pass long stretches without memory traffic
TOP_VEL_CI_TESTS := vel_frames vel_abort vel_switch vel_commit vel_strong vel_alias vel_overflow \
                    resets_vel
TOP_CI_TESTS     += $(TOP_VEL_CI_TESTS)
TOP_TESTS        += $(addprefix top-,$(TOP_VEL_CI_TESTS))

TOP_ARGS_vel_frames   := +cube_check=1 +random_fill=1
TOP_ARGS_vel_switch   := +random_fill=1
TOP_ARGS_vel_overflow := +watchdog=1000000
TOP_ARGS_resets_vel   := +watchdog=1000000

.PHONY: $(addprefix top-,$(TOP_VEL_CI_TESTS))

$(TOP_VEL_CI_TESTS:%=$(TOP_SCENES)/%/scene.txt): dv/scenes/mrs_vel_scene.py

$(addprefix top-,$(TOP_VEL_CI_TESTS)): top-%: top-build $(TOP_SCENES)/%/scene.txt
	$(call top_run,$*,$*,$(TOP_ARGS_$*))

# Full-size latency runs with elevation DML on, outside CI: the scenes of the
# latency runs with the elevation column and tables
.PHONY: top-latency_dmle latency-dmle top-latency_dmle_bfp latency-dmle-bfp
.PHONY: top-latency_dmle_ddm latency-dmle-ddm top-latency_cap_dmle latency-cap-dmle

$(TOP_SCENES)/latency_dmle_ddm/scene.txt: $(TOP_CASES)/top_latency_dmle_ddm.json $(TOP_SCENE_SRC) \
    dv/model/ddm_range_cube.py
	$(PYTHON) dv/model/ddm_range_cube.py $< $(dir $@)
	$(PYTHON) dv/scenes/mrs_scene.py $< $(dir $@)

top-latency_dmle latency-dmle: top-build $(TOP_SCENES)/latency_dmle/scene.txt
	$(call top_run,latency_dmle,latency_dmle,+watchdog=2000000)

top-latency_dmle_bfp latency-dmle-bfp: top-build $(TOP_SCENES)/latency_dmle_bfp/scene.txt
	$(call top_run,latency_dmle_bfp,latency_dmle_bfp,+watchdog=2000000)

top-latency_dmle_ddm latency-dmle-ddm: top-build $(TOP_SCENES)/latency_dmle_ddm/scene.txt
	$(call top_run,latency_dmle_ddm,latency_dmle_ddm,+watchdog=2000000)

top-latency_cap_dmle latency-cap-dmle: top-build $(TOP_SCENES)/latency_cap_dmle/scene.txt
	$(call top_run,latency_cap_dmle,latency_cap_dmle,+watchdog=2000000 +progress=1000000)

# Short gate-level cases on the RTL, so that a new case is known to pass before
# the netlist runs it. Each log is frames_<scene>.log beside the other logs
TOP_GATE_SCENES    := gate gate_bfp gate_ddm gate_dmle
TOP_GATE_ARGS      := +cube_check=1
TOP_ARGS_gate_bfp  := +random_fill=1
TOP_ARGS_gate_dmle := +el_pairs=1

.PHONY: $(TOP_GATE_SCENES:%=top-rtl-%)

$(TOP_GATE_SCENES:%=top-rtl-%): top-rtl-%: top-build $(TOP_SCENES)/%/scene.txt
	@echo "== top-rtl-$*: frames with scene $* on the RTL, seed $(TOP_SEED)"
	@log=$(TOP_BUILD)/frames_$*.log; \
	if $(TOP_BUILD)/obj/mrs_top_tb +test=frames +scene=$(TOP_SCENES)/$* $(TOP_RUN_FLAGS) \
	    $(TOP_GATE_ARGS) $(TOP_ARGS_$*) >$$log 2>&1 && grep -q '^1 passed, 0 failed$$' $$log; then \
	  grep -v "^  ok:" $$log | tail -25; echo "top-rtl-$*: passed"; \
	else \
	  grep -E "ERROR|FAIL" $$log | head -20; sed -n '/^entry fields/,$$p' $$log; \
	  echo "top-rtl-$*: FAILED (log in $$log)"; exit 1; \
	fi

# Full-size latency runs with velocity disambiguation on, outside CI. Frame 0
# has the feature off, frame 1 keeps its map, and frame 2, which repeats the
# cube of frame 0, is measured
.PHONY: top-latency_vel latency-vel top-latency_vel_bfp latency-vel-bfp
.PHONY: top-latency_cap_vel latency-cap-vel

top-latency_vel latency-vel: top-build $(TOP_SCENES)/latency_vel/scene.txt
	$(call top_run,latency_vel,latency_vel,+watchdog=2000000 +progress=1000000)

top-latency_vel_bfp latency-vel-bfp: top-build $(TOP_SCENES)/latency_vel_bfp/scene.txt
	$(call top_run,latency_vel_bfp,latency_vel_bfp,+watchdog=2000000 +progress=1000000)

top-latency_cap_vel latency-cap-vel: top-build $(TOP_SCENES)/latency_cap_vel/scene.txt
	$(call top_run,latency_cap_vel,latency_cap_vel,+watchdog=2000000 +progress=1000000)

# Injected-tone self-test. The tone scenes add the self-test registers, table 10
# and the order of stream and generated frames (tone.txt) to what mrs_scene.py
# writes
TOP_TONE_CI_TESTS := tone_gen tone_ddm tone_dmle tone_vel tone_add tone_command tone_notmade \
                     tone_fail tone_resets tone_commit
TOP_CI_TESTS      += $(TOP_TONE_CI_TESTS)
TOP_TESTS         += $(addprefix top-,$(TOP_TONE_CI_TESTS))

TOP_TONE_SCENES   := tone_gen tone_ddm tone_dmle tone_vel tone_add tone_command tone_notmade \
                     tone_fail tone_commit tone_frames tone_latency tone_latency_add
TOP_TONE_SCENE_SRC := $(TOP_SCENE_SRC) dv/scenes/mrs_vel_scene.py dv/scenes/mrs_tone_scene.py

TOP_SCENE_tone_resets := tone_command
TOP_ARGS_tone_gen     := +cube_check=1 +random_fill=1
TOP_ARGS_tone_notmade := +watchdog=1000000

.PHONY: $(addprefix top-,$(TOP_TONE_CI_TESTS))
.PHONY: top-tone_frames tone-frames top-latency_tone latency-tone top-latency_add latency-add

$(TOP_TONE_SCENES:%=$(TOP_SCENES)/%/scene.txt): $(TOP_SCENES)/%/scene.txt: $(TOP_CASES)/%.json \
    $(TOP_TONE_SCENE_SRC)
	$(PYTHON) dv/scenes/mrs_tone_scene.py $< $(dir $@)

$(addprefix top-,$(filter-out tone_resets,$(TOP_TONE_CI_TESTS))): top-%: top-build $(TOP_SCENES)/%/scene.txt
	$(call top_run,$*,$*,$(TOP_ARGS_$*))

top-tone_resets: top-build $(TOP_SCENES)/$(TOP_SCENE_tone_resets)/scene.txt
	$(call top_run,tone_resets,$(TOP_SCENE_tone_resets),)

# Generated frames of a single target at 10 dB and of a pair at 20 dB against a
# double-precision DML over the same samples, outside CI
top-tone_frames tone-frames: top-build $(TOP_SCENES)/tone_frames/scene.txt
	$(call top_run,tone_frames,tone_frames,+cube_check=1)

# Full-size latency runs of a generated frame and of the latency frame with add
# mode on, outside CI
top-latency_tone latency-tone: top-build $(TOP_SCENES)/tone_latency/scene.txt
	$(call top_run,latency_tone,tone_latency,+watchdog=2000000 +progress=1000000)

top-latency_add latency-add: top-build $(TOP_SCENES)/tone_latency_add/scene.txt
	$(call top_run,latency_add,tone_latency_add,+watchdog=2000000 +progress=1000000)
