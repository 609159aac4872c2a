# Root hash and link unit testbench, run from the repository root. The model
# build answers bank ops from behavioural banks with a fixed capacity, so full
# banks can be forced. The banks build uses the root and link groups of
# plm_update_bank, sized so that they never fill. Every run names its build,
# pool sizes, bank capacities and seed.
UNIT_ROOT_DIR ?= $(BUILD)/unit_root
UNIT_ROOT_JOBS ?= 2
UNIT_ROOT_RUNS ?= space_tight banks_tight links_full frozen real_churn real_links

# Few QL1 nodes, so creation runs out of space
UNIT_ROOT_BUILD_space_tight := model
UNIT_ROOT_SEED_space_tight := 1
UNIT_ROOT_ARGS_space_tight := +ops=4000 +ql1_nodes=4 +root_cap=10 +link_cap=10 \
	+min_ok=800 +min_exists=100 +min_not_found=100 +min_no_space=50 +min_released=100

# Small root and link banks, so both places answer full
UNIT_ROOT_BUILD_banks_tight := model
UNIT_ROOT_SEED_banks_tight := 2
UNIT_ROOT_ARGS_banks_tight := +ops=6000 +ql1_nodes=16 +root_cap=6 +link_cap=2 \
	+insert_pct=45 +min_ok=800 +min_exists=50 +min_not_found=100 +min_bank_full=100 \
	+min_root_full=50 +min_create_release=50 +min_released=50

# Three /32s that collect many lengths, so link slots run out
UNIT_ROOT_BUILD_links_full := model
UNIT_ROOT_SEED_links_full := 4
UNIT_ROOT_ARGS_links_full := +ops=3000 +roots=3 +ql1_nodes=16 +root_cap=16 \
	+link_cap=40 +insert_pct=50 +min_ok=600 +min_link_full=50

# Mostly frozen pipeline
UNIT_ROOT_BUILD_frozen := model
UNIT_ROOT_SEED_frozen := 3
UNIT_ROOT_ARGS_frozen := +ops=1500 +advance_pct=25 +ql1_nodes=7 +root_cap=6 \
	+link_cap=6 +min_ok=300 +min_released=10

# Real banks, churn of root entries
UNIT_ROOT_BUILD_real_churn := banks
UNIT_ROOT_SEED_real_churn := 5
UNIT_ROOT_ARGS_real_churn := +ops=3000 +ql1_nodes=4 +root_cap=100 +link_cap=100 \
	+min_ok=600 +min_no_space=20 +min_released=50

# Real banks, link slots run out
UNIT_ROOT_BUILD_real_links := banks
UNIT_ROOT_SEED_real_links := 6
UNIT_ROOT_ARGS_real_links := +ops=3000 +roots=3 +ql1_nodes=16 +root_cap=100 \
	+link_cap=100 +insert_pct=50 +min_ok=600 +min_link_full=50

UNIT_ROOT_SRC := \
	rtl/plm_pkg.sv \
	rtl/plm_pipe_if.sv \
	rtl/plm_root_op_if.sv \
	rtl/plm_bank_op_if.sv \
	rtl/plm_mem_if.sv \
	rtl/plm_stash_if.sv \
	rtl/plm_alloc_if.sv \
	rtl/plm_keep_reg.sv \
	rtl/plm_ram.sv \
	rtl/plm_update_bank.sv \
	rtl/plm_update_root.sv \
	rtl/check/plm_update_bank_check.sv \
	rtl/check/plm_update_root_check.sv \
	dv/model/plm_ref_pkg.sv \
	dv/unit/tb_root.sv

UNIT_ROOT_DEFINES_model :=
UNIT_ROOT_DEFINES_banks := -DTB_ROOT_REAL_BANKS

define unit_root_run
echo "tb_root $(1)"; \
$(UNIT_ROOT_DIR)/$(UNIT_ROOT_BUILD_$(1))/Vtb_root +verilator+rand+reset+2 \
  +verilator+seed+$(UNIT_ROOT_SEED_$(1)) +seed=$(UNIT_ROOT_SEED_$(1)) $(UNIT_ROOT_ARGS_$(1)) \
  | tee $(UNIT_ROOT_DIR)/$(1).log; \
grep -q '^PASS' $(UNIT_ROOT_DIR)/$(1).log;
endef

.PHONY: unit_root

unit_root: $(sort $(foreach run,$(UNIT_ROOT_RUNS),$(UNIT_ROOT_DIR)/$(UNIT_ROOT_BUILD_$(run))/Vtb_root))
	@set -e; $(foreach run,$(UNIT_ROOT_RUNS),$(call unit_root_run,$(run)))

$(UNIT_ROOT_DIR)/%/Vtb_root: $(UNIT_ROOT_SRC) dv/unit/root.mk
	mkdir -p $(UNIT_ROOT_DIR)/$*
	$(DV_UNIT_BUILD) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j $(UNIT_ROOT_JOBS) $(UNIT_ROOT_DEFINES_$*) \
	  --top-module tb_root --Mdir $(UNIT_ROOT_DIR)/$*/obj -o ../Vtb_root $(UNIT_ROOT_SRC)

# Joins the unit tests of make test
test: unit_root
