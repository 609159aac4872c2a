# RAM wrapper unit testbench in its tiled macro form (PLM_MACROS with the
# fakeram7_2048x39 model), run from the repository root. Every run names its
# shape and seed, and each shape has its own build.
UNIT_RAM_DIR ?= $(BUILD)/unit_ram
UNIT_RAM_JOBS ?= 2
UNIT_RAM_CYCLES ?= 100000
UNIT_RAM_RUNS ?= d5000_w60 d4100_w117 d8192_w40 d2048_w39
UNIT_RAM_RTL ?= rtl/plm_ram.sv

# Three rows of two columns, the last row partly used, width not a multiple of 39
UNIT_RAM_DEPTH_d5000_w60 := 5000
UNIT_RAM_WIDTH_d5000_w60 := 60
UNIT_RAM_SEED_d5000_w60 := 1

# Three rows of three full columns, four words in the last row
UNIT_RAM_DEPTH_d4100_w117 := 4100
UNIT_RAM_WIDTH_d4100_w117 := 117
UNIT_RAM_SEED_d4100_w117 := 2

# Four full rows, one bit in the second column
UNIT_RAM_DEPTH_d8192_w40 := 8192
UNIT_RAM_WIDTH_d8192_w40 := 40
UNIT_RAM_SEED_d8192_w40 := 3

# A single macro
UNIT_RAM_DEPTH_d2048_w39 := 2048
UNIT_RAM_WIDTH_d2048_w39 := 39
UNIT_RAM_SEED_d2048_w39 := 4

UNIT_RAM_SRC := \
	$(UNIT_RAM_RTL) \
	$(shell cat rtl/sim_models.f) \
	dv/unit/tb_ram.sv

define unit_ram_run
echo "tb_ram $(1)"; \
$(UNIT_RAM_DIR)/$(1)/Vtb_ram +verilator+rand+reset+2 +verilator+seed+$(UNIT_RAM_SEED_$(1)) \
  +seed=$(UNIT_RAM_SEED_$(1)) +cycles=$(UNIT_RAM_CYCLES) | tee $(UNIT_RAM_DIR)/$(1).log; \
grep -q '^PASS' $(UNIT_RAM_DIR)/$(1).log;
endef

.PHONY: unit_ram

unit_ram: $(foreach run,$(UNIT_RAM_RUNS),$(UNIT_RAM_DIR)/$(run)/Vtb_ram)
	@set -e; $(foreach run,$(UNIT_RAM_RUNS),$(call unit_ram_run,$(run)))

$(UNIT_RAM_DIR)/%/Vtb_ram: $(UNIT_RAM_SRC) dv/unit/ram.mk
	mkdir -p $(UNIT_RAM_DIR)/$*
	$(DV_UNIT_BUILD) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j $(UNIT_RAM_JOBS) -DPLM_MACROS \
	  --top-module tb_ram -GDEPTH=$(UNIT_RAM_DEPTH_$*) -GWIDTH=$(UNIT_RAM_WIDTH_$*) \
	  --Mdir $(UNIT_RAM_DIR)/$*/obj -o ../Vtb_ram $(UNIT_RAM_SRC)
