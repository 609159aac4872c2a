# Expansion unit testbench (plm_update_expand with plm_segment), run from the
# repository root. Every run names its build, seed and arguments, and the
# dual-stack build sends commands of both families.
UNIT_EXPAND_DIR ?= $(BUILD)/unit_expand
UNIT_EXPAND_DS_DIR ?= $(UNIT_EXPAND_DIR)_ds
UNIT_EXPAND_JOBS ?= 2
UNIT_EXPAND_RUNS ?= busy frozen
UNIT_EXPAND_DS_RUNS ?= dual

UNIT_EXPAND_SEED_busy := 1
UNIT_EXPAND_ARGS_busy := +ops=1500 +advance_pct=80 +min_len=6
UNIT_EXPAND_SEED_frozen := 2
UNIT_EXPAND_ARGS_frozen := +ops=600 +advance_pct=35 +min_len=4
UNIT_EXPAND_SEED_dual := 3
UNIT_EXPAND_ARGS_dual := +ops=1500 +advance_pct=70 +min_len=5

UNIT_EXPAND_SRC := \
	rtl/plm_pkg.sv \
	rtl/plm_pipe_if.sv \
	rtl/plm_lookup_if.sv \
	rtl/plm_cand_if.sv \
	rtl/plm_root_if.sv \
	rtl/plm_mem_if.sv \
	rtl/plm_short_op_if.sv \
	rtl/plm_keep_reg.sv \
	rtl/plm_ram.sv \
	rtl/plm_segment.sv \
	rtl/plm_update_expand.sv \
	rtl/check/plm_segment_check.sv \
	rtl/check/plm_update_expand_check.sv \
	dv/unit/tb_expand.sv

UNIT_EXPAND_FLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -j $(UNIT_EXPAND_JOBS) --top-module tb_expand

define unit_expand_run
echo "tb_expand $(2)"; \
$(1)/Vtb_expand +verilator+rand+reset+2 +verilator+seed+$(UNIT_EXPAND_SEED_$(2)) \
  +seed=$(UNIT_EXPAND_SEED_$(2)) $(UNIT_EXPAND_ARGS_$(2)) | tee $(1)/$(2).log; \
grep -q '^PASS' $(1)/$(2).log;
endef

.PHONY: unit_expand unit_expand_v4 unit_expand_ds

unit_expand: unit_expand_v4 unit_expand_ds

unit_expand_v4: $(UNIT_EXPAND_DIR)/Vtb_expand
	@set -e; $(foreach run,$(UNIT_EXPAND_RUNS),$(call unit_expand_run,$(UNIT_EXPAND_DIR),$(run)))

unit_expand_ds: $(UNIT_EXPAND_DS_DIR)/Vtb_expand
	@set -e; $(foreach run,$(UNIT_EXPAND_DS_RUNS),$(call unit_expand_run,$(UNIT_EXPAND_DS_DIR),$(run)))

$(UNIT_EXPAND_DIR)/Vtb_expand: $(UNIT_EXPAND_SRC) dv/unit/expand.mk
	mkdir -p $(UNIT_EXPAND_DIR)
	$(DV_UNIT_BUILD) $(UNIT_EXPAND_FLAGS) --Mdir $(UNIT_EXPAND_DIR)/obj -o ../Vtb_expand $(UNIT_EXPAND_SRC)

$(UNIT_EXPAND_DS_DIR)/Vtb_expand: $(UNIT_EXPAND_SRC) dv/unit/expand.mk
	mkdir -p $(UNIT_EXPAND_DS_DIR)
	$(DV_UNIT_BUILD) $(UNIT_EXPAND_FLAGS) -GDUAL_STACK=1 --Mdir $(UNIT_EXPAND_DS_DIR)/obj \
	  -o ../Vtb_expand $(UNIT_EXPAND_SRC)
