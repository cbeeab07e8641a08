# =============================================================================
# im_config.mk : layout settings of bba_im_top for ASAP7
# =============================================================================

# =============================================================================
# Design
# =============================================================================
export PLATFORM              = asap7
export DESIGN_NAME           = bba_im_top

# The make target names the synthesized netlist
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist of the front end)
endif
export SYNTH_NETLIST_FILES

CONFIG_DIR                  := $(abspath $(dir $(DESIGN_CONFIG)))
export SDC_FILE              = $(abspath $(CONFIG_DIR)/../syn/bba_im_top.sdc)

# The netlist keeps the six units as modules, and the layout keeps them too,
# so that the routed netlist can be proved equal to the RTL unit by unit.
export OPENROAD_HIERARCHICAL = 1

# =============================================================================
# Corners
# =============================================================================
export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES)

# =============================================================================
# Floorplan
# =============================================================================
# Standard cells only, so the core is sized from their area
export CORE_UTILIZATION      = 55
export CORE_ASPECT_RATIO     = 1
export CORE_MARGIN           = 2
export PLACE_DENSITY         = 0.65

# =============================================================================
# Timing repair
# =============================================================================
# Hold is repaired 10 ps beyond zero to cover the change from estimated to
# extracted wires after detailed routing.
export HOLD_SLACK_MARGIN     = 10

# =============================================================================
# Hooks
# =============================================================================
export PRE_CTS_TCL           = $(CONFIG_DIR)/reset_tree.tcl
export POST_FINAL_REPORT_TCL = $(CONFIG_DIR)/final_reports.tcl
