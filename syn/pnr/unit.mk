# OpenROAD flow configuration of the unit run named by PNR_RUN
PNR_RUN ?= update_bank_v6

# Runs
# Each run names its top, and a top other than a unit is one of the thin
# wrappers plm_pnr_<name>.sv here.
ifeq ($(PNR_RUN),update_bank_v6)
export DESIGN_NAME = plm_pnr_update_bank
export VERILOG_TOP_PARAMS = GROUP 1 BANKS 16 KEY_BITS 64 DATA_BITS 20 BANK_BUCKETS 256
endif
ifeq ($(PNR_RUN),update_bank_link)
export DESIGN_NAME = plm_pnr_update_bank
export VERILOG_TOP_PARAMS = GROUP 3 BANKS 4 KEY_BITS 136 DATA_BITS 20 BANK_BUCKETS 256
endif
ifeq ($(PNR_RUN),update_bank_v4)
export DESIGN_NAME = plm_pnr_update_bank
export VERILOG_TOP_PARAMS = GROUP 0 BANKS 8 KEY_BITS 32 DATA_BITS 20 BANK_BUCKETS 512
endif
ifeq ($(PNR_RUN),csr)
export DESIGN_NAME = plm_csr
export VERILOG_TOP_PARAMS = DUAL_STACK 1
endif
ifeq ($(PNR_RUN),frontend)
export DESIGN_NAME = plm_pnr_frontend
export VERILOG_TOP_PARAMS = DUAL_STACK 1
endif
ifeq ($(PNR_RUN),hash_bank_v6)
export DESIGN_NAME = plm_pnr_hash_bank
export VERILOG_TOP_PARAMS = KEY_BITS 64 DATA_BITS 20 BUCKETS 256 ISSUE_STAGE 9
endif
ifeq ($(PNR_RUN),update_root)
export DESIGN_NAME = plm_pnr_update_root
export VERILOG_TOP_PARAMS = QL1_DEPTH 4096 LINK_BUCKETS 256
endif
ifeq ($(PNR_RUN),allocator)
export DESIGN_NAME = plm_pnr_allocator
export VERILOG_TOP_PARAMS = POOL_DEPTH 16384 HOLDBACK_DEPTH 16
endif
ifeq ($(PNR_RUN),segment)
export DESIGN_NAME = plm_pnr_segment
endif
ifeq ($(PNR_RUN),trie_walker)
export DESIGN_NAME = plm_pnr_trie_walker
export VERILOG_TOP_PARAMS = PL1_DEPTH 4096 PL2_DEPTH 4096 PL3_DEPTH 4096 PL4_DEPTH 4096 \
  RESULT_DEPTH 4096
PNR_UTILIZATION ?= 50
endif
ifeq ($(PNR_RUN),trie_part2)
export DESIGN_NAME = plm_pnr_trie_part2
export VERILOG_TOP_PARAMS = QL1_DEPTH 4096 QL2_DEPTH 4096 QL3_DEPTH 4096 QL4_DEPTH 4096
endif
ifeq ($(PNR_RUN),probe_v4)
export DESIGN_NAME = plm_pnr_probe_v4
PNR_BANK_STAND_IN = 1
endif
ifeq ($(PNR_RUN),probe_v6)
export DESIGN_NAME = plm_pnr_probe_v6
PNR_BANK_STAND_IN = 1
endif
ifeq ($(PNR_RUN),hash_bank_v4)
export DESIGN_NAME = plm_pnr_hash_bank
export VERILOG_TOP_PARAMS = KEY_BITS 32 DATA_BITS 20 BUCKETS 512 ISSUE_STAGE 7
PNR_UTILIZATION ?= 30
endif
ifeq ($(PNR_RUN),hash_bank_link)
export DESIGN_NAME = plm_pnr_hash_bank
export VERILOG_TOP_PARAMS = KEY_BITS 136 DATA_BITS 20 BUCKETS 256 ISSUE_STAGE 7
endif
ifeq ($(PNR_RUN),update_engine)
export DESIGN_NAME = plm_pnr_update_engine
endif
ifeq ($(PNR_RUN),update_expand)
export DESIGN_NAME = plm_pnr_update_expand
endif

ifeq ($(DESIGN_NAME),)
$(error PNR_RUN $(PNR_RUN) is not a unit run)
endif

export DESIGN_NICKNAME = $(PNR_RUN)
PNR_RTL = $(addprefix $(PLM_ROOT)/,$(shell cat $(PLM_ROOT)/rtl/plm_ds.f))

# The probe runs take the bank stand-in in place of plm_hash_bank
ifeq ($(PNR_BANK_STAND_IN),1)
PNR_RTL := $(filter-out %/rtl/plm_hash_bank.sv,$(PNR_RTL)) \
  $(PLM_ROOT)/syn/pnr/plm_hash_bank_stand_in.sv
endif

export VERILOG_FILES = $(PNR_RTL) $(wildcard $(PLM_ROOT)/syn/pnr/$(DESIGN_NAME).sv)

include $(PLM_ROOT)/syn/asap7_common.mk

# The hash trees of the IPv6 and link banks unroll past the default loop limit
export SYNTH_SLANG_ARGS = --unroll-limit=65536

# Floorplan
# Runs with RAM macros pack them with a 5 um halo, so that the channels between
# facing pin edges hold the buffers of the clock and the RAM inputs (with the
# 2 um of make synth, a macro's clock pin hung on a long unbuffered wire and
# the power grid could not cross a 1 um channel). Their clock port sits in the
# middle of the bottom edge, which shortens the clock tree. The walker's core is
# sized for 50% utilization to shorten it further. At 50% the macros of
# update_root and hash_bank_v4 no longer fit with the halo, and at 40% those
# of hash_bank_v4 still do not, so that run takes 30%.
PNR_MACRO_RUNS = update_root segment hash_bank_v4 trie_walker trie_part2 hash_bank_v6 \
  hash_bank_link update_expand allocator
ifneq ($(filter $(PNR_RUN),$(PNR_MACRO_RUNS)),)
export MACRO_PLACE_HALO = 5 5
export IO_CONSTRAINTS = $(PLM_ROOT)/syn/pnr/clock_pin.tcl
endif
PNR_UTILIZATION ?= 40
export CORE_UTILIZATION = $(PNR_UTILIZATION)

# Hold is repaired on placement and global-route parasitics, and the extracted
# wires of the routed design move the figure by a few tens of ps, so we repair
# to a margin that keeps the final hold slack positive.
export HOLD_SLACK_MARGIN = 40

export POST_FINAL_REPORT_TCL = $(PLM_ROOT)/syn/pnr/unit_report.tcl
