# Roblin-ECG build and test

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
PYTHON ?= python3

VERILATOR ?= verilator

# Verilator -O3, --x-assign fast and C++ -O3 each gained 2 % or less on the top-level bench, and
# --threads 2 ran it three times slower, so the flags below stay
VERILATOR_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -j $(JOBS) -CFLAGS -fno-var-tracking

# C++ optimisation per bench: the whole-path benches run for minutes, and the benches whose tests
# take a second or less build about four times faster without optimisation
FAST_BENCHES = tb_top tb_signal_path
QUICK_BENCHES = tb_regs tb_tree_engine tb_axi_memory
TB_CFLAGS = -CFLAGS $(if $(filter $(FAST_BENCHES),$(1)),-O2,$(if $(filter $(QUICK_BENCHES),$(1)),-O0,-O1))

TB_FLIST = $(firstword $(wildcard dv/unit/*/$(1).f dv/tb/$(1).f))

# The top-level testbench takes the whole design, a unit testbench lists its own RTL
TB_RTL = $(if $(filter tb_top,$(1)),-f rtl/rbl_sim.f,-f rtl/rbl_common.f rtl/models/fakeram7_2048x39.sv)

.PHONY: all lint test elab mutants synth clean tb sim

all: lint test elab

lint:
	$(VERILATOR) --lint-only -Wall -f rtl/rbl_sim.f rtl/lint.vlt --top-module rbl_top
	slang --quiet -f rtl/rbl_sim.f --top rbl_top

# The frontend ties an undriven net to an x constant at module level, so look for those
elab:
	@mkdir -p build
	yosys -q -s syn/elab.ys -l $(BUILD)/elab.log
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" build/elab.il; then \
	  echo "elab: undriven nets above"; exit 1; fi
	@echo "elab: no latch, loop, undriven or multiply driven net"

test:
	BUILD=$(BUILD) SEED=$(SEED) PYTHON=$(PYTHON) bash scripts/run_tests.sh

# Build one testbench: make tb TB=tb_regs
tb:
	@mkdir -p $(BUILD)/$(TB)
	$(VERILATOR) $(VERILATOR_FLAGS) $(call TB_CFLAGS,$(TB)) $(call TB_RTL,$(TB)) -f $(call TB_FLIST,$(TB)) \
	  --top-module $(TB) -Mdir $(BUILD)/$(TB) -o V$(TB) > $(BUILD)/$(TB)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/$(TB)/build.log; exit 1)

# Run one testbench: make sim TB=tb_regs ARGS=+test=basic
sim: tb
	$(BUILD)/$(TB)/V$(TB) +verilator+seed+$(SEED) +verilator+rand+reset+2 $(ARGS)

mutants:
	BUILD=$(BUILD) bash scripts/mutants.sh run

# Synthesize the whole design and time it at the slow corner, outside CI
synth:
	bash syn/synth.sh $(abspath $(BUILD))/synth

clean:
	rm -rf $(BUILD)

