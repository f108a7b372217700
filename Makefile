# Kirkcaldy-GNSS build and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1

VERILATOR ?= dv/scripts/verilator.sh
# Test builds: assertions on, random initial state, no -march=native
VL_TEST_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -CFLAGS -O1 -j $(JOBS)
VL_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Compiler cache, when installed. Builds of one testbench (parameter sets,
# mutant copies) share most of their generated C++ and the Verilator runtime.
OBJCACHE ?= $(shell command -v ccache)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)

TESTS :=
LONG_TESTS :=

.PHONY: all lint elab test test-long model mutants pnr synth clean
all: lint elab test

include $(sort $(wildcard dv/tests/mk/*.mk))

lint:
	bash dv/scripts/lint.sh

elab:
	bash dv/scripts/elab.sh

test:
	bash dv/scripts/run_suite.sh $(TESTS)

test-long:
	bash dv/scripts/run_suite.sh $(LONG_TESTS)

mutants:
	python3 dv/scripts/mutants.py run

# Outside CI: the OpenROAD flow on the reduced configuration (syn/config.mk)
FLOW_ARGS = -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/flow \
	NUM_CORES=$(JOBS)

synth:
	$(MAKE) $(FLOW_ARGS) synth

pnr:
	$(MAKE) $(FLOW_ARGS)

clean:
	rm -rf $(BUILD)
