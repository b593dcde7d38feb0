# SymbiYosys proofs, included by the top Makefile
FORMAL_TIMEOUT ?= 300

formal:
	FORMAL_BUILD=$(abspath $(BUILD_DIR))/formal FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) formal/run.sh
