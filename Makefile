# Coriander-DSP build and test

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILDS := large small p2 p8 d2
BUILD ?= large
SEED ?= 1
BUILD_DIR := build

# Parallel jobs. Model compiles share make's job server under -j, so that JOBS bounds them
# all. BUILD_JOBS sets the compile jobs of a model built without -j or outside make.
JOBS ?= $(shell nproc 2> /dev/null || echo 2)
BUILD_JOBS ?= 2
model_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(BUILD_JOBS))

VERILATOR ?= verilator
SLANG ?= slang

# Reuse compiled model objects across builds of the same sources
OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
export OBJCACHE
export CCACHE_DIR ?= $(CURDIR)/$(BUILD_DIR)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

# Unit testbenches, one folder each under dv/unit
UNIT_TESTS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))

.PHONY: all ci ci-checks lint lint-verilator lint-slang elab test test-unit test-top model clean help

all: lint test

help:
	@echo "make lint        Verilator -Wall and slang on every build"
	@echo "make test        unit testbenches, top-level programs, self-test and injection campaigns"
	@echo "make elab        synthesis lint of every build"
	@echo "make formal      SymbiYosys proofs of the commit, store-buffer, arbiter and AXI units"
	@echo "make synth       synthesis and timing of the large build (synth-small for the small one)"
	@echo "make pnr         layout of the paired 2-slot build, with its sign-off check (outside CI)"
	@echo "make pnr-eqcheck the routed netlist of make pnr against the RTL (outside CI)"
	@echo "make gl-reset    the large build's netlist from unknowns through reset (after make synth)"
	@echo "make gl-test     one program on the large build's netlist (after make synth)"
	@echo "make coverage    line, branch and cover-point coverage of make test"
	@echo "make mutants     deliberate one-line RTL faults against their tests"
	@echo "make model       protocol models (outside CI)"
	@echo "make ci          lint, test, elab, formal, coverage and mutants, JOBS targets at a time"

# Everything CI runs: the checks side by side, the coverage that the tests left, then the mutants
ci:
	@echo "ci: lint, test, elab, formal and the assertion twins in the simulator, $(JOBS) jobs at a time"
	@$(MAKE) --no-print-directory coverage-clean
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target ci-checks
	@echo "ci: coverage of the tests"
	@$(MAKE) --no-print-directory coverage-report
	@echo "ci: mutants, builds scheduled by memory"
	@$(MAKE) --no-print-directory mutants

ci-checks: lint test elab formal sva-units

# Lint, one target per build and tool
lint: lint-verilator lint-slang
lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall rtl/lint/cor_lint.vlt --top-module cor_top -f rtl/cor_$*.f

lint-slang-%:
	@echo "lint: slang $*"
	@$(SLANG) --quiet --top cor_top -f rtl/cor_$*.f

# Unit testbenches. Every generated C++ file compiles on its own, so the compile jobs spread
# over the job server and the compiler cache keeps the files a mutant leaves unchanged.
UNIT_VFLAGS := --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
               -Wno-fatal -Irtl/include --output-groups 0

# Compile the unit testbenches without optimization, because each runs for seconds and -O1 about
# doubles the compile time. Keep -O1 where the longer run at -O0 costs more than it saves.
UNIT_OPT := -O0
UNIT_OPT_lane := -O1
UNIT_OPT_lsu_device := -O1
UNIT_OPT_mpu := -O1
UNIT_OPT_phase := -O1

unit_vflags = $(UNIT_VFLAGS) $(call cover_unit_flags,$(1)) -CFLAGS $(or $(UNIT_OPT_$(1)),$(UNIT_OPT))

test-unit: $(addprefix test-unit-,$(UNIT_TESTS))

test-unit-%:
	@echo "unit: building $*"
	@mkdir -p $(BUILD_DIR)/unit/$*
	@{ $(VERILATOR) $(call unit_vflags,$*) -f dv/unit/$*/files.f --top-module tb_$* \
	  -Mdir $(BUILD_DIR)/unit/$* -o sim \
	  && $(MAKE) --no-print-directory $(model_jobs) -C $(BUILD_DIR)/unit/$* -f Vtb_$*.mk; } \
	  > $(BUILD_DIR)/unit-$*.log 2>&1 || { cat $(BUILD_DIR)/unit-$*.log; exit 1; }
	@echo "unit: running $*"
	@mkdir -p $(COVER_DATA)/unit
	@status=0; $(BUILD_DIR)/unit/$*/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(COVER_DATA)/unit/$*.dat > $(BUILD_DIR)/unit/$*/run.log 2>&1 || status=$$?; \
	tail -5 $(BUILD_DIR)/unit/$*/run.log; \
	if [ $$status != 0 ] || ! grep -q "TEST PASSED" $(BUILD_DIR)/unit/$*/run.log; then \
	  echo "unit: $* FAILED with exit code $$status, see $(BUILD_DIR)/unit/$*/run.log"; exit 1; \
	fi

$(BUILD_DIR):
	@mkdir -p $@

test: $(BUILD_DIR) test-unit test-top test-faults fi-smoke fi-div-replay fi-ci selftest-top

include dv/cover/cover.mk
include dv/tests/tests.mk
include dv/tb/tb.mk
include dv/tb/faults.mk
include dv/gl/gl.mk
include dv/fi/fi.mk
include dv/mutants/mutants.mk
include tools/tools.mk
include formal/formal.mk
include dv/unit/selftest/selftest.mk

# Top-level programs: bundle rules, simulator comparison, then every build in every mode
test-top: model-build tests-check tests-iss-compare tb-test

# Protocol models, outside CI
model:
	@$(MAKE) -C dv/protocol

clean:
	rm -rf $(BUILD_DIR)
