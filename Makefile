# =============================================================================
# Makefile : lint, elaboration and tests
# =============================================================================

TOP          := lyr_rnic_tx
FILELIST     := rtl/lyr_rnic_tx.f
MODEL_LIST   := rtl/lyr_asap7_models.f
WAIVERS      := rtl/lyr_rnic_tx.vlt
CLOCK_GATE   := lyr_clock_gate
ASAP7_MODELS := $(shell cat $(MODEL_LIST))

BUILD_DIR    := build
LINT_DIR     := $(BUILD_DIR)/lint
ELAB_DIR     := $(BUILD_DIR)/elab

PYTHON       ?= python3
MUTANT_JOBS  ?= 3
VERILATOR    ?= verilator
SLANG        ?= slang

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module $(TOP) --Mdir $(LINT_DIR)/verilator $(WAIVERS)
SLANG_LINT     := $(SLANG) --top $(TOP) -Werror

.PHONY: all coverage formal mutants model lint lint-files lint-verilator lint-slang elab elab-generic elab-asap7 test tool-versions clean

all: lint elab test

include tools/flow.mk
include tools/pnr.mk
include tools/gates.mk

# =============================================================================
# Lint
# =============================================================================

# every check runs, so that one failure does not hide the others
lint:
	@$(MAKE) --no-print-directory -k lint-files lint-verilator lint-slang

# every RTL file is listed once, and every listed file exists
lint-files:
	@echo "== lint: file lists"
	@status=0; \
	for file in $$(cat $(FILELIST) $(MODEL_LIST)); do \
	    [ -f "$$file" ] || { echo "listed but missing: $$file"; status=1; }; \
	done; \
	for file in rtl/*.sv; do \
	    [ "$$(grep -cx "$$file" $(FILELIST))" = 1 ] || { echo "not listed once in $(FILELIST): $$file"; status=1; }; \
	done; \
	for file in rtl/asap7/*.sv; do \
	    [ "$$(grep -cx "$$file" $(MODEL_LIST))" = 1 ] || { echo "not listed once in $(MODEL_LIST): $$file"; status=1; }; \
	done; \
	exit $$status

lint-verilator:
	@mkdir -p $(LINT_DIR)
	@echo "== lint: Verilator, generic build"
	$(VERILATOR_LINT) -f $(FILELIST)
	@echo "== lint: Verilator, ASAP7 build"
	$(VERILATOR_LINT) -DLYR_ASAP7 -f $(MODEL_LIST) -f $(FILELIST)

lint-slang:
	@echo "== lint: slang, generic build"
	$(SLANG_LINT) -f $(FILELIST)
	@echo "== lint: slang, ASAP7 build"
	$(SLANG_LINT) -DLYR_ASAP7 -f $(MODEL_LIST) -f $(FILELIST)

# =============================================================================
# Elaboration by the synthesis tool
# =============================================================================

elab:
	@$(MAKE) --no-print-directory -k elab-generic elab-asap7

elab-generic elab-asap7: elab-%:
	@mkdir -p $(ELAB_DIR)
	$(call synth_elab,$*)

# =============================================================================
# Synthesis
# =============================================================================

.PHONY: synth

synth:
	$(call synth_full)

# =============================================================================
# Layout
# =============================================================================

.PHONY: pnr

# outside CI
# Every unit is laid out at full size, or only the one named in PNR_UNIT. The
# units, their checks and the netlist checks all run, so that one failure does
# not hide the others.
pnr:
	@status=0; \
	for unit in $(PNR_LIST); do \
	    $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-summary PNR_UNIT=$(PNR_UNIT); \
	$(MAKE) --no-print-directory gates || status=1; \
	exit $$status

# =============================================================================
# Tests
# =============================================================================

test:
	$(PYTHON) dv/run.py all

# every test again with line and branch coverage, then the merged figures
coverage:
	$(PYTHON) dv/run.py all --coverage
	$(PYTHON) dv/coverage.py --files

# =============================================================================
# Formal proofs
# =============================================================================

FORMAL_DIR    := $(BUILD_DIR)/formal
FORMAL_PROOFS := $(wildcard dv/formal/*.sby)
FORMAL_SIM    := rtl/lyr_pkg.sv rtl/lyr_fifo.sv rtl/lyr_skid.sv rtl/lyr_ram_1p.sv \
                 rtl/lyr_ram_1r1w.sv rtl/lyr_qpc_store.sv rtl/lyr_cmpl_writer.sv \
                 rtl/lyr_dma_issue.sv rtl/lyr_dma_tracker.sv rtl/lyr_axi_master.sv \
                 rtl/lyr_closer_fifo.sv \
                 dv/formal/lyr_formal_reset.sv dv/formal/lyr_formal_watch.sv \
                 dv/formal/lyr_formal_hold.sv \
                 dv/formal/lyr_fifo_order.sv dv/formal/lyr_qpc_own.sv \
                 dv/formal/lyr_cmpl_order.sv dv/formal/lyr_dma_tags.sv \
                 dv/formal/lyr_axi_route.sv dv/formal/lyr_closer_start.sv \
                 dv/formal/lyr_dma_regions.sv dv/formal/lyr_dma_drop.sv \
                 dv/formal/tb_formal.sv

# Every proof task must end in PASS, and the same properties then run as
# concurrent assertions in the simulator. abc hangs under a long TMPDIR, so
# the proofs get a short one.
formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@status=0; pids=""; \
	for proof in $(FORMAL_PROOFS); do \
	    name=$$(basename $$proof .sby); \
	    TMPDIR=/tmp sby -f --prefix $(FORMAL_DIR)/$$name $$proof > $(FORMAL_DIR)/$$name.log 2>&1 & \
	    pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	for proof in $(FORMAL_PROOFS); do \
	    name=$$(basename $$proof .sby); \
	    grep -h "DONE" $(FORMAL_DIR)/$$name.log || { echo "formal: $$name did not run"; status=1; }; \
	done; \
	exit $$status
	$(call formal_sim,tb_formal,1,$(FORMAL_SIM))

# =============================================================================
# Mutants and protocol models
# =============================================================================

# deliberate test bugs of the units listed in dv/mutants/enabled.txt
mutants:
	$(PYTHON) dv/mutants/mutants.py run -j $(MUTANT_JOBS)

# outside CI
model:
	dv/model/run.sh

clean:
	rm -rf $(BUILD_DIR)
