# =============================================================================
# config.mk : layout of one unit of lyr_rnic_tx at full size
# =============================================================================

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# =============================================================================
# Design
# =============================================================================

# The unit is one instance of the top, named by PNR_UNIT and laid out alone at
# its default, full-size parameters. The constraint file takes the unit's port
# delays from its name.

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

export VERILOG_FILES   = $(addprefix $(PROJECT_DIR)/,$(shell cat $(PROJECT_DIR)/rtl/lyr_rnic_tx.f))
export VERILOG_DEFINES = -D LYR_ASAP7
export SDC_FILE        = $(PROJECT_DIR)/syn/lyr_rnic_tx.sdc

# =============================================================================
# Macros
# =============================================================================

MACROS = $(basename $(notdir $(shell cat $(PROJECT_DIR)/rtl/lyr_asap7_models.f)))

# The platform's 128x64 register file draws its M4 supply stripes 0.024 um from
# the signal pins, under the 0.072 um that wide metal needs, so every wire into
# a pin beside a stripe is a violation. The layout reads a copy with the stripes
# pulled back to 0.096 um, where the 64x64 register file has them. The copy is
# made outside the repository at every run, one for each unit, so that
# layouts of two units can run at once.
MACRO_LEF_DIR ?= $(or $(TMPDIR),/tmp)/lyr_rnic_tx_pnr_lef/$(PNR_UNIT)
TRIMMED_MACROS = fakeregfile_128x64
$(foreach macro,$(TRIMMED_MACROS),$(shell mkdir -p $(MACRO_LEF_DIR) && \
    sed -e 's/RECT 0\.048 \([0-9.]*\) 8\.312 /RECT 0.096 \1 8.264 /' \
        $(FLOW_HOME)/platforms/$(PLATFORM)/lef/$(macro).lef > $(MACRO_LEF_DIR)/$(macro).lef))

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(if $(filter $(TRIMMED_MACROS),$(macro)),\
                             $(MACRO_LEF_DIR),$(PLATFORM_DIR)/lef)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 5 5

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

# Units with few cells and several hundred ports get a low utilization, so that
# the edges hold the pins. The payload DMA's core is twice as wide as it is
# tall, for the two tiers of reorder buffer register files along its bottom
# edge. The retransmit unit's macros take most of its area.
#
#                             utilization  aspect  density  macro placement
FLOORPLAN_lyr_regs          = 45           1       0.60     -
FLOORPLAN_lyr_sched         = 45           1       0.60     -
FLOORPLAN_lyr_wqe_prefetch  = 40           1       0.60     -
FLOORPLAN_lyr_qpc_store     = 40           1       0.60     -
FLOORPLAN_lyr_segmenter     = 45           1       0.60     -
FLOORPLAN_lyr_payload_dma   = 40           0.5     0.60     macro_place.tcl
FLOORPLAN_lyr_hdr_builder   = 45           1       0.60     -
FLOORPLAN_lyr_icrc_closer   = 45           1       0.60     -
FLOORPLAN_lyr_rtx           = 30           1       0.60     rtx_macros.tcl
FLOORPLAN_lyr_cmpl_writer   = 35           1       0.60     -
FLOORPLAN_lyr_rec_demux     = 25           1       0.60     -
FLOORPLAN_lyr_axi_master    = 25           1       0.60     -

UNIT_FLOORPLAN = $(or $(FLOORPLAN_$(PNR_UNIT)),$(error no floorplan for unit $(PNR_UNIT)))

export CORE_UTILIZATION  = $(word 1,$(UNIT_FLOORPLAN))
export CORE_ASPECT_RATIO = $(word 2,$(UNIT_FLOORPLAN))
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(word 3,$(UNIT_FLOORPLAN))

ifneq ($(word 4,$(UNIT_FLOORPLAN)),-)
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/$(word 4,$(UNIT_FLOORPLAN))
endif

# =============================================================================
# Timing repair
# =============================================================================

# Hold is repaired to 20 ps above its check, because the repair times the
# wires by their global routes and a path repaired to 5 ps still missed by a
# fraction of a picosecond on the extracted layout. The check itself still
# fails only on negative slack.
# The segmenter's QP context request words leave a register through some ten
# levels of logic and missed their late budget by 13 ps on the extracted
# wires, so its setup repair keeps 25 ps in hand.
SETUP_MARGIN_lyr_segmenter = 25

# The retransmit unit's inputs from the QP context store and its row stage
# ended 1.8 ps short of hold at BC on the extracted wires after a repair to
# 20 ps, so its hold repair keeps 40 ps in hand.
HOLD_MARGIN_lyr_rtx = 40

export SETUP_SLACK_MARGIN = $(or $(SETUP_MARGIN_$(PNR_UNIT)),0)
export HOLD_SLACK_MARGIN  = $(or $(HOLD_MARGIN_$(PNR_UNIT)),20)

# clock tree skew
# An output is captured at the port clock's early latency and an input is
# launched at its late latency, so a port path loses the spread of the tree.
# The trees of the prefetch, the segmenter and the retransmit unit spread by
# 95, 215 and 100 ps when left free. Port paths of the first two missed setup
# at WC, and the retransmit unit's qpc_req_ready input could not be given the
# hold buffers it needed without missing setup, so these trees are built with
# their skew bounded.
CTS_SKEW_lyr_wqe_prefetch = 50
CTS_SKEW_lyr_segmenter    = 50
CTS_SKEW_lyr_rtx          = 50

export CTS_MAX_SKEW = $(CTS_SKEW_$(PNR_UNIT))

# The flow's hold repair stops at buffers for 20 % of the cells, which left
# register paths short of hold at BC, so hold is repaired once more after the
# clock tree without that cap.
export POST_CTS_TCL = $(PROJECT_DIR)/pnr/hold_repair.tcl
