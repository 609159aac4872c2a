# OpenROAD flow configuration of one full-size plm_ds RAM. Run through `make pnr-ram`.
PNR_RAM ?= result

# RAMs
# The depths are read from plm_ds_pkg, and the widths are those of a result
# word and a node word. plm_pnr_ram refuses a macro count that does not match.
ifeq ($(PNR_RAM),result)
PNR_RAM_CODE := 2
PNR_DEPTH := $(shell sed -n 's/.*DS_RESULT_DEPTH = \([0-9]*\);.*/\1/p' $(PLM_ROOT)/rtl/plm_ds_pkg.sv)
PNR_WIDTH := 60
PNR_BLOCKS_ACROSS ?= 7
endif
ifeq ($(PNR_RAM),pl2)
PNR_RAM_CODE := 1
PNR_DEPTH := $(shell sed -n 's/.*DS_PL2_DEPTH = \([0-9]*\);.*/\1/p' $(PLM_ROOT)/rtl/plm_ds_pkg.sv)
PNR_WIDTH := 117
PNR_BLOCKS_ACROSS ?= 3
endif

ifeq ($(PNR_DEPTH),)
$(error PNR_RAM $(PNR_RAM) is not a RAM run, or its depth is missing from plm_ds_pkg)
endif

export DESIGN_NAME = plm_pnr_ram
export DESIGN_NICKNAME = plm_pnr_ram_$(PNR_RAM)

export VERILOG_FILES = $(PLM_ROOT)/rtl/plm_pkg.sv $(PLM_ROOT)/rtl/plm_ds_pkg.sv \
  $(PLM_ROOT)/rtl/plm_keep_reg.sv $(PLM_ROOT)/rtl/plm_ram.sv $(PLM_ROOT)/syn/pnr/plm_pnr_ram.sv

include $(PLM_ROOT)/syn/asap7_common.mk

# Macro array
# A row group of the RAM (RAM_GROUP_ROWS of plm_pkg) forms one block of PNR_BLOCK_ROWS macro
# rows, so that its request and output registers sit among its own macros.
# Within a block the macros stand in facing pairs, the left one mirrored, so
# that both pin edges open onto one channel of standard cells. Blocks fill the
# die PNR_BLOCKS_ACROSS to a band. Sizes are in microns, and the macro outline
# is the one in the LEF.
export PNR_MACRO_W = 20.33
export PNR_MACRO_H = 166.6
export PNR_CHANNEL = 12
export PNR_BACK_GAP = 4
export PNR_ROW_GAP = 8
export PNR_BLOCK_GAP = 24
export PNR_MARGIN = 16
export PNR_BLOCK_ROWS ?= 2
export PNR_BLOCKS_ACROSS

PNR_GROUP_ROWS := $(shell sed -n 's/.*RAM_GROUP_ROWS = \([0-9]*\);.*/\1/p' $(PLM_ROOT)/rtl/plm_pkg.sv)
PNR_COLS := $(shell echo $$(( ($(PNR_WIDTH) + 38) / 39 )))
PNR_ROWS := $(shell echo $$(( ($(PNR_DEPTH) + 2047) / 2048 )))
PNR_GROUPS := $(shell echo $$(( ($(PNR_ROWS) + $(PNR_GROUP_ROWS) - 1) / $(PNR_GROUP_ROWS) )))
PNR_MACROS := $(shell echo $$(( $(PNR_ROWS) * $(PNR_COLS) )))
PNR_BANDS := $(shell echo $$(( ($(PNR_GROUPS) + $(PNR_BLOCKS_ACROSS) - 1) / $(PNR_BLOCKS_ACROSS) )))
export PNR_BLOCK_PAIRS := $(shell echo $$(( ($(PNR_GROUP_ROWS) * $(PNR_COLS) + 2 * $(PNR_BLOCK_ROWS) - 1) / (2 * $(PNR_BLOCK_ROWS)) )))

export VERILOG_TOP_PARAMS = RAM $(PNR_RAM_CODE) MACROS $(PNR_MACROS)

PNR_BLOCK_W := $(shell awk 'BEGIN { print $(PNR_BLOCK_PAIRS) * (2 * $(PNR_MACRO_W) + $(PNR_CHANNEL) + $(PNR_BACK_GAP)) - $(PNR_BACK_GAP) }')
PNR_BLOCK_H := $(shell awk 'BEGIN { print $(PNR_BLOCK_ROWS) * ($(PNR_MACRO_H) + $(PNR_ROW_GAP)) - $(PNR_ROW_GAP) }')
PNR_CORE_W := $(shell awk 'BEGIN { print $(PNR_BLOCKS_ACROSS) * ($(PNR_BLOCK_W) + $(PNR_BLOCK_GAP)) - $(PNR_BLOCK_GAP) + 2 * $(PNR_MARGIN) }')
PNR_CORE_H := $(shell awk 'BEGIN { print $(PNR_BANDS) * ($(PNR_BLOCK_H) + $(PNR_BLOCK_GAP)) - $(PNR_BLOCK_GAP) + 2 * $(PNR_MARGIN) }')

export DIE_AREA := 0 0 $(shell awk 'BEGIN { print $(PNR_CORE_W) + 4, $(PNR_CORE_H) + 4 }')
export CORE_AREA := 2 2 $(shell awk 'BEGIN { print $(PNR_CORE_W) + 2, $(PNR_CORE_H) + 2 }')
export MACRO_PLACEMENT_TCL = $(PLM_ROOT)/syn/pnr/macro_array.tcl

# Pins
# Every port sits in the middle 400 um of the bottom edge, where the issue
# stage and the consumer would meet the rest of the walker.
PNR_PIN_FROM := $(shell awk 'BEGIN { print int(($(PNR_CORE_W) + 4) / 2 - 200) }')
PNR_PIN_TO := $(shell awk 'BEGIN { print int(($(PNR_CORE_W) + 4) / 2 + 200) }')
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude top:* \
  -exclude bottom:0-$(PNR_PIN_FROM) -exclude bottom:$(PNR_PIN_TO)-$(shell awk 'BEGIN { print int($(PNR_CORE_W) + 4) }')

# The standard cells cover well under 1% of the core, so the placer's default
# bin grid only costs time. We use bins of about 3 um.
export GLOBAL_PLACEMENT_ARGS = -bin_grid_count 512

export POST_RESIZE_TCL = $(PLM_ROOT)/syn/pnr/long_wires.tcl

# The cells cover so little of the core that routability-driven placement has
# nothing to spread, and global placement with its trial routes of the whole
# die peaked at 12 GB.
export GPL_ROUTABILITY_DRIVEN = 0

# Clock tree
# The clock runs on M6 and M7, the least resistive routing layers, and
# layer_rc.tcl gives the estimates the same layers. Buffers are
# spaced 200 um apart and the levels balanced, which leaves 7 or 8 buffers
# from the pin to a sink instead of 30.
export MIN_CLK_ROUTING_LAYER = M6
export LAYER_PARASITICS_FILE = $(PLM_ROOT)/syn/pnr/layer_rc.tcl
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -balance_levels \
  -distance_between_buffers 200 -sink_clustering_size 20 -sink_clustering_max_diameter 60 \
  -buf_list {BUFx16f_ASAP7_75t_R BUFx24_ASAP7_75t_R} -root_buf BUFx24_ASAP7_75t_R

# Figures for check.awk and the worst paths
export POST_FINAL_REPORT_TCL = $(PLM_ROOT)/syn/pnr/unit_report.tcl
