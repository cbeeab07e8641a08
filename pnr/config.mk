# =============================================================================
# config.mk : layout settings of bba_top for ASAP7
# =============================================================================

# =============================================================================
# Design
# =============================================================================
export PLATFORM              = asap7
export DESIGN_NAME           = bba_top

# Both builds share this file, and the make target names the netlist of each
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist of the build)
endif
export SYNTH_NETLIST_FILES

CONFIG_DIR                  := $(abspath $(dir $(DESIGN_CONFIG)))
export SDC_FILE              = $(abspath $(CONFIG_DIR)/../syn/bba_top.sdc)

# =============================================================================
# Libraries and corners
# =============================================================================
export ADDITIONAL_LEFS       = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                               $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS       = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib

export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The RAM macros come as LEF views only
export GDS_ALLOW_EMPTY       = fake.*

# =============================================================================
# Floorplan
# =============================================================================
export CORE_UTILIZATION      = 70
export CORE_ASPECT_RATIO     = 1
export CORE_MARGIN           = 2
export MACRO_PLACE_HALO      = 2 2
export PLACE_DENSITY         = 0.60

# =============================================================================
# Timing repair
# =============================================================================
# Hold is repaired 10 ps beyond zero to cover the change from estimated to
# extracted wires after detailed routing.
export HOLD_SLACK_MARGIN     = 10

# =============================================================================
# Hooks
# =============================================================================
# The synchronized reset is timed from the clock tree step on
export PRE_CTS_TCL           = $(CONFIG_DIR)/reset_tree.tcl

# Slack of each corner and routing completeness, for the summary
export POST_FINAL_REPORT_TCL = $(CONFIG_DIR)/final_reports.tcl
