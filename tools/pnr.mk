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

# Results of one build, as the flow lays them out under its WORK_HOME
layout_work       =  $(abspath $(LAYOUT_DIR))/$(1)
layout_results    =  $(call layout_work,$(1))/results/$(LAYOUT_PLATFORM)/$(LAYOUT_DESIGN)/$(LAYOUT_VARIANT)

# =============================================================================
# Targets
# =============================================================================
.PHONY: pnr pnr-default pnr-stripped

pnr: pnr-default pnr-stripped

# The netlist and SDC go in as the flow's synthesis results, and -o keeps the
# flow from making them again with its own synthesis.
pnr-default pnr-stripped: pnr-%: $(SYNTH_DIR)/%/netlist.v
	@test -f $(FLOW_HOME)/Makefile || \
	  { echo "pnr: no flow at '$(FLOW_HOME)' (set FLOW_HOME)"; exit 1; }
	rm -rf $(call layout_work,$*)
	mkdir -p $(call layout_results,$*)
	cp $< $(call layout_results,$*)/1_2_yosys.v
	cp $(LAYOUT_SDC) $(call layout_results,$*)/1_2_yosys.sdc
	@echo "pnr-$*: log in $(call layout_work,$*)/flow.log"
	@start=$$(date +%s); \
	env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS TMPDIR=/tmp \
	  $(MAKE) -f $(FLOW_HOME)/Makefile finish \
	  DESIGN_CONFIG=$(LAYOUT_CONFIG) WORK_HOME=$(call layout_work,$*) FLOW_VARIANT=$(LAYOUT_VARIANT) \
	  SYNTH_NETLIST_FILES=$(abspath $<) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(LAYOUT_CORES) \
	  -o $(call layout_results,$*)/1_2_yosys.v -o $(call layout_results,$*)/1_2_yosys.sdc \
	  > $(call layout_work,$*)/flow.log 2>&1; \
	status=$$?; echo "pnr-$*: $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 30 $(call layout_work,$*)/flow.log; exit 1; fi
	@$(PYTHON) pnr/pnr_report.py --label "$(LAYOUT_DESIGN) $*" --flow-dir $(call layout_work,$*) \
	  --platform $(LAYOUT_PLATFORM) --design $(LAYOUT_DESIGN) --variant $(LAYOUT_VARIANT) \
	  > $(call layout_work,$*)/summary.txt; status=$$?; cat $(call layout_work,$*)/summary.txt; exit $$status
