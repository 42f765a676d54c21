# Formal proofs of the shared blocks and units

SBY              ?= sby
FORMAL_BUILD     := build/formal
FORMAL_SMALL_PKG := $(FORMAL_BUILD)/small/mrs_pkg.sv

# Harness and task of each proof, run one after another
FORMAL_JOBS := fifo:depth1 fifo:depth3 fifo:depth4 fifo:depth16 \
               div:n8_d4_q4 div:n10_d6_q4 div:n6_d6_q6 \
               snap:full guard:prove ring:prove select:prove cfar:bmc bfp:prove \
               pick:m4 row:prove esched:prove counter:prove counter:bmc

.PHONY: formal formal-row formal-esched

formal: $(FORMAL_SMALL_PKG)
	@echo "== formal: $(words $(FORMAL_JOBS)) jobs"
	$(PYTHON) dv/formal/prove.py --build $(FORMAL_BUILD) --sby $(SBY) $(FORMAL_JOBS)

# Row exponent proof alone
formal-row:
	@echo "== formal: row exponent proof"
	$(PYTHON) dv/formal/prove.py --build $(FORMAL_BUILD) --sby $(SBY) row:prove

# Elevation pair schedule proof alone
formal-esched:
	@echo "== formal: elevation pair schedule proof"
	$(PYTHON) dv/formal/prove.py --build $(FORMAL_BUILD) --sby $(SBY) esched:prove

formal-sim: $(FORMAL_SMALL_PKG)

# Shared package with a list of four entries for the CFAR proofs. The build
# stops if a constant is not found
$(FORMAL_SMALL_PKG): rtl/pkg/mrs_pkg.sv dv/formal/formal.mk
	@mkdir -p $(dir $@)
	@grep -q 'DET_MAX = 4096;' $< && grep -q 'DET_IDX_W = 12;' $< \
	  || { echo "== formal: list constants not found in $<"; exit 1; }
	sed -e 's/DET_MAX = 4096;/DET_MAX = 4;/' -e 's/DET_IDX_W = 12;/DET_IDX_W = 2;/' $< > $@
