# Coriander-DSP build and test

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILDS := large small p2 p8 d2
BUILD ?= large
SEED ?= 1
JOBS ?= 4
BUILD_DIR := build

VERILATOR ?= verilator
SLANG ?= slang

# Unit testbenches, one folder each under dv/unit
UNIT_TESTS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))

.PHONY: all ci lint lint-verilator lint-slang elab test test-unit test-top model clean help

all: lint test

help:
	@echo "make lint        Verilator -Wall and slang on every build"
	@echo "make test        unit testbenches and top-level programs"
	@echo "make elab        synthesis lint of every build"
	@echo "make model       protocol models (outside CI)"
	@echo "make ci          lint, test and elab"

ci: lint test elab mutants

# Lint
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/cor_lint.vlt --top-module cor_top -f rtl/cor_$$build.f; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang $$build"; \
	  $(SLANG) --quiet --top cor_top -f rtl/cor_$$build.f; \
	done

# Unit testbenches
UNIT_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
               -Wno-fatal -Irtl/include --build-jobs $(JOBS) -CFLAGS -O1

test-unit: $(addprefix test-unit-,$(UNIT_TESTS))

test-unit-%:
	@echo "unit: building $*"
	@mkdir -p $(BUILD_DIR)/unit/$*
	@$(VERILATOR) $(UNIT_VFLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	  -Mdir $(BUILD_DIR)/unit/$* -o sim > $(BUILD_DIR)/unit-$*.log 2>&1 \
	  || { mkdir -p $(BUILD_DIR); cat $(BUILD_DIR)/unit-$*.log; exit 1; }
	@echo "unit: running $*"
	@$(BUILD_DIR)/unit/$*/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  | tee $(BUILD_DIR)/unit/$*/run.log
	@grep -q "TEST PASSED" $(BUILD_DIR)/unit/$*/run.log

$(BUILD_DIR):
	@mkdir -p $@

test: $(BUILD_DIR) test-unit test-top fi-smoke

include dv/tests/tests.mk
include dv/tb/tb.mk
include dv/fi/fi.mk
include dv/mutants/mutants.mk
include tools/tools.mk

# Top-level programs: bundle rules, simulator comparison, then every build in every mode
test-top: model-build tests-check tests-iss-compare tb-test

# Protocol models, outside CI
model:
	@$(MAKE) -C dv/protocol

clean:
	rm -rf $(BUILD_DIR)
