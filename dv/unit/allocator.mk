# Allocator unit testbench, run from the repository root. The second build is
# the nine-pool allocator of plm_ds.
UNIT_ALLOC_DIR ?= $(BUILD)/unit_allocator
UNIT_ALLOC_DS_DIR ?= $(UNIT_ALLOC_DIR)_ds
UNIT_ALLOC_SEEDS ?= 1 2 3
UNIT_ALLOC_DS_SEEDS ?= 4 5
UNIT_ALLOC_OPS ?= 20000
UNIT_ALLOC_JOBS ?= $(shell nproc)

UNIT_ALLOC_SRC := \
	rtl/plm_pkg.sv \
	rtl/plm_pipe_if.sv \
	rtl/plm_alloc_if.sv \
	rtl/plm_mem_if.sv \
	rtl/plm_keep_reg.sv \
	rtl/plm_ram.sv \
	rtl/plm_allocator_pool.sv \
	rtl/plm_allocator.sv \
	rtl/check/plm_allocator_check.sv \
	dv/unit/tb_allocator.sv

UNIT_ALLOC_FLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -j $(UNIT_ALLOC_JOBS) --top-module tb_allocator

# Every run names its seed, and a run passes only with a PASS line in its log
define unit_alloc_run
echo "$(notdir $(1)) seed $(2)"; \
$(1) +verilator+rand+reset+2 +verilator+seed+$(2) +seed=$(2) +ops=$(UNIT_ALLOC_OPS) \
  | tee $(dir $(1))seed$(2).log; \
grep -q '^PASS' $(dir $(1))seed$(2).log;
endef

.PHONY: unit_allocator unit_allocator_v4 unit_allocator_ds

unit_allocator: unit_allocator_v4 unit_allocator_ds unit_alloc_mux

unit_allocator_v4: $(UNIT_ALLOC_DIR)/Vtb_allocator
	@set -e; $(foreach seed,$(UNIT_ALLOC_SEEDS),$(call unit_alloc_run,$<,$(seed)))

unit_allocator_ds: $(UNIT_ALLOC_DS_DIR)/Vtb_allocator
	@set -e; $(foreach seed,$(UNIT_ALLOC_DS_SEEDS),$(call unit_alloc_run,$<,$(seed)))

$(UNIT_ALLOC_DIR)/Vtb_allocator: $(UNIT_ALLOC_SRC) dv/unit/allocator.mk
	mkdir -p $(UNIT_ALLOC_DIR)
	$(DV_UNIT_BUILD) $(UNIT_ALLOC_FLAGS) --Mdir $(UNIT_ALLOC_DIR)/obj -o ../Vtb_allocator \
	  $(UNIT_ALLOC_SRC)

$(UNIT_ALLOC_DS_DIR)/Vtb_allocator: $(UNIT_ALLOC_SRC) dv/unit/allocator.mk
	mkdir -p $(UNIT_ALLOC_DS_DIR)
	$(DV_UNIT_BUILD) $(UNIT_ALLOC_FLAGS) -GDUAL_STACK=1 --Mdir $(UNIT_ALLOC_DS_DIR)/obj \
	  -o ../Vtb_allocator $(UNIT_ALLOC_SRC)

# The allocation mux with two random requesters in front of the nine pools
UNIT_ALLOC_MUX_DIR ?= $(UNIT_ALLOC_DIR)_mux
UNIT_ALLOC_MUX_SEEDS ?= 6 7

UNIT_ALLOC_MUX_SRC := \
	rtl/plm_pkg.sv \
	rtl/plm_pipe_if.sv \
	rtl/plm_alloc_if.sv \
	rtl/plm_mem_if.sv \
	rtl/plm_keep_reg.sv \
	rtl/plm_ram.sv \
	rtl/plm_allocator_pool.sv \
	rtl/plm_allocator.sv \
	rtl/plm_alloc_mux.sv \
	rtl/check/plm_allocator_check.sv \
	rtl/check/plm_alloc_mux_check.sv \
	dv/unit/tb_alloc_mux.sv

.PHONY: unit_alloc_mux

unit_alloc_mux: $(UNIT_ALLOC_MUX_DIR)/Vtb_alloc_mux
	@set -e; $(foreach seed,$(UNIT_ALLOC_MUX_SEEDS),$(call unit_alloc_run,$<,$(seed)))

$(UNIT_ALLOC_MUX_DIR)/Vtb_alloc_mux: $(UNIT_ALLOC_MUX_SRC) dv/unit/allocator.mk
	mkdir -p $(UNIT_ALLOC_MUX_DIR)
	$(DV_UNIT_BUILD) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j $(UNIT_ALLOC_JOBS) --top-module tb_alloc_mux \
	  --Mdir $(UNIT_ALLOC_MUX_DIR)/obj -o ../Vtb_alloc_mux $(UNIT_ALLOC_MUX_SRC)
