# Roblin-ECG build and test

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
PYTHON ?= python3

VERILATOR ?= verilator

# Line, branch and cover point counts in every testbench build, so one build and one test run serve
# both make test and make coverage
COVERAGE ?= 1
COVERAGE_FLAGS = $(if $(and $(filter 1,$(COVERAGE)),$(filter-out $(UNCOUNTED_BENCHES),$(1))),--coverage-line --coverage-user)

# Instrumentation slows the signal path bench by 43 %, and its four units have benches of their own
# and run in the top-level bench, so it builds without
UNCOUNTED_BENCHES = tb_signal_path

# Share compiled objects between benches, runs and mutant copies where ccache is installed
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE = ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

# The CI tier, and the tests that only make regress adds to it
TEST_LISTS = $(wildcard dv/lists/*.txt)
REGRESS_LISTS = $(TEST_LISTS) $(wildcard dv/lists/regress/*.txt)

# Verilator -O3, --x-assign fast and C++ -O3 each gained 2 % or less on the top-level bench, and
# --threads 2 ran it three times slower, so the flags below stay. EXTRA_VERILATOR_FLAGS adds to them.
VERILATOR_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -j $(JOBS) -CFLAGS -fno-var-tracking $(EXTRA_VERILATOR_FLAGS)

# C++ optimisation per bench: the whole-path benches run for minutes, and the benches whose tests
# take a second or less build about four times faster without optimisation
FAST_BENCHES = tb_top tb_signal_path
QUICK_BENCHES = tb_regs tb_tree_engine tb_axi_memory

# The level goes to the model's own files only, so the Verilator runtime compiles alike in every bench
# other than tb_top, and ccache serves it after the first. TB_OPT_LEVEL sets one level for every bench.
TB_OPT = $(or $(TB_OPT_LEVEL),$(if $(filter $(FAST_BENCHES),$(1)),-O2,$(if $(filter $(QUICK_BENCHES),$(1)),-O0,-O1)))

# Link tb_top with -flto so that GCC inlines the runtime call each concurrent assertion makes per cycle
TB_LTO = $(if $(filter tb_top,$(1)),-flto)

# Verilator runs make through a shell, so a value with a space is quoted twice. The slow half takes
# -g0, a flag of no effect, to keep its precompiled header apart from the fast one in ccache, because
# GCC never writes one twice alike and the next build of a bench would miss every fast object.
TB_CFLAGS = -MAKEFLAGS "OPT_FAST='$(strip $(call TB_OPT,$(1)) $(call TB_LTO,$(1)))'" \
  -MAKEFLAGS "OPT_SLOW='$(call TB_OPT,$(1)) -g0'" -MAKEFLAGS "OPT_GLOBAL='$(strip -O2 $(call TB_LTO,$(1)))'" \
  $(if $(call TB_LTO,$(1)),-LDFLAGS -flto=$(JOBS))

TB_FLIST = $(firstword $(wildcard dv/unit/*/$(1).f dv/tb/$(1).f))

# The top-level testbench takes the whole design, a unit testbench lists its own RTL
RAM_MODELS = rtl/models/fakeram7_2048x39.sv rtl/models/fakeram7_128x64.sv
TB_RTL = $(if $(filter tb_top,$(1)),-f rtl/rbl_sim.f,-f rtl/rbl_common.f $(RAM_MODELS))

.PHONY: all lint test regress coverage elab formal mutants synth gates pnr clean tb sim

all: lint test elab

lint:
	$(VERILATOR) --lint-only -Wall -f rtl/rbl_sim.f rtl/lint.vlt --top-module rbl_top
	slang --quiet -f rtl/rbl_sim.f --top rbl_top

# The frontend ties an undriven net to an x constant at module level, so look for those
elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -p "script syn/elab.ys; tee -q -o $(BUILD)/elab_stat.txt stat; write_rtlil $(BUILD)/elab.il"
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" $(BUILD)/elab.il; then \
	  echo "elab: undriven nets above"; exit 1; fi
	@echo "elab: no latch, loop, undriven or multiply driven net"

test:
	BUILD=$(BUILD) SEED=$(SEED) JOBS=$(JOBS) COVERAGE=$(COVERAGE) PYTHON=$(PYTHON) \
	  bash scripts/run_tests.sh $(TEST_LISTS)

# Every test of the project, the CI tier included, outside CI
regress:
	BUILD=$(BUILD) SEED=$(SEED) JOBS=$(JOBS) COVERAGE=$(COVERAGE) PYTHON=$(PYTHON) \
	  bash scripts/run_tests.sh $(REGRESS_LISTS)

# Report the coverage of the last make test, running it first if it left no coverage data
coverage:
	@if [ ! -f $(BUILD)/coverage_run ]; then \
	  $(MAKE) --no-print-directory test COVERAGE=1 || echo "coverage: make test failed, reporting its coverage"; fi
	$(PYTHON) scripts/coverage_report.py $(BUILD) $(TEST_LISTS) --uncounted $(UNCOUNTED_BENCHES)

# Build one testbench: make tb TB=tb_regs
tb:
	@mkdir -p $(BUILD)/$(TB)
	$(VERILATOR) $(VERILATOR_FLAGS) $(call COVERAGE_FLAGS,$(TB)) $(call TB_CFLAGS,$(TB)) $(call TB_RTL,$(TB)) -f $(call TB_FLIST,$(TB)) \
	  --top-module $(TB) -Mdir $(BUILD)/$(TB) -o V$(TB) > $(BUILD)/$(TB)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/$(TB)/build.log; exit 1)

# Run one testbench: make sim TB=tb_regs ARGS=+test=basic
sim: tb
	$(BUILD)/$(TB)/V$(TB) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(BUILD)/$(TB)/coverage.dat $(ARGS)

# Prove the formal properties at small sizes
formal:
	BUILD=$(BUILD) JOBS=$(JOBS) bash formal/run.sh

mutants:
	BUILD=$(BUILD) JOBS=$(JOBS) COVERAGE=$(COVERAGE) bash scripts/mutants.sh run

# Synthesize the whole design and time it at the slow corner, outside CI
synth:
	bash syn/synth.sh $(abspath $(BUILD))/synth

# Lay out one unit, or every unit without UNIT, outside CI: make pnr UNIT=rbl_tree_engine
pnr:
	NUM_CORES=$(JOBS) bash syn/pnr.sh $(abspath $(BUILD))/pnr $(UNIT)

# Check the netlist of make synth from X in Icarus and run one top-level test on it, outside CI
gates:
	JOBS=$(JOBS) SEED=$(SEED) bash syn/gates.sh $(abspath $(BUILD))

clean:
	rm -rf $(BUILD)

