# =============================================================================
# flow.mk : commands of the vendor tools
# =============================================================================

SYNTH ?= gatesyn

# =============================================================================
# Design check
# =============================================================================

# The clock gate wrapper holds an intended latch, so it is checked as a black
# box. The macro models are trusted and only give the macros their ports.
SYNTH_LINT_RULES := --rules chip --no-latches --blackbox $(CLOCK_GATE)

ELAB_ARGS_generic := -f $(FILELIST)
ELAB_ARGS_asap7   := -D LYR_ASAP7 $(addprefix --ours ,$(ASAP7_MODELS)) -f $(FILELIST)

ELAB_WAIVERS := tools/elab_waivers.txt

# $(call synth_elab,BUILD) elaborates one build. Any error fails it, as does a
# warning whose code is not waived in $(ELAB_WAIVERS) or an exit code other than
# 0 (2 and above mean that nothing was checked).
define synth_elab
	@echo "== elab: $(1) build"
	@rm -f $(ELAB_DIR)/$(1).run.json
	@$(SYNTH) --no-guess --run-record $(ELAB_DIR)/$(1).run.json \
	    lint --top $(TOP) $(SYNTH_LINT_RULES) $(ELAB_ARGS_$(1)) \
	    > $(ELAB_DIR)/$(1).log 2>&1; \
	status=$$?; \
	cat $(ELAB_DIR)/$(1).log; \
	waived=$$(grep -v '^#' $(ELAB_WAIVERS) | cut -f1 | paste -sd'|'); \
	errors=$$(grep -cE '^ERROR' $(ELAB_DIR)/$(1).log); \
	open=$$(grep -E '^Warning' $(ELAB_DIR)/$(1).log | grep -cvE "\[($$waived)\]"); \
	accepted=$$(grep -E '^Warning' $(ELAB_DIR)/$(1).log | grep -cE "\[($$waived)\]"); \
	echo "elab: $(1) build: $$errors errors, $$open open warnings, $$accepted waived warnings, exit code $$status"; \
	if [ $$status -ne 0 ] || [ $$errors -ne 0 ] || [ $$open -ne 0 ]; then \
	    echo "elab: $(1) build has findings"; exit 1; fi
endef

# =============================================================================
# Synthesis
# =============================================================================

SYNTH_DIR     := $(BUILD_DIR)/synth
SYNTH_SDC     := syn/lyr_rnic_tx_synth.sdc
SYNTH_THREADS ?= $(shell nproc)

# ASAP7 from the flow's platform folder, slow corner, regular threshold cells
ASAP7_DIR        = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR    = $(ASAP7_DIR)/lib/NLDM
ASAP7_CELL_LIBS  = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                       AO_RVT_SS_nldm_211120.lib.gz \
                       INVBUF_RVT_SS_nldm_220122.lib.gz \
                       OA_RVT_SS_nldm_211120.lib.gz \
                       SEQ_RVT_SS_nldm_220123.lib \
                       SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACROS     = $(basename $(notdir $(ASAP7_MODELS)))
ASAP7_MACRO_LIBS = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
ASAP7_LEFS       = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                   $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                   $(foreach macro,$(ASAP7_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
ASAP7_DONT_USE   = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# units kept as modules, so that cells, area and slack are reported per unit
SYNTH_UNITS := lyr_regs lyr_sched lyr_wqe_prefetch lyr_qpc_store lyr_segmenter \
               lyr_payload_dma lyr_hdr_builder lyr_icrc_closer lyr_rtx lyr_cmpl_writer \
               lyr_rec_demux lyr_axi_master

# Guesses stop the run, with two exceptions. SV-003/cell-text: the macro
# models are read only for their ports, and the macro Liberty cells take their
# place. SV-259: the clock gate latch is read by its own AND gate alone.
SYNTH_ALLOW := SV-003/cell-text,SV-259

SYNTH_ENV = SYNTH_TOP='$(TOP)' \
            SYNTH_FILELISTS='$(MODEL_LIST) $(FILELIST)' \
            SYNTH_DEFINES='LYR_ASAP7' \
            SYNTH_LIBS='$(ASAP7_CELL_LIBS)' \
            SYNTH_MACRO_LIBS='$(ASAP7_MACRO_LIBS)' \
            SYNTH_LEFS='$(ASAP7_LEFS)' \
            SYNTH_WIRE_RC='$(ASAP7_DIR)/setRC.tcl' \
            SYNTH_DONT_USE='$(ASAP7_DONT_USE)' \
            SYNTH_UNITS='$(SYNTH_UNITS)' \
            SYNTH_RESET='rst_n' \
            SYNTH_SDC='$(SYNTH_SDC)' \
            SYNTH_THREADS='$(SYNTH_THREADS)' \
            SYNTH_OUT='$(SYNTH_DIR)' \
            SYNTH_PATHS='10'

# report file and a line that it must hold
SYNTH_SECTIONS := results.rpt:worst.slack \
                  estimate.rpt:slack \
                  paths.rpt:^Endpoint \
                  endpoints.rpt:^Endpoint \
                  cells.rpt:design.hierarchy \
                  memories.rpt:generated-by \
                  units.rpt:^total \
                  blocks.rpt:^block \
                  macros.rpt:^memory \
                  failing.rpt:^.*slack_ps \
                  unit_paths.rpt:^Endpoint \
                  summary.rpt:^Worst

# $(call synth_full) synthesizes the whole design and prints the summary. It
# fails on a tool exit code other than 0, on a missing or empty report, on a
# unit without a row, and on a log without the closing estimate (FLOW-040).
define synth_full
	@test -d $(ASAP7_LIB_DIR) || { echo "synth: no ASAP7 libraries in $(ASAP7_LIB_DIR), is FLOW_HOME set?"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/$(TOP).v $(SYNTH_DIR)/run.json $(SYNTH_DIR)/synth.log
	@echo "== synth: $(TOP), ASAP7 slow corner, $(SYNTH_THREADS) threads"
	@start=$$(date +%s); \
	$(SYNTH_ENV) $(SYNTH) --no-guess --allow $(SYNTH_ALLOW) --run-record $(SYNTH_DIR)/run.json \
	    tools/synth.tcl > $(SYNTH_DIR)/synth.log 2>&1; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ]; then \
	    grep -E '^(ERROR|Warning)' $(SYNTH_DIR)/synth.log | head -40; \
	    echo "synth: failed, exit code $$status after $$seconds s, log in $(SYNTH_DIR)/synth.log"; exit 1; \
	fi; \
	missing=0; \
	for section in $(SYNTH_SECTIONS); do \
	    file=$(SYNTH_DIR)/$${section%%:*}; \
	    grep -qE "$${section#*:}" $$file 2>/dev/null || { echo "synth: report missing or incomplete: $$file"; missing=1; }; \
	done; \
	[ -s $(SYNTH_DIR)/$(TOP).v ] || { echo "synth: no netlist"; missing=1; }; \
	for unit in $(SYNTH_UNITS); do \
	    grep -qw $$unit $(SYNTH_DIR)/units.rpt 2>/dev/null || { echo "synth: no row for $$unit"; missing=1; }; \
	done; \
	estimate=$$(sed -n 's/^Note: \[FLOW-040\] //p' $(SYNTH_DIR)/synth.log); \
	[ -n "$$estimate" ] || { echo "synth: the log has no closing estimate"; missing=1; }; \
	if grep -q 'FLOW-042' $(SYNTH_DIR)/synth.log; then relaxed=yes; else relaxed=no; fi; \
	{ echo ""; \
	  echo "Run"; \
	  echo "  $$estimate"; \
	  echo "  clock relaxed by synthesis (FLOW-042): $$relaxed"; \
	  echo "  run time: $$seconds s on $(SYNTH_THREADS) threads"; } >> $(SYNTH_DIR)/summary.rpt; \
	cat $(SYNTH_DIR)/summary.rpt; \
	echo "reports in $(SYNTH_DIR)"; \
	exit $$missing
endef

# =============================================================================
# Versions
# =============================================================================

VENDOR_TOOLS := gatesyn laypnr poppy eqcheck

tool-versions:
	@for tool in $(VENDOR_TOOLS); do $$tool --version | head -1; done

# =============================================================================
# Simulation of the formal properties
# =============================================================================

SIM ?= poppy

# $(call formal_sim,TOP,SEED,SOURCES) runs the concurrent form of the formal
# properties under random stimulus. A failed assertion or $$error exits 1.
define formal_sim
	@echo "== formal: $(1) in the simulator, seed $(2)"
	@cd $(FORMAL_DIR) && $(SIM) sim $(addprefix $(CURDIR)/,$(3)) --top $(1) --seed $(2) \
	    > $(1).sim.log 2>&1; status=$$?; tail -3 $(1).sim.log; exit $$status
endef
