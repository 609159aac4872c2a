# Formal proofs and their assertions in simulation, run from the repository root
FORMAL_DIR ?= $(BUILD)/formal
SBY ?= sby

# The RTL checkers run along, except in the planted fault runs
FORMAL_SIM_CHECKS ?= \
	rtl/check/plm_frontend_check.sv \
	rtl/check/plm_resolver_check.sv \
	rtl/check/plm_allocator_check.sv \
	rtl/check/plm_alloc_mux_check.sv
FORMAL_SIM_SRC := \
	rtl/plm_pkg.sv \
	formal/plm_formal_pkg.sv \
	rtl/plm_pipe_if.sv \
	rtl/plm_lookup_if.sv \
	rtl/plm_cand_if.sv \
	rtl/plm_alloc_if.sv \
	rtl/plm_mem_if.sv \
	rtl/plm_keep_reg.sv \
	rtl/plm_ram.sv \
	rtl/plm_frontend.sv \
	rtl/plm_resolver.sv \
	rtl/plm_allocator_pool.sv \
	rtl/plm_allocator.sv \
	rtl/plm_alloc_mux.sv \
	$(FORMAL_SIM_CHECKS) \
	formal/plm_holdback_requester.sv \
	formal/plm_holdback_ram.sv \
	formal/plm_response_formal.sv \
	formal/plm_holdback_formal.sv \
	formal/plm_response_check_formal.sv \
	formal/plm_holdback_check_formal.sv \
	formal/plm_sim_formal.sv
FORMAL_JOBS ?= 2
FORMAL_SIM_SEEDS ?= 1 2 3
FORMAL_SIM_CYCLES ?= 200000
FORMAL_SIM_FLAGS ?=

.PHONY: formal formal-response formal-response-cover formal-response-ds \
	formal-response-ds-cover formal-holdback formal-holdback-stall formal-holdback-queue \
	formal-holdback-cover formal-holdback-ds formal-holdback-ds-steady formal-holdback-ds-stall \
	formal-holdback-ds-cover formal-sim formal-faults

formal: formal-response formal-response-cover formal-response-ds formal-response-ds-cover \
	formal-holdback formal-holdback-stall formal-holdback-queue formal-holdback-cover \
	formal-holdback-ds formal-holdback-ds-steady formal-holdback-ds-stall \
	formal-holdback-ds-cover formal-sim

# Each sby task leaves its status in its own folder, and sby exits nonzero
# on a failed, undecided or unfinished proof.
formal-response:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/response_prove formal/plm_response.sby prove

formal-response-cover:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/response_cover formal/plm_response.sby cover

formal-response-ds:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/response_prove_ds formal/plm_response.sby prove_ds

formal-response-ds-cover:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/response_cover_ds formal/plm_response.sby cover_ds

formal-holdback:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/holdback_steady formal/plm_holdback.sby steady

formal-holdback-stall:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/holdback_stall formal/plm_holdback.sby stall

formal-holdback-queue:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/holdback_queue formal/plm_holdback.sby queue

formal-holdback-cover:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/holdback_cover formal/plm_holdback.sby cover

formal-holdback-ds:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/holdback_ds_queue formal/plm_holdback.sby ds_queue

formal-holdback-ds-steady:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/holdback_ds_steady formal/plm_holdback.sby ds_steady

formal-holdback-ds-stall:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/holdback_ds_stall formal/plm_holdback.sby ds_stall

formal-holdback-ds-cover:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f -d $(FORMAL_DIR)/holdback_ds_cover formal/plm_holdback.sby ds_cover

# Planted faults, outside CI
formal-faults:
	FORMAL_FAULT_WORK=$(FORMAL_DIR)/faults formal/faults.sh

formal-sim: $(FORMAL_DIR)/sim/Vplm_sim_formal
	@set -e; for seed in $(FORMAL_SIM_SEEDS); do \
	  $(FORMAL_DIR)/sim/Vplm_sim_formal +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +cycles=$(FORMAL_SIM_CYCLES) | tee $(FORMAL_DIR)/sim/seed$$seed.log; \
	  grep -q '^PASS' $(FORMAL_DIR)/sim/seed$$seed.log; \
	done

$(FORMAL_DIR)/sim/Vplm_sim_formal: $(FORMAL_SIM_SRC) formal/formal.mk
	@mkdir -p $(FORMAL_DIR)/sim
	verilator --binary $(DV_UNIT_OPT) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j $(FORMAL_JOBS) \
	  +define+PLM_FRONTEND_PORT_RST_N=rst_n \
	  --top-module plm_sim_formal --Mdir $(FORMAL_DIR)/sim/obj -o ../Vplm_sim_formal \
	  $(FORMAL_SIM_FLAGS) $(FORMAL_SIM_SRC)
