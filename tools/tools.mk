# =============================================================================
# tools.mk : elaboration and synthesis commands
# =============================================================================

GATESYN       ?= gatesyn
MACRO_MODELS  := rtl/models/fakeram7_256x256.sv rtl/models/fakeram_256x64.sv
ELAB_FLAGS    := --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS))
ELAB_STRIPPED := -G SecondaryEnable=0 -G DopplerRateEnable=0 -G NeighborhoodEnable=0

.PHONY: elab-default elab-stripped

elab: elab-default elab-stripped

elab-default:
	$(GATESYN) lint --top bba_top $(ELAB_FLAGS) -f $(RTL_F)

elab-stripped:
	$(GATESYN) lint --top bba_top $(ELAB_FLAGS) $(ELAB_STRIPPED) -f $(RTL_F)
