# IPv6 probe unit testbench (plm_hash_probe_v6 with its banks), run from the
# repository root. Every run names its bucket count, seed and arguments.
UNIT_PROBE_V6_DIR ?= $(BUILD)/unit_probe_v6
UNIT_PROBE_V6_JOBS ?= 2
UNIT_PROBE_V6_RUNS ?= small small_frozen wide

UNIT_PROBE_V6_BUCKETS_small := 8
UNIT_PROBE_V6_SEED_small := 1
UNIT_PROBE_V6_ARGS_small := +ops=3000 +advance_pct=75

UNIT_PROBE_V6_BUCKETS_small_frozen := 8
UNIT_PROBE_V6_SEED_small_frozen := 2
UNIT_PROBE_V6_ARGS_small_frozen := +ops=2000 +advance_pct=35 +lookup_pct=60

UNIT_PROBE_V6_BUCKETS_wide := 64
UNIT_PROBE_V6_SEED_wide := 3
UNIT_PROBE_V6_ARGS_wide := +ops=2000 +advance_pct=90 +stash_pct=10

UNIT_PROBE_V6_SRC := \
	rtl/plm_pkg.sv \
	rtl/plm_pipe_if.sv \
	rtl/plm_lookup_if.sv \
	rtl/plm_cand_if.sv \
	rtl/plm_gate_if.sv \
	rtl/plm_part2_if.sv \
	rtl/plm_mem_if.sv \
	rtl/plm_stash_if.sv \
	rtl/plm_keep_reg.sv \
	rtl/plm_ram.sv \
	rtl/plm_hash_bank.sv \
	rtl/plm_hash_probe_v6.sv \
	rtl/check/plm_hash_bank_check.sv \
	rtl/check/plm_hash_probe_v6_check.sv \
	dv/unit/tb_probe_v6.sv

unit_probe_v6_binary = $(UNIT_PROBE_V6_DIR)/b$(UNIT_PROBE_V6_BUCKETS_$(1))/Vtb_probe_v6

define unit_probe_v6_run
echo "tb_probe_v6 $(1)"; \
$(call unit_probe_v6_binary,$(1)) +verilator+rand+reset+2 +verilator+seed+$(UNIT_PROBE_V6_SEED_$(1)) \
  +seed=$(UNIT_PROBE_V6_SEED_$(1)) $(UNIT_PROBE_V6_ARGS_$(1)) | tee $(UNIT_PROBE_V6_DIR)/$(1).log; \
grep -q '^PASS' $(UNIT_PROBE_V6_DIR)/$(1).log;
endef

.PHONY: unit_probe_v6

unit_probe_v6: $(sort $(foreach run,$(UNIT_PROBE_V6_RUNS),$(call unit_probe_v6_binary,$(run))))
	@set -e; $(foreach run,$(UNIT_PROBE_V6_RUNS),$(call unit_probe_v6_run,$(run)))

$(UNIT_PROBE_V6_DIR)/b%/Vtb_probe_v6: $(UNIT_PROBE_V6_SRC) dv/unit/probe_v6.mk
	mkdir -p $(UNIT_PROBE_V6_DIR)/b$*
	$(DV_UNIT_BUILD) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j $(UNIT_PROBE_V6_JOBS) \
	  --top-module tb_probe_v6 -GBUCKETS=$* --Mdir $(UNIT_PROBE_V6_DIR)/b$*/obj -o ../Vtb_probe_v6 \
	  $(UNIT_PROBE_V6_SRC)
