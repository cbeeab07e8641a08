# =============================================================================
# coverage.mk : line, branch and cover point coverage under Verilator
# =============================================================================

COV_MAKEFILE   := $(firstword $(MAKEFILE_LIST))
COV_DIR        := $(abspath $(BUILD))/coverage
COV_TESTS      ?= regs regs2 jobs corners stream control abort jobctl false_alarm random
COV_JOBS       ?= $(JOBS)
COV_SEED       ?= $(SEED)
COV_MIN        ?= 90
COV_LIST       := $(COV_DIR)/bba_cover.f
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_SOURCES    := dv/coverage/bba_cover.sv dv/coverage/bba_cover_bind.sv

.PHONY: coverage coverage-build coverage-runs coverage-report

# -----------------------------------------------------------------------------
# Whole flow
# -----------------------------------------------------------------------------
# Every run goes ahead even when another fails, and the report still prints,
# so a failed run shows up in the verdict of the check script.
coverage:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(COV_MAKEFILE) coverage-build || exit 1; \
	$(MAKE) --no-print-directory -f $(COV_MAKEFILE) -k $(call sub_jobs,$(COV_JOBS)) coverage-runs; \
	$(MAKE) --no-print-directory -f $(COV_MAKEFILE) coverage-report; status=$$?; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; exit $$status

# -----------------------------------------------------------------------------
# Build, once for every test module
# -----------------------------------------------------------------------------
$(COV_LIST): $(SIM_F) dv/tb/tb.f $(COV_SOURCES)
	@mkdir -p $(@D) && printf -- '-f $(SIM_F)\n-f dv/tb/tb.f\n%s\n%s\n' $(COV_SOURCES) > $@

coverage-build: SIM_BUILD_DIR := $(COV_DIR)
coverage-build: $(COV_LIST)
	$(call sim_coverage_build,build,bba_tb_top,$(COV_LIST),)

# -----------------------------------------------------------------------------
# Test module runs
# -----------------------------------------------------------------------------
# The verdict of each run is kept beside its folder for the check script.
coverage-runs: $(addprefix coverage-run-,$(COV_TESTS))

coverage-run-%: SIM_BUILD_DIR := $(COV_DIR)
coverage-run-%:
	@rm -f $(COV_DIR)/run_$*.verdict
	@{ $(call sim_cocotb_coverage,run_$*,test_bba_$*,bba_tb_top,build,$(COV_SEED)); } \
	  > $(COV_DIR)/run_$*.verdict 2>&1; status=$$?; \
	  echo "exit $$status" >> $(COV_DIR)/run_$*.verdict; cat $(COV_DIR)/run_$*.verdict; \
	  exit $$status

# -----------------------------------------------------------------------------
# Merge and check
# -----------------------------------------------------------------------------
coverage-report:
	@rm -f $(COV_DIR)/merged.dat $(COV_DIR)/merged.info
	@data=$$(for test in $(COV_TESTS); do \
	  if [ -s $(COV_DIR)/run_$$test/coverage.dat ]; then echo $(COV_DIR)/run_$$test/coverage.dat; fi; \
	  done); \
	if [ -n "$$data" ]; then \
	  verilator_coverage --write $(COV_DIR)/merged.dat $$data && \
	  verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat; \
	fi
	$(PYTHON) dv/coverage/coverage_check.py --root $(CURDIR) --dir $(COV_DIR) \
	  --tests "$(COV_TESTS)" --exclusions $(COV_EXCLUSIONS) --minimum $(COV_MIN)
