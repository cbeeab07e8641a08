# =============================================================================
# pnr.mk : laypnr layout of both builds under the stock flow
# =============================================================================

# =============================================================================
# Settings
# =============================================================================
LAYPNR            ?= /usr/local/bin/laypnr
FLOW_HOME         ?= /opt/orfs/flow
PYTHON            ?= python3
BUILD             ?= build
SYNTH_DIR         ?= $(BUILD)/synth
LAYOUT_DIR        ?= $(BUILD)/pnr
LAYOUT_CORES      ?= 4
LAYOUT_CONFIG     := $(CURDIR)/pnr/config.mk
LAYOUT_SDC        := syn/bba_top.sdc
LAYOUT_PLATFORM   := asap7
LAYOUT_DESIGN     := bba_top
LAYOUT_VARIANT    := base

# Tracking bank, with its own settings and the same SDC
LAYOUT_TRK_CONFIG := $(CURDIR)/pnr/trk_config.mk
LAYOUT_TRK_DESIGN := bba_trk_top

# Front end, with its own settings and SDC. Its netlist keeps the units as
# modules, and the hook that follows the linking of the netlist has the router
# keep their ports as they are, with buffers, clock and reset trees on one side
# of each port, so that the routed units can still be proved one by one.
LAYOUT_IM_CONFIG  := $(CURDIR)/pnr/im_config.mk
LAYOUT_IM_SDC     := syn/bba_im_top.sdc
LAYOUT_IM_DESIGN  := bba_im_top
LAYOUT_IM_HOOK    := $(CURDIR)/tools/pnr_modules.tcl
LAYOUT_IM_OPTIONS := POST_SYNTH_TCL=$(LAYOUT_IM_HOOK)
LAYOUT_IM_NETLIST  = $(LAYOUT_DIR)/im/results/$(LAYOUT_PLATFORM)/$(LAYOUT_IM_DESIGN)/$(LAYOUT_VARIANT)/6_final.v

# Results of one build, as the flow lays them out under its WORK_HOME:
# $(1) build, $(2) design
layout_work       =  $(abspath $(LAYOUT_DIR))/$(1)
layout_results    =  $(call layout_work,$(1))/results/$(LAYOUT_PLATFORM)/$(or $(2),$(LAYOUT_DESIGN))/$(LAYOUT_VARIANT)

# =============================================================================
# One layout: $(1) build, $(2) settings, $(3) design, $(4) netlist, $(5) SDC,
# $(6) router settings
# =============================================================================
# The netlist and SDC go in as the flow's synthesis results, and -o keeps the
# flow from making them again with its own synthesis. Without $(5) the
# acquisition engine's SDC is taken.
define layout_flow
	@test -f $(FLOW_HOME)/Makefile || \
	  { echo "pnr: no flow at '$(FLOW_HOME)' (set FLOW_HOME)"; exit 1; }
	rm -rf $(call layout_work,$(1))
	mkdir -p $(call layout_results,$(1),$(3))
	cp $(4) $(call layout_results,$(1),$(3))/1_2_yosys.v
	cp $(or $(5),$(LAYOUT_SDC)) $(call layout_results,$(1),$(3))/1_2_yosys.sdc
	@echo "pnr-$(1): log in $(call layout_work,$(1))/flow.log"
	@start=$$(date +%s); \
	env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS TMPDIR=/tmp \
	  $(MAKE) -f $(FLOW_HOME)/Makefile finish \
	  DESIGN_CONFIG=$(2) WORK_HOME=$(call layout_work,$(1)) FLOW_VARIANT=$(LAYOUT_VARIANT) \
	  SYNTH_NETLIST_FILES=$(abspath $(4)) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(LAYOUT_CORES) $(6) \
	  -o $(call layout_results,$(1),$(3))/1_2_yosys.v -o $(call layout_results,$(1),$(3))/1_2_yosys.sdc \
	  > $(call layout_work,$(1))/flow.log 2>&1; \
	status=$$?; echo "pnr-$(1): $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 30 $(call layout_work,$(1))/flow.log; exit 1; fi
	@$(PYTHON) pnr/pnr_report.py --label "$(3) $(1)" --flow-dir $(call layout_work,$(1)) \
	  --platform $(LAYOUT_PLATFORM) --design $(3) --variant $(LAYOUT_VARIANT) \
	  > $(call layout_work,$(1))/summary.txt; status=$$?; cat $(call layout_work,$(1))/summary.txt; exit $$status
endef

# =============================================================================
# Targets
# =============================================================================
.PHONY: pnr pnr-default pnr-stripped pnr-trk pnr-im

pnr: pnr-default pnr-stripped pnr-trk pnr-im

pnr-default pnr-stripped: pnr-%: $(SYNTH_DIR)/%/netlist.v
	$(call layout_flow,$*,$(LAYOUT_CONFIG),$(LAYOUT_DESIGN),$<)

pnr-trk: $(SYNTH_DIR)/trk/netlist.v
	$(call layout_flow,trk,$(LAYOUT_TRK_CONFIG),$(LAYOUT_TRK_DESIGN),$<)

pnr-im: $(SYNTH_DIR)/im/netlist.v
	$(call layout_flow,im,$(LAYOUT_IM_CONFIG),$(LAYOUT_IM_DESIGN),$<,$(LAYOUT_IM_SDC),$(LAYOUT_IM_OPTIONS))

# A routed netlist older than its netlist, settings or hooks is laid out anew,
# for the equivalence target that reads it. A layout that misses its limits
# leaves no routed netlist behind.
$(LAYOUT_IM_NETLIST): $(SYNTH_DIR)/im/netlist.v $(LAYOUT_IM_CONFIG) $(LAYOUT_IM_SDC) $(LAYOUT_IM_HOOK) \
  $(wildcard pnr/reset_tree.tcl pnr/final_reports.tcl)
	$(MAKE) --no-print-directory pnr-im || { rm -f $@; exit 1; }
