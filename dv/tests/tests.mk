# Test program builds

TESTS_DIR ?= dv/tests
TESTS_BUILD ?= build/tests
TESTS_GEN ?= dv/gen/gen_random.py
TESTS_LIST ?= $(TESTS_DIR)/testlist.txt
TESTS_PYTHON ?= python3
TESTS_CC ?= riscv64-unknown-elf-gcc
TESTS_MODEL ?= build/tb/run_model

# Random programs, one per seed and build
TESTS_SEEDS ?= 1 2 3 4 5 6 7 8

# Dense-hazard programs split every producer-consumer combination over this many seeds
TESTS_HAZARD_SEEDS ?= 4
TESTS_BUILDS := large small p2 p8 d2

TESTS_CFLAGS := -march=rv32im_zicsr -mabi=ilp32 -nostdlib -nostartfiles -mno-relax
TESTS_CFLAGS += -I$(TESTS_DIR)/common -T $(TESTS_DIR)/common/link.ld
TESTS_COMMON := $(wildcard $(TESTS_DIR)/common/* $(TESTS_DIR)/cases/*.inc)

# Slots of each build
tests_slots_large := 8
tests_slots_small := 4
tests_slots_p2 := 2
tests_slots_p8 := 8
tests_slots_d2 := 2

# Smallest ITCM among the builds of each slot count
tests_itcm_8 := 0x20000
tests_itcm_4 := 0x8000
tests_itcm_2 := 0x4000

# Programs of the list that run on a build, and those the simulator can also run
tests_for_build = $(shell awk '/^[^\#]/ && NF >= 3 && ("," $$2 ",") ~ /,$(1),/ { print $$1 }' $(TESTS_LIST))
tests_iss_for_build = $(shell awk '/^[^\#]/ && NF >= 3 && $$3 == "yes" && ("," $$2 ",") ~ /,$(1),/ { print $$1 }' $(TESTS_LIST))

tests_elfs = $(addprefix $(TESTS_BUILD)/$(tests_slots_$(1))/,$(addsuffix .elf,$(call tests_for_build,$(1)) $(foreach seed,$(TESTS_SEEDS),rand_$(1)_$(seed) randiss_$(1)_$(seed))))
tests_iss_elfs = $(addprefix $(TESTS_BUILD)/$(tests_slots_$(1))/,$(addsuffix .iss.elf,$(call tests_iss_for_build,$(1)) $(foreach seed,$(TESTS_SEEDS),randiss_$(1)_$(seed))))

# Assembly for one slot count
define tests_slot_rules
$(TESTS_BUILD)/$(1)/%.elf: $(TESTS_DIR)/cases/%.S $(TESTS_COMMON)
	@mkdir -p $$(@D)
	$(TESTS_CC) $(TESTS_CFLAGS) -DNUM_SLOTS=$(1) -Wl,--defsym=__itcm_bytes=$(tests_itcm_$(1)) -o $$@ $(TESTS_DIR)/common/crt0.S $$<

$(TESTS_BUILD)/$(1)/%.iss.elf: $(TESTS_DIR)/cases/%.S $(TESTS_COMMON)
	@mkdir -p $$(@D)
	$(TESTS_CC) $(TESTS_CFLAGS) -DNUM_SLOTS=$(1) -Wl,--defsym=__itcm_bytes=$(tests_itcm_$(1)) -DISS_USER -o $$@ $(TESTS_DIR)/common/crt0.S $$<

$(TESTS_BUILD)/$(1)/%.elf: $(TESTS_BUILD)/gen/%.S $(TESTS_COMMON)
	@mkdir -p $$(@D)
	$(TESTS_CC) $(TESTS_CFLAGS) -DNUM_SLOTS=$(1) -Wl,--defsym=__itcm_bytes=$(tests_itcm_$(1)) -o $$@ $(TESTS_DIR)/common/crt0.S $$<

$(TESTS_BUILD)/$(1)/%.iss.elf: $(TESTS_BUILD)/gen/%.S $(TESTS_COMMON)
	@mkdir -p $$(@D)
	$(TESTS_CC) $(TESTS_CFLAGS) -DNUM_SLOTS=$(1) -Wl,--defsym=__itcm_bytes=$(tests_itcm_$(1)) -DISS_USER -o $$@ $(TESTS_DIR)/common/crt0.S $$<
endef

$(foreach slots,2 4 8,$(eval $(call tests_slot_rules,$(slots))))

# Random phase tables beside the random programs of the paired builds. They stay off until
# the phase table is built, because its registers answer with an error before that.
TESTS_PHASE_CFG ?= 1
TESTS_PHASE_BUILDS := large p2 p8
tests_phase_opt = $(if $(and $(filter 1,$(TESTS_PHASE_CFG)),$(filter $(1),$(TESTS_PHASE_BUILDS))),--cfg $(2))

# Random program sources, fixed seeds
define tests_gen_rules
$(TESTS_BUILD)/gen/rand_$(1)_%.S: $(TESTS_GEN)
	@mkdir -p $$(@D)
	rm -f $$(basename $$@).cfg
	$(TESTS_PYTHON) $(TESTS_GEN) --build $(1) --seed $$* -o $$@ $$(call tests_phase_opt,$(1),$$(basename $$@).cfg)

$(TESTS_BUILD)/gen/randiss_$(1)_%.S: $(TESTS_GEN)
	@mkdir -p $$(@D)
	rm -f $$(basename $$@).cfg
	$(TESTS_PYTHON) $(TESTS_GEN) --build $(1) --seed $$* --iss -o $$@ $$(call tests_phase_opt,$(1),$$(basename $$@).cfg)

$(TESTS_BUILD)/gen/randdev_$(1)_%.S: $(TESTS_GEN)
	@mkdir -p $$(@D)
	$(TESTS_PYTHON) $(TESTS_GEN) --build $(1) --seed $$* --device -o $$@

$(TESTS_BUILD)/gen/randdma_$(1)_%.S: $(TESTS_GEN)
	@mkdir -p $$(@D)
	$(TESTS_PYTHON) $(TESTS_GEN) --build $(1) --seed $$* --dma-window -o $$@

$(TESTS_BUILD)/gen/randhaz_$(1)_%.S: $(TESTS_GEN)
	@mkdir -p $$(@D)
	$(TESTS_PYTHON) $(TESTS_GEN) --build $(1) --seed $$* --hazard $(TESTS_HAZARD_SEEDS) -o $$@

$(TESTS_BUILD)/gen/randpipe_$(1)_%.S: $(TESTS_GEN)
	@mkdir -p $$(@D)
	$(TESTS_PYTHON) $(TESTS_GEN) --build $(1) --seed $$* --pipeline -o $$@
endef

$(foreach build,$(TESTS_BUILDS),$(eval $(call tests_gen_rules,$(build))))

.SECONDARY:

# Everything that runs on one build, for example tests-large
.PHONY: tests tests-iss tests-iss-compare $(addprefix tests-,$(TESTS_BUILDS))
$(foreach build,$(TESTS_BUILDS),$(eval tests-$(build): $$(call tests_elfs,$(build)) $$(call tests_iss_elfs,$(build))))

tests: $(addprefix tests-,$(TESTS_BUILDS))

# Bundle rules of every program, checked statically per build
.PHONY: tests-check
tests-check: tests
	@set -e; $(foreach build,$(TESTS_BUILDS),$(TESTS_PYTHON) $(TESTS_DIR)/bundle_check.py --build $(build) $(call tests_elfs,$(build));)

# Programs that pass on the instruction-set simulator on their own
tests-iss: tests
	$(TESTS_PYTHON) $(TESTS_DIR)/iss_compare.py --list $(TESTS_LIST) --build-dir $(TESTS_BUILD) --seeds "$(TESTS_SEEDS)" --iss-only

# Every program on the reference model alone, which must pass
.PHONY: tests-model
tests-model: tests
	$(TESTS_PYTHON) $(TESTS_DIR)/iss_compare.py --list $(TESTS_LIST) --build-dir $(TESTS_BUILD) --seeds "$(TESTS_SEEDS)" --model-cmd "$(TESTS_MODEL) --build={build} {elf}" --model-pass

# Simulator against the reference model on every program it can run
tests-iss-compare: tests
	$(TESTS_PYTHON) $(TESTS_DIR)/iss_compare.py --list $(TESTS_LIST) --build-dir $(TESTS_BUILD) --seeds "$(TESTS_SEEDS)" --model-cmd "$(TESTS_MODEL) --build={build} --trace {elf}"
