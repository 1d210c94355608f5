# ============================================================================
# config.mk  Layout settings of one unit, ASAP7, both corners
# ============================================================================

# The unit, the build and the netlist come from the caller:
#   HW_UNIT      module name of the unit (hw_access, hw_rtr, ...)
#   HW_BUILD     small or large
#   HW_NETLIST   synthesized netlist of the unit

export PLATFORM               = asap7
export DESIGN_NAME            = $(HW_UNIT)
export DESIGN_NICKNAME        = $(HW_UNIT)_$(HW_BUILD)

export SYNTH_NETLIST_FILES    = $(HW_NETLIST)
export SDC_FILE               = $(HW_ROOT)/syn/layout/hw_unit.sdc

# ============================================================================
# Corners
# ============================================================================

export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Macros
# ============================================================================

# The DMA's staging buffer is the one macro of the design
ifeq ($(HW_UNIT),hw_pdma)
export ADDITIONAL_LEFS        = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS        = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO       = 2 2
export GDS_ALLOW_EMPTY        = fake.*
endif

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION       ?= 50
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY          ?= 0.60
export HOLD_SLACK_MARGIN      ?= 20
export SETUP_SLACK_MARGIN     ?= 0
export TNS_END_PERCENT        = 100
export SKIP_LAST_GASP         ?= 1
