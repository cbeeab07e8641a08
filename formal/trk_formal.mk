# =============================================================================
# trk_formal.mk : SymbiYosys proofs of the tracking channel bank
# =============================================================================

SBY              ?= sby
TRK_FORMAL_BUILD := $(abspath $(BUILD))/formal_trk

# Each task runs from formal/, where the .sby files name their sources
TRK_FORMAL_RUN = cd formal && TMPDIR=/tmp $(SBY) -f -d $(TRK_FORMAL_BUILD)/$(basename $(1))_$(2) $(1) $(2)

.PHONY: formal-trk formal-trk-ci formal-trk-samples formal-trk-records formal-trk-outcome \
        formal-trk-latency formal-trk-wait

formal-trk: formal-trk-samples formal-trk-records formal-trk-outcome formal-trk-latency \
            formal-trk-wait

# CI runs every tracking proof
formal-trk-ci: formal-trk

formal-trk-samples:
	$(call TRK_FORMAL_RUN,trk_samples.sby,lemmas)
	$(call TRK_FORMAL_RUN,trk_samples.sby,order)

formal-trk-records:
	$(call TRK_FORMAL_RUN,trk_records.sby,order)

formal-trk-outcome:
	$(call TRK_FORMAL_RUN,trk_records.sby,outcome)

formal-trk-latency:
	$(call TRK_FORMAL_RUN,trk_records.sby,latency)

formal-trk-wait:
	$(call TRK_FORMAL_RUN,trk_records.sby,wait)
