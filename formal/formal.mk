# SymbiYosys proofs, included by the top Makefile
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS ?= 3

formal:
	FORMAL_BUILD=$(abspath $(BUILD_DIR))/formal FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_JOBS=$(FORMAL_JOBS) formal/run.sh
