RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
OUT ?= ../../build/murphi

MODELS := lh_order lh_rh_pipe

.PHONY: all $(MODELS)
.SECONDARY:
all: $(MODELS)

$(OUT)/%.c: %.m
	@mkdir -p $(OUT)
	$(RUMUR) --threads $(THREADS) --deadlock-detection stuck --colour off --output $@ $<

$(OUT)/%: $(OUT)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

# the verifier exits non-zero on the first error and prints its trace
$(MODELS): %: $(OUT)/%
	@echo "checking $@"
	@$(OUT)/$@ > $(OUT)/$@.log 2>&1 || true
	@grep -v "states explored in" $(OUT)/$@.log | tail -60
	@grep -q "No error found" $(OUT)/$@.log
