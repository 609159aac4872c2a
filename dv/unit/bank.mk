# Long bank unit testbenches, run from the repository root: tb_bank drives
# plm_update_bank with plm_hash_probe, and tb_bank_wide drives the update unit
# of the other bank groups against RAM and stash models. Every run names its
# bucket count, seed and arguments, and a wide run its group as well.
UNIT_BANK_DIR ?= $(BUILD)/unit_bank
UNIT_BANK_JOBS ?= 2
UNIT_BANK_RUNS ?= small_fill small_frozen small_busy wide_fill

UNIT_BANK_BUCKETS_small_fill := 8
UNIT_BANK_SEED_small_fill := 1
UNIT_BANK_ARGS_small_fill := +ops=10000 +advance_pct=75 +min_moves=500 +min_stash=200 +min_full=100

UNIT_BANK_BUCKETS_small_frozen := 8
UNIT_BANK_SEED_small_frozen := 2
UNIT_BANK_ARGS_small_frozen := +ops=6000 +advance_pct=35 +lookup_pct=60 +min_moves=500 \
	+min_stash=200 +min_full=100

# A lookup in every cycle but the slot, all banks enabled, so the compare
# stage is free only in the slot bubble
UNIT_BANK_BUCKETS_small_busy := 8
UNIT_BANK_SEED_small_busy := 8
UNIT_BANK_ARGS_small_busy := +ops=4000 +advance_pct=75 +lookup_pct=100 +min_moves=200 \
	+min_stash=50 +min_full=20

UNIT_BANK_BUCKETS_wide_fill := 64
UNIT_BANK_SEED_wide_fill := 3
UNIT_BANK_ARGS_wide_fill := +ops=1500 +only_bank=6 +fill=500 +advance_pct=60 +min_moves=200 \
	+min_stash=16 +min_full=50

# Wide groups, numbered as in plm_pkg (1 IPv6, 2 root, 3 link)
UNIT_BANK_WIDE_RUNS ?= link_fill link_frozen root_fill v6_fill

UNIT_BANK_GROUP_link_fill := 3
UNIT_BANK_BUCKETS_link_fill := 4
UNIT_BANK_SEED_link_fill := 4
UNIT_BANK_ARGS_link_fill := +ops=4000 +advance_pct=75 +min_moves=150 +min_stash=60 +min_full=30 \
	+min_stash_ops=30

UNIT_BANK_GROUP_link_frozen := 3
UNIT_BANK_BUCKETS_link_frozen := 8
UNIT_BANK_SEED_link_frozen := 5
UNIT_BANK_ARGS_link_frozen := +ops=1500 +only_bank=2 +fill=60 +advance_pct=35 +min_moves=100 \
	+min_stash=16 +min_full=20 +min_stash_ops=10

UNIT_BANK_GROUP_root_fill := 2
UNIT_BANK_BUCKETS_root_fill := 4
UNIT_BANK_SEED_root_fill := 6
UNIT_BANK_ARGS_root_fill := +ops=2000 +advance_pct=60 +min_moves=50 +min_stash=30 +min_full=30 \
	+min_stash_ops=30

UNIT_BANK_GROUP_v6_fill := 1
UNIT_BANK_BUCKETS_v6_fill := 2
UNIT_BANK_SEED_v6_fill := 7
UNIT_BANK_ARGS_v6_fill := +ops=6000 +advance_pct=75 +min_moves=100 +min_stash=60 +min_full=20 \
	+min_stash_ops=20

UNIT_BANK_SRC := \
	rtl/plm_pkg.sv \
	rtl/plm_pipe_if.sv \
	rtl/plm_lookup_if.sv \
	rtl/plm_cand_if.sv \
	rtl/plm_gate_if.sv \
	rtl/plm_mem_if.sv \
	rtl/plm_stash_if.sv \
	rtl/plm_bank_op_if.sv \
	rtl/plm_keep_reg.sv \
	rtl/plm_ram.sv \
	rtl/plm_hash_bank.sv \
	rtl/plm_hash_probe.sv \
	rtl/plm_update_bank.sv \
	rtl/check/plm_hash_bank_check.sv \
	rtl/check/plm_update_bank_check.sv \
	dv/unit/tb_bank.sv

unit_bank_binary = $(UNIT_BANK_DIR)/b$(UNIT_BANK_BUCKETS_$(1))/Vtb_bank
unit_bank_wide_binary = \
	$(UNIT_BANK_DIR)/g$(UNIT_BANK_GROUP_$(1))_b$(UNIT_BANK_BUCKETS_$(1))/Vtb_bank_wide

define unit_bank_run
echo "tb_bank $(1)"; \
$(call unit_bank_binary,$(1)) +verilator+rand+reset+2 +verilator+seed+$(UNIT_BANK_SEED_$(1)) \
  +seed=$(UNIT_BANK_SEED_$(1)) $(UNIT_BANK_ARGS_$(1)) | tee $(UNIT_BANK_DIR)/$(1).log; \
grep -q '^PASS' $(UNIT_BANK_DIR)/$(1).log;
endef

define unit_bank_wide_run
echo "tb_bank_wide $(1)"; \
$(call unit_bank_wide_binary,$(1)) +verilator+rand+reset+2 \
  +verilator+seed+$(UNIT_BANK_SEED_$(1)) +seed=$(UNIT_BANK_SEED_$(1)) $(UNIT_BANK_ARGS_$(1)) \
  | tee $(UNIT_BANK_DIR)/$(1).log; \
grep -q '^PASS' $(UNIT_BANK_DIR)/$(1).log;
endef

.PHONY: unit_bank

unit_bank: $(sort $(foreach run,$(UNIT_BANK_RUNS),$(call unit_bank_binary,$(run)))) \
	$(sort $(foreach run,$(UNIT_BANK_WIDE_RUNS),$(call unit_bank_wide_binary,$(run))))
	@set -e; $(foreach run,$(UNIT_BANK_RUNS),$(call unit_bank_run,$(run))) \
	  $(foreach run,$(UNIT_BANK_WIDE_RUNS),$(call unit_bank_wide_run,$(run)))

$(UNIT_BANK_DIR)/b%/Vtb_bank: $(UNIT_BANK_SRC) dv/unit/bank.mk
	mkdir -p $(UNIT_BANK_DIR)/b$*
	$(DV_UNIT_BUILD) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j $(UNIT_BANK_JOBS) \
	  --top-module tb_bank -GBUCKETS=$* --Mdir $(UNIT_BANK_DIR)/b$*/obj -o ../Vtb_bank \
	  $(UNIT_BANK_SRC)

UNIT_BANK_WIDE_SRC := \
	rtl/plm_pkg.sv \
	rtl/plm_pipe_if.sv \
	rtl/plm_mem_if.sv \
	rtl/plm_stash_if.sv \
	rtl/plm_bank_op_if.sv \
	rtl/plm_update_bank.sv \
	rtl/check/plm_update_bank_check.sv \
	dv/unit/tb_bank_wide.sv

$(UNIT_BANK_DIR)/g%/Vtb_bank_wide: $(UNIT_BANK_WIDE_SRC) dv/unit/bank.mk
	mkdir -p $(UNIT_BANK_DIR)/g$*
	$(DV_UNIT_BUILD) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j $(UNIT_BANK_JOBS) \
	  --top-module tb_bank_wide -GGROUP=$(word 1,$(subst _b, ,$*)) \
	  -GBUCKETS=$(word 2,$(subst _b, ,$*)) --Mdir $(UNIT_BANK_DIR)/g$*/obj -o ../Vtb_bank_wide \
	  $(UNIT_BANK_WIDE_SRC)
