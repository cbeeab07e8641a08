# =============================================================================
# mutants.mk : mutant draw and run targets
# =============================================================================

MUTANT_TABLE   ?= dv/mutants/mutants.csv
MUTANT_TRK     ?= dv/mutants/trk_mutants.csv
MUTANT_IM      ?= dv/mutants/im_mutants.csv
MUTANT_SEED    ?= 1
MUTANT_WORK    ?= $(abspath $(BUILD))/mutants
MUTANT_JOBS    ?= $(JOBS)
MUTANT_TIMEOUT ?= 1800
MUTANT_UNITS   ?=
MUTANT_IDS     ?=

.PHONY: mutants mutants-acq mutants-trk mutants-im mutants-draw mutants-draw-trk mutants-draw-im

# Every row of the given tables on its own copy, then the survivor check. Under
# make -j the runs take their slots from make's job server.
mutant_run = $(PYTHON) scripts/run_mutants.py $(addprefix --table ,$(1)) --work $(MUTANT_WORK) \
  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# The three tables share one pool, so the longest rows of every block start first
mutants:
	+$(call mutant_run,$(MUTANT_TABLE) $(MUTANT_TRK) $(MUTANT_IM))

mutants-acq:
	+$(call mutant_run,$(MUTANT_TABLE))

mutants-trk:
	+$(call mutant_run,$(MUTANT_TRK))

mutants-im:
	+$(call mutant_run,$(MUTANT_IM))

# New rows appended to a table; a later draw needs a seed not used before
mutants-draw:
	$(PYTHON) scripts/draw_mutants.py --table $(MUTANT_TABLE) --seed $(MUTANT_SEED)

mutants-draw-trk:
	$(PYTHON) scripts/draw_mutants.py --block trk --table $(MUTANT_TRK) --seed $(MUTANT_SEED)

mutants-draw-im:
	$(PYTHON) scripts/draw_mutants.py --block im --table $(MUTANT_IM) --seed $(MUTANT_SEED)
