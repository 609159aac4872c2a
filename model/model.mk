# Protocol models, checked with rumur from the repository root (make -f model/model.mk model)

MODEL_BUILD ?= build/model
MODEL_THREADS ?= $(shell nproc)
MODEL_NAMES := plm_commands plm_pipeline plm_root

RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16

.PHONY: model model-force
model: $(MODEL_NAMES:%=$(MODEL_BUILD)/%.log)
	@for name in $(MODEL_NAMES); do \
	  printf '%-14s ' $$name; \
	  grep -E '^\s+[0-9]+ states' $(MODEL_BUILD)/$$name.log; \
	done

$(MODEL_BUILD)/%.c: model/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --deadlock-detection stuck --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# The log is rewritten on every run, and a run without "No error found" fails
$(MODEL_BUILD)/%.log: $(MODEL_BUILD)/%.bin model-force
	@$< > $@ 2>&1; status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $@; then \
	  grep -v -E 'further liveness|states explored' $@ | tail -60; \
	  echo "model $*: FAILED, see $@"; exit 1; \
	fi

model-force:

.SECONDARY: $(MODEL_NAMES:%=$(MODEL_BUILD)/%.c) $(MODEL_NAMES:%=$(MODEL_BUILD)/%.bin)
