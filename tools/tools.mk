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

# Synthesis at the slow corner of ASAP7 (RVT cells and the fakeram macros)
FLOW_HOME ?= /opt/orfs/flow
ASAP7 := $(FLOW_HOME)/platforms/asap7
ASAP7_SS_LIBS := $(addprefix $(ASAP7)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS := $(addprefix $(ASAP7)/lib/NLDM/, \
  fakeram7_256x256.lib fakeram7_2048x39.lib fakeram7_256x32.lib fakeram7_64x256.lib fakeregfile_128x64.lib)
SYNTH_DONT_USE := --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'
SYNTH_FLAGS = --top $(TOP) $(addprefix --lib ,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)) \
  --sdc syn/gnl_top.sdc --same-polarity --threads $(JOBS) $(SYNTH_DONT_USE) \
  --blackbox gnl_clk_gate -D GNL_ASAP7_MACROS

# Full size, both shipped builds
synth:
	@set -e; for b in $(BUILDS); do \
	  out=$(BUILD_DIR)/synth/$$b; mkdir -p $$out; \
	  echo "synthesis: $$b"; \
	  $(GATESYN) $(SYNTH_FLAGS) -F $(FILELIST) $(PARAMS_$$b) --stat $$out/cells.txt \
	    -o $$out/$(TOP).v > $$out/synth.log 2>&1 || { tail -20 $$out/synth.log; exit 1; }; \
	  grep -E 'FLOW-04[0-2]' $$out/synth.log; \
	done

# The same testbenches in Poppy, four-state, with assertions on
POPPY_SIM = $(POPPY) sim -F {filelist} --top {top} --seed 1

test-poppy:
	@command -v $(POPPY) >/dev/null || { echo "test-poppy: $(POPPY) not found"; exit 1; }
	$(PYTHON) dv/bin/run_tests.py --jobs $(JOBS) --build $(BUILD_DIR)/tests-poppy --sim-cmd '$(POPPY_SIM)'

# One core-clock unit on its own, e.g. make synth-unit UNIT=gnl_dfft
UNIT ?= gnl_dfft
UNIT_PARAMS ?=
synth-unit:
	@mkdir -p $(BUILD_DIR)/synth-unit/$(UNIT)
	$(GATESYN) --top $(UNIT) $(addprefix --lib ,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)) \
	  --sdc syn/gnl_unit.sdc --same-polarity --threads $(JOBS) $(SYNTH_DONT_USE) \
	  --blackbox gnl_clk_gate -D GNL_ASAP7_MACROS -F $(FILELIST) $(UNIT_PARAMS) \
	  --stat $(BUILD_DIR)/synth-unit/$(UNIT)/cells.txt -o $(BUILD_DIR)/synth-unit/$(UNIT)/$(UNIT).v \
	  > $(BUILD_DIR)/synth-unit/$(UNIT)/synth.log 2>&1 < /dev/null || { tail -20 $(BUILD_DIR)/synth-unit/$(UNIT)/synth.log; exit 1; }
	@grep -E 'FLOW-04[0-6]' $(BUILD_DIR)/synth-unit/$(UNIT)/synth.log
