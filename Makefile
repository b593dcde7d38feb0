# Gunnel-GNSS baseband: lint, tests and the implementation flow.

PYTHON ?= python3
BUILD_DIR ?= build
JOBS ?= $(shell nproc)

# make test and every mutant copy compile through one cache, when ccache is installed
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

TOP := gnl_top
FILELIST := rtl/gnl.f

# Shipped builds: the full default and the L1-only part
BUILDS := default l1only
PARAMS_default :=
PARAMS_l1only := -GEN_L5=0 -GEN_MPMON=0

.PHONY: all lint lint-ucode lint-verilator lint-slang ucode test test-long test-unit test-top test-trials track-e1-figures elab coverage formal mutants synth pnr clean help

all: lint test elab

help:
	@echo "make lint      the table check, Verilator -Wall and slang on both builds"
	@echo "make ucode     the loop engine's micro-operation table from its assembler source"
	@echo "make test      every unit and top-level test, the trials included"
	@echo "make elab      structural checks of both builds after elaboration"
	@echo "make coverage  line, branch and cover-point coverage of the last make test"
	@echo "make test-trials  the statistical and tracking trials alone"
	@echo "make test-long the top-level tests left out of make test"
	@echo "make track-e1-figures  track_e1_30dbhz with the loop model's runs and the grid bias beside it"
	@echo "make formal    SymbiYosys proofs at 4 lanes and 3 channels"
	@echo "make mutants   the mutant table against its tests"
	@echo "make synth     full-size synthesis and timing"
	@echo "make pnr       layout at 32 lanes and 8 channels"

lint: lint-ucode lint-verilator lint-slang

# The loop engine's table is assembled from rtl/loop/gnl_loop_ucode.uasm, and
# lint fails when the committed table differs from the assembler's output
ucode:
	$(PYTHON) dv/bin/gen_ucode.py

lint-ucode:
	$(PYTHON) dv/bin/gen_ucode.py --check

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -F $(FILELIST) $(PARAMS_$*)

# slang runs with its default warning set and treats every warning as an error
lint-slang-%:
	slang --top $(TOP) -F $(FILELIST) $(PARAMS_$*) -Werror --quiet

# Every test runs in one pass. Tests outside the trial folders are built with
# coverage counters, so the same run feeds make coverage. The statistical and
# tracking trials simulate seconds of signal at full size and run without them,
# as do the manifest lines with counters=no.
TRIAL_DIRS := dv/stats dv/track

# The seeded L5 tests simulate a second of signal at the top level and take
# over an hour of CPU each, so CI leaves them to make test-long
LONG_DIRS := dv/top/long

# A whole run keeps only the logs and counters of the tests that pass, so that
# its disk stays within a few GB. make test-NAME keeps every output.
test:
	$(PYTHON) dv/bin/run_tests.py --coverage $(addprefix --plain-dir ,$(TRIAL_DIRS)) \
	  $(addprefix --skip-dir ,$(LONG_DIRS)) --jobs $(JOBS) --build $(BUILD_DIR)/tests --tidy

test-long:
	$(PYTHON) dv/bin/run_tests.py --coverage --jobs $(JOBS) --build $(BUILD_DIR)/tests \
	  $(addprefix --only-dir ,$(LONG_DIRS))

test-%:
	$(PYTHON) dv/bin/run_tests.py --coverage $(addprefix --plain-dir ,$(TRIAL_DIRS)) \
	  --build $(BUILD_DIR)/tests $*

clean:
	rm -rf $(BUILD_DIR)

include formal/formal.mk
include tools/tools.mk

# Two rows at a time on two or three cores. With the tests' builds in the
# compiler cache a row's build is mostly single-threaded, so one row at a
# time left one of two cores idle.
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD_DIR)/mutants --jobs $(shell echo $$(( $(JOBS) < 2 ? 1 : $(JOBS) < 4 ? 2 : $(JOBS) / 2 )))

# The coverage report reads the counters that the last make test left, and
# runs make test first when there are none. It fails on a figure that cannot be
# produced and on a missed target.
coverage:
	@ls $(BUILD_DIR)/tests/*/coverage.dat >/dev/null 2>&1 || $(MAKE) test || true
	$(PYTHON) dv/bin/coverage_report.py --build $(BUILD_DIR)/tests $(addprefix --plain-dir ,$(TRIAL_DIRS))

test-trials:
	$(PYTHON) dv/bin/run_tests.py --jobs $(JOBS) --build $(BUILD_DIR)/tests $(addprefix --only-dir ,$(TRIAL_DIRS))

# The E1 tracking target's model side: 480 runs of the bit-exact loop model and
# the sample-grid bias. They only print figures and take several hundred CPU
# seconds, so the test leaves them out and this target prints them from the
# test's own streams.
track-e1-figures: test-track_e1_30dbhz
	cd $(BUILD_DIR)/tests/track_e1_30dbhz && $(PYTHON) $(CURDIR)/dv/track/run_track.py --reuse --model-figures
