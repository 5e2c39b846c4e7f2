# Team tool commands: synthesis lint for elab

GATESYN ?= gatesyn

.PHONY: elab

elab:
	@command -v $(GATESYN) > /dev/null || { echo "elab: gatesyn not found"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	@for build in $(BUILDS); do \
	  echo "elab: gatesyn lint $$build"; \
	  $(GATESYN) lint --top cor_top --rules chip --no-latches \
	    --ours syn/fakeram7_2048x39_bb.v --empty-blackboxes \
	    -f rtl/cor_$${build}_syn.f > $(BUILD_DIR)/elab/$$build.log 2>&1 \
	    || { cat $(BUILD_DIR)/elab/$$build.log; echo "elab: $$build FAILED"; exit 1; }; \
	  echo "elab: $$build clean"; \
	done
