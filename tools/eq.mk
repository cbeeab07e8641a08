# =============================================================================
# eq.mk : eqcheck proofs of the synthesized and routed netlists
# =============================================================================

# =============================================================================
# Settings
# =============================================================================
EQCHECK          ?= eqcheck
GATESYN          ?= gatesyn
PYTHON           ?= python3
BUILD            ?= build
SYNTH_DIR        ?= $(BUILD)/synth
LAYOUT_DIR       ?= $(BUILD)/pnr
EQ_DIR           ?= $(BUILD)/eq
EQ_THREADS       ?= 4
EQ_BUDGET_S      ?= 3600
EQ_PLATFORM      ?= $(FLOW_HOME)/platforms/asap7
EQ_CLOCK         := clk_i

# Design under proof, which the tracking targets below change
EQ_TOP            = $(SYNTH_TOP)
EQ_RTL_F          = $(RTL_F)
EQ_MACROS         = $(SYNTH_MACROS)

# Libraries of synthesis: slow corner and RVT, then the macros
EQ_LIB_DIR        = $(EQ_PLATFORM)/lib/NLDM
EQ_CELL_LIBS      = $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(EQ_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
EQ_MACRO_LIBS     = $(foreach macro,$(EQ_MACROS),$(EQ_LIB_DIR)/$(macro).lib)

# Netlists under proof
eq_synth_netlist  = $(SYNTH_DIR)/$(1)/netlist.v
eq_routed_results = $(LAYOUT_DIR)/$(1)/results/asap7/$(EQ_TOP)/base
eq_routed_netlist = $(call eq_routed_results,$(1))/6_final.v

# =============================================================================
# One proof: $(1) job name, $(2) build, $(3) netlist
# =============================================================================
# The reference is written from the RTL as it stands, so an RTL change after
# synthesis shows up as a failed proof. The hints are the stages of this
# build's synthesis. Nothing in them is believed, so a netlist from another
# run of the same inputs is still proved soundly.
define eq_prove
	@test -f $(3) || { echo "$@: no netlist at '$(3)'"; exit 1; }
	@test -f $(SYNTH_DIR)/$(2)/stages/ladder.txt || \
	  { echo "$@: no stages in '$(SYNTH_DIR)/$(2)' (make synth-$(2))"; exit 1; }
	@test -n "$(EQ_CELL_LIBS)" || \
	  { echo "$@: no ASAP7 libraries in '$(EQ_LIB_DIR)' (set FLOW_HOME)"; exit 1; }
	rm -rf $(EQ_DIR)/$(1)
	mkdir -p $(EQ_DIR)/$(1)/in

	@# Reference, netlist and hints one folder below the job
	$(GATESYN) ref --top $(EQ_TOP) $(addprefix --lib ,$(EQ_MACRO_LIBS)) \
	  $(addprefix -G ,$(SYNTH_PARAMS_$(2))) -o $(EQ_DIR)/$(1)/in/ref.v \
	  --findings $(EQ_DIR)/$(1)/in/findings.txt -f $(EQ_RTL_F) \
	  > $(EQ_DIR)/$(1)/ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/$(1)/ref.log; exit 1; }
	cp $(3) $(EQ_DIR)/$(1)/in/netlist.v
	cp -r $(SYNTH_DIR)/$(2)/stages $(EQ_DIR)/$(1)/in/stages
	$(GATESYN) counts $(addprefix --lib ,$(EQ_CELL_LIBS)) $(addprefix --macro-lib ,$(EQ_MACRO_LIBS)) \
	  --top $(EQ_TOP) -o $(EQ_DIR)/$(1)/cells.txt $(EQ_DIR)/$(1)/in/netlist.v \
	  > $(EQ_DIR)/$(1)/counts.log 2>&1 || { tail -n 20 $(EQ_DIR)/$(1)/counts.log; exit 1; }
	@changed=$$(find rtl -newer $(SYNTH_DIR)/$(2)/netlist.v \( -name '*.sv' -o -name '*.f' \) | head -n 3); \
	  if [ -n "$$changed" ]; then echo "$@: RTL newer than synthesis:" $$changed; fi

	@# Job file
	libraries=$$(printf "'%s', " $(abspath $(EQ_CELL_LIBS) $(EQ_MACRO_LIBS)) | sed 's/, $$//'); \
	sed -e 's|@TOP@|$(EQ_TOP)|g' -e "s|@LIBERTY@|$$libraries|" -e 's|@CLOCK@|$(EQ_CLOCK)|' \
	  -e "s|@HINTS@|'in/stages'|" -e 's|@THREADS@|$(EQ_THREADS)|' -e 's|@BUDGET@|$(EQ_BUDGET_S)|' \
	  tools/eq_job.yaml > $(EQ_DIR)/$(1)/job.yaml

	@# eqcheck refuses a path through a symbolic link, so it runs in the real folder
	@echo "$@: log in $(EQ_DIR)/$(1)/eqcheck.out"
	@start=$$(date +%s); \
	( cd -P $(EQ_DIR)/$(1) && $(EQCHECK) --config job.yaml > eqcheck.out 2>&1 ); \
	status=$$?; echo $$status > $(EQ_DIR)/$(1)/status; \
	echo "$@: $$(( $$(date +%s) - start )) s, exit $$status"
	@$(PYTHON) tools/eq_summary.py --label "$(EQ_TOP) $(1)" --netlist $(3) \
	  --cells $(EQ_DIR)/$(1)/cells.txt --report $(EQ_DIR)/$(1)/report.json \
	  --findings $(EQ_DIR)/$(1)/in/findings.txt --status $(EQ_DIR)/$(1)/status \
	  > $(EQ_DIR)/$(1)/summary.txt; status=$$?; cat $(EQ_DIR)/$(1)/summary.txt; exit $$status
endef

# =============================================================================
# Front end, unit by unit
# =============================================================================
# The front end's netlists keep the six units as modules with the ports of the
# RTL and no logic across their borders. Each unit module is proved against
# its RTL module with every input free, and the top against the RTL top with
# the units as boxes, compared at their pins. The seven proofs together cover
# the whole block. The stages of synthesis hold the flat design and fit none
# of these tops, so the proofs run without hints.
EQ_IM_PARTS       = $(join $(addsuffix =,$(SYNTH_IM_UNITS)),$(SYNTH_IM_MODULES))
EQ_IM_BOXES       = $(addprefix --blackbox ,$(SYNTH_IM_MODULES))

# $(call eq_im_part,BLOCK,PART,MODULE,NETLIST,WHOLE NETLIST,REFERENCE OPTIONS)
# One proof in BLOCK/PART, written as a single shell line so that the next
# part still runs after a failure. A part that cannot start leaves no status,
# and the summary counts it as not proved.
eq_im_part = job=$(EQ_DIR)/$(1)/$(2); mkdir -p $$job/in; \
  echo "eq-$(1): $(2) ($(3)), log in $$job/eqcheck.out"; \
  $(GATESYN) ref --top $(3) $(6) -o $$job/in/ref.v --findings $$job/in/findings.txt \
    -f $(EQ_RTL_F) > $$job/ref.log 2>&1 && \
  $(GATESYN) counts $(addprefix --lib ,$(EQ_CELL_LIBS)) --top $(3) -o $$job/cells.txt $(5) \
    > $$job/counts.log 2>&1 && \
  cp $(4) $$job/in/netlist.v && \
  sed -e 's|@TOP@|$(3)|g' -e "s|@LIBERTY@|$$libraries|" -e 's|@CLOCK@|$(EQ_CLOCK)|' \
    -e 's|@HINTS@||' -e 's|@THREADS@|$(EQ_THREADS)|' -e 's|@BUDGET@|$(EQ_BUDGET_S)|' \
    tools/eq_job.yaml > $$job/job.yaml && \
  { start=$$(date +%s); ( cd -P $$job && $(EQCHECK) --config job.yaml > eqcheck.out 2>&1 ); \
    echo $$? > $$job/status; \
    echo "eq-$(1): $(2) $$(( $$(date +%s) - start )) s, exit $$(cat $$job/status)"; } || \
  echo "eq-$(1): $(2) did not start, see the logs in $$job";

# $(call eq_im_block,BLOCK,NETLIST)
# The top's netlist is a copy without the unit modules, which the reference's
# box file then declares for both sides. The split refuses a netlist whose top
# does not hold each unit once.
define eq_im_block
	@test -n "$(EQ_CELL_LIBS)" || \
	  { echo "$@: no ASAP7 libraries in '$(EQ_LIB_DIR)' (set FLOW_HOME)"; exit 1; }
	rm -rf $(EQ_DIR)/$(1)
	mkdir -p $(EQ_DIR)/$(1)
	$(PYTHON) tools/eq_split.py --netlist $(2) --top $(SYNTH_IM_TOP) $(addprefix --unit ,$(EQ_IM_PARTS)) \
	  -o $(EQ_DIR)/$(1)/top_netlist.v
	@libraries=$$(printf "'%s', " $(abspath $(EQ_CELL_LIBS)) | sed 's/, $$//'); \
	$(foreach part,$(EQ_IM_PARTS),$(call eq_im_part,$(1),$(firstword $(subst =, ,$(part))),$(lastword $(subst =, ,$(part))),$(2),$(2))) \
	$(call eq_im_part,$(1),top,$(SYNTH_IM_TOP),$(EQ_DIR)/$(1)/top_netlist.v,$(2),$(EQ_IM_BOXES)) \
	true
	@$(PYTHON) tools/eq_summary.py --label "$(SYNTH_IM_TOP) $(1)" --netlist $(2) \
	  $(foreach part,$(EQ_IM_PARTS),--part $(part):$(EQ_DIR)/$(1)/$(firstword $(subst =, ,$(part)))) \
	  --part top=$(SYNTH_IM_TOP):$(EQ_DIR)/$(1)/top \
	  > $(EQ_DIR)/$(1)/summary.txt; status=$$?; cat $(EQ_DIR)/$(1)/summary.txt; exit $$status
endef

# =============================================================================
# Targets
# =============================================================================
.PHONY: eq eq-default eq-stripped eq-trk eq-im eq-synth eq-synth-default eq-synth-stripped eq-synth-trk \
  eq-synth-im

# Each proof takes EQ_THREADS cores and some 4 GB, so they run one at a time
.NOTPARALLEL: eq eq-synth eq-im eq-synth-im

eq: eq-default eq-stripped eq-trk eq-im

eq-synth: eq-synth-default eq-synth-stripped eq-synth-trk eq-synth-im

eq-trk eq-synth-trk: EQ_TOP = $(SYNTH_TRK_TOP)
eq-trk eq-synth-trk: EQ_RTL_F = $(SYNTH_TRK_F)
eq-trk eq-synth-trk: EQ_MACROS = $(SYNTH_TRK_MACROS)

eq-synth-default eq-synth-stripped eq-synth-trk: eq-synth-%:
	$(call eq_prove,synth-$*,$*,$(call eq_synth_netlist,$*))

# The router's input should be this build's synthesized netlist
eq-default eq-stripped eq-trk: eq-%:
	@if [ -f $(call eq_routed_results,$*)/1_2_yosys.v ] && [ -f $(call eq_synth_netlist,$*) ] && \
	  ! cmp -s $(call eq_routed_results,$*)/1_2_yosys.v $(call eq_synth_netlist,$*); then \
	  echo "eq-$*: layout input differs from $(call eq_synth_netlist,$*), hints may guide less"; fi
	$(call eq_prove,routed-$*,$*,$(call eq_routed_netlist,$*))

# The front end has no macro, so no macro library is read. Both targets make
# their netlist anew where it is older than its sources, so that one call
# proves the RTL as it stands.
eq-im eq-synth-im: EQ_RTL_F = $(SYNTH_IM_F)

eq-synth-im: $(SYNTH_DIR)/im/netlist.v
	$(call eq_im_block,synth-im,$<)

eq-im: $(LAYOUT_IM_NETLIST)
	@cmp -s $(dir $<)1_2_yosys.v $(SYNTH_DIR)/im/netlist.v || \
	  { echo "eq-im: layout input differs from $(SYNTH_DIR)/im/netlist.v"; exit 1; }
	$(call eq_im_block,routed-im,$<)
