# =============================================================================
# Makefile : lint, elaboration, tests and synthesis of Brownbul-ACQ
# =============================================================================

BUILD       ?= build
SEED        ?= 1
JOBS        ?= $(shell nproc)
PYTHON      ?= python3

RTL_F       := rtl/bba_rtl.f
SIM_F       := rtl/bba_sim.f
STRIPPED    := -GSecondaryEnable=0 -GDopplerRateEnable=0 -GNeighborhoodEnable=0

.PHONY: all ci lint lint-default lint-stripped elab test model-test synth clean

all: ci

ci: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-default lint-stripped

lint-default:
	verilator --lint-only -Wall --timing rtl/lint/verilator.vlt -f $(SIM_F) --top-module bba_top
	slang --quiet --top bba_top -f $(SIM_F) -Wextra

lint-stripped:
	verilator --lint-only -Wall --timing rtl/lint/verilator.vlt -f $(SIM_F) --top-module bba_top $(STRIPPED)
	slang --quiet --top bba_top -f $(SIM_F) -Wextra $(STRIPPED)

# -----------------------------------------------------------------------------
# Model self-checks
# -----------------------------------------------------------------------------
model-test:
	$(PYTHON) -m pytest -q dv/model

clean:
	rm -rf $(BUILD)

include tools/tools.mk
include tools/sim.mk
