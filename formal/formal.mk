# =============================================================================
# formal.mk : SymbiYosys proofs of ownership, reports and start bound
# =============================================================================

SBY          ?= sby
FORMAL_BUILD := $(abspath $(BUILD))/formal

# Each task runs from formal/, where the .sby files name their sources
FORMAL_RUN = cd formal && $(SBY) -f -d $(FORMAL_BUILD)/$(basename $(1))_$(2) $(1) $(2)

.PHONY: formal formal-ownership formal-one-report formal-start-bound

formal: formal-ownership formal-one-report formal-start-bound formal-trk-ci

formal-ownership:
	$(call FORMAL_RUN,ownership.sby,prove)

formal-one-report:
	$(call FORMAL_RUN,one_report.sby,records)
	$(call FORMAL_RUN,one_report.sby,fifo_odd)
	$(call FORMAL_RUN,one_report.sby,fifo_even)
	$(call FORMAL_RUN,one_report.sby,reach)
	$(call FORMAL_RUN,one_report.sby,stream)

formal-start-bound:
	$(call FORMAL_RUN,start_bound.sby,ready)
	$(call FORMAL_RUN,start_bound.sby,bound)
