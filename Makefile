SHELL := /bin/bash
BUILD := build
PYTHON ?= python3
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
# the run-time code is compiled at -O1 and the code that runs once (constructors, coverage
# point tables) at -O0: these files are the largest of the top-level and coverage builds, and
# optimizing them costs minutes of compile time while saving nothing at run time
VERILATOR_SIM_FLAGS := --binary --timing --assert -j $(JOBS) \
	-Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	--x-assign unique --x-initial unique -O2 \
	-CFLAGS "-std=c++17" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -Irtl/common
# SIM_SEED picks the simulator seed of every run, UNIT_SEED the unit tests' vector and testbench seeds
SIM_SEED ?= 1
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)

# compiler cache for the simulator builds, kept under build/ of the checkout; mutant copies
# point CCACHE_DIR at the checkout's cache, so a copy compiles only the files its fault changed
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_NOHASHDIR ?= 1
endif

# COVERAGE=1 adds line and user coverage, and every simulator run writes its own data file
# (the process id and a random number keep the runs of one recipe apart)
ifeq ($(COVERAGE),1)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
COVERAGE_DATA ?= $(BUILD)/coverage-data
COVERAGE_RUN_FLAGS := $(SIM_RUN_FLAGS)
COVERAGE_FILE = +verilator+coverage+file+$(COVERAGE_DATA)/$@.$$$$.$$RANDOM.dat
SIM_RUN_FLAGS = $(COVERAGE_RUN_FLAGS) $(if $(COVERAGE_DEFER),$$(COVERAGE_FILE),$(COVERAGE_FILE))
$(shell mkdir -p $(COVERAGE_DATA))
endif

TESTS :=

# rules made by $(eval $(call ...)) expand the flags while the makefiles are read, before the
# target is known, so the coverage file name is left for the recipe to expand
COVERAGE_DEFER := 1
include $(sort $(wildcard dv/unit/*/unit.mk))
include $(wildcard dv/tb/top.mk)
COVERAGE_DEFER :=
TESTS += test-header

.PHONY: all lint test elab clean $(TESTS)

all: lint test elab

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

# values of the register header against the register table, checked by the compiler alone
test-header:
	$(CC) -std=c11 -fsyntax-only -Wall -Wextra -pedantic -Werror -Iinclude dv/header/grl_regs_check.c \
		|| { echo "FAIL test-header"; exit 1; }
	@echo "PASS test-header"

# deliberate loops and a latch planted in copies of the rtl, each of which the elaboration must catch
.PHONY: elab-plants
elab-plants:
	$(PYTHON) scripts/elab_plants.py

# symbiyosys proofs and covers of dv/formal
.PHONY: formal
formal:
	FORMAL_DIR=$(BUILD)/formal dv/formal/run.sh

# the sequencer's job proofs and covers alone, as make formal runs them
.PHONY: formal-seq
formal-seq:
	FORMAL_DIR=$(BUILD)/formal dv/formal/run.sh seq_job:own seq_job:budget seq_job:timed \
		seq_job:total seq_job:cover seq_job:cover_timed seq_job:own_client seq_job:budget_client \
		seq_job:timed_client seq_job:total_client seq_job:cover_client seq_job:cover_timed_client

# each deliberate test bug of dv/formal/planted.tsv on a copy, its proof expected to fail
.PHONY: formal-planted
formal-planted:
	$(PYTHON) dv/formal/planted.py --out $(BUILD)/formal/planted

# the client build against release 1.0 unit by unit, the combiner proved in both builds; outside
# ci because it needs the git history
.PHONY: equiv-client
equiv-client:
	EQUIV_DIR=$(BUILD)/equiv dv/equiv/run.sh

# the combiner beside release 1.0's in simulation, both builds, 400,000 cycles a seed
.PHONY: lockstep-comb
lockstep-comb:
	EQUIV_DIR=$(BUILD)/equiv JOBS=$(JOBS) dv/equiv/lockstep.sh

# release 1.0's enterprise top beside this release's on the command file of
# test-top-widest-release10 (scenario seed REL10_SEED); outside ci because it needs the git history
REL10_SEED ?= 1
.PHONY: rel10-top
rel10-top:
	REL10_DIR=$(BUILD)/rel10 JOBS=$(JOBS) PYTHON=$(PYTHON) SIM_SEED=$(SIM_SEED) SEED=$(REL10_SEED) \
		dv/equiv/rel10.sh

# the longest tests and the first users of the shared simulator builds start first, the
# rest in list order; a shared build is made by its first user while the others wait on its lock
TEST_FIRST := test-top-uc3-stress-enterprise test-top-uc3-stress-client test-sdec test-sdec-b \
	test-top-uc3-enterprise test-top-uc3-widest test-top-uc3-client test-hdec test-hdec-smoke \
	test-sdec-smoke
TEST_ORDER = $(filter $(TESTS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(TESTS))

test:
	scripts/run_tests.sh $(TEST_ORDER)

# the top-level tests on other seeds, outside ci (SEEDS, REGRESS_BUILDS, REGRESS_PARALLEL)
.PHONY: regress
regress:
	@scripts/regress.sh

clean:
	rm -rf $(BUILD)

# line, branch and cover-point coverage of the whole test list, in its own build folder
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_NO_SIM := test-model rank-check test-model-sdec test-header
COVERAGE_SIM_TIMEOUT ?= 900

.PHONY: coverage
coverage:
	rm -rf $(COVERAGE_BUILD)/coverage-data $(COVERAGE_BUILD)/logs $(COVERAGE_BUILD)/report
	mkdir -p $(COVERAGE_BUILD)/coverage-data
	@start=$$(date +%s); \
	LOG_DIR=$(COVERAGE_BUILD)/logs SIM_TIMEOUT=$(COVERAGE_SIM_TIMEOUT) $(MAKE) --no-print-directory \
		COVERAGE=1 BUILD=$(COVERAGE_BUILD) COVERAGE_DATA=$(COVERAGE_BUILD)/coverage-data test; \
	status=$$?; \
	echo "coverage: test run took $$(($$(date +%s) - start)) s with TEST_PARALLEL=$${TEST_PARALLEL:-6}"; \
	runs=$$(find $(COVERAGE_BUILD)/coverage-data -name '*.dat' | sort); \
	[ -n "$$runs" ] || { echo "FAIL coverage: no coverage data"; exit 1; }; \
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $$runs > $(COVERAGE_BUILD)/merge.log 2>&1 \
		|| { cat $(COVERAGE_BUILD)/merge.log; echo "FAIL coverage: merge"; exit 1; }; \
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_BUILD)/merged.dat --runs $(COVERAGE_BUILD)/coverage-data \
		--logs $(COVERAGE_BUILD)/logs --no-sim "$(COVERAGE_NO_SIM)" --exclusions dv/coverage/exclusions.txt \
		--points dv/coverage/points.txt --out $(COVERAGE_BUILD)/report || { echo "FAIL coverage: report"; exit 1; }; \
	[ $$status -eq 0 ] || { echo "FAIL coverage: a test failed, see $(COVERAGE_BUILD)/logs"; exit 1; }

# the ci phases side by side, each with its own log and verdict (scripts/ci.sh)
.PHONY: ci
ci:
	scripts/ci.sh

# deliberate test bugs, each applied to a copy of the repository
MUTANT_UNITS := hif hdec seq disp ct comb chk cshift fifo sdec enc stats

MUTANT_JOBS ?= 4

.PHONY: mutants
mutants:
	$(PYTHON) scripts/mutants.py run $(MUTANT_UNITS) --jobs $(MUTANT_JOBS)

# stock openroad flow synthesis at 400 mhz, outside ci
SYNTH_BUILDS ?= client enterprise

.PHONY: synth
# each build is joined from the cores' netlists and the rest of the top, see scripts/synth.sh;
# one build at a time, and the cores' runs are shared by both
synth:
	$(MAKE) --no-print-directory $(addprefix synth-,$(SYNTH_BUILDS))

synth-%:
	scripts/synth.sh $*

# the soft decoder core alone, in the client build's file list
.PHONY: synth-sdec
synth-sdec:
	scripts/synth.sh client grl_sdec

# any other unit alone, for example make synth-unit-grl_comb; SYNTH_BUILD=enterprise takes the
# enterprise file list and SYNTH_PARAMS the unit's parameters, as in
# make synth-unit-grl_comb SYNTH_BUILD=enterprise SYNTH_PARAMS="-G WIDEST=1"
SYNTH_BUILD ?= client
synth-unit-%:
	GRL_SYNTH_PARAMS="$(SYNTH_PARAMS)" scripts/synth.sh $(SYNTH_BUILD) $*

include syn/pnr.mk
