# =============================================================================
# synth.mk : gatesyn synthesis of every build for ASAP7
# =============================================================================

# =============================================================================
# Settings
# =============================================================================
GATESYN          ?= gatesyn
PYTHON           ?= python3
BUILD            ?= build
RTL_F            ?= rtl/bba_rtl.f
SYNTH_DIR        ?= $(BUILD)/synth
SYNTH_PLATFORM   ?= $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS    ?= 4
SYNTH_EFFORT     ?= medium
SYNTH_TCL        ?= tools/synth.tcl

# The balanced goal gives back every picosecond that its layout estimate
# allows, so every unit's slack ends near zero and the netlist's own timing
# shows paths short by up to 0.2 ns. The speed goal shows the true headroom
# of each unit for about 2% more area.
SYNTH_GOAL       ?= speed

SYNTH_TOP        := bba_top
SYNTH_SDC        := syn/bba_top.sdc
SYNTH_UNITS      := u_ingress u_code_window u_correlator u_corner_turn u_fft u_detector u_sequencer

# Macros of the RAM wrapper: 12 corner-turn, 6 map and 1 replica
SYNTH_MACROS     := fakeram7_256x256 fakeram_256x64
SYNTH_MACRO_USE  := 19

# Parameters of each build, as NAME=VALUE
SYNTH_PARAMS_default  :=
SYNTH_PARAMS_stripped := SecondaryEnable=0 DopplerRateEnable=0 NeighborhoodEnable=0

# Tracking channel bank, one build with the same constraints. A second run
# keeps the unit borders to count the cells of each unit, since the flat
# netlist names only flops and macros by their unit. It costs about 0.5% in
# cells, so the layout takes the flat netlist.
SYNTH_TRK_TOP       ?= bba_trk_top
SYNTH_TRK_F         ?= rtl/trk/bba_trk_rtl.f
SYNTH_TRK_UNITS     ?= u_ingress u_code_store u_channel u_correlator u_loop u_record u_control

# Macros of the RAM wrappers: 1 code store, 7 dump queue, 2 record FIFO and
# 6 loop state
SYNTH_TRK_MACROS    := fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64
SYNTH_TRK_MACRO_USE ?= 16

# Interference-mitigation front end. Its units stay modules with the ports of
# the RTL and no logic across their borders, so that the equivalence proofs
# can take them one by one, and the layout takes this netlist as it is. No
# array of the block reaches a macro, so the macros that the script loads by
# default must stay unused.
SYNTH_IM_TOP        ?= bba_im_top
SYNTH_IM_F          ?= rtl/im/bba_im_rtl.f
SYNTH_IM_SDC        ?= syn/bba_im_top.sdc
SYNTH_IM_UNITS      ?= u_ingress u_blanker u_notch u_requant u_monitor u_control
SYNTH_IM_MODULES    ?= bba_im_ingress bba_im_blanker bba_im_notch bba_im_requant bba_im_monitor \
                       bba_im_control
SYNTH_IM_MACROS     := fakeram7_256x256 fakeram_256x64
SYNTH_IM_MACRO_USE  ?= 0

# =============================================================================
# Targets
# =============================================================================
.PHONY: synth synth-default synth-stripped synth-trk synth-im

# Every build takes SYNTH_THREADS cores, so they run one after the other
.NOTPARALLEL: synth

synth: synth-default synth-stripped synth-trk synth-im

synth-default synth-stripped: synth-%:
	@test -d $(SYNTH_PLATFORM)/lib/NLDM || \
	  { echo "synth: no ASAP7 platform at '$(SYNTH_PLATFORM)' (set FLOW_HOME)"; exit 1; }
	rm -rf $(SYNTH_DIR)/$*
	mkdir -p $(SYNTH_DIR)/$*
	@echo "synth-$*: log in $(SYNTH_DIR)/$*/synth.log"
	@start=$$(date +%s); \
	$(GATESYN) $(SYNTH_TCL) -top $(SYNTH_TOP) -filelist $(RTL_F) -sdc $(SYNTH_SDC) \
	  -out $(SYNTH_DIR)/$* -platform $(SYNTH_PLATFORM) \
	  -threads $(SYNTH_THREADS) -goal $(SYNTH_GOAL) -effort $(SYNTH_EFFORT) \
	  -units "$(SYNTH_UNITS)" $(addprefix -param ,$(SYNTH_PARAMS_$*)) \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1; \
	status=$$?; echo "synth-$*: $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 20 $(SYNTH_DIR)/$*/synth.log; exit 1; fi
	@$(PYTHON) syn/synth_report.py --label "$(SYNTH_TOP) $*" \
	  --results $(SYNTH_DIR)/$*/results.txt --estimate $(SYNTH_DIR)/$*/estimate.txt \
	  --cells $(SYNTH_DIR)/$*/cells.txt \
	  --endpoints $(SYNTH_DIR)/$*/endpoints.txt --paths $(SYNTH_DIR)/$*/paths.txt \
	  --unit-paths $(SYNTH_DIR)/$*/unit_paths.txt --units $(SYNTH_UNITS) \
	  $(addprefix --macro ,$(SYNTH_MACROS)) --expect-macros $(SYNTH_MACRO_USE) \
	  > $(SYNTH_DIR)/$*/summary.txt; status=$$?; cat $(SYNTH_DIR)/$*/summary.txt; exit $$status

synth-trk:
	@test -d $(SYNTH_PLATFORM)/lib/NLDM || \
	  { echo "synth: no ASAP7 platform at '$(SYNTH_PLATFORM)' (set FLOW_HOME)"; exit 1; }
	rm -rf $(SYNTH_DIR)/trk
	mkdir -p $(SYNTH_DIR)/trk
	@echo "synth-trk: log in $(SYNTH_DIR)/trk/synth.log"
	@start=$$(date +%s); \
	$(GATESYN) $(SYNTH_TCL) -top $(SYNTH_TRK_TOP) -filelist $(SYNTH_TRK_F) -sdc $(SYNTH_SDC) \
	  -out $(SYNTH_DIR)/trk -platform $(SYNTH_PLATFORM) \
	  -threads $(SYNTH_THREADS) -goal $(SYNTH_GOAL) -effort $(SYNTH_EFFORT) \
	  -units "$(SYNTH_TRK_UNITS)" $(addprefix -macro ,$(SYNTH_TRK_MACROS)) \
	  > $(SYNTH_DIR)/trk/synth.log 2>&1; \
	status=$$?; echo "synth-trk: $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 20 $(SYNTH_DIR)/trk/synth.log; exit 1; fi
	@echo "synth-trk: unit run, log in $(SYNTH_DIR)/trk/units/synth.log"
	@mkdir -p $(SYNTH_DIR)/trk/units
	@start=$$(date +%s); \
	$(GATESYN) $(SYNTH_TCL) -top $(SYNTH_TRK_TOP) -filelist $(SYNTH_TRK_F) -sdc $(SYNTH_SDC) \
	  -out $(SYNTH_DIR)/trk/units -platform $(SYNTH_PLATFORM) \
	  -threads $(SYNTH_THREADS) -goal $(SYNTH_GOAL) -effort $(SYNTH_EFFORT) \
	  -units "$(SYNTH_TRK_UNITS)" $(addprefix -macro ,$(SYNTH_TRK_MACROS)) -keep_units 1 \
	  > $(SYNTH_DIR)/trk/units/synth.log 2>&1; \
	status=$$?; echo "synth-trk: unit run $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 20 $(SYNTH_DIR)/trk/units/synth.log; exit 1; fi
	@$(PYTHON) syn/synth_report.py --label "$(SYNTH_TRK_TOP)" \
	  --results $(SYNTH_DIR)/trk/results.txt --estimate $(SYNTH_DIR)/trk/estimate.txt \
	  --cells $(SYNTH_DIR)/trk/cells.txt \
	  --endpoints $(SYNTH_DIR)/trk/endpoints.txt --paths $(SYNTH_DIR)/trk/paths.txt \
	  --unit-paths $(SYNTH_DIR)/trk/unit_paths.txt --units $(SYNTH_TRK_UNITS) \
	  --netlist $(SYNTH_DIR)/trk/netlist.v \
	  --unit-netlist $(SYNTH_DIR)/trk/units/netlist.v --unit-results $(SYNTH_DIR)/trk/units/results.txt \
	  $(addprefix --macro ,$(SYNTH_TRK_MACROS)) --expect-macros $(SYNTH_TRK_MACRO_USE) \
	  > $(SYNTH_DIR)/trk/summary.txt; status=$$?; cat $(SYNTH_DIR)/trk/summary.txt; exit $$status

# The summary counts flops by unit in the flat copy of the netlist, and the
# cells of each unit module are added from the run's own table
synth-im:
	@test -d $(SYNTH_PLATFORM)/lib/NLDM || \
	  { echo "synth: no ASAP7 platform at '$(SYNTH_PLATFORM)' (set FLOW_HOME)"; exit 1; }
	rm -rf $(SYNTH_DIR)/im
	mkdir -p $(SYNTH_DIR)/im
	@echo "synth-im: log in $(SYNTH_DIR)/im/synth.log"
	@start=$$(date +%s); \
	$(GATESYN) $(SYNTH_TCL) -top $(SYNTH_IM_TOP) -filelist $(SYNTH_IM_F) -sdc $(SYNTH_IM_SDC) \
	  -out $(SYNTH_DIR)/im -platform $(SYNTH_PLATFORM) \
	  -threads $(SYNTH_THREADS) -goal $(SYNTH_GOAL) -effort $(SYNTH_EFFORT) \
	  -units "$(SYNTH_IM_UNITS)" -modules "$(SYNTH_IM_MODULES)" \
	  > $(SYNTH_DIR)/im/synth.log 2>&1; \
	status=$$?; echo "synth-im: $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 20 $(SYNTH_DIR)/im/synth.log; exit 1; fi
	@$(PYTHON) syn/synth_report.py --label "$(SYNTH_IM_TOP)" \
	  --results $(SYNTH_DIR)/im/results.txt --estimate $(SYNTH_DIR)/im/estimate.txt \
	  --cells $(SYNTH_DIR)/im/cells.txt \
	  --endpoints $(SYNTH_DIR)/im/endpoints.txt --paths $(SYNTH_DIR)/im/paths.txt \
	  --unit-paths $(SYNTH_DIR)/im/unit_paths.txt --units $(SYNTH_IM_UNITS) \
	  --netlist $(SYNTH_DIR)/im/netlist_flat.v \
	  $(addprefix --macro ,$(SYNTH_IM_MACROS)) --expect-macros $(SYNTH_IM_MACRO_USE) \
	  > $(SYNTH_DIR)/im/summary.txt; status=$$?; \
	awk -v modules="$(SYNTH_IM_MODULES) $(SYNTH_IM_TOP)" \
	  'BEGIN { printf "\n  %-17s %7s\n", "module", "cells"; split(modules, names, " ") } \
	   /^=== / { module = $$2 } \
	   $$3 == "cells" && module != "" { cells[module] = $$1; module = "" } \
	   END { for (i = 1; i in names; i++) { \
	     if (!(names[i] in cells)) { print "synth-im: no cell count of " names[i] > "/dev/stderr"; exit 1 } \
	     printf "  %-17s %7d\n", names[i], cells[names[i]] } \
	     print "  The top row holds the reset synchronizer and the cells outside every unit." }' \
	  $(SYNTH_DIR)/im/module_cells.txt >> $(SYNTH_DIR)/im/summary.txt || status=1; \
	cat $(SYNTH_DIR)/im/summary.txt; exit $$status

# A netlist older than the RTL, the SDC or this script is made anew, for the
# layout and gate-level targets that read it
SYNTH_SOURCES    := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/*/*.f) $(SYNTH_SDC) $(SYNTH_TCL)

$(SYNTH_DIR)/%/netlist.v: $(SYNTH_SOURCES)
	$(MAKE) --no-print-directory synth-$*

# The tracking units sit one folder deeper than the pattern above reaches
$(SYNTH_DIR)/trk/netlist.v: $(wildcard rtl/trk/*/*.sv rtl/trk/*/*.f)

# So do the front end units, and the front end has its own constraints
$(SYNTH_DIR)/im/netlist.v: $(wildcard rtl/im/*/*.sv rtl/im/*/*.f) $(SYNTH_IM_SDC)
