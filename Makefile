# =============================================================================
# Makefile
# Lint, elaboration, tests and flows of Duddon-BSC
# =============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -eo pipefail -c
BUILD        ?= build
JOBS         ?= $(shell nproc)
RTL_F        := rtl/dbs_top.f
RTL_ASAP7_F  := rtl/dbs_top_asap7.f
# Simulation models of the ASAP7 macros, for lint of the mapped build only
ASAP7_MODELS := $(wildcard rtl/common/asap7/*.sv)
VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys

# Yosys's abc can hang on a long TMPDIR
export TMPDIR := /tmp

# Coverage counting in the test builds. It is on when the coverage target is
# named, or with COVERAGE=1, and every test run then writes its own data file
# for make coverage. A change of the setting rebuilds the tests.
COVERAGE        ?= $(if $(filter coverage,$(MAKECMDGOALS)),1,0)
COVERAGE_DAT    ?= $(BUILD)/coverage/dat
COVERAGE_FLAG   := $(BUILD)/coverage.flag
COVERAGE_VFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user \
                   formal/coverage_scope.vlt)
coverage_file    = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVERAGE_DAT)/$(1).dat)
export COVERAGE

# Parallel C++ compile inside each Verilator build
VERILATOR_JOBS  ?= $(JOBS)

# The unit bench models are compiled at -O1, which builds faster than
# Verilator's default of -Os and also runs the sort bench faster. The memory
# master and range coder benches build large models and run for seconds, so
# they are compiled at -O0, which saves more build time than it adds run time.
# The scheduler bench stays at -O1 although its build takes about twice as
# long, because the mutant rows reuse that build, and a row that runs into the
# cycle watchdog runs about four times as long at -O0.
UNIT_CXX_OPT    := -MAKEFLAGS OPT_FAST=-O1
UNIT_CXX_NOOPT  := -MAKEFLAGS OPT_FAST=-O0

# Object cache of the Verilator builds. Every object is kept, so the runtime is
# compiled once for all benches, and a mutant row, built in a copy of the tree
# with the flags of make test COVERAGE=1, compiles only the files that its
# mutation changed. The root of the tree is left out of the key.
export OBJCACHE       ?= $(abspath dv/scripts/objcache.sh)
export OBJCACHE_DIR   ?= $(abspath $(BUILD)/objcache)
export OBJCACHE_MATCH ?= *
export OBJCACHE_ROOT  := $(CURDIR)

# Every run of a unit bench or a top-level test with its default seed and
# arguments that passes leaves a file of its name here (top_smoke for the
# top-level smoke test), holding the COVERAGE setting. The mutant campaign
# then needs no baseline of that run. A pass file is dated to the start of the
# make call rather than to the end of its run, so that a source edited while
# the tests run is newer than the pass file.
PASSED          := $(BUILD)/passed
PASSED_DATE     := $(shell date +%s.%N)
pass_file        = echo $(COVERAGE) > $(1); touch -d @$(PASSED_DATE) $(1)

.PHONY: all lint lint-verilator lint-slang elab test help

all: lint test elab

help:
	@echo "make lint      Verilator -Wall and slang on each shipped build"
	@echo "make elab      Yosys structural checks of the whole design"
	@echo "make test      unit and top-level tests"
	@echo "make coverage  line, branch and cover point coverage of rtl/"
	@echo "make test-top-perf, test-top-load, test-sort-perf, test-throughput,"
	@echo "     test-ratio-top, test-max-block, ratio   measurements (outside CI)"
	@echo "make formal-long  proofs too long for CI"
	@echo "make synth     ASAP7 synthesis and timing (outside CI)"
	@echo "make pnr       ASAP7 layout, unit by unit, and its report (outside CI)"
	@echo "make pnr-report  table of the laid-out units, fails on any open check"
	@echo "make pnr-pins  layout flow up to pin placement, die and pin slots per unit (outside CI)"
	@echo "make gate-test  smoke test on the synthesized netlist (outside CI)"
	@echo "make gate-reset  control outputs known after reset from X, netlist in Icarus (outside CI)"
	@echo "make mutants   mutant campaign"

# The flag file is rewritten only when the setting changes, so that only then
# the builds that depend on it are redone
$(COVERAGE_FLAG): coverage-force
	@mkdir -p $(@D)
	@[ "$$(cat $@ 2>/dev/null)" = "$(COVERAGE)" ] || echo "$(COVERAGE)" > $@

.PHONY: coverage-force
coverage-force:

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# Waivers live in rtl/lint.vlt, each with its reason.
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module dbs_top rtl/lint.vlt

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR_LINT) -f $(RTL_F)
	$(VERILATOR_LINT) -DDBS_ASAP7 -f $(RTL_ASAP7_F) $(ASAP7_MODELS)

lint-slang:
	$(SLANG) --top dbs_top -f $(RTL_F)
	$(SLANG) --top dbs_top -DDBS_ASAP7 -f $(RTL_ASAP7_F) $(ASAP7_MODELS)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
include dv/model/model.mk
include $(wildcard dv/unit/*/*.mk)
include dv/tb/tb.mk
include formal/formal.mk
include syn/syn.mk
include dv/gate/gate.mk

# The top-level build is the longest, so it goes first under make -j. Make
# starts jobs in one pass over the prerequisites, and a build whose prerequisite
# is made in that pass waits for the next. The coverage flag and the sort
# bench's objects are made before .WAIT (GNU make 4.4), so that the top-level
# and sort builds start first.
TESTS ?= test-top test-sort test-code test-sched test-mem test-common test-model

test: $(COVERAGE_FLAG) $(SORT_OBJ) .WAIT $(TESTS)

# Register, queue and error paths at the top level, for the queue's mutants
TOP_QUICK    := smoke regs abort halt invalid slverr reset_first

.PHONY: test-top-quick mutants mutants-ci

test-top-quick:
	$(MAKE) test-top TB_TESTS="$(TOP_QUICK)" TB_TESTS_TWO=

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# The table dv/mutants/mutants.tsv lists deliberate test bugs. Each is applied to
# a copy of the tree under build/mutants and run against its own test, or proved
# equivalent with eqy or with a SymbiYosys miter. The copies build with
# COVERAGE=1 and share the object cache of make test. MUTANT_JOBS rows run at
# once (default JOBS), each with a wall-clock limit of MUTANT_TIMEOUT seconds
# (default 1200).
MUTANT_UNITS ?= common mem sort code sched queue top
MUTANT_JOBS  ?= $(JOBS)

mutants:
	MUTANT_BUILD=$(BUILD) MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANT_UNITS)
