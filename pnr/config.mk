# =============================================================================
# config.mk : layout settings of the units at reduced size
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
PNR_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

# The caller names the unit, its netlist from synthesis at the reduced size
# and its constraints, so that the flow never synthesizes the design itself.
ifeq ($(strip $(DNB_PNR_NETLIST)),)
  $(error DNB_PNR_NETLIST must name the synthesized netlist)
endif
ifeq ($(strip $(DNB_PNR_TOP)),)
  $(error DNB_PNR_TOP must name the module to lay out)
endif
export DESIGN_NAME         = $(DNB_PNR_TOP)
export DESIGN_NICKNAME     = $(DNB_PNR_TOP)
export PLATFORM            = ihp-sg13g2
export SYNTH_NETLIST_FILES = $(DNB_PNR_NETLIST)
export SDC_FILE            = $(if $(DNB_PNR_SDC),$(DNB_PNR_SDC),$(PNR_DIR)/../syn/dnb_unit.sdc)

# Under the block constraints reset recovery and removal are timed throughout
# the layout. The floorplan therefore removes the synthesis buffers instead
# of repairing timing, because the reset net has no buffer tree until
# placement builds one.
export DNB_RESET_TREE_BUILT = 1
export REMOVE_ABC_BUFFERS   = 1

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNERS = slow fast

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
SRAM_DIR    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := RM_IHPSG13_1P_1024x64_c2_bm_bist \
               RM_IHPSG13_1P_2048x64_c2_bm_bist \
               RM_IHPSG13_1P_512x64_c2_bm_bist \
               RM_IHPSG13_2P_1024x32_c2_bm_bist \
               RM_IHPSG13_2P_512x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The die follows the unit. The kit's power ring needs a core of 100 um or
# more, which the smallest unit reaches at this utilization.
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 20
export MACRO_PLACE_HALO = 30 30
export PDN_TCL          = $(PNR_DIR)/pdn.tcl
export PLACE_DENSITY    = 0.60

# Pins keep a free track between them, because the engine's pins one track
# apart crowded one edge of its die and left Metal2 and Metal3 violations
# that detailed routing could not clear. The arbiter (575 ports on a die of
# 132 um), the register unit and the scheduler have more ports than their
# dies hold at that spacing, so their pins take every track.
DENSE_PIN_UNITS := dnb_top_arb dnb_hu_regs dnb_ms_sched
ifneq ($(filter $(DNB_PNR_TOP),$(DENSE_PIN_UNITS)),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else
  export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export HOLD_SLACK_MARGIN  = 0.2
export SETUP_SLACK_MARGIN = 0.1
export TNS_END_PERCENT    = 100

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose

# -----------------------------------------------------------------------------
# Finishing
# -----------------------------------------------------------------------------
# Decap cells break the kit's rule M1.b, so rows are filled with fill cells.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# -----------------------------------------------------------------------------
# Sign-off figures
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
