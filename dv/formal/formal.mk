# Formal proofs of the shared blocks and units

SBY              ?= sby
FORMAL_BUILD     := build/formal
FORMAL_SMALL_PKG := $(FORMAL_BUILD)/small/mrs_pkg.sv

# Harness and task of each proof
FORMAL_JOBS := fifo:depth1 fifo:depth3 fifo:depth4 fifo:depth16 \
               div:n8_d4_q4 div:n10_d6_q4 div:n6_d6_q6 \
               snap:full guard:prove ring:prove select:prove cfar:bmc bfp:prove \
               pick:m4 row:prove esched:prove counter:prove counter:bmc vel:prove \
               own:small own:full

# Jobs at once, and seconds before a job fails. A prove job runs its base case
# and induction step side by side, so it can take two cores
FORMAL_PARALLEL ?= 2
FORMAL_TIMEOUT  ?= 900

# Measured jobs, longest first. Jobs not in the list start first
FORMAL_LONGEST := bfp:prove pick:m4 select:prove cfar:bmc ring:prove snap:full row:prove \
                  esched:prove div:n6_d6_q6 guard:prove div:n10_d6_q4 own:full own:small div:n8_d4_q4 \
                  fifo:depth16 fifo:depth4 fifo:depth3 fifo:depth1 counter:prove counter:bmc vel:prove
FORMAL_ORDER   := $(filter-out $(FORMAL_LONGEST),$(FORMAL_JOBS)) $(filter $(FORMAL_JOBS),$(FORMAL_LONGEST))

.PHONY: formal formal-row formal-esched

formal: $(FORMAL_SMALL_PKG)
	$(PYTHON) dv/formal/prove.py --build $(FORMAL_BUILD) --sby $(SBY) \
	  --jobs $(FORMAL_PARALLEL) --timeout $(FORMAL_TIMEOUT) $(FORMAL_ORDER)

# Row exponent proof alone
formal-row:
	@echo "== formal: row exponent proof"
	$(PYTHON) dv/formal/prove.py --build $(FORMAL_BUILD) --sby $(SBY) --timeout $(FORMAL_TIMEOUT) row:prove

# Elevation pair schedule proof alone
formal-esched:
	@echo "== formal: elevation pair schedule proof"
	$(PYTHON) dv/formal/prove.py --build $(FORMAL_BUILD) --sby $(SBY) --timeout $(FORMAL_TIMEOUT) esched:prove

formal-sim: $(FORMAL_SMALL_PKG)

# Shared package with a list of four entries for the CFAR proofs. The build
# stops if a constant is not found
$(FORMAL_SMALL_PKG): rtl/pkg/mrs_pkg.sv dv/formal/formal.mk
	@mkdir -p $(dir $@)
	@grep -q 'DET_MAX = 4096;' $< && grep -q 'DET_IDX_W = 12;' $< \
	  || { echo "== formal: list constants not found in $<"; exit 1; }
	sed -e 's/DET_MAX = 4096;/DET_MAX = 4;/' -e 's/DET_IDX_W = 12;/DET_IDX_W = 2;/' $< > $@
