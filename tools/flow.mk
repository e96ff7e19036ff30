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

# $(call synth_elab,BUILD) elaborates one build. Any warning or error fails it,
# as does an exit code other than 0 (2 and above mean that nothing was checked).
define synth_elab
	@echo "== elab: $(1) build"
	@rm -f $(ELAB_DIR)/$(1).run.json
	@$(SYNTH) --no-guess --run-record $(ELAB_DIR)/$(1).run.json \
	    lint --top $(TOP) $(SYNTH_LINT_RULES) $(ELAB_ARGS_$(1)) \
	    > $(ELAB_DIR)/$(1).log 2>&1; \
	status=$$?; \
	cat $(ELAB_DIR)/$(1).log; \
	if [ $$status -ne 0 ]; then echo "elab: $(1) build failed, exit code $$status"; exit 1; fi; \
	if grep -qE '^(Warning|ERROR)' $(ELAB_DIR)/$(1).log; then \
	    echo "elab: $(1) build has findings"; exit 1; fi
endef

# =============================================================================
# Versions
# =============================================================================

VENDOR_TOOLS := gatesyn laypnr poppy eqcheck

tool-versions:
	@for tool in $(VENDOR_TOOLS); do $$tool --version | head -1; done
