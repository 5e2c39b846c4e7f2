# Top-level testbench build and run

BUILD ?= large
TB_BUILDS := large small p2 p8 d2
TB_FILELIST ?= rtl/cor_$(BUILD).f
TB_OUT ?= build/tb/$(BUILD)
TB_SEED ?= 1
TB_MODE ?= mand
TB_MAX_CYCLES ?= 200000
TB_EXTRA ?=
TB_CXXFLAGS := -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/fi

TB_SOURCES := dv/tb/tb_faults.sv dv/tb/tb_top.sv dv/tb/tb_steer_force.sv dv/tb/tb_device_force.sv dv/tb/tb_selftest_force.sv dv/tb/tb_gate_stuck.sv dv/tb/tb_safety_preset.sv dv/tb/tb_mismatch_force.sv dv/tb/tb_gpr_upset.sv dv/tb/tb_acc_upset.sv \
	dv/tb/tb_div_stuck.sv dv/tb/tb_dtcm_row_upset.sv dv/tb/tb_flag_upset.sv
TB_CXX_SOURCES := $(CURDIR)/dv/tb/tb_main.cc $(CURDIR)/dv/model/cor_model.cc \
	$(CURDIR)/dv/model/cor_model_sys.cc $(CURDIR)/dv/model/cor_elf.cc
TB_HEADERS := $(wildcard dv/model/*.h dv/fi/*.h dv/tb/*.h)

# Options shared by both simulators. The harness build below gives the build name to tb_main.cc
# alone, so that the reference model and the Verilator library compile the same for every build
# and come from the compiler cache after the first.
TB_VERILATOR_COMMON := --cc --exe --top-module tb_top --assert +define+COR_RAM_HOOKS rtl/lint/cor_lint.vlt \
	--x-assign unique --x-initial unique -Wno-fatal -O2 \
	-CFLAGS "$(TB_CXXFLAGS)" \
	-f $(TB_FILELIST) $(TB_SOURCES) $(TB_CXX_SOURCES) $(TB_EXTRA)
TB_VERILATOR_ARGS := $(TB_VERILATOR_COMMON) -CFLAGS "-DCOR_BUILD=\\\"$(BUILD)\\\""

.PHONY: tb-build tb-run tb-modes tb-test model-build

# Build the harness for one build. Leave the code that runs once (constructors and initial
# settling) unoptimized, because the programs and injection runs spend their time elsewhere.
# The evaluation code takes -O1, which compiles faster than -O2 and ran the programs no slower.
TB_OPT_FAST ?= -O1
TB_OPT_SLOW ?= -O0
TB_OPT_GLOBAL ?= -O2

tb-build: $(TB_OUT)/Vtb_top

$(TB_OUT)/Vtb_top: $(TB_FILELIST) $(TB_SOURCES) $(COVER_SOURCES) $(TB_CXX_SOURCES) $(TB_HEADERS) $(filter %.sv %.svh %.v,$(shell cat $(TB_FILELIST) rtl/cor_rtl.f 2>/dev/null))
	@mkdir -p $(TB_OUT)
	verilator $(TB_VERILATOR_COMMON) $(cover_harness_flags) --output-groups 0 --Mdir $(TB_OUT)/obj -o ../Vtb_top
	$(MAKE) --no-print-directory $(model_jobs) -C $(TB_OUT)/obj -f Vtb_top.mk \
		OPT_FAST=$(TB_OPT_FAST) OPT_SLOW=$(TB_OPT_SLOW) OPT_GLOBAL=$(TB_OPT_GLOBAL) \
		--eval 'tb_main.o: CPPFLAGS += -DCOR_BUILD=\"$(BUILD)\"'

# Run one ELF in one mode
tb-run: $(TB_OUT)/Vtb_top
	@test -n "$(ELF)" || { echo "FAIL: set ELF=program.elf"; exit 1; }
	$(TB_OUT)/Vtb_top +elf=$(ELF) +mode=$(TB_MODE) +seed=$(TB_SEED) \
		+max_cycles=$(TB_MAX_CYCLES) $(if $(TRACE),+trace=$(TRACE))

# Run every ELF in the three modes and check the cycle targets
tb-modes: $(TB_OUT)/Vtb_top
	dv/tb/run_modes.sh --jobs $(JOBS) $(TB_OUT)/Vtb_top $(ELFS)

# Every listed program of every build in the three modes. The large and small builds run on
# the injection harness, whose flops are public, so that the programs and the campaigns share
# one model of each build.
TB_ROOT_OUT ?= build/tb
TB_MODES_FLAGS ?= --strict-mandatory
TB_FI_BUILDS := large small

tb_harness = $(if $(filter $(1),$(TB_FI_BUILDS)),$(FI_OUT)/tb_$(1)/Vtb_top,$(TB_ROOT_OUT)/$(1)/Vtb_top)

define tb_build_rules
.PHONY: tb-test-$(1) tb-harness-$(1)
ifneq ($(filter $(1),$(TB_FI_BUILDS)),)
tb-harness-$(1): fi-build-$(1)
else
tb-harness-$(1):
	@echo "tb: building the $(1) harness"
	@mkdir -p $(TB_ROOT_OUT)
	@$$(MAKE) --no-print-directory BUILD=$(1) TB_OUT=$(TB_ROOT_OUT)/$(1) tb-build \
	  > $(TB_ROOT_OUT)/$(1).log 2>&1 || { cat $(TB_ROOT_OUT)/$(1).log; exit 1; }
endif

tb-test-$(1): tb-harness-$(1) $$(call tests_elfs,$(1))
	@echo "tb: running every $(1) program in three modes"
	@SEED=$(TB_SEED) dv/tb/run_modes.sh --jobs $(JOBS) $(TB_MODES_FLAGS) $$(call tb_harness,$(1)) \
	  $$(call tests_elfs,$(1))
endef

$(foreach build,$(TB_BUILDS),$(eval $(call tb_build_rules,$(build))))

tb-test: $(addprefix tb-test-,$(TB_BUILDS))

# Standalone model runner
MODEL_OUT ?= build/tb

model-build: $(MODEL_OUT)/run_model

MODEL_SOURCES := dv/model/run_model.cc dv/model/cor_model.cc dv/model/cor_model_sys.cc dv/model/cor_elf.cc

$(MODEL_OUT)/run_model: $(MODEL_SOURCES) $(TB_HEADERS)
	@mkdir -p $(MODEL_OUT)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -o $@ $(MODEL_SOURCES)

-include tools/sim.mk
