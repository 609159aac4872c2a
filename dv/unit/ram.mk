# RAM wrapper unit testbench, run from the repository root. Every run names
# its shape, latency, form and seed, and has its own build. A run whose name
# starts with t is built with PLM_MACROS (the tiled form with the
# fakeram7_2048x39 model, or flops below 4,096 bits), one with f without.
UNIT_RAM_DIR ?= $(BUILD)/unit_ram
UNIT_RAM_JOBS ?= 2
UNIT_RAM_CYCLES ?= 100000
UNIT_RAM_RUNS ?= t3_d70000_w60 t2_d60000_w39 t3_d33000_w40 t2_d20000_w117 t3_d5000_w60 \
	t3_d2048_w39 t2_d2048_w39 t1_d2048_w39 t1_d5000_w60 t1_d8192_w40 t2_d64_w60 f3_d70000_w60 \
	f2_d5000_w60

# Five row groups, the last of three rows, the last row partly used
UNIT_RAM_SHAPE_t3_d70000_w60 := 70000 60 3
UNIT_RAM_SEED_t3_d70000_w60 := 1
UNIT_RAM_SHAPE_f3_d70000_w60 := 70000 60 3
UNIT_RAM_SEED_f3_d70000_w60 := 3

# Four row groups of one column at latency 2
UNIT_RAM_SHAPE_t2_d60000_w39 := 60000 39 2
UNIT_RAM_SEED_t2_d60000_w39 := 2

# Three row groups, the last a single part-used row, one bit in the second column
UNIT_RAM_SHAPE_t3_d33000_w40 := 33000 40 3
UNIT_RAM_SEED_t3_d33000_w40 := 4

# Two groups of ten rows of three full columns
UNIT_RAM_SHAPE_t2_d20000_w117 := 20000 117 2
UNIT_RAM_SEED_t2_d20000_w117 := 5

# A single group of three rows of two columns
UNIT_RAM_SHAPE_t3_d5000_w60 := 5000 60 3
UNIT_RAM_SEED_t3_d5000_w60 := 6
UNIT_RAM_SHAPE_t1_d5000_w60 := 5000 60 1
UNIT_RAM_SEED_t1_d5000_w60 := 7
UNIT_RAM_SHAPE_f2_d5000_w60 := 5000 60 2
UNIT_RAM_SEED_f2_d5000_w60 := 8

# A single macro
UNIT_RAM_SHAPE_t3_d2048_w39 := 2048 39 3
UNIT_RAM_SEED_t3_d2048_w39 := 9
UNIT_RAM_SHAPE_t2_d2048_w39 := 2048 39 2
UNIT_RAM_SEED_t2_d2048_w39 := 10
UNIT_RAM_SHAPE_t1_d2048_w39 := 2048 39 1
UNIT_RAM_SEED_t1_d2048_w39 := 11

# Four full rows, one bit in the second column
UNIT_RAM_SHAPE_t1_d8192_w40 := 8192 40 1
UNIT_RAM_SEED_t1_d8192_w40 := 12

# Flops in a build with macros
UNIT_RAM_SHAPE_t2_d64_w60 := 64 60 2
UNIT_RAM_SEED_t2_d64_w60 := 13

UNIT_RAM_RTL ?= rtl/plm_keep_reg.sv rtl/plm_ram.sv

UNIT_RAM_SRC := \
	rtl/plm_pkg.sv \
	$(UNIT_RAM_RTL) \
	$(shell cat rtl/sim_models.f) \
	rtl/check/plm_ram_check.sv \
	dv/unit/tb_ram.sv

unit_ram_shape = $(UNIT_RAM_SHAPE_$(1))
unit_ram_define = $(if $(filter t%,$(1)),-DPLM_MACROS)

.PHONY: unit_ram $(addprefix unit_ram-,$(UNIT_RAM_RUNS))

unit_ram: $(addprefix unit_ram-,$(UNIT_RAM_RUNS))

$(addprefix unit_ram-,$(UNIT_RAM_RUNS)): unit_ram-%: $(UNIT_RAM_DIR)/%/Vtb_ram
	@$(UNIT_RAM_DIR)/$*/Vtb_ram +verilator+rand+reset+2 +verilator+seed+$(UNIT_RAM_SEED_$*) \
	  +seed=$(UNIT_RAM_SEED_$*) +cycles=$(UNIT_RAM_CYCLES) > $(UNIT_RAM_DIR)/$*.log 2>&1; \
	  status=$$?; echo "tb_ram $*"; cat $(UNIT_RAM_DIR)/$*.log; \
	  test $$status -eq 0 && grep -q '^PASS' $(UNIT_RAM_DIR)/$*.log

$(UNIT_RAM_DIR)/%/Vtb_ram: $(UNIT_RAM_SRC) dv/unit/ram.mk
	@test -n "$(call unit_ram_shape,$*)" || { echo "tb_ram: no shape for run $*"; exit 1; }
	mkdir -p $(UNIT_RAM_DIR)/$*
	$(DV_UNIT_BUILD) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j $(UNIT_RAM_JOBS) $(call unit_ram_define,$*) \
	  --top-module tb_ram -GDEPTH=$(word 1,$(call unit_ram_shape,$*)) \
	  -GWIDTH=$(word 2,$(call unit_ram_shape,$*)) -GLATENCY=$(word 3,$(call unit_ram_shape,$*)) \
	  --Mdir $(UNIT_RAM_DIR)/$*/obj -o ../Vtb_ram $(UNIT_RAM_SRC)
