# =============================================================================
# gl.mk : Poppy runs of the synthesized netlists
# =============================================================================

# =============================================================================
# Settings
# =============================================================================
GL_DIR          ?= $(abspath $(BUILD))/gl
GL_NETLIST      := $(SYNTH_DIR)/default/netlist.v
GL_CELL_DIR     ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_SEED         ?= $(SEED)
GL_THREADS      ?= 2
GL_RESET_TB     ?= dv/gl/bba_gl_reset_bench.sv dv/gl/bba_gl_reset_tb.sv

# Tracking bank
GL_TRK_NETLIST  := $(SYNTH_DIR)/trk/netlist.v
GL_TRK_THREADS  ?= 4
GL_TRK_TB_F     ?= dv/gl/trk_gl_tb.f
GL_TRK_MODELS_F ?= dv/gl/trk_models.f
GL_TRK_RESET_TB ?= dv/gl/bba_gl_reset_bench.sv dv/gl/bba_trk_gl_reset_tb.sv

# Kit cell models, whose timing checks and delays -nospecify turns off
GL_CELLS         = $(sort $(wildcard $(GL_CELL_DIR)/*RVT*.v)) $(GL_CELL_DIR)/empty.v

# =============================================================================
# Targets
# =============================================================================
.PHONY: gl gl-test gl-reset gl-trk-test gl-trk-reset gl-im-test gl-im-reset

gl: gl-test gl-reset gl-trk-test gl-trk-reset gl-im-test gl-im-reset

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

# =============================================================================
# Tracking bank
# =============================================================================
# $(call gl_trk_filelist,RUN,FILES)
# Netlist, cell models and FILES, in RUN/files.f. FILES names the macro
# models, and the harness without the checker binds of the RTL file list.
gl_trk_filelist = @test -f $(GL_CELL_DIR)/empty.v || \
  { echo "gl: no ASAP7 cell models in '$(GL_CELL_DIR)' (set FLOW_HOME)"; exit 1; }; \
  rm -rf $(GL_DIR)/$(1) && mkdir -p $(GL_DIR)/$(1) && \
  printf '%s\n' $(GL_TRK_NETLIST) $(GL_CELLS) $(2) > $(GL_DIR)/$(1)/files.f

# Two channels with closed loops, stops and register reads, every record
# and read checked against the model. With the cocotb plug-in loaded, the
# event-driven run managed 5 to 8 cycles a second on this netlist, so the
# test runs the simulator's Verilator-compatible build (about 35), with every
# flop and memory word drawn at random instead of starting at X. The reset
# run below covers the start from X. Four threads ran slower than one.
GL_TRK_BUILD     = $(GL_DIR)/trk_test/build
GL_TRK_VL_FLAGS ?= --vpi --public-flat-rw --timing --assert -Wno-fatal \
  --x-initial unique --x-assign unique --timescale $(SIM_TIMESCALE) --threads 1

gl-trk-test: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/trk_tb
gl-trk-test: $(GL_TRK_NETLIST)
	$(call gl_trk_filelist,trk_test,'-f $(GL_TRK_TB_F)')
	@echo "gl-trk-test: build log in $(GL_TRK_BUILD).log, run log in $(GL_DIR)/trk_test/sim.log"
	@start=$$(date +%s); \
	$(SIM_POPPY) verilate -cc --exe -Mdir $(GL_TRK_BUILD) --top-module bba_trk_tb_top \
	  --prefix Vtop -o Vtop $(GL_TRK_VL_FLAGS) -j $(GL_TRK_THREADS) -DBBA_NETLIST \
	  -LDFLAGS "-Wl,-rpath,$(SIM_COCOTB_LIBS) -L$(SIM_COCOTB_LIBS) -lcocotbvpi_verilator" \
	  -f $(GL_DIR)/trk_test/files.f $(SIM_VERILATOR_MAIN) > $(GL_TRK_BUILD).log 2>&1 && \
	$(MAKE) -s -C $(GL_TRK_BUILD) -f Vtop.mk >> $(GL_TRK_BUILD).log 2>&1 || \
	  { echo "gl-trk-test: build failed, see $(GL_TRK_BUILD).log"; exit 1; }; \
	echo "gl-trk-test: built in $$(( $$(date +%s) - start )) s"; start=$$(date +%s); \
	{ $(call sim_env,$(GL_DIR)/trk_test,test_trk_gl,bba_trk_tb_top,,$(GL_SEED)) \
	  $(GL_TRK_BUILD)/Vtop +verilator+seed+$(GL_SEED) +verilator+rand+reset+2 \
	    +bba_input_file=$(GL_DIR)/trk_test/input_samples.txt \
	    > $(GL_DIR)/trk_test/sim.log 2>&1; echo $$? > $(GL_DIR)/trk_test/sim.rc; }; \
	echo "gl-trk-test: $$(( $$(date +%s) - start )) s"; \
	grep -h 'gl-trk-test:' $(GL_DIR)/trk_test/sim.log | sed 's/.*gl-trk-test:/gl-trk-test:/'
	@$(SIM_PYTHON) -c "$$SIM_VERDICT" $(GL_DIR)/trk_test

# Self-checking reset run, twice from reset with register reads. It must
# exit 0 and print its PASS line.
gl-trk-reset: $(GL_TRK_NETLIST)
	$(call gl_trk_filelist,trk_reset,'-f $(GL_TRK_MODELS_F)' $(GL_TRK_RESET_TB))
	@echo "gl-trk-reset: log in $(GL_DIR)/trk_reset/sim.log"
	@start=$$(date +%s); \
	$(SIM_POPPY) sim -f $(GL_DIR)/trk_reset/files.f --top bba_trk_gl_reset_tb --seed $(GL_SEED) \
	  --threads $(GL_TRK_THREADS) --timescale $(SIM_TIMESCALE) -nospecify \
	  > $(GL_DIR)/trk_reset/sim.log 2>&1; status=$$?; \
	echo "gl-trk-reset: $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 20 $(GL_DIR)/trk_reset/sim.log; exit 1; fi; \
	grep '^gl-trk-reset: PASS' $(GL_DIR)/trk_reset/sim.log || \
	  { echo "gl-trk-reset: no PASS line, see $(GL_DIR)/trk_reset/sim.log"; exit 1; }

# =============================================================================
# Front end
# =============================================================================
GL_IM_NETLIST   := $(SYNTH_DIR)/im/netlist.v
GL_IM_THREADS   ?= 2
GL_IM_TB_F      ?= dv/gl/im_gl_tb.f
GL_IM_RESET_F   ?= dv/gl/im_gl_reset.f

GL_IM_MODULE    ?= test_im_gl
GL_IM_TEST      ?= netlist_random_case

# $(call gl_im_filelist,RUN,FILELIST)
# Netlist, cell models and the testbench list, in RUN/files.f
gl_im_filelist = @test -f $(GL_CELL_DIR)/empty.v || \
  { echo "gl: no ASAP7 cell models in '$(GL_CELL_DIR)' (set FLOW_HOME)"; exit 1; }; \
  rm -rf $(GL_DIR)/$(1) && mkdir -p $(GL_DIR)/$(1) && \
  printf '%s\n' $(GL_IM_NETLIST) $(GL_CELLS) '-f $(2)' > $(GL_DIR)/$(1)/files.f

# A short random case in the top-level harness, which reaches nothing inside
# the block, every output, read and irq_o change checked against the model.
# With the cocotb plug-in loaded the event-driven run managed about 15 cycles
# a second on this netlist, so the test runs the simulator's
# Verilator-compatible build (45 to 125, with the load of the machine), with
# every flop drawn at random instead of starting at X. The reset run below
# covers the start from X.
GL_IM_BUILD      = $(GL_DIR)/im_test/build
GL_IM_VL_FLAGS  ?= $(GL_TRK_VL_FLAGS)

gl-im-test: SIM_PYTHONPATH := $(SIM_PYTHONPATH):$(CURDIR)/dv/model:$(CURDIR)/dv/im_tb
gl-im-test: $(GL_IM_NETLIST)
	$(call gl_im_filelist,im_test,$(GL_IM_TB_F))
	@echo "gl-im-test: build log in $(GL_IM_BUILD).log, run log in $(GL_DIR)/im_test/sim.log"
	@start=$$(date +%s); \
	$(SIM_POPPY) verilate -cc --exe -Mdir $(GL_IM_BUILD) --top-module bba_im_tb_top \
	  --prefix Vtop -o Vtop $(GL_IM_VL_FLAGS) -j $(GL_IM_THREADS) \
	  -LDFLAGS "-Wl,-rpath,$(SIM_COCOTB_LIBS) -L$(SIM_COCOTB_LIBS) -lcocotbvpi_verilator" \
	  -f $(GL_DIR)/im_test/files.f $(SIM_VERILATOR_MAIN) > $(GL_IM_BUILD).log 2>&1 && \
	$(MAKE) -s -C $(GL_IM_BUILD) -f Vtop.mk >> $(GL_IM_BUILD).log 2>&1 || \
	  { echo "gl-im-test: build failed, see $(GL_IM_BUILD).log"; exit 1; }; \
	echo "gl-im-test: built in $$(( $$(date +%s) - start )) s"; start=$$(date +%s); \
	{ $(call sim_env,$(GL_DIR)/im_test,$(GL_IM_MODULE),bba_im_tb_top,,$(GL_SEED)) \
	  COCOTB_TEST_FILTER='^$(GL_IM_MODULE)\.$(GL_IM_TEST)$$' \
	  $(GL_IM_BUILD)/Vtop +verilator+seed+$(GL_SEED) +verilator+rand+reset+2 \
	    +bba_input_file=$(GL_DIR)/im_test/input_samples.txt \
	    > $(GL_DIR)/im_test/sim.log 2>&1; echo $$? > $(GL_DIR)/im_test/sim.rc; }; \
	echo "gl-im-test: $$(( $$(date +%s) - start )) s"; \
	grep -h 'gl-im-test:' $(GL_DIR)/im_test/sim.log | sed 's/.*gl-im-test:/gl-im-test:/'
	@$(SIM_PYTHON) -c "$$SIM_VERDICT" $(GL_DIR)/im_test

# Self-checking reset run, twice from reset with register reads and a stream
# cut by the second reset. It must exit 0 and print its PASS line.
gl-im-reset: $(GL_IM_NETLIST)
	$(call gl_im_filelist,im_reset,$(GL_IM_RESET_F))
	@echo "gl-im-reset: log in $(GL_DIR)/im_reset/sim.log"
	@start=$$(date +%s); \
	$(SIM_POPPY) sim -f $(GL_DIR)/im_reset/files.f --top bba_im_gl_reset_tb --seed $(GL_SEED) \
	  --threads $(GL_IM_THREADS) --timescale $(SIM_TIMESCALE) -nospecify \
	  > $(GL_DIR)/im_reset/sim.log 2>&1; status=$$?; \
	echo "gl-im-reset: $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 20 $(GL_DIR)/im_reset/sim.log; exit 1; fi; \
	grep '^gl-im-reset: PASS' $(GL_DIR)/im_reset/sim.log || \
	  { echo "gl-im-reset: no PASS line, see $(GL_DIR)/im_reset/sim.log"; exit 1; }
