# Dual-stack lookup unit testbench (plm_segment, plm_trie_walker and
# plm_trie_part2), run from the repository root. Each run names its RAM form
# and seed.
UNIT_PART2_DIR ?= $(BUILD)/unit_part2
UNIT_PART2_JOBS ?= 2
UNIT_PART2_LOOKUPS ?= 20000
UNIT_PART2_RUNS ?= flops_s1 flops_s2 macros_s3

UNIT_PART2_FORM_flops_s1 := flops
UNIT_PART2_SEED_flops_s1 := 1
UNIT_PART2_ADVANCE_flops_s1 := 85

# Long freezes
UNIT_PART2_FORM_flops_s2 := flops
UNIT_PART2_SEED_flops_s2 := 2
UNIT_PART2_ADVANCE_flops_s2 := 40

UNIT_PART2_FORM_macros_s3 := macros
UNIT_PART2_SEED_macros_s3 := 3
UNIT_PART2_ADVANCE_macros_s3 := 70

UNIT_PART2_SRC := \
	rtl/plm_pkg.sv \
	rtl/plm_pipe_if.sv \
	rtl/plm_lookup_if.sv \
	rtl/plm_cand_if.sv \
	rtl/plm_root_if.sv \
	rtl/plm_gate_if.sv \
	rtl/plm_part2_if.sv \
	rtl/plm_match_if.sv \
	rtl/plm_mem_if.sv \
	rtl/plm_keep_reg.sv \
	rtl/plm_ram.sv \
	rtl/plm_segment.sv \
	rtl/plm_trie_level.sv \
	rtl/plm_trie_level_ram.sv \
	rtl/plm_trie_walker.sv \
	rtl/plm_trie_part2.sv \
	$(shell cat rtl/sim_models.f) \
	rtl/check/plm_segment_check.sv \
	rtl/check/plm_trie_walker_check.sv \
	rtl/check/plm_trie_part2_check.sv \
	rtl/check/plm_trie_level_ram_check.sv \
	dv/unit/tb_part2.sv

UNIT_PART2_DEFINES_flops :=
UNIT_PART2_DEFINES_macros := -DPLM_MACROS

define unit_part2_run
echo "tb_part2 $(1)"; \
$(UNIT_PART2_DIR)/$(UNIT_PART2_FORM_$(1))/Vtb_part2 +verilator+rand+reset+2 \
  +verilator+seed+$(UNIT_PART2_SEED_$(1)) +seed=$(UNIT_PART2_SEED_$(1)) \
  +lookups=$(UNIT_PART2_LOOKUPS) +advance=$(UNIT_PART2_ADVANCE_$(1)) \
  | tee $(UNIT_PART2_DIR)/$(1).log; \
grep -q '^PASS' $(UNIT_PART2_DIR)/$(1).log;
endef

.PHONY: unit_part2

unit_part2: $(foreach form,$(sort $(foreach run,$(UNIT_PART2_RUNS),$(UNIT_PART2_FORM_$(run)))),\
  $(UNIT_PART2_DIR)/$(form)/Vtb_part2)
	@set -e; $(foreach run,$(UNIT_PART2_RUNS),$(call unit_part2_run,$(run)))

$(UNIT_PART2_DIR)/%/Vtb_part2: $(UNIT_PART2_SRC) dv/unit/part2.mk
	mkdir -p $(UNIT_PART2_DIR)/$*
	$(DV_UNIT_BUILD) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j $(UNIT_PART2_JOBS) $(UNIT_PART2_DEFINES_$*) \
	  --top-module tb_part2 --Mdir $(UNIT_PART2_DIR)/$*/obj -o ../Vtb_part2 $(UNIT_PART2_SRC)

test: unit_part2
