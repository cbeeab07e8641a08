# =============================================================================
# Makefile : lint, elaboration, tests and synthesis of Brownbul-ACQ
# =============================================================================

BUILD       ?= build
SEED        ?= 1
JOBS        ?= $(shell nproc)
PYTHON      ?= python3
YOSYS       ?= yosys

RTL_F       := rtl/bba_rtl.f
SIM_F       := rtl/bba_sim.f
STRIPPED    := -GSecondaryEnable=0 -GDopplerRateEnable=0 -GNeighborhoodEnable=0

TRK_RTL_F   := rtl/trk/bba_trk_rtl.f
TRK_SIM_F   := rtl/trk/bba_trk_sim.f

IM_RTL_F    := rtl/im/bba_im_rtl.f
IM_SIM_F    := rtl/im/bba_im_sim.f

# -j for a sub-make that is not already under the job server of make -j
sub_jobs     = $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j $(1))

.DEFAULT_GOAL := all

include tools/tools.mk
include tools/sim.mk
include tools/synth.mk
include tools/gl.mk
include tools/pnr.mk
include tools/eq.mk
include dv/coverage/coverage.mk
include dv/coverage/trk_coverage.mk
include dv/coverage/im_coverage.mk
include formal/formal.mk
include formal/trk_formal.mk
include formal/im_formal.mk
include dv/mutants/mutants.mk

.PHONY: all ci lint lint-default lint-stripped lint-ram-pins lint-ram-pins-default lint-ram-pins-stripped lint-ram-pins-trk elab test model-test clean

all: ci

formal: formal-im-ci

# The proofs run first and alone: beside the simulations of both blocks their
# solvers get too little of the machine to finish inside their time-outs. The
# coverage builds are the longest chains, so they start first.
ci:
	$(MAKE) --no-print-directory formal
	$(MAKE) --no-print-directory coverage mutants lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-default lint-stripped lint-trk lint-im lint-ram-pins

lint-default:
	verilator --lint-only -Wall --timing rtl/lint/verilator.vlt -f $(SIM_F) --top-module bba_top
	slang --quiet --top bba_top -f $(SIM_F) -Wextra

lint-stripped:
	verilator --lint-only -Wall --timing rtl/lint/verilator.vlt -f $(SIM_F) --top-module bba_top $(STRIPPED)
	slang --quiet --top bba_top -f $(SIM_F) -Wextra $(STRIPPED)

lint-trk:
	verilator --lint-only -Wall --timing rtl/lint/verilator.vlt rtl/lint/verilator_trk.vlt -f $(TRK_SIM_F) --top-module bba_trk_top
	slang --quiet --top bba_trk_top -f $(TRK_SIM_F) -Wextra

lint-im:
	verilator --lint-only -Wall --timing rtl/lint/verilator.vlt rtl/lint/verilator_im.vlt -f $(IM_SIM_F) --top-module bba_im_top
	verilator --lint-only -Wall --timing rtl/lint/verilator.vlt rtl/lint/verilator_im.vlt -f $(IM_RTL_F) --top-module bba_im_top
	slang --quiet --top bba_im_top -f $(IM_SIM_F) -Wextra

# Address and data pins of the RAMs that a reset keeps
KEPT_RAM_PINS = TMPDIR=/tmp $(YOSYS) -q -p 'tcl rtl/lint/kept_ram_pins.tcl $(1)'

lint-ram-pins: lint-ram-pins-default lint-ram-pins-stripped lint-ram-pins-trk

lint-ram-pins-default:
	$(call KEPT_RAM_PINS,bba_top $(RTL_F))

lint-ram-pins-stripped:
	$(call KEPT_RAM_PINS,bba_top $(RTL_F) $(STRIPPED))

lint-ram-pins-trk:
	$(call KEPT_RAM_PINS,bba_trk_top $(TRK_RTL_F))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
TB_LIST       := $(BUILD)/sim/bba_tb.f
TOP_TESTS     := regs regs2 jobs corners stream control abort jobctl mutants false_alarm random
SIM_BUILD_DIR := $(abspath $(BUILD))/sim

.PHONY: test-unit test-top test-stripped test-heavy test-heavy-gain test-heavy-latency

test: model-test test-unit test-top test-stripped test-trk test-im

model-test:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# Loop and measurement targets of the tracking bank at full size, about
# 10 minutes on 8 cores; model-test runs them at a reduced size
.PHONY: model-targets
model-targets:
	BBA_TRK_FULL=1 $(PYTHON) -m pytest -q -s -p no:cacheprovider dv/model/test_trk_targets.py -k full

$(TB_LIST): $(SIM_F) dv/tb/tb.f
	@mkdir -p $(@D) && printf -- '-f $(SIM_F)\n-f dv/tb/tb.f\n' > $@

# Unit testbenches of the FFT and the detector sweep
test-unit: test-unit-fft test-unit-sweep test-unit-sweep-stripped

test-unit-fft: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/unit/fft
test-unit-fft:
	$(call sim_cocotb,unit_fft,test_fft,bba_fft_tb,dv/unit/fft/fft_unit.f,$(SEED),bba_fft)

test-unit-sweep test-unit-sweep-stripped: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/unit/sweep
test-unit-sweep:
	$(call sim_cocotb,unit_sweep,test_sweep,bba_sweep_harness,dv/unit/sweep/sweep_unit.f,$(SEED),bba_detector_sweep)

test-unit-sweep-stripped:
	$(call sim_cocotb,unit_sweep_stripped,test_sweep,bba_sweep_harness,dv/unit/sweep/sweep_unit.f,$(SEED),bba_detector_sweep,-GNeighborhoodEnable=0 +neighborhood=0)

# Top-level tests of both builds
test-top: $(addprefix test-top-,$(TOP_TESTS))

test-top-%: $(TB_LIST)
	$(call sim_cocotb,top_$*,test_bba_$*,bba_tb_top,$(TB_LIST),$(SEED),bba_top)

test-stripped: $(addprefix test-stripped-,$(TOP_TESTS))

test-stripped-%: $(TB_LIST)
	$(call sim_cocotb,stripped_$*,test_bba_$*,bba_tb_top,$(TB_LIST),$(SEED),bba_top,$(SIM_STRIPPED))

# Peak-to-floor gain over 20 seeds and the full-size latency set, about an
# hour on one core each
test-heavy: test-heavy-gain test-heavy-latency test-heavy-trk test-heavy-im

test-heavy-gain: $(TB_LIST)
	$(call sim_cocotb,heavy_gain,test_bba_gain,bba_tb_top,$(TB_LIST),$(SEED),bba_top)

test-heavy-latency: $(TB_LIST)
	$(call sim_cocotb,heavy_latency,test_bba_latency,bba_tb_top,$(TB_LIST),$(SEED),bba_top)

# Line, branch and cover point coverage of the three blocks
coverage: coverage-trk coverage-im

# -----------------------------------------------------------------------------
# Tracking bank tests
# -----------------------------------------------------------------------------
TRK_TB_LIST   := $(BUILD)/sim/bba_trk_tb.f
TRK_TESTS     := regs track many aid runtime lost corners stream reset random aiding loops pull

.PHONY: test-trk test-trk-unit-loop test-trk-unit-corr test-trk-regs-small

test-trk: test-trk-unit-loop test-trk-unit-corr test-trk-regs-small $(addprefix test-trk-,$(TRK_TESTS))

$(TRK_TB_LIST): $(TRK_SIM_F) dv/trk_tb/tb.f
	@mkdir -p $(@D) && printf -- '-f $(TRK_SIM_F)\n-f dv/trk_tb/tb.f\n' > $@

test-trk-unit-corr: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/trk_unit/corr
test-trk-unit-corr:
	$(call sim_cocotb,trk_unit_corr,test_trk_corr,bba_trk_corr_tb,dv/trk_unit/corr/corr_unit.f,$(SEED),bba_trk_correlator)

test-trk-unit-loop: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/trk_unit/loop
test-trk-unit-loop:
	$(call sim_cocotb,trk_unit_loop,test_trk_loop,bba_trk_loop_tb,dv/trk_unit/loop/loop_unit.f,$(SEED),bba_trk_loop)

# Registers of a five-channel build, whose upper channel blocks are unmapped
test-trk-regs-small: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/trk_tb
test-trk-regs-small: $(TRK_TB_LIST)
	$(call sim_cocotb,trk_regs_small,test_trk_regs,bba_trk_tb_top,$(TRK_TB_LIST),$(SEED),bba_trk_top,-GChannelCount=5)

test-trk-%: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/trk_tb
test-trk-%: $(TRK_TB_LIST)
	$(call sim_cocotb,trk_$*,test_trk_$*,bba_trk_tb_top,$(TRK_TB_LIST),$(SEED),bba_trk_top)

# Loop target repeats at their heavy size, each over half an hour
TRK_HEAVY_TESTS := aiding loops pull

.PHONY: test-heavy-trk
test-heavy-trk: $(addprefix test-heavy-trk-,$(TRK_HEAVY_TESTS))

test-heavy-trk-%: export BBA_TRK_HEAVY := 1
test-heavy-trk-%: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/trk_tb
test-heavy-trk-%: $(TRK_TB_LIST)
	$(call sim_cocotb,heavy_trk_$*,test_trk_$*,bba_trk_tb_top,$(TRK_TB_LIST),$(SEED),bba_trk_top)

# -----------------------------------------------------------------------------
# Interference-mitigation front end tests
# -----------------------------------------------------------------------------
IM_TB_LIST := $(BUILD)/sim/bba_im_tb.f
IM_TESTS   := $(filter-out gl,$(sort $(patsubst dv/tests/test_im_%.py,%,$(wildcard dv/tests/test_im_*.py))))

.PHONY: test-im

test-im: $(addprefix test-im-,$(IM_TESTS))

$(IM_TB_LIST): $(IM_SIM_F) dv/im_tb/tb.f
	@mkdir -p $(@D) && printf -- '-f $(IM_SIM_F)\n-f dv/im_tb/tb.f\n' > $@

test-im-%: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/im_tb
test-im-%: $(IM_TB_LIST)
	$(call sim_cocotb,im_$*,test_im_$*,bba_im_tb_top,$(IM_TB_LIST),$(SEED),bba_im_top)

# Performance targets of the front end at full size on the model, about a
# quarter of an hour on three cores; model-test runs them at a reduced size
.PHONY: model-targets-im
model-targets-im:
	BBA_IM_FULL=1 $(PYTHON) -m pytest -q -s -p no:cacheprovider dv/model/test_im_targets.py -k full

# Target repeats on the design at their heavy size; test-im runs them reduced
IM_HEAVY_TESTS := $(sort $(patsubst dv/tests/test_im_heavy_%.py,%,$(wildcard dv/tests/test_im_heavy_*.py)))

# Test modules of test-im with a heavy size of their own
IM_HEAVY_MODULES := extremes

.PHONY: test-heavy-im
test-heavy-im: $(addprefix test-heavy-im-,$(IM_HEAVY_TESTS) $(IM_HEAVY_MODULES))

test-heavy-im-%: export BBA_IM_HEAVY := 1
test-heavy-im-%: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/im_tb
test-heavy-im-%: $(IM_TB_LIST)
	$(call sim_cocotb,heavy_im_$*,test_im_heavy_$*,bba_im_tb_top,$(IM_TB_LIST),$(SEED),bba_im_top)

$(addprefix test-heavy-im-,$(IM_HEAVY_MODULES)): test-heavy-im-%: $(IM_TB_LIST)
	$(call sim_cocotb,heavy_im_$*,test_im_$*,bba_im_tb_top,$(IM_TB_LIST),$(SEED),bba_im_top)

# -----------------------------------------------------------------------------
# Front end chained to the acquisition engine
# -----------------------------------------------------------------------------
CHAIN_TB_LIST := $(BUILD)/sim/bba_chain_tb.f

.PHONY: test-chain-tone test-heavy-chain

test: test-chain-tone
test-heavy: test-heavy-chain

$(CHAIN_TB_LIST): $(SIM_F) $(IM_SIM_F) dv/chain_tb/tb.f
	@mkdir -p $(@D) && printf -- '-f $(SIM_F)\n-f $(IM_SIM_F)\n-f dv/chain_tb/tb.f\n' > $@

test-chain-tone: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/im_tb:$(CURDIR)/dv/chain_tb
test-chain-tone: $(CHAIN_TB_LIST)
	$(call sim_cocotb,chain_tone,test_chain_tone,bba_chain_tb_top,$(CHAIN_TB_LIST),$(SEED),bba_im_top)

# Two more tone offsets and a signal 10 dB weaker, both blocks from a random
# state, about 12 minutes
test-heavy-chain: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/im_tb:$(CURDIR)/dv/chain_tb
test-heavy-chain: $(CHAIN_TB_LIST)
	$(call sim_cocotb,heavy_chain,test_chain_heavy,bba_chain_tb_top,$(CHAIN_TB_LIST),$(SEED),bba_im_top,$(call sim_random_part,bba_top))

clean:
	rm -rf $(BUILD)

