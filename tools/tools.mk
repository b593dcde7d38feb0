# Targets that run the team's synthesis, layout, simulation and equivalence tools.

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# The clock gate holds the design's only intended latch and stays a black box here
ELAB_FLAGS := --rules chip --no-latches --blackbox gnl_clk_gate

elab:
	@command -v $(GATESYN) >/dev/null || { echo "elab: $(GATESYN) not found"; exit 1; }
	@set -e; for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  $(GATESYN) lint --top $(TOP) $(ELAB_FLAGS) -F $(FILELIST) $(PARAMS_$$b); \
	done
