# Commands of the team's synthesis, simulation and equivalence tools

GATESYN ?= gatesyn
POPPY   ?= poppy

# Design read whole; refuses latches, loops and undriven or multiply driven nets
elab:
	@echo "== elab: gatesyn lint"
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(RTL_F)
	@echo "== elab: done"
