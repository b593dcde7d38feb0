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
ASAP7_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ASAP7_MACRO_LIBS := $(patsubst %,$(ASAP7)/lib/NLDM/%.lib,$(ASAP7_MACROS))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_WORDS = filelist=$(FILELIST) 'libs=$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)' \
  'dont_use=$(SYNTH_DONT_USE)' defines=GNL_ASAP7_MACROS blackboxes=gnl_clk_gate threads=$(JOBS)
SYNTH_RUN = $(GATESYN) tools/synth.tcl $(SYNTH_WORDS)

# The log keeps the tool's summary of cells, area and slack, and the worst
# path between each pair of clocks
define synth_summary
grep -E 'FLOW-04[0-6]|^crossing ' $(1)/synth.log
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

# make test runs the manifest lines with sim=second on Poppy, which ran the
# long top-level tests without coverage counters in a half to a sixth of
# Verilator's CPU time
export GNL_SIM2_CMD = $(POPPY_SIM)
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

# Sign-off figures of one block; any miss, or a figure that is missing, fails.
# A block with two clocks also needs a crossing line at each corner.
PNR_METRICS = instance__count__stdcell instance__area__stdcell core__area

pnr-summary-%:
	@{ grep -E 'FLOW-040' $(PNR_DIR)/$*/synth.log; cat $(PNR_DIR)/$*/flow/reports/asap7/$*/base/6_signoff.rpt; \
	  echo "router violations $$(grep 'Number of violations' $(PNR_DIR)/$*/flow/logs/asap7/$*/base/5_2_route.log \
	    | tail -1 | grep -o '[0-9]*' | tail -1)"; \
	  for m in $(PNR_METRICS); do grep -o "\"finish__design__$$m\": [0-9.]*" $(PNR_DIR)/$*/flow/logs/asap7/$*/base/6_report.json; done; \
	  cat $(PNR_DIR)/$*/eq/exit.txt; grep -o 'Verdict: [A-Z-]*' $(PNR_DIR)/$*/eq/eq.log; } > $(PNR_DIR)/$*/summary.txt
	@cat $(PNR_DIR)/$*/summary.txt
	@awk -v crossings=$(if $(PNR_CLOCKS_$*),2,0) \
	  '/^corner/ { seen++; if ($$4 < 0 || $$6 < 0) bad = 1 } \
	  /^crossing/ { crossed++; if ($$4 !~ /^-?[0-9]+(\.[0-9]+)?$$/ || $$4 < 0) bad = 1 } \
	  /^(unrouted nets|router violations|eqcheck exit)/ { seen++; if ($$3 != "0") bad = 1 } \
	  END { exit bad || seen != 5 || crossed != crossings }' $(PNR_DIR)/$*/summary.txt \
	  || { echo "pnr: $* misses a sign-off target"; exit 1; }

# Full-size units, each synthesized and proved equal to its RTL by eqcheck on
# its own, because the whole design is too large for one proof
EQ_UNITS := $(PNR_UNITS)
EQ_DIR = $(abspath $(BUILD_DIR))/synth-eq

# Phony, so that make does not take synth-eq-top for a unit called top
.PHONY: synth-eq synth-eq-top gates-synth gates-shell gates-reset gates-acq gates-acq-rtl gates-acq-netlist pnr-table

synth-eq: $(addprefix synth-eq-,$(EQ_UNITS))

# One eqcheck job in folder $(1) for top $(2) with parameters $(3): synthesis
# with its stages kept, the reference, the proof and a summary. Any verdict
# other than exit 0 fails.
define synth_eq_recipe
	@command -v $(EQCHECK) >/dev/null || { echo "synth-eq: $(EQCHECK) not found"; exit 1; }
	@rm -rf $(1) && mkdir -p $(1)/synth $(1)/eq/in
	@$(SYNTH_RUN) top=$(2) sdc=$(call unit_sdc,$(2)) out=$(1)/synth stages=$(1)/synth/stages \
	  'params=$(3)' > $(1)/synth.log 2>&1 < /dev/null || { tail -20 $(1)/synth.log; exit 1; }
	@$(GATESYN) ref --top $(2) $(addprefix --lib ,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)) --blackbox gnl_clk_gate \
	  -D GNL_ASAP7_MACROS $(addprefix -G,$(3)) -F $(FILELIST) -o $(1)/synth/ref.v \
	  --findings $(1)/synth/ref.findings > $(1)/ref.log 2>&1 || { tail -20 $(1)/ref.log; exit 1; }
	@cp $(1)/synth/ref.v $(1)/synth/ref.v.boxes $(1)/synth/ref.findings $(1)/eq/in/
	@cp $(1)/synth/$(2).v $(1)/eq/in/net.v
	@cp -r $(1)/synth/stages $(1)/eq/in/st
	@printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(2)'" "verilog_design2_top: '$(2)'" \
	  "liberty_files: [$(call quoted,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS))]" "mode: replace" "coarse_cells: true" \
	  "golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(1)/eq/in/ref.findings && echo dont_care || echo free)" \
	  "clock: [$(call quoted,$(or $(PNR_CLOCKS_$(2)),$(PNR_CLOCKS)))]" \
	  $(if $(PNR_CLOCKS_$(2)),"control_rule: off") "hints: ['in/st']" "threads: $(JOBS)" "budget_wall_s: 3600" \
	  > $(1)/eq/job.yaml
	@cd $(1)/eq && $(EQCHECK) --config job.yaml > eq.log 2>&1; echo "eqcheck exit $$?" > $(1)/eq/exit.txt
	@{ grep -E 'FLOW-040|^crossing ' $(1)/synth.log; cat $(1)/eq/exit.txt; \
	  grep -o 'Verdict: [A-Z-]*' $(1)/eq/eq.log; } | tee $(1)/summary.txt
	@grep -qx 'eqcheck exit 0' $(1)/summary.txt || { echo "synth-eq: $(2) not proved equal"; exit 1; }
endef

synth-eq-%:
	@echo "synthesis and equivalence: $* at full size"
	$(call synth_eq_recipe,$(EQ_DIR)/$*,$*,)

# The whole design of each shipped build as one proof, with both clocks
PNR_CLOCKS_gnl_top := i_core_clk i_sample_clk

synth-eq-top: $(addprefix synth-eq-top-,$(BUILDS))

synth-eq-top-%:
	@echo "synthesis and equivalence: gnl_top, build $*"
	$(call synth_eq_recipe,$(EQ_DIR)/top-$*,$(TOP),$(patsubst -G%,%,$(PARAMS_$*)))

# Gate level: the default build at full size, synthesized whole, in Poppy with
# the platform's cell models and the testbench's macro models. Its top module
# is renamed so the testbench shell in dv/gates can take the RTL's name.
GATES_DIR = $(abspath $(BUILD_DIR))/gates
GATES_THREADS ?= 4
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
  $(ASAP7)/verilog/stdcell/empty.v
GATES_SIM = $(POPPY) sim -nospecify --seed 1 --threads $(GATES_THREADS) $(ASAP7_CELL_MODELS) \
  $(GATES_DIR)/gnl_top_netlist.v

gates-synth:
	@command -v $(POPPY) >/dev/null || { echo "gates: $(POPPY) not found"; exit 1; }
	@rm -rf $(GATES_DIR)/synth && mkdir -p $(GATES_DIR)/synth
	@$(SYNTH_RUN) top=$(TOP) sdc=syn/gnl_top.sdc out=$(GATES_DIR)/synth > $(GATES_DIR)/synth.log 2>&1 < /dev/null \
	  || { tail -20 $(GATES_DIR)/synth.log; exit 1; }
	@$(call synth_summary,$(GATES_DIR))
	@sed -E 's/^module $(TOP)\(/module $(TOP)_netlist(/' $(GATES_DIR)/synth/$(TOP).v > $(GATES_DIR)/gnl_top_netlist.v
	@grep -q '^module $(TOP)_netlist(' $(GATES_DIR)/gnl_top_netlist.v || { echo "gates: netlist top not found"; exit 1; }

# Shell check, ahead of the long runs. The shell must list the top testbench's
# files and elaborate with it. The RTL top, renamed as the netlist's, stands in
# for the netlist, so the check takes a minute and needs no synthesis.
GATES_SHELL = $(GATES_DIR)/shell

gates-shell:
	@command -v $(POPPY) >/dev/null || { echo "gates: $(POPPY) not found"; exit 1; }
	@rm -rf $(GATES_SHELL) && mkdir -p $(GATES_SHELL)
	@grep -E '^[^-+].*\.sv$$' dv/tb/tb.f > $(GATES_SHELL)/tb_files.txt
	@grep -E '^\.\./tb/.*\.sv$$' dv/gates/tb_gates.f | sed 's|^\.\./tb/||' > $(GATES_SHELL)/shell_files.txt
	@diff $(GATES_SHELL)/tb_files.txt $(GATES_SHELL)/shell_files.txt \
	  || { echo "gates-shell: dv/gates/tb_gates.f does not list the top testbench's files"; exit 1; }
	@sed -E 's/^module $(TOP)$$/module $(TOP)_netlist/' rtl/top/$(TOP).sv > $(GATES_SHELL)/$(TOP)_netlist.sv
	@grep -q '^module $(TOP)_netlist$$' $(GATES_SHELL)/$(TOP)_netlist.sv || { echo "gates-shell: RTL top not found"; exit 1; }
	@grep -vE '^(-F pkg/pkg\.f|top/$(TOP)\.sv)$$' rtl/gnl.f | sed -E 's|^(-F )?|\1$(abspath rtl)/|' > $(GATES_SHELL)/rtl.f
	@cd $(GATES_SHELL) && $(POPPY) sim --lint-only -F rtl.f $(TOP)_netlist.sv -F $(abspath dv/gates/tb_gates.f) \
	  +define+GNL_ASAP7_MACROS $(GATES_ACQ_PARAMS) --top gnl_tb_top > elab.log 2>&1 \
	  || { tail -20 $(GATES_SHELL)/elab.log; echo "gates-shell: the shell does not elaborate with the top testbench"; exit 1; }
	@echo "gates-shell: the shell elaborates with the top testbench"

# Every flop starts unknown; after both resets every control output must be known
gates-reset:
	@test -f $(GATES_DIR)/gnl_top_netlist.v || { echo "gates: run make gates-synth first"; exit 1; }
	@rm -rf $(GATES_DIR)/reset && mkdir -p $(GATES_DIR)/reset
	@cd $(GATES_DIR)/reset && $(GATES_SIM) -F $(abspath dv/macros/macros.f) $(abspath dv/gates/tb_gates_reset.sv) \
	  --top tb_gates_reset > sim.log 2>&1; echo "exit $$?" >> sim.log
	@tail -4 $(GATES_DIR)/reset/sim.log
	@grep -q '^TEST PASSED' $(GATES_DIR)/reset/sim.log && grep -qx 'exit 0' $(GATES_DIR)/reset/sim.log \
	  || { echo "gates-reset: failed"; exit 1; }

# The acquisition search on the netlist, from synthesis to the check. The RTL
# run and the netlist run start together from the same test line, each in its
# own folder. The netlist keeps none of the internal nets that the checker
# traces, so the RTL's trace stands in, once both runs are shown to have had
# the same stimulus and to have written the same ring records.
GATES_ACQ_TEST := top_acq_search_full_macros
GATES_ACQ_PARAMS := -GNUM_LANES=128 -GNUM_L1_CH=48 -GNUM_L5_CH=24
GATES_ACQ_TIMEOUT := 14400
GATES_ACQ_FILES := acq_config.json host.txt samples.txt records.txt

gates-acq:
	@rm -rf $(GATES_DIR)/rtl $(GATES_DIR)/netlist $(GATES_DIR)/acq
	@$(MAKE) --no-print-directory gates-shell
	@$(MAKE) --no-print-directory -j2 gates-acq-rtl gates-acq-netlist
	@mkdir -p $(GATES_DIR)/acq
	@for f in $(GATES_ACQ_FILES); do \
	  cmp $(GATES_DIR)/rtl/$(GATES_ACQ_TEST)/$$f $(GATES_DIR)/netlist/$(GATES_ACQ_TEST)/$$f \
	    || { echo "gates-acq: $$f differs between the RTL and the netlist"; exit 1; }; \
	  cp $(GATES_DIR)/netlist/$(GATES_ACQ_TEST)/$$f $(GATES_DIR)/acq/; done
	@grep -c '^ACQ ' $(GATES_DIR)/acq/records.txt | xargs echo "gates-acq: acquisition records, equal in both runs:"
	@cp $(GATES_DIR)/rtl/$(GATES_ACQ_TEST)/trace_acq.txt $(GATES_DIR)/acq/
	@cd $(GATES_DIR)/acq && $(PYTHON) $(abspath dv/top/check_acq.py) > check.log 2>&1; rc=$$?; cat check.log; \
	  test $$rc -eq 0 || { echo "gates-acq: the netlist's records fail the check"; exit 1; }
	@echo "gates-acq: passed"

gates-acq-rtl:
	@$(PYTHON) dv/bin/run_tests.py --jobs 2 --build $(GATES_DIR)/rtl $(GATES_ACQ_TEST)

gates-acq-netlist: gates-synth
	@$(PYTHON) dv/bin/run_tests.py --jobs 1 --no-check --timeout $(GATES_ACQ_TIMEOUT) --build $(GATES_DIR)/netlist \
	  --sim-cmd '$(GATES_SIM) -F $(abspath dv/gates/tb_gates.f) --top {top}' $(GATES_ACQ_TEST)

# Sign-off figures of every block that make pnr lays out, one line each
pnr-table:
	@$(PYTHON) tools/pnr_table.py $(PNR_DIR) $(PNR_UNITS)
