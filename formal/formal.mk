# SymbiYosys proofs, included by the top Makefile
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS ?= 3

# FORMAL_PROOFS picks proofs by folder or folder_task, e.g. fifo_order or fifo_order_prove,
# and FORMAL_EXTRA=1 adds the proofs that are too long for CI
FORMAL_PROOFS ?=
FORMAL_EXTRA ?= 0

formal:
	FORMAL_BUILD=$(abspath $(BUILD_DIR))/formal FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_EXTRA=$(FORMAL_EXTRA) formal/run.sh $(FORMAL_PROOFS)
