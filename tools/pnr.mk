# =============================================================================
# pnr.mk : synthesis and layout commands of make pnr
# =============================================================================

PNR_SYNTH   ?= $(shell command -v gatesyn)
PNR_ROUTER  ?= $(shell command -v laypnr)
PNR_THREADS ?= 3
PNR_DIR     := $(BUILD_DIR)/pnr
PNR_CONFIG  := pnr/config.mk
PNR_CHECK   := pnr/signoff.tcl

# Every unit of the top is laid out alone, at full size, from $(PNR_CONFIG).
# PNR_UNIT picks one of them, and make pnr runs them all when it is empty.
PNR_UNITS   := $(SYNTH_UNITS)
PNR_UNIT    ?=
PNR_LIST    := $(or $(PNR_UNIT),$(PNR_UNITS))
PNR_BLOCK   := $(PNR_UNIT)
PNR_WORK    := $(CURDIR)/$(PNR_DIR)/$(PNR_BLOCK)
PNR_RESULTS := $(PNR_WORK)/results/asap7/$(PNR_BLOCK)/base
PNR_REPORTS := $(PNR_WORK)/reports/asap7/$(PNR_BLOCK)/base
PNR_LOGS    := $(PNR_WORK)/logs/asap7/$(PNR_BLOCK)/base

# PNR_TOOL fits the synthesis estimate of wires and clock tree to this router.
# The hook after the flow's netlist step gives the port clock of the SDC the
# arrival time of the clock tree from then on. A unit's skew limit in the
# layout config (CTS_MAX_SKEW) is passed to the tree builder, and a unit
# without one keeps the flow's own tree arguments.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
               PNR_UNIT=$(PNR_BLOCK) \
               WORK_HOME=$(PNR_WORK) \
               OPENROAD_EXE=$(PNR_ROUTER) \
               NUM_CORES=$(PNR_THREADS) \
               PNR_TOOL=laypnr \
               POST_SYNTH_TCL=$(CURDIR)/tools/pnr/align_port_clock.tcl \
               CTS_ARGS='$$(if $$(CTS_MAX_SKEW),-max_skew $$(CTS_MAX_SKEW))'

# =============================================================================
# Steps
# =============================================================================

# Synthesis reads the variables of the flow, so that the netlist is built from
# the same sources, parameters, libraries and SDC as the layout. Its stages are
# kept beside the routed netlist for the equivalence checker, and leave the
# netlist as it is.
define pnr_synth
	@test -n "$(PNR_BLOCK)" || { echo "pnr: name the unit in PNR_UNIT, one of $(PNR_UNITS)"; exit 1; }
	@echo "== pnr: synthesis of $(PNR_BLOCK)"
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_RESULTS) $(PNR_REPORTS) $(PNR_LOGS)
	@date +%s > $(PNR_WORK)/start
	@$(PNR_FLOW) YOSYS_EXE=$(PNR_SYNTH) RUN_YOSYS_ARGS=--orfs SYNTH_GATESYN_STAGES=$(PNR_WORK)/stages run-yosys \
	    > $(PNR_LOGS)/1_2_yosys.log 2>&1 || \
	    { grep -E '^(ERROR|Warning)' $(PNR_LOGS)/1_2_yosys.log | grep -v LIB-010 | tail -20; \
	      echo "pnr: synthesis failed, log in $(PNR_LOGS)/1_2_yosys.log"; exit 1; }
	@grep -h '^Note: \[FLOW-04[0-6]\]' $(PNR_LOGS)/1_2_yosys.log
	@cp $(PNR_RESULTS)/1_synth.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo $$(( $$(date +%s) - $$(cat $(PNR_WORK)/start) )) > $(PNR_WORK)/synth_seconds
endef

# The flow would build its own netlist again unless both files count as new.
define pnr_layout
	@test -n "$(PNR_BLOCK)" || { echo "pnr: name the unit in PNR_UNIT, one of $(PNR_UNITS)"; exit 1; }
	@echo "== pnr: layout of $(PNR_BLOCK), $(PNR_THREADS) threads"
	@rm -f $(PNR_RESULTS)/1_synth.odb $(PNR_RESULTS)/1_synth.sdc
	@$(PNR_FLOW) clean_floorplan clean_place clean_cts clean_route clean_finish > /dev/null
	@rm -f $(PNR_WORK)/final.v
	@date +%s > $(PNR_WORK)/layout_start
	@$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish \
	    > $(PNR_LOGS)/flow.log 2>&1; \
	status=$$?; \
	[ ! -f $(PNR_RESULTS)/6_final.v ] || cp $(PNR_RESULTS)/6_final.v $(PNR_WORK)/final.v; \
	[ $$status -eq 0 ] || \
	    { tail -30 $(PNR_LOGS)/flow.log; echo "pnr: layout failed, log in $(PNR_LOGS)/flow.log"; exit 1; }
endef

# The check writes signoff.rpt and ends with a verdict line. A missing report
# or verdict fails like a violation does.
define pnr_signoff
	@test -n "$(PNR_BLOCK)" || { echo "pnr: name the unit in PNR_UNIT, one of $(PNR_UNITS)"; exit 1; }
	@echo "== pnr: sign-off checks of $(PNR_BLOCK)"
	@rm -f $(PNR_WORK)/signoff.rpt
	@$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/$(PNR_CHECK) RUN_LOG_NAME_STEM=signoff \
	    SIGNOFF_REPORT=$(PNR_WORK)/signoff.rpt > $(PNR_LOGS)/signoff.run.log 2>&1; \
	status=$$?; \
	if [ ! -s $(PNR_WORK)/signoff.rpt ]; then \
	    tail -20 $(PNR_LOGS)/signoff.run.log; echo "pnr: the sign-off check did not run (exit code $$status)"; exit 1; fi; \
	cat $(PNR_WORK)/signoff.rpt; \
	if [ -f $(PNR_WORK)/synth_seconds ] && [ -f $(PNR_WORK)/layout_start ]; then \
	    echo "run time: $$(cat $(PNR_WORK)/synth_seconds) s synthesis, $$(( $$(date +%s) - $$(cat $(PNR_WORK)/layout_start) )) s layout and checks, on $(PNR_THREADS) threads"; fi; \
	echo "routed netlist: $(PNR_WORK)/final.v"; \
	[ $$status -eq 0 ] || { echo "pnr: the sign-off check ended with exit code $$status"; exit 1; }; \
	grep -qx 'verdict: pass' $(PNR_WORK)/signoff.rpt
endef

# =============================================================================
# Single steps
# =============================================================================

.PHONY: pnr-unit pnr-synth pnr-layout pnr-signoff pnr-summary

# one unit from synthesis to the checks
pnr-unit:
	$(call pnr_synth)
	$(call pnr_layout)
	$(call pnr_signoff)

pnr-synth:
	$(call pnr_synth)

# layout and check again on the netlist of the last synthesis
pnr-layout:
	$(call pnr_layout)
	$(call pnr_signoff)

pnr-signoff:
	$(call pnr_signoff)

# the verdict of every unit in the list, from its last check
pnr-summary:
	@echo "== pnr: verdicts"
	@for unit in $(PNR_LIST); do \
	    report=$(PNR_DIR)/$$unit/signoff.rpt; \
	    verdict=$$(sed -n 's/^verdict: //p' $$report 2>/dev/null); \
	    printf '  %-18s %s\n' $$unit "$${verdict:-no report}"; \
	done
