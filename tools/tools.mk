# Team tool commands: synthesis lint for elab

GATESYN ?= gatesyn

.PHONY: elab

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@command -v $(GATESYN) > /dev/null || { echo "elab: gatesyn not found"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: gatesyn lint $*"
	@$(GATESYN) lint --top cor_top --rules chip --no-latches \
	  --ours syn/fakeram7_2048x39_bb.v --ours syn/fakeram7_256x256_bb.v \
	  --ours syn/fakeram7_128x64_bb.v --empty-blackboxes \
	  -f rtl/cor_$*_syn.f > $(BUILD_DIR)/elab/$*.log 2>&1 \
	  || { cat $(BUILD_DIR)/elab/$*.log; echo "elab: $* FAILED"; exit 1; }
	@echo "elab: $* clean"
include tools/synth.mk
include tools/pnr.mk
include tools/gl.mk
