# Formal proofs with SymbiYosys

SBY ?= sby
FORMAL_OUT := $(BUILD_DIR)/formal

# Each proof is an sby file, or a file and one of its tasks joined by a hyphen. The sby files
# name their sources relative to formal/, so each run starts there.
FORMAL_PROOFS := commit-paired4 commit-dedicated2 commit-cover \
                 store_buffer-proof store_buffer-cover bank_arb-proof bank_arb-cover \
                 axi_master-proof axi_master-cover axi_slave-proof axi_slave-cover
FORMAL_SUMMARY := summary: +(Elapsed process|engine_.*returned|successful|failed assertion|reached|unreached)|DONE

.PHONY: formal

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal: every proof passed"

formal-%:
	@command -v $(SBY) > /dev/null || { echo "formal: $(SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_OUT)
	@echo "formal: running $*"
	@file=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	status=0; cd formal && $(SBY) -f -d $(CURDIR)/$(FORMAL_OUT)/$* $$file.sby $$task \
	  > $(CURDIR)/$(FORMAL_OUT)/$*.log 2>&1 || status=$$?; cd $(CURDIR); \
	{ grep -E "$(FORMAL_SUMMARY)" $(FORMAL_OUT)/$*.log || true; } \
	  | sed 's/^SBY [0-9:]* \[[^]]*\] /  /'; \
	if [ $$status != 0 ]; then \
	  echo "formal: $* FAILED with exit code $$status, see $(FORMAL_OUT)/$*.log"; exit 1; \
	fi
