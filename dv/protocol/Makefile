# Protocol models: generate, compile and run each verifier

MODELS := commit_replay lsu_pipeline
OUT := ../../build/model
RUMUR ?= rumur
CC := gcc
CFLAGS := -O2 -mcx16

.PHONY: all $(MODELS)

all: $(MODELS)

$(MODELS):
	@command -v $(RUMUR) > /dev/null || { echo "model: rumur not found (apt package rumur)"; exit 1; }
	@mkdir -p $(OUT)
	@echo "model: $@"
	@$(RUMUR) --output $(OUT)/$@.c $@.m
	@$(CC) $(CFLAGS) -o $(OUT)/$@ $(OUT)/$@.c -lpthread
	@timeout 600 $(OUT)/$@ > $(OUT)/$@.log 2>&1 || true
	@grep -A3 "State Space Explored" $(OUT)/$@.log | grep states || true
	@grep -q "No error found" $(OUT)/$@.log \
	  || { grep -A4 "error trace for" $(OUT)/$@.log; echo "model: $@ FAILED"; exit 1; }
	@echo "model: $@ passed"
