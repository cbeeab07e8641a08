# =============================================================================
# im_coverage.mk : front end coverage under Verilator
# =============================================================================

IM_COV_MAKEFILE   := $(firstword $(MAKEFILE_LIST))
IM_COV_DIR        := $(abspath $(BUILD))/coverage_im

# The gate-level module repeats a short random case and stays out
IM_COV_TESTS      ?= pass regs reset stream windows lockout tone tones pulses blanker limits agc events random mutants extremes
IM_COV_JOBS       ?= $(JOBS)
IM_COV_SEED       ?= $(SEED)
IM_COV_MIN        ?= 90
IM_COV_LIMIT      ?= 900
IM_COV_LIST       := $(IM_COV_DIR)/bba_im_cover.f
IM_COV_EXCLUSIONS := dv/coverage/im_exclusions.txt
IM_COV_POINTS     := dv/coverage/bba_im_cover.sv
IM_COV_SOURCES    := $(IM_COV_POINTS) dv/coverage/bba_im_cover_bind.sv

# The reset synchronizer, the input FIFO and the register word helpers are
# shared with the other blocks
IM_COV_SCOPE      := rtl/im/ rtl/common/bba_reset_sync.sv rtl/common/bba_fifo.sv \
                     rtl/common/bba_apb_pkg.sv

.PHONY: coverage-im coverage-im-build coverage-im-runs coverage-im-report

# -----------------------------------------------------------------------------
# Whole flow
# -----------------------------------------------------------------------------
# A run longer than IM_COV_LIMIT seconds is stopped and then fails the check
# for want of its verdict. The limit starts with the run, not while it waits
# for a job slot.
coverage-im:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(IM_COV_MAKEFILE) coverage-im-build || exit 1; \
	rm -rf $(IM_COV_DIR)/run_*; \
	$(MAKE) --no-print-directory -f $(IM_COV_MAKEFILE) -k \
	  $(call sub_jobs,$(IM_COV_JOBS)) coverage-im-runs; \
	$(MAKE) --no-print-directory -f $(IM_COV_MAKEFILE) coverage-im-report; status=$$?; \
	echo "coverage-im: $$(( $$(date +%s) - start )) s"; exit $$status

# -----------------------------------------------------------------------------
# Build, once for every test module
# -----------------------------------------------------------------------------
$(IM_COV_LIST): $(IM_SIM_F) dv/im_tb/tb.f $(IM_COV_SOURCES)
	@mkdir -p $(@D) && printf -- '-f $(IM_SIM_F)\n-f dv/im_tb/tb.f\n%s\n%s\n' $(IM_COV_SOURCES) > $@

coverage-im-build: SIM_BUILD_DIR := $(IM_COV_DIR)
coverage-im-build: $(IM_COV_LIST)
	$(call sim_coverage_build,build,bba_im_tb_top,$(IM_COV_LIST),)

# -----------------------------------------------------------------------------
# Test module runs
# -----------------------------------------------------------------------------
coverage-im-runs: $(addprefix coverage-im-run-,$(IM_COV_TESTS))

coverage-im-run-%: SIM_BUILD_DIR := $(IM_COV_DIR)
coverage-im-run-%: SIM_RUN_LIMIT := $(IM_COV_LIMIT)
coverage-im-run-%: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/im_tb
coverage-im-run-%:
	@rm -f $(IM_COV_DIR)/run_$*.verdict
	@start=$$(date +%s); \
	{ $(call sim_cocotb_coverage,run_$*,test_im_$*,bba_im_tb_top,build,$(IM_COV_SEED)); } \
	  > $(IM_COV_DIR)/run_$*.verdict 2>&1; status=$$?; \
	  echo "run_$*: $$(( $$(date +%s) - start )) s" >> $(IM_COV_DIR)/run_$*.verdict; \
	  echo "exit $$status" >> $(IM_COV_DIR)/run_$*.verdict; cat $(IM_COV_DIR)/run_$*.verdict; \
	  exit $$status

# -----------------------------------------------------------------------------
# Merge and check
# -----------------------------------------------------------------------------
coverage-im-report:
	@rm -f $(IM_COV_DIR)/merged.dat $(IM_COV_DIR)/merged.info
	@data=$$(for test in $(IM_COV_TESTS); do \
	  if [ -s $(IM_COV_DIR)/run_$$test/coverage.dat ]; then echo $(IM_COV_DIR)/run_$$test/coverage.dat; fi; \
	  done); \
	if [ -n "$$data" ]; then \
	  verilator_coverage --write $(IM_COV_DIR)/merged.dat $$data && \
	  verilator_coverage --write-info $(IM_COV_DIR)/merged.info $(IM_COV_DIR)/merged.dat; \
	fi
	$(PYTHON) dv/coverage/coverage_check.py --root $(CURDIR) --dir $(IM_COV_DIR) \
	  --tests "$(IM_COV_TESTS)" --exclusions $(IM_COV_EXCLUSIONS) --minimum $(IM_COV_MIN) \
	  --cover-source "$(IM_COV_POINTS)" --scope "$(IM_COV_SCOPE)"
