# =============================================================================
# gates.mk : equivalence and simulation of the netlists
# =============================================================================

EQUIV ?= eqcheck

GATES_DIR     := $(BUILD_DIR)/gates
GATES_THREADS ?= 3
EQUIV_WALL_S  ?= 2400
EQUIV_RSS_GB  ?= 8

# Registers are related from a reset held for four cycles on, as the netlist
# may code a state machine otherwise.
EQUIV_RESET_CYCLES ?= 4

# Registers without a reset power up as the checker's default takes them, so
# a pass names no assumption on them. Every unit passes so, and the weaker
# chosen_after_reset is left for a netlist that needs it, which then says so
# in its pass line.
EQUIV_UNSET ?= fixed

SYNTH_NETLIST := $(SYNTH_DIR)/$(TOP).v

# The whole top is too large for one proof, so every unit is proved alone at
# full size, against its own synthesis and against its own layout.
EQUIV_UNITS ?= $(SYNTH_UNITS)
UNIT        ?=

# unit synthesis with its stages
UNIT_SYNTH_DIR = $(GATES_DIR)/synth/$(UNIT)
UNIT_NETLIST   = $(UNIT_SYNTH_DIR)/$(UNIT).v
UNIT_STAGES    = $(UNIT_SYNTH_DIR)/stages

# Each unit's layout leaves its routed netlist and the stages of its synthesis
# in a folder of its own below PNR_UNITS_DIR.
PNR_UNITS_DIR ?= $(BUILD_DIR)/pnr
ROUTED_NETLIST = $(PNR_UNITS_DIR)/$(UNIT)/final.v
ROUTED_STAGES  = $(wildcard $(PNR_UNITS_DIR)/$(UNIT)/stages)

.PHONY: gates gates-equiv gates-equiv-synth gates-equiv-routed gates-synth-unit gates-sim gates-test

# every check runs, so that one failure does not hide the others
gates:
	@$(MAKE) --no-print-directory -k gates-equiv gates-sim gates-test

# =============================================================================
# Synthesis stages
# =============================================================================

# The checker is guided by the inner stages of the run that wrote the netlist,
# so every synthesis keeps them beside it. They leave the netlist as it is.
SYNTH_STAGES := $(SYNTH_DIR)/stages

synth: SYNTH_ENV += SYNTH_STAGES='$(SYNTH_STAGES)'

define need_unit
	@test -n "$(filter $(UNIT),$(EQUIV_UNITS))" -a -n "$(UNIT)" || \
	    { echo "equiv: name one unit, UNIT=<$(EQUIV_UNITS)>"; exit 1; }
endef

# one unit as the top, at full size, with the settings of the full synthesis
gates-synth-unit:
	$(need_unit)
	@mkdir -p $(UNIT_SYNTH_DIR)
	@rm -rf $(UNIT_STAGES) $(UNIT_NETLIST)
	@echo "== equiv: synthesis of $(UNIT) alone, $(GATES_THREADS) threads"
	@start=$$(date +%s); \
	$(SYNTH_ENV) SYNTH_TOP='$(UNIT)' SYNTH_UNITS='' SYNTH_OUT='$(UNIT_SYNTH_DIR)' \
	    SYNTH_STAGES='$(UNIT_STAGES)' SYNTH_THREADS='$(GATES_THREADS)' \
	    $(SYNTH) --no-guess --allow $(SYNTH_ALLOW) --run-record $(UNIT_SYNTH_DIR)/run.json \
	    tools/synth.tcl > $(UNIT_SYNTH_DIR)/synth.log 2>&1; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	sed -n 's/^Note: \[FLOW-040\] /synth: $(UNIT): /p' $(UNIT_SYNTH_DIR)/synth.log; \
	echo "synth: $(UNIT): exit code $$status after $$seconds s, log in $(UNIT_SYNTH_DIR)"; \
	[ $$status -eq 0 ] && [ -s $(UNIT_NETLIST) ] && [ -d $(UNIT_STAGES) ]

# =============================================================================
# Equivalence
# =============================================================================

EQUIV_LIBS     = $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)
EQUIV_REF_ARGS = $(addprefix --lib ,$(EQUIV_LIBS)) -D LYR_ASAP7 -f $(MODEL_LIST) -f $(FILELIST)

# The checker refuses links and inputs in its own folder, so every input is
# copied into in/ below the folder that it runs in.
#
# $(call equiv_job,NAME,TOP,NETLIST,STAGES) proves one netlist equal to the
# RTL of TOP. Exit code 0 is the only pass: 1 is a difference, 2 no answer
# within the budget, 3 and above a refused input.
define equiv_job
	@test -s $(3) || { echo "equiv: $(1): no netlist at $(3)"; exit 1; }
	@echo "== equiv: $(1) netlist against the RTL, $(GATES_THREADS) threads, budget $(EQUIV_WALL_S) s"
	@rm -rf $(GATES_DIR)/equiv/$(1) && mkdir -p $(GATES_DIR)/equiv/$(1)/in
	@$(SYNTH) ref --top $(2) $(EQUIV_REF_ARGS) \
	    -o $(GATES_DIR)/equiv/$(1)/in/ref.v --findings $(GATES_DIR)/equiv/$(1)/ref.findings \
	    > $(GATES_DIR)/equiv/$(1)/ref.log 2>&1 \
	    || { tail -20 $(GATES_DIR)/equiv/$(1)/ref.log; echo "equiv: $(1): no reference"; exit 1; }
	@cp $(3) $(GATES_DIR)/equiv/$(1)/in/net.v
	@if [ -n "$(4)" ]; then cp -r $(4) $(GATES_DIR)/equiv/$(1)/in/stages; fi
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(2)'"; \
	   echo "verilog_design2_top: '$(2)'"; \
	   echo "liberty_files: [$(foreach lib,$(EQUIV_LIBS),'$(lib)',)]" | sed 's/,]$$/]/'; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "reset: {rst_n: 0}"; \
	   echo "reset_cycles: $(EQUIV_RESET_CYCLES)"; \
	   echo "unset_registers: $(EQUIV_UNSET)"; \
	   if [ -n "$(4)" ]; then echo "hints: ['in/stages']"; fi; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'equiv.log'"; \
	   echo "threads: $(GATES_THREADS)"; \
	   echo "budget_wall_s: $(EQUIV_WALL_S)"; \
	   echo "budget_rss_gb: $(EQUIV_RSS_GB)"; } > $(GATES_DIR)/equiv/$(1)/job.yaml
	@cells=$$(grep -E '^ *[A-Za-z_][A-Za-z0-9_]* +[^ (]+ *\(' $(GATES_DIR)/equiv/$(1)/in/net.v | grep -cv '^ *module '); \
	start=$$(date +%s); \
	cd $(GATES_DIR)/equiv/$(1) && $(EQUIV) --config job.yaml > run.log 2>&1; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -h 'Verdict' run.log | tail -1 | sed 's/^.*Verdict/Verdict/'; \
	echo "equiv: $(1): $$cells cells, exit code $$status after $$seconds s, log in $(GATES_DIR)/equiv/$(1)"; \
	exit $$status
endef

# every unit, synthesized and routed
gates-equiv:
	@status=0; \
	for unit in $(EQUIV_UNITS); do \
	    $(MAKE) --no-print-directory gates-equiv-synth UNIT=$$unit || status=1; \
	    $(MAKE) --no-print-directory gates-equiv-routed UNIT=$$unit || status=1; \
	done; \
	exit $$status

gates-equiv-synth: gates-synth-unit
	$(call equiv_job,synth/$(UNIT),$(UNIT),$(UNIT_NETLIST),$(UNIT_STAGES))

gates-equiv-routed:
	$(need_unit)
	$(call equiv_job,routed/$(UNIT),$(UNIT),$(ROUTED_NETLIST),$(ROUTED_STAGES))

# =============================================================================
# Gate-level simulation
# =============================================================================

# kit cell models, without timing, and the RAM macro models
GATE_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
              $(ASAP7_DIR)/verilog/stdcell/empty.v $(ASAP7_MODELS)
GATE_SIM    = $(SIM) sim -nospecify --timescale 1ns/1ps --threads $(GATES_THREADS)

GATES_SEED        ?= 1
GATES_TEST_MODULE ?= test_basic
GATES_TEST        ?= test_opcodes

# Every flop and RAM word starts unknown. A failed check ends the run with
# $$error or $$fatal, and a run that stops early lacks the closing line.
gates-sim:
	@test -s $(SYNTH_NETLIST) || { echo "gates: no synthesized netlist, run make synth"; exit 1; }
	@mkdir -p $(GATES_DIR)/reset
	@echo "== gates: synthesized netlist from an unknown state through reset"
	@start=$$(date +%s); \
	$(GATE_SIM) $(GATE_MODELS) $(SYNTH_NETLIST) -f dv/gates/tb_gates_reset.f \
	    --top tb_gates_reset --seed $(GATES_SEED) > $(GATES_DIR)/reset/sim.log 2>&1; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -E '^(ERROR|FATAL)' $(GATES_DIR)/reset/sim.log | head -20; \
	grep -h '^reset from unknown state' $(GATES_DIR)/reset/sim.log; \
	grep -q '^reset from unknown state: every' $(GATES_DIR)/reset/sim.log || status=1; \
	echo "gates: reset from an unknown state: exit code $$status after $$seconds s"; \
	exit $$status

# A failed cocotb test still exits 0, so the results file decides.
COCOTB_VPI      = $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_PYTHON   = $(shell $(PYTHON) -m cocotb_tools.config --python-bin)
COCOTB_GPI      = $(shell $(PYTHON) -m cocotb_tools.config --libpython);$(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)
GATES_TEST_DIR  = $(GATES_DIR)/top

gates-test:
	@test -s $(SYNTH_NETLIST) || { echo "gates: no synthesized netlist, run make synth"; exit 1; }
	@rm -rf $(GATES_TEST_DIR) && mkdir -p $(GATES_TEST_DIR)
	@echo "== gates: $(GATES_TEST_MODULE).$(GATES_TEST) on the synthesized netlist"
	@start=$$(date +%s); \
	cd $(GATES_TEST_DIR) && \
	LYR_SIM_MODEL=netlist \
	COCOTB_TEST_MODULES=$(GATES_TEST_MODULE) \
	COCOTB_TEST_FILTER='^$(GATES_TEST_MODULE)\.$(GATES_TEST)$$' \
	COCOTB_TOPLEVEL=$(TOP) \
	COCOTB_RESULTS_FILE=results.xml \
	COCOTB_RANDOM_SEED=$(GATES_SEED) \
	PYGPI_PYTHON_BIN='$(COCOTB_PYTHON)' \
	GPI_USERS='$(COCOTB_GPI)' \
	PYTHONPATH='$(CURDIR)/dv/tests:$(CURDIR)/dv' \
	PYTHONDONTWRITEBYTECODE=1 \
	$(GATE_SIM) -vpi $(COCOTB_VPI) $(abspath $(GATE_MODELS) $(SYNTH_NETLIST)) \
	    --top $(TOP) > sim.log 2>&1; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "gates: simulator exit code $$status after $$seconds s"; \
	cd $(CURDIR) && $(PYTHON) dv/gates/results.py $(GATES_TEST_DIR)/results.xml $(GATES_TEST)
