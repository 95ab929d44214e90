# ============================================================================
# Makefile  Generate, compile and run the Murphi models
# ============================================================================

BUILD  ?= $(abspath $(CURDIR)/../build/model)
RUMUR  ?= rumur
CC     ?= cc
CFLAGS := -O2 -mcx16
MODELS := ring sideband

.PHONY: all $(MODELS) clean
.SECONDARY:

all: $(MODELS)

# the verifier exits non-zero on an error, a deadlock, a failed liveness
# property or a cover that was never hit
$(MODELS): %: $(BUILD)/%
	@echo "model $@"
	@$< > $(BUILD)/$@.log 2>&1; status=$$?; \
	  grep -E "cover |No error|error\(s\) found|states, " $(BUILD)/$@.log; \
	  exit $$status

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --quiet --output $@ $<

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
