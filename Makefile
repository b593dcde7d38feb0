# Gunnel-GNSS baseband: lint, tests and the implementation flow.

PYTHON ?= python3
BUILD_DIR ?= build
JOBS ?= $(shell nproc)

TOP := gnl_top
FILELIST := rtl/gnl.f

# Shipped builds: the full default and the L1-only part
BUILDS := default l1only
PARAMS_default :=
PARAMS_l1only := -GEN_L5=0 -GEN_MPMON=0

.PHONY: all lint lint-verilator lint-slang test test-unit test-top test-trials elab coverage formal mutants synth pnr clean help

all: lint test elab

help:
	@echo "make lint      Verilator -Wall and slang on both builds"
	@echo "make test      unit and top-level tests"
	@echo "make elab      structural checks of both builds after elaboration"
	@echo "make coverage  every test but the trials, with line, branch and cover-point coverage"
	@echo "make test-trials  the statistical and tracking trials alone"
	@echo "make formal    SymbiYosys proofs at 4 lanes and 3 channels"
	@echo "make mutants   the mutant table against its tests"
	@echo "make synth     full-size synthesis and timing"
	@echo "make pnr       layout at 32 lanes and 8 channels"

lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -F $(FILELIST) $(PARAMS_$*)

# slang runs with its default warning set and treats every warning as an error
lint-slang-%:
	slang --top $(TOP) -F $(FILELIST) $(PARAMS_$*) -Werror --quiet

test:
	$(PYTHON) dv/bin/run_tests.py --jobs $(JOBS) --build $(BUILD_DIR)/tests

test-%:
	$(PYTHON) dv/bin/run_tests.py --build $(BUILD_DIR)/tests $*

clean:
	rm -rf $(BUILD_DIR)

include formal/formal.mk
include tools/tools.mk

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD_DIR)/mutants --jobs $(shell expr $(JOBS) / 2)

# The coverage run takes every test but the statistical trials, built with
# coverage counters, and its verdicts stand for make test on those tests. The
# trials run the same RTL at full size for hours of simulated time, so they
# run uninstrumented in test-trials. The target fails on a failed test, on a
# figure that cannot be produced and on a missed target.
TRIAL_DIRS := dv/stats dv/track

coverage:
	rm -rf $(BUILD_DIR)/cov
	@tests=0; $(PYTHON) dv/bin/run_tests.py --coverage --jobs $(JOBS) --build $(BUILD_DIR)/cov \
	  $(addprefix --skip-dir ,$(TRIAL_DIRS)) || tests=1; \
	  $(PYTHON) dv/bin/coverage_report.py --build $(BUILD_DIR)/cov || exit 1; exit $$tests

test-trials:
	$(PYTHON) dv/bin/run_tests.py --jobs $(JOBS) --build $(BUILD_DIR)/tests $(addprefix --only-dir ,$(TRIAL_DIRS))
