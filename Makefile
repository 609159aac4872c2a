# Pollucite-LPM build and check targets. Run from the repository root.

MODELS_F  := rtl/sim_models.f
CHECKS    := $(sort $(wildcard rtl/check/*.sv))
BUILD     := build

# Both tops are linted and elaborated. Each file list holds every unit, so
# that the checkers of the plm_ds units bind in either build.
TOPS         := plm_v4 plm_ds
RTL_F_plm_v4 := rtl/plm_v4.f
RTL_F_plm_ds := rtl/plm_ds.f

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test model ci clean

all: lint elab test

ci: lint elab test formal mutants

lint: lint-verilator lint-slang lint-tb

# Waivers: slang case-redundant-default, because our unique case statements
# keep a default arm that returns an illegal state to idle. slang
# useless-cast, because width casts on parameter-sized fields are needed in
# the small test builds and only coincide in the full-size one. Verilator
# UNUSEDPARAM, because package constants are shared by every unit, so a unit that does not
# use one must not warn. Every other waiver is inline next to its line.
define lint_rules
.PHONY: lint-verilator-$(1) lint-slang-$(1) elab-$(1)
lint-verilator-$(1):
	$$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module $(1) \
	  -f $$(RTL_F_$(1)) -f $$(MODELS_F) $$(CHECKS)
	$$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module $(1) -DPLM_MACROS \
	  -f $$(RTL_F_$(1)) -f $$(MODELS_F) $$(CHECKS)

lint-slang-$(1):
	$$(SLANG) --top $(1) -Wextra -Wno-case-redundant-default -Wno-useless-cast \
	  -Werror -f $$(RTL_F_$(1)) -f $$(MODELS_F) $$(CHECKS)

# Whole design in Yosys: no latch, no combinational loop, no undriven or
# multiply driven net. The macros are read as black boxes. read_slang unrolls
# every loop of a procedural block, and the hash trees of the sixteen IPv6
# banks take more than its default of 4,000 iterations, so the limit is raised.
elab-$(1):
	@mkdir -p $$(BUILD)/elab
	$$(YOSYS) -q -l $$(BUILD)/elab/$(1).log -p "read_verilog -lib syn/fakeram7_2048x39_bb.v; \
	  read_slang -DPLM_MACROS --unroll-limit=65536 --top $(1) $$$$(tr '\n' ' ' < $$(RTL_F_$(1))); \
	  hierarchy -top $(1); proc; flatten; opt_clean; \
	  select -assert-none t:\$$$$dlatch t:\$$$$adlatch t:\$$$$dlatchsr t:\$$$$sr; \
	  check -assert"
endef

$(foreach top,$(TOPS),$(eval $(call lint_rules,$(top))))

# Top-level testbenches with the RTL, -Wall as above. Their own waivers are
# in dv/lint.vlt and next to their lines. The file lists come from dv/*.mk.
TB_LINT := $(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --timing -Idv/tb dv/lint.vlt

.PHONY: lint-tb lint-tb-plm_tb_top lint-tb-plm_v4_tb_top lint-tb-plm_ds_tb_top lint-tb-plm_ds_core_tb
lint-tb: lint-tb-plm_tb_top lint-tb-plm_v4_tb_top lint-tb-plm_ds_tb_top lint-tb-plm_ds_core_tb

lint-tb-plm_tb_top:
	$(TB_LINT) --top-module plm_tb_top $(DV_RTL) $(DV_TB)

lint-tb-plm_v4_tb_top:
	$(TB_LINT) --top-module plm_v4_tb_top $(DV4_RTL) $(DV4_TB)

lint-tb-plm_ds_tb_top:
	$(TB_LINT) --top-module plm_ds_tb_top $(DS_RTL) $(DS_TB)

lint-tb-plm_ds_core_tb:
	$(TB_LINT) --top-module plm_ds_tb_top +define+PLM_DS_CORE $(DS_RTL) $(DS_TB)

lint-verilator: $(addprefix lint-verilator-,$(TOPS))
lint-slang: $(addprefix lint-slang-,$(TOPS))
elab: $(addprefix elab-,$(TOPS))

# The unit testbenches are small, so two compile jobs each are enough
UNIT_ALLOC_JOBS ?= 2
UNIT_CSR_JOBS ?= 2

# Unit testbenches run with the top-level tests. Make starts prerequisites in
# the order they are read, so this list comes before the fragments that add
# their own. The dual-stack core build and its v6_same_path run are the
# longest chain of the test command, and the plm_core build feeds most
# mutant rows, so both go first.
test: test-ds-core dv-test test-ds test-v4 unit_allocator unit_csr unit_bank unit_expand \
  unit_ram unit_probe_v6

include dv/dv.mk
include dv/v4.mk
include dv/ds.mk
include dv/ds_core.mk
include dv/ds_load.mk
include dv/coverage.mk
-include dv/unit/*.mk
include dv/mutants/mutants.mk
-include model/model.mk
-include formal/formal.mk
include syn/pnr.mk
include syn/count.mk
include syn/netlist.mk

clean:
	rm -rf $(BUILD)

# Full-size synthesis in the OpenROAD flow, then slow-corner timing after
# pre-placement buffering. Outside CI: plm_v4 takes about 15 minutes.
# VARIANT=ds synthesizes plm_core with DUAL_STACK set at the plm_ds depths.
VARIANT ?= v4
SYNTH_CORES ?= $(shell nproc)
SYNTH_CONFIG_v4 := syn/config.mk
SYNTH_CONFIG_ds := syn/config_ds.mk
SYNTH_WORK_v4 := $(CURDIR)/$(BUILD)/synth
SYNTH_WORK_ds := $(CURDIR)/$(BUILD)/synth_ds
SYNTH_CONFIG := $(SYNTH_CONFIG_$(VARIANT))
SYNTH_WORK := $(SYNTH_WORK_$(VARIANT))
SYNTH_RESULTS := $(SYNTH_WORK)/results/asap7/plm_$(VARIANT)/base

.PHONY: synth synth-ds
synth:
	@test -n "$(SYNTH_CONFIG)" || { echo "VARIANT must be v4 or ds"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(SYNTH_CONFIG) \
	  PLM_ROOT=$(CURDIR) WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES) synth
	PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 RESULTS_DIR=$(SYNTH_RESULTS) PLM_ROOT=$(CURDIR) \
	  openroad -no_splash -exit syn/repair_timing.tcl > $(SYNTH_WORK)/timing.rpt 2>&1
	@echo "cells with kept submodules, macros included:"
	@awk '/=== design hierarchy ===/ { found = 1 } found && / plm_core$$/ { print $$1; exit }' \
	  $(SYNTH_WORK)/reports/asap7/plm_$(VARIANT)/base/synth_stat.txt | grep . || \
	  { echo "no design hierarchy total in synth_stat.txt"; exit 1; }
	@echo "macros per RAM:"
	@grep -E '^\s*fakeram7_2048x39 ' $(SYNTH_RESULTS)/1_2_yosys.v | \
	  sed -E 's/^\s*fakeram7_2048x39\s+\\?//; s/\.g_macros.*//' | \
	  sed -E 's/\.g_[a-z_]+\[[0-9]+\]\.u_(bank|ram)/.u_\1/' | sort | uniq -c | sort -rn
	@grep -E "^worst slack max|^tns max" $(SYNTH_WORK)/timing.rpt
	@awk '/^worst slack max/ { found = 1; if ($$4 < 0) exit 1 } END { if (!found) exit 1 }' \
	  $(SYNTH_WORK)/timing.rpt

synth-ds:
	$(MAKE) synth VARIANT=ds
