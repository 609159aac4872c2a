# Register block unit testbench, run from the repository root. It is built
# twice, for the plm_v4 map and for the plm_ds map.
UNIT_CSR_DIR ?= $(BUILD)/unit_csr
UNIT_CSR_SEEDS ?= 1 2 3
UNIT_CSR_JOBS ?= $(shell nproc)

UNIT_CSR_SRC := \
	rtl/plm_pkg.sv \
	rtl/plm_fifo.sv \
	rtl/plm_csr.sv \
	rtl/check/plm_fifo_check.sv \
	rtl/check/plm_csr_check.sv \
	dv/unit/tb_csr.sv

UNIT_CSR_VFLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -j $(UNIT_CSR_JOBS) --top-module tb_csr \
	+define+PLM_CSR_PORT_RST_N=rst_n

.PHONY: unit_csr

unit_csr: $(UNIT_CSR_DIR)/Vtb_csr $(UNIT_CSR_DIR)/Vtb_csr_ds
	@set -e; for bench in Vtb_csr Vtb_csr_ds; do \
	  for seed in $(UNIT_CSR_SEEDS); do \
	    echo "$$bench seed $$seed"; \
	    $(UNIT_CSR_DIR)/$$bench +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +seed=$$seed | tee $(UNIT_CSR_DIR)/$$bench.seed$$seed.log; \
	    grep -q '^PASS' $(UNIT_CSR_DIR)/$$bench.seed$$seed.log; \
	  done; \
	done

$(UNIT_CSR_DIR)/Vtb_csr: $(UNIT_CSR_SRC) dv/unit/csr.mk
	mkdir -p $(UNIT_CSR_DIR)
	$(DV_UNIT_BUILD) $(UNIT_CSR_VFLAGS) --Mdir $(UNIT_CSR_DIR)/obj -o ../Vtb_csr $(UNIT_CSR_SRC)

$(UNIT_CSR_DIR)/Vtb_csr_ds: $(UNIT_CSR_SRC) dv/unit/csr.mk
	mkdir -p $(UNIT_CSR_DIR)
	$(DV_UNIT_BUILD) $(UNIT_CSR_VFLAGS) -GDUAL_STACK=1 --Mdir $(UNIT_CSR_DIR)/obj_ds -o ../Vtb_csr_ds \
	  $(UNIT_CSR_SRC)
