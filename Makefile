# grums-ldpc build and test entry points

SHELL := /bin/bash
BUILD := build
PYTHON ?= python3
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
VERILATOR_SIM_FLAGS := --binary --timing --assert -j $(JOBS) \
	-Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	--x-assign unique --x-initial unique -O2 \
	-CFLAGS "-O1 -std=c++17" -Irtl/common
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

TESTS :=
TEST_PREBUILD :=

include $(sort $(wildcard dv/unit/*/unit.mk))
include $(wildcard dv/tb/top.mk)

.PHONY: all lint test elab model-check clean $(TESTS)

all: lint test elab

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

# shared simulator builds are made once before the tests run side by side
test:
	$(if $(TEST_PREBUILD),$(MAKE) -j2 $(TEST_PREBUILD))
	scripts/run_tests.sh $(TESTS)

clean:
	rm -rf $(BUILD)

# deliberate test bugs, each applied to a copy of the repository
MUTANT_UNITS := hif hdec seq disp ct comb chk cshift fifo sdec enc stats

.PHONY: mutants
mutants:
	$(PYTHON) scripts/mutants.py run $(MUTANT_UNITS) --jobs 4

# stock openroad flow synthesis at 400 mhz, outside ci
SYNTH_BUILDS ?= client enterprise

.PHONY: synth
synth:
	$(MAKE) --no-print-directory -j2 -O $(addprefix synth-,$(SYNTH_BUILDS))

synth-%:
	scripts/synth.sh $*

# the soft decoder core alone, in the client build's file list
.PHONY: synth-sdec
synth-sdec:
	scripts/synth.sh client grl_sdec
