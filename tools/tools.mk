# =============================================================================
# tools.mk : elaboration and synthesis commands
# =============================================================================

GATESYN       ?= gatesyn
MACRO_MODELS  := rtl/models/fakeram7_256x256.sv rtl/models/fakeram_256x64.sv
ELAB_FLAGS    := --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS))
ELAB_STRIPPED := -G SecondaryEnable=0 -G DopplerRateEnable=0 -G NeighborhoodEnable=0

.PHONY: elab-default elab-stripped elab-trk elab-im

TRK_MACRO_MODELS := rtl/models/fakeram7_256x256.sv rtl/models/fakeregfile_64x64.sv \
                    rtl/models/fakeregfile_128x64.sv
TRK_ELAB_FLAGS   := --rules chip --no-latches $(addprefix --ours ,$(TRK_MACRO_MODELS))

elab: elab-default elab-stripped elab-trk elab-im

elab-default:
	$(GATESYN) lint --top bba_top $(ELAB_FLAGS) -f $(RTL_F)

elab-stripped:
	$(GATESYN) lint --top bba_top $(ELAB_FLAGS) $(ELAB_STRIPPED) -f $(RTL_F)

elab-trk:
	$(GATESYN) lint --top bba_trk_top $(TRK_ELAB_FLAGS) -f $(TRK_RTL_F)

elab-im:
	$(GATESYN) lint --top bba_im_top --rules chip --no-latches -f $(IM_RTL_F)
