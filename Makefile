# Pollucite-LPM build and check targets. Run from the repository root.

RTL_F     := rtl/plm_v4.f
MODELS_F  := rtl/sim_models.f
CHECKS    := $(sort $(wildcard rtl/check/*.sv))
TOP       := plm_core
BUILD     := build

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test model ci clean

all: lint elab test

ci: lint elab test

lint: lint-verilator lint-slang

# Waivers: slang case-redundant-default, because our unique case statements
# keep a default arm that returns an illegal state to idle. Verilator
# UNUSEDPARAM, because package constants are shared by every unit, so a unit that does not
# use one must not warn. Every other waiver is inline next to its line.
lint-verilator:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module $(TOP) \
	  -f $(RTL_F) -f $(MODELS_F) $(CHECKS)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module $(TOP) -DPLM_MACROS \
	  -f $(RTL_F) -f $(MODELS_F)

lint-slang:
	$(SLANG) --top $(TOP) -Wextra -Wno-case-redundant-default \
	  -Werror -f $(RTL_F) -f $(MODELS_F) $(CHECKS)

# Whole design in Yosys: no latch, no combinational loop, no undriven or
# multiply driven net. The macros are read as black boxes.
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "read_verilog -lib syn/fakeram7_2048x39_bb.v; \
	  read_slang -DPLM_MACROS --top $(TOP) $$(tr '\n' ' ' < $(RTL_F)); \
	  hierarchy -top $(TOP); proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert"

include dv/dv.mk
-include dv/unit/*.mk
-include model/model.mk

clean:
	rm -rf $(BUILD)
