# =============================================================================
# im_formal.mk : SymbiYosys proofs of the interference-mitigation front end
# =============================================================================

SBY             ?= sby
IM_FORMAL_BUILD := $(abspath $(BUILD))/formal_im

# Each task runs from formal/, where the .sby files name their sources
IM_FORMAL_RUN = cd formal && TMPDIR=/tmp $(SBY) -f -d $(IM_FORMAL_BUILD)/$(basename $(1))_$(2) $(1) $(2)

.PHONY: formal-im formal-im-ci formal-im-order formal-im-banks formal-im-windows formal-im-counts \
        formal-im-reach

formal-im: formal-im-order formal-im-banks formal-im-windows formal-im-counts

# CI runs every front end proof, and the order cover stays outside
formal-im-ci: formal-im

formal-im-order:
	$(call IM_FORMAL_RUN,im_order.sby,order)

formal-im-banks:
	$(call IM_FORMAL_RUN,im_banks.sby,held)
	$(call IM_FORMAL_RUN,im_banks.sby,reach)

formal-im-windows:
	$(call IM_FORMAL_RUN,im_windows.sby,outcome)
	$(call IM_FORMAL_RUN,im_windows.sby,reach)

formal-im-counts:
	$(call IM_FORMAL_RUN,im_counts.sby,counts)
	$(call IM_FORMAL_RUN,im_counts.sby,wrap)
	$(call IM_FORMAL_RUN,im_counts.sby,check)

# Covers the watched sample at the output port, about 445 cycles from reset
formal-im-reach:
	$(call IM_FORMAL_RUN,im_order.sby,reach)
