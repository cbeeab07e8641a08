# =============================================================================
# trk_coverage.mk : tracking bank coverage under Verilator
# =============================================================================

TRK_COV_MAKEFILE   := $(firstword $(MAKEFILE_LIST))
TRK_COV_DIR        := $(abspath $(BUILD))/coverage_trk
TRK_COV_TESTS      ?= regs track many aid runtime lost corners stream reset random
TRK_COV_JOBS       ?= $(JOBS)
TRK_COV_SEED       ?= $(SEED)
TRK_COV_MIN        ?= 90
TRK_COV_LIMIT      ?= 1200
TRK_COV_LIST       := $(TRK_COV_DIR)/bba_trk_cover.f
TRK_COV_EXCLUSIONS := dv/coverage/trk_exclusions.txt
TRK_COV_POINTS     := dv/coverage/bba_trk_cover.sv
TRK_COV_SOURCES    := $(TRK_COV_POINTS) dv/coverage/bba_trk_cover_bind.sv

# Correlator unit bench, the only place where an accumulator clips
TRK_COV_UNIT_LIST    := $(TRK_COV_DIR)/bba_trk_corr_cover.f
TRK_COV_UNIT_POINTS  := dv/coverage/bba_trk_corr_cover.sv
TRK_COV_UNIT_SOURCES := $(TRK_COV_UNIT_POINTS) dv/coverage/bba_trk_corr_cover_bind.sv
TRK_COV_RUNS         := $(TRK_COV_TESTS) unit_corr

# The unit's correlator is renamed to its instance in the top before the
# merge. Otherwise every line of it holds two points, which the lcov output
# turns into two branches, and a line hit in one bench only counts as missed.
TRK_COV_UNIT_PATH    := bba_trk_corr_tb.u_dut
TRK_COV_TOP_PATH     := bba_trk_tb_top.i_dut.u_correlator
TRK_COV_UNIT_DATA    := $(TRK_COV_DIR)/run_unit_corr/coverage_top.dat

# The mixer and its sine table are shared with the acquisition engine
TRK_COV_SCOPE      := rtl/trk/ rtl/common/ rtl/ingress/bba_mixer.sv rtl/ingress/bba_sine_table.sv

.PHONY: coverage-trk coverage-trk-build coverage-trk-runs coverage-trk-report coverage-trk-unit-corr

# -----------------------------------------------------------------------------
# Whole flow
# -----------------------------------------------------------------------------
# A run longer than TRK_COV_LIMIT seconds is stopped and then fails the check
# for want of its verdict. The limit starts with the run, not while it waits
# for a job slot.
coverage-trk:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(TRK_COV_MAKEFILE) coverage-trk-build || exit 1; \
	rm -rf $(TRK_COV_DIR)/run_*; \
	$(MAKE) --no-print-directory -f $(TRK_COV_MAKEFILE) -k \
	  $(call sub_jobs,$(TRK_COV_JOBS)) coverage-trk-runs; \
	$(MAKE) --no-print-directory -f $(TRK_COV_MAKEFILE) coverage-trk-report; status=$$?; \
	echo "coverage-trk: $$(( $$(date +%s) - start )) s"; exit $$status

# -----------------------------------------------------------------------------
# Build, once for every test module
# -----------------------------------------------------------------------------
$(TRK_COV_LIST): $(TRK_SIM_F) dv/trk_tb/tb.f $(TRK_COV_SOURCES)
	@mkdir -p $(@D) && printf -- '-f $(TRK_SIM_F)\n-f dv/trk_tb/tb.f\n%s\n%s\n' $(TRK_COV_SOURCES) > $@

$(TRK_COV_UNIT_LIST): dv/trk_unit/corr/corr_unit.f $(TRK_COV_UNIT_SOURCES)
	@mkdir -p $(@D) && printf -- '-f dv/trk_unit/corr/corr_unit.f\n%s\n%s\n' $(TRK_COV_UNIT_SOURCES) > $@

coverage-trk-build: SIM_BUILD_DIR := $(TRK_COV_DIR)
coverage-trk-build: $(TRK_COV_LIST) $(TRK_COV_UNIT_LIST)
	$(call sim_coverage_build,build,bba_trk_tb_top,$(TRK_COV_LIST),)
	$(call sim_coverage_build,build_unit_corr,bba_trk_corr_tb,$(TRK_COV_UNIT_LIST),)

# -----------------------------------------------------------------------------
# Test module runs
# -----------------------------------------------------------------------------
coverage-trk-runs: $(addprefix coverage-trk-run-,$(TRK_COV_TESTS)) coverage-trk-unit-corr

coverage-trk-run-%: SIM_BUILD_DIR := $(TRK_COV_DIR)
coverage-trk-run-%: SIM_RUN_LIMIT := $(TRK_COV_LIMIT)
coverage-trk-run-%: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/trk_tb
coverage-trk-run-%:
	@rm -f $(TRK_COV_DIR)/run_$*.verdict
	@start=$$(date +%s); \
	{ $(call sim_cocotb_coverage,run_$*,test_trk_$*,bba_trk_tb_top,build,$(TRK_COV_SEED)); } \
	  > $(TRK_COV_DIR)/run_$*.verdict 2>&1; status=$$?; \
	  echo "run_$*: $$(( $$(date +%s) - start )) s" >> $(TRK_COV_DIR)/run_$*.verdict; \
	  echo "exit $$status" >> $(TRK_COV_DIR)/run_$*.verdict; cat $(TRK_COV_DIR)/run_$*.verdict; \
	  exit $$status

coverage-trk-unit-corr: SIM_BUILD_DIR := $(TRK_COV_DIR)
coverage-trk-unit-corr: SIM_RUN_LIMIT := $(TRK_COV_LIMIT)
coverage-trk-unit-corr: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/trk_unit/corr
coverage-trk-unit-corr:
	@rm -f $(TRK_COV_DIR)/run_unit_corr.verdict
	@start=$$(date +%s); \
	{ $(call sim_cocotb_coverage,run_unit_corr,test_trk_corr,bba_trk_corr_tb,build_unit_corr,$(TRK_COV_SEED)); } \
	  > $(TRK_COV_DIR)/run_unit_corr.verdict 2>&1; status=$$?; \
	  echo "run_unit_corr: $$(( $$(date +%s) - start )) s" >> $(TRK_COV_DIR)/run_unit_corr.verdict; \
	  echo "exit $$status" >> $(TRK_COV_DIR)/run_unit_corr.verdict; cat $(TRK_COV_DIR)/run_unit_corr.verdict; \
	  exit $$status

# -----------------------------------------------------------------------------
# Merge and check
# -----------------------------------------------------------------------------
coverage-trk-report:
	@rm -f $(TRK_COV_DIR)/merged.dat $(TRK_COV_DIR)/merged.info $(TRK_COV_UNIT_DATA)
	@if [ -s $(TRK_COV_DIR)/run_unit_corr/coverage.dat ]; then \
	  sed 's/$(subst .,\.,$(TRK_COV_UNIT_PATH))/$(TRK_COV_TOP_PATH)/g' \
	    $(TRK_COV_DIR)/run_unit_corr/coverage.dat > $(TRK_COV_UNIT_DATA); \
	fi
	@data=$$(for test in $(TRK_COV_TESTS); do \
	  if [ -s $(TRK_COV_DIR)/run_$$test/coverage.dat ]; then echo $(TRK_COV_DIR)/run_$$test/coverage.dat; fi; \
	  done; if [ -s $(TRK_COV_UNIT_DATA) ]; then echo $(TRK_COV_UNIT_DATA); fi); \
	if [ -n "$$data" ]; then \
	  verilator_coverage --write $(TRK_COV_DIR)/merged.dat $$data && \
	  verilator_coverage --write-info $(TRK_COV_DIR)/merged.info $(TRK_COV_DIR)/merged.dat; \
	fi
	$(PYTHON) dv/coverage/coverage_check.py --root $(CURDIR) --dir $(TRK_COV_DIR) \
	  --tests "$(TRK_COV_RUNS)" --exclusions $(TRK_COV_EXCLUSIONS) --minimum $(TRK_COV_MIN) \
	  --cover-source "$(TRK_COV_POINTS) $(TRK_COV_UNIT_POINTS)" --scope "$(TRK_COV_SCOPE)"
