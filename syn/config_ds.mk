# OpenROAD flow configuration for plm_core with DUAL_STACK set, at the plm_ds
# depths. Run through `make synth VARIANT=ds`.
export DESIGN_NAME = plm_core
export DESIGN_NICKNAME = plm_ds

export VERILOG_FILES = $(addprefix $(PLM_ROOT)/,$(shell cat $(PLM_ROOT)/rtl/plm_ds.f))

# Depths that plm_ds sets on its core. The others are the core defaults.
export VERILOG_TOP_PARAMS = DUAL_STACK 1 PL1_DEPTH 47104 PL2_DEPTH 174080 RESULT_DEPTH 419840

# The hash trees of the sixteen IPv6 banks unroll past the default loop limit
export SYNTH_SLANG_ARGS = --unroll-limit=65536

include $(PLM_ROOT)/syn/asap7_common.mk
