# =============================================================================
# mutants.mk : mutant draw and run targets
# =============================================================================

MUTANT_TABLE   ?= dv/mutants/mutants.csv
MUTANT_TRK     ?= dv/mutants/trk_mutants.csv
MUTANT_IM      ?= dv/mutants/im_mutants.csv
MUTANT_SEED    ?= 1
MUTANT_WORK    ?= $(abspath $(BUILD))/mutants
MUTANT_JOBS    ?= $(JOBS)
MUTANT_TIMEOUT ?= 900
MUTANT_UNITS   ?=
MUTANT_IDS     ?=

.PHONY: mutants mutants-acq mutants-trk mutants-im mutants-draw mutants-draw-trk mutants-draw-im

mutants: mutants-acq mutants-trk mutants-im

# Every row of the table on its own copy, then the survivor check
mutants-acq:
	$(PYTHON) scripts/run_mutants.py --table $(MUTANT_TABLE) --work $(MUTANT_WORK) \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

mutants-trk:
	$(PYTHON) scripts/run_mutants.py --table $(MUTANT_TRK) --work $(MUTANT_WORK)/trk \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

mutants-im:
	$(PYTHON) scripts/run_mutants.py --table $(MUTANT_IM) --work $(MUTANT_WORK)/im \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# New rows appended to a table; a later draw needs a seed not used before
mutants-draw:
	$(PYTHON) scripts/draw_mutants.py --table $(MUTANT_TABLE) --seed $(MUTANT_SEED)

mutants-draw-trk:
	$(PYTHON) scripts/draw_mutants.py --block trk --table $(MUTANT_TRK) --seed $(MUTANT_SEED)

mutants-draw-im:
	$(PYTHON) scripts/draw_mutants.py --block im --table $(MUTANT_IM) --seed $(MUTANT_SEED)
