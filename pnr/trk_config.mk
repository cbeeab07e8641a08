# =============================================================================
# trk_config.mk : layout settings of bba_trk_top for ASAP7
# =============================================================================

# =============================================================================
# Design
# =============================================================================
export PLATFORM              = asap7
export DESIGN_NAME           = bba_trk_top

# The make target names the synthesized netlist
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist of the tracking bank)
endif
export SYNTH_NETLIST_FILES

CONFIG_DIR                  := $(abspath $(dir $(DESIGN_CONFIG)))
export SDC_FILE              = $(abspath $(CONFIG_DIR)/../syn/bba_top.sdc)

# =============================================================================
# Libraries and corners
# =============================================================================
# One code store RAM, and register files for the dump queue, the record FIFO
# and the loop state
export ADDITIONAL_LEFS       = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                               $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                               $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS       = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The RAM macros come as LEF views only
export GDS_ALLOW_EMPTY       = fake.*

# =============================================================================
# Floorplan
# =============================================================================
# The macros take less than a fifth of the cell area here, against over two
# thirds in the acquisition engine, so the core is sized for the standard
# cells and the buffers that repair adds.
export CORE_UTILIZATION      = 50
export CORE_ASPECT_RATIO     = 1
export CORE_MARGIN           = 2
export MACRO_PLACE_HALO      = 2 2
export MACRO_PLACEMENT_TCL   = $(CONFIG_DIR)/trk_macros.tcl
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
# The hooks of the acquisition engine serve unchanged
export PRE_CTS_TCL           = $(CONFIG_DIR)/reset_tree.tcl
export POST_FINAL_REPORT_TCL = $(CONFIG_DIR)/final_reports.tcl
