# =============================================================================
# gl.mk : Poppy runs of the synthesized default netlist
# =============================================================================

# =============================================================================
# Settings
# =============================================================================
GL_DIR          ?= $(abspath $(BUILD))/gl
GL_NETLIST      := $(SYNTH_DIR)/default/netlist.v
GL_CELL_DIR     ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_SEED         ?= $(SEED)
GL_THREADS      ?= 2
GL_RESET_TB     ?= dv/gl/bba_gl_reset_tb.sv


# Kit cell models, whose timing checks and delays -nospecify turns off
GL_CELLS         = $(sort $(wildcard $(GL_CELL_DIR)/*RVT*.v)) $(GL_CELL_DIR)/empty.v

# =============================================================================
# Targets
# =============================================================================
.PHONY: gl gl-test gl-reset

gl: gl-test gl-reset

# $(call gl_filelist,RUN,TESTBENCH)
# Netlist, cell models, macro models and the testbench, in RUN/files.f
gl_filelist = @test -f $(GL_CELL_DIR)/empty.v || \
  { echo "gl: no ASAP7 cell models in '$(GL_CELL_DIR)' (set FLOW_HOME)"; exit 1; }; \
  rm -rf $(GL_DIR)/$(1) && mkdir -p $(GL_DIR)/$(1) && \
  printf '%s\n' $(GL_NETLIST) $(GL_CELLS) '-f rtl/models/models.f' $(2) > $(GL_DIR)/$(1)/files.f

# One job through the netlist from an unknown start state, with the verdict
# read from results.xml
gl-test: $(GL_NETLIST)
	$(call gl_filelist,test,rtl/bba_pkg.sv dv/tb/bba_tb_top.sv)
	@echo "gl-test: log in $(GL_DIR)/test/sim.log"
	@start=$$(date +%s); \
	{ $(call sim_env,$(GL_DIR)/test,test_bba_gl,bba_tb_top,,$(GL_SEED)) \
	  $(SIM_POPPY) sim -f $(GL_DIR)/test/files.f --top bba_tb_top --seed $(GL_SEED) \
	    --threads $(GL_THREADS) --timescale $(SIM_TIMESCALE) -nospecify -D BBA_NETLIST \
	    -vpi $(SIM_VPI_LIB) \
	    +bba_input_file=$(GL_DIR)/test/input_samples.txt \
	    > $(GL_DIR)/test/sim.log 2>&1; echo $$? > $(GL_DIR)/test/sim.rc; }; \
	echo "gl-test: $$(( $$(date +%s) - start )) s"; \
	grep -h 'gl-test: report latency' $(GL_DIR)/test/sim.log | sed 's/.*gl-test:/gl-test:/'
	@$(SIM_PYTHON) -c "$$SIM_VERDICT" $(GL_DIR)/test

# Self-checking reset run in four states. It must exit 0 and print its PASS
# line, so a run that stops early fails.
gl-reset: $(GL_NETLIST)
	$(call gl_filelist,reset,$(GL_RESET_TB))
	@echo "gl-reset: log in $(GL_DIR)/reset/sim.log"
	@start=$$(date +%s); \
	$(SIM_POPPY) sim -f $(GL_DIR)/reset/files.f --top bba_gl_reset_tb --seed $(GL_SEED) \
	  --threads $(GL_THREADS) --timescale $(SIM_TIMESCALE) -nospecify \
	  > $(GL_DIR)/reset/sim.log 2>&1; status=$$?; \
	echo "gl-reset: $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 20 $(GL_DIR)/reset/sim.log; exit 1; fi; \
	grep -q '^gl-reset: PASS' $(GL_DIR)/reset/sim.log || \
	  { echo "gl-reset: no PASS line, see $(GL_DIR)/reset/sim.log"; exit 1; }
