# =============================================================================
# sim.mk : simulator commands for the cocotb tests
# =============================================================================
# Provides sim_cocotb (Poppy), sim_coverage_build and sim_cocotb_coverage (Verilator), SIM_STRIPPED.

# =============================================================================
# Settings
# =============================================================================
SIM_POPPY       ?= poppy
SIM_VERILATOR   ?= verilator
SIM_PYTHON      ?= python3
SIM_BUILD_DIR   ?= $(CURDIR)/build/sim
SIM_PYTHONPATH  ?= $(CURDIR)/dv:$(CURDIR)/dv/tb:$(CURDIR)/dv/tests
SIM_THREADS     ?= 1
SIM_TIMESCALE   ?= 1ns/1ps
SIM_RUN_LIMIT   ?=

# Top parameters of the stripped build, as EXTRA of either macro
SIM_STRIPPED    := -GSecondaryEnable=0 -GDopplerRateEnable=0 -GNeighborhoodEnable=0

# Every instance of a second module also starting from a random state, as
# EXTRA of sim_cocotb
sim_random_part  = --two-state-module $(1)

# cocotb hook-up, looked up only when a run needs it
SIM_COCOTB_CFG   = $(SIM_PYTHON) -m cocotb_tools.config
SIM_PYGPI_BIN    = $(shell $(SIM_COCOTB_CFG) --python-bin)
SIM_GPI_USERS    = $(shell $(SIM_COCOTB_CFG) --libpython);$(shell $(SIM_COCOTB_CFG) --pygpi-entry-point)
SIM_VPI_LIB      = $(shell $(SIM_COCOTB_CFG) --lib-name-path vpi icarus)
SIM_COCOTB_LIBS  = $(shell $(SIM_COCOTB_CFG) --lib-dir)
SIM_VERILATOR_MAIN = $(shell $(SIM_COCOTB_CFG) --share)/lib/verilator/verilator.cpp

# Environment of one run: $(1) run folder, $(2) test module, $(3) top, $(5) seed
sim_env = COCOTB_TEST_MODULES=$(2) COCOTB_TOPLEVEL=$(3) COCOTB_RANDOM_SEED=$(5) \
  COCOTB_RESULTS_FILE=$(1)/results.xml BBA_RUN_DIR=$(1) PYTHONDONTWRITEBYTECODE=1 \
  PYTHONPATH=$(SIM_PYTHONPATH) PYGPI_PYTHON_BIN=$(SIM_PYGPI_BIN) GPI_USERS='$(SIM_GPI_USERS)'

# Verdict of one run folder. A failed cocotb test still leaves the simulator's
# exit code at 0, so results.xml decides, and a missing or empty one fails.
define SIM_VERDICT
import sys, pathlib, xml.etree.ElementTree as tree
run = pathlib.Path(sys.argv[1])
code = (run / "sim.rc").read_text().strip() if (run / "sim.rc").exists() else "missing"
cases = []
try:
    cases = list(tree.parse(run / "results.xml").getroot().iter("testcase"))
except Exception as error:
    print(f"{run.name}: no readable results.xml ({error})")
failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
passed = len(cases) - len(failed)
print(f"{run.name}: {passed} passed, {len(failed)} failed")
for name in failed:
    print(f"{run.name}: FAILED {name}")
if code != "0":
    print(f"{run.name}: simulator exit code {code}, see {run}/sim.log")
sys.exit(0 if cases and not failed and code == "0" else 1)
endef
export SIM_VERDICT

# =============================================================================
# Poppy run
# =============================================================================
# $(call sim_cocotb,RUN,MODULE,TOP,FILELIST,SEED,RANDOM_PART,EXTRA)
# Runs the cocotb module MODULE against TOP from the file list FILELIST, with
# assertions on and every instance of RANDOM_PART starting from a random state
# drawn from SEED. EXTRA goes to the simulator (plusargs, -G overrides).
sim_cocotb = rm -rf $(SIM_BUILD_DIR)/$(1) && mkdir -p $(SIM_BUILD_DIR)/$(1) && \
  { $(call sim_env,$(SIM_BUILD_DIR)/$(1),$(2),$(3),,$(5)) \
    $(SIM_POPPY) sim -f $(4) --top $(3) --seed $(5) --threads $(SIM_THREADS) \
      --timescale $(SIM_TIMESCALE) --two-state=random:$(5) --two-state-module $(6) \
      -vpi $(SIM_VPI_LIB) +bba_power_file=$(SIM_BUILD_DIR)/$(1)/power_check.txt \
      +bba_final_file=$(SIM_BUILD_DIR)/$(1)/final_check.txt \
      +bba_input_file=$(SIM_BUILD_DIR)/$(1)/input_samples.txt $(7) \
      > $(SIM_BUILD_DIR)/$(1)/sim.log 2>&1; echo $$? > $(SIM_BUILD_DIR)/$(1)/sim.rc; } && \
  $(SIM_PYTHON) -c "$$SIM_VERDICT" $(SIM_BUILD_DIR)/$(1)

# =============================================================================
# Verilator runs for line and branch coverage
# =============================================================================
# $(call sim_coverage_build,BUILD,TOP,FILELIST,PARAMS)
# Builds TOP from FILELIST with coverage and assertions into BUILD, once for
# every test module. PARAMS takes top parameter overrides such as SIM_STRIPPED.
SIM_VERILATOR_FLAGS ?= --vpi --public-flat-rw --timing --assert --coverage-line \
  --coverage-user -Wno-fatal --x-initial unique --x-assign unique \
  --timescale $(SIM_TIMESCALE) --threads 1 -j 2

sim_coverage_build = rm -rf $(SIM_BUILD_DIR)/$(1) && mkdir -p $(SIM_BUILD_DIR)/$(1) && \
  $(SIM_VERILATOR) -cc --exe -Mdir $(SIM_BUILD_DIR)/$(1) --top-module $(2) \
    --prefix Vtop -o Vtop $(SIM_VERILATOR_FLAGS) $(4) \
    -LDFLAGS "-Wl,-rpath,$(SIM_COCOTB_LIBS) -L$(SIM_COCOTB_LIBS) -lcocotbvpi_verilator" \
    -f $(3) $(SIM_VERILATOR_MAIN) > $(SIM_BUILD_DIR)/$(1).log 2>&1 && \
  $(MAKE) -s -C $(SIM_BUILD_DIR)/$(1) -f Vtop.mk >> $(SIM_BUILD_DIR)/$(1).log 2>&1 || \
  { echo "$(1): build failed, see $(SIM_BUILD_DIR)/$(1).log"; exit 1; }

# $(call sim_cocotb_coverage,RUN,MODULE,TOP,BUILD,SEED,PLUSARGS)
# Runs the cocotb module MODULE on the build BUILD, every register starting
# random from SEED. The coverage data lands in RUN/coverage.dat. A run longer
# than SIM_RUN_LIMIT seconds, where it is set, is stopped and so fails.
sim_cocotb_coverage = rm -rf $(SIM_BUILD_DIR)/$(1) && mkdir -p $(SIM_BUILD_DIR)/$(1) && \
  { $(call sim_env,$(SIM_BUILD_DIR)/$(1),$(2),$(3),,$(5)) \
    $(if $(SIM_RUN_LIMIT),timeout $(SIM_RUN_LIMIT)) \
    $(SIM_BUILD_DIR)/$(4)/Vtop +verilator+seed+$(5) +verilator+rand+reset+2 \
      +verilator+coverage+file+$(SIM_BUILD_DIR)/$(1)/coverage.dat \
      +bba_power_file=$(SIM_BUILD_DIR)/$(1)/power_check.txt \
      +bba_final_file=$(SIM_BUILD_DIR)/$(1)/final_check.txt \
      +bba_input_file=$(SIM_BUILD_DIR)/$(1)/input_samples.txt $(6) \
      > $(SIM_BUILD_DIR)/$(1)/sim.log 2>&1; echo $$? > $(SIM_BUILD_DIR)/$(1)/sim.rc; } && \
  $(SIM_PYTHON) -c "$$SIM_VERDICT" $(SIM_BUILD_DIR)/$(1)
