# Targets that run the team's synthesis, layout, simulation and equivalence tools.

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# The clock gate holds the design's only intended latch and stays a black box here
ELAB_FLAGS := --rules chip --no-latches --blackbox gnl_clk_gate

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@command -v $(GATESYN) >/dev/null || { echo "elab: $(GATESYN) not found"; exit 1; }
	@echo "elab: $*"
	$(GATESYN) lint --top $(TOP) $(ELAB_FLAGS) -F $(FILELIST) $(PARAMS_$*)

# Synthesis at the slow corner of ASAP7 (RVT cells and the fakeram macros)
FLOW_HOME ?= /opt/orfs/flow
ASAP7 := $(FLOW_HOME)/platforms/asap7
ASAP7_SS_LIBS := $(addprefix $(ASAP7)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACROS := fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_64x256 fakeregfile_128x64
ASAP7_MACRO_LIBS := $(patsubst %,$(ASAP7)/lib/NLDM/%.lib,$(ASAP7_MACROS))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_WORDS = filelist=$(FILELIST) 'libs=$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)' \
  'dont_use=$(SYNTH_DONT_USE)' defines=GNL_ASAP7_MACROS blackboxes=gnl_clk_gate threads=$(JOBS)
SYNTH_RUN = $(GATESYN) tools/synth.tcl $(SYNTH_WORDS)

# The log keeps the tool's summary of cells, area and slack
define synth_summary
grep -E 'FLOW-04[0-6]' $(1)/synth.log
endef

# Full size, both shipped builds
synth: $(addprefix synth-,$(BUILDS))

synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	@echo "synthesis: $*"
	@$(SYNTH_RUN) top=$(TOP) sdc=syn/gnl_top.sdc out=$(BUILD_DIR)/synth/$* \
	  'params=$(patsubst -G%,%,$(PARAMS_$*))' > $(BUILD_DIR)/synth/$*/synth.log 2>&1 < /dev/null \
	  || { tail -20 $(BUILD_DIR)/synth/$*/synth.log; exit 1; }
	@$(call synth_summary,$(BUILD_DIR)/synth/$*)

# One unit on its own, e.g. make synth-unit UNIT=gnl_dfft; syn/<unit>.sdc wins over the shared one
UNIT ?= gnl_dfft
UNIT_PARAMS ?=
UNIT_SDC ?= $(firstword $(wildcard syn/$(UNIT).sdc) syn/gnl_unit.sdc)

synth-unit:
	@mkdir -p $(BUILD_DIR)/synth-unit/$(UNIT)
	@$(SYNTH_RUN) top=$(UNIT) sdc=$(UNIT_SDC) out=$(BUILD_DIR)/synth-unit/$(UNIT) \
	  'params=$(patsubst -G%,%,$(UNIT_PARAMS))' > $(BUILD_DIR)/synth-unit/$(UNIT)/synth.log 2>&1 < /dev/null \
	  || { tail -20 $(BUILD_DIR)/synth-unit/$(UNIT)/synth.log; exit 1; }
	@$(call synth_summary,$(BUILD_DIR)/synth-unit/$(UNIT))

# The same testbenches in Poppy, four-state, with assertions on. The trials of
# dv/stats and dv/track are left out, because their check scripts start the
# Verilator binary itself for every further trial.
POPPY_SIM = $(POPPY) sim -F {filelist} --top {top} --seed 1
SIM2_SKIP := dv/stats dv/track

test-sim2:
	@command -v $(POPPY) >/dev/null || { echo "test-sim2: $(POPPY) not found"; exit 1; }
	$(PYTHON) dv/bin/run_tests.py --jobs $(JOBS) --build $(BUILD_DIR)/tests-poppy --sim-cmd '$(POPPY_SIM)' \
	  $(addprefix --skip-dir ,$(SIM2_SKIP))

# Layout, block by block at the sizes of syn/pnr/units.mk: synthesis, the
# stock flow with laypnr in place of openroad, and eqcheck of the routed
# netlist against the RTL. The reference is written right after synthesis, so
# both come from the same RTL. pnr-eqcheck-<unit> repeats the last step alone.
include syn/pnr/units.mk

PNR_DIR = $(abspath $(BUILD_DIR))/pnr
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(JOBS)
unit_sdc = $(firstword $(wildcard syn/$(1).sdc) syn/gnl_unit.sdc)
quoted = $(subst $() ,$(,) ,$(patsubst %,'%',$(1)))
, := ,

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	@command -v $(LAYPNR) >/dev/null || { echo "pnr: $(LAYPNR) not found"; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/flow
	@echo "layout: $* $(PNR_PARAMS_$*)"
	@$(SYNTH_RUN) top=$* sdc=$(call unit_sdc,$*) out=$(PNR_DIR)/$*/synth stages=$(PNR_DIR)/$*/synth/stages \
	  'params=$(PNR_PARAMS_$*)' > $(PNR_DIR)/$*/synth.log 2>&1 < /dev/null || { tail -20 $(PNR_DIR)/$*/synth.log; exit 1; }
	@$(GATESYN) ref --top $* $(addprefix --lib ,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)) --blackbox gnl_clk_gate \
	  -D GNL_ASAP7_MACROS $(addprefix -G,$(PNR_PARAMS_$*)) -F $(FILELIST) -o $(PNR_DIR)/$*/synth/ref.v \
	  --findings $(PNR_DIR)/$*/synth/ref.findings > $(PNR_DIR)/$*/ref.log 2>&1 || { tail -20 $(PNR_DIR)/$*/ref.log; exit 1; }
	@cd $(PNR_DIR)/$*/flow && $(PNR_FLOW) DESIGN_NAME=$* SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/synth/$*.v \
	  > ../flow.log 2>&1 < /dev/null || { tail -20 ../flow.log; exit 1; }
	@$(MAKE) --no-print-directory pnr-eqcheck-$*

# eqcheck refuses inputs in its working folder, so they go one folder below
pnr-eqcheck-%:
	@command -v $(EQCHECK) >/dev/null || { echo "pnr: $(EQCHECK) not found"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in
	@cp $(PNR_DIR)/$*/synth/ref.v $(PNR_DIR)/$*/synth/ref.v.boxes $(PNR_DIR)/$*/synth/ref.findings $(PNR_DIR)/$*/eq/in/
	@cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/in/
	@cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/st
	@printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/6_final.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$*'" "verilog_design2_top: '$*'" \
	  "liberty_files: [$(call quoted,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS))]" "mode: replace" "coarse_cells: true" \
	  "golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_DIR)/$*/eq/in/ref.findings && echo dont_care || echo free)" \
	  "clock: [$(call quoted,$(or $(PNR_CLOCKS_$*),$(PNR_CLOCKS)))]" \
	  $(if $(PNR_CLOCKS_$*),"control_rule: off") "hints: ['in/st']" "threads: $(JOBS)" "budget_wall_s: 3600" \
	  > $(PNR_DIR)/$*/eq/job.yaml
	@cd $(PNR_DIR)/$*/eq && $(EQCHECK) --config job.yaml > eq.log 2>&1; echo "eqcheck exit $$?" > $(PNR_DIR)/$*/eq/exit.txt
	@$(MAKE) --no-print-directory pnr-summary-$*

# Sign-off figures of one block; any miss, or a figure that is missing, fails
PNR_METRICS = instance__count__stdcell instance__area__stdcell core__area

pnr-summary-%:
	@{ grep -E 'FLOW-040' $(PNR_DIR)/$*/synth.log; cat $(PNR_DIR)/$*/flow/reports/asap7/$*/base/6_signoff.rpt; \
	  echo "router violations $$(grep 'Number of violations' $(PNR_DIR)/$*/flow/logs/asap7/$*/base/5_2_route.log \
	    | tail -1 | grep -o '[0-9]*' | tail -1)"; \
	  for m in $(PNR_METRICS); do grep -o "\"finish__design__$$m\": [0-9.]*" $(PNR_DIR)/$*/flow/logs/asap7/$*/base/6_report.json; done; \
	  cat $(PNR_DIR)/$*/eq/exit.txt; grep -o 'Verdict: [A-Z-]*' $(PNR_DIR)/$*/eq/eq.log; } > $(PNR_DIR)/$*/summary.txt
	@cat $(PNR_DIR)/$*/summary.txt
	@awk '/^corner/ { seen++; if ($$4 < 0 || $$6 < 0) bad = 1 } \
	  /^(unrouted nets|router violations|eqcheck exit)/ { seen++; if ($$3 != "0") bad = 1 } \
	  END { exit bad || seen != 5 }' $(PNR_DIR)/$*/summary.txt || { echo "pnr: $* misses a sign-off target"; exit 1; }
