# =============================================================================
# config.mk : layout of lyr_rnic_tx at the reduced size
# =============================================================================

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# =============================================================================
# Design
# =============================================================================

export PLATFORM        = asap7
export DESIGN_NAME     = lyr_rnic_tx
export DESIGN_NICKNAME = lyr_rnic_tx

export VERILOG_FILES   = $(addprefix $(PROJECT_DIR)/,$(shell cat $(PROJECT_DIR)/rtl/lyr_rnic_tx.f))
export VERILOG_DEFINES = -D LYR_ASAP7
export SDC_FILE        = $(PROJECT_DIR)/syn/lyr_rnic_tx.sdc

# Reduced size of the whole top. Every unit, port and pipeline stage stays, and
# only the per-QP state, the WQE buffer, the tracking pool, the response queue
# and the CQ table shrink. Widths stay those of the full size, so QPNs from 128
# and CQNs from 8 up fall outside the arrays.
export VERILOG_TOP_PARAMS = CFG '{num_qp:128,wqe_slots:32,qp_slot_cap:16,read_tags:32,rob_regions:48,track_entries:640,psn_credits:512,rsp_queue:16,frame_fifo:64,checkout:8,num_cq:8}

# =============================================================================
# Macros
# =============================================================================

MACROS = $(basename $(notdir $(shell cat $(PROJECT_DIR)/rtl/lyr_asap7_models.f)))

# The platform's 128x64 register file draws its M4 supply stripes 0.024 um from
# the signal pins, under the 0.072 um that wide metal needs, so every wire into
# a pin beside a stripe is a violation. The layout reads a copy with the stripes
# pulled back to 0.096 um, where the 64x64 register file has them. The copy is
# made outside the repository at every run.
MACRO_LEF_DIR ?= $(or $(TMPDIR),/tmp)/lyr_rnic_tx_pnr_lef
TRIMMED_MACROS = fakeregfile_128x64
$(foreach macro,$(TRIMMED_MACROS),$(shell mkdir -p $(MACRO_LEF_DIR) && \
    sed -e 's/RECT 0\.048 \([0-9.]*\) 8\.312 /RECT 0.096 \1 8.264 /' \
        $(FLOW_HOME)/platforms/$(PLATFORM)/lef/$(macro).lef > $(MACRO_LEF_DIR)/$(macro).lef))

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(if $(filter $(TRIMMED_MACROS),$(macro)),\
                             $(MACRO_LEF_DIR),$(PLATFORM_DIR)/lef)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO    = 5 5
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/macro_place.tcl

# =============================================================================
# Corners
# =============================================================================

# The macro libraries count time in ns and the cells in ps, so they come last.
export CORNER         = WC
export TIMING_CORNERS = WC BC
export WC_LIB_FILES   = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES   = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Each corner is timed in a constraint mode of its own, so that the port clock
# takes that corner's clock tree latency. CORNERS is left unset, because the
# flow would then define corners that share one mode, and the hook below builds
# the modes and scenes after every step has loaded the design.
export CORNER_MODES_TCL = $(PROJECT_DIR)/pnr/corner_modes.tcl
STEPS_AFTER_SYNTHESIS = FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT \
                        GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS \
                        GLOBAL_ROUTE DETAIL_ROUTE FILLCELL DENSITY_FILL FINAL_REPORT
$(foreach step,$(STEPS_AFTER_SYNTHESIS),$(eval export PRE_$(step)_TCL = $(CORNER_MODES_TCL)))

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# =============================================================================
# Timing repair
# =============================================================================

export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN  = 5
