# Place and route in the OpenROAD flow, outside CI
PNR_RUNS ?= update_root segment probe_v4 hash_bank_v4 frontend trie_walker trie_part2 \
  hash_bank_v6 hash_bank_link csr update_expand update_bank_v4 update_engine probe_v6 allocator \
  update_bank_v6 update_bank_link
PNR_CORES ?= $(shell nproc)
PNR_UNIT_WORK = $(CURDIR)/$(BUILD)/pnr_unit/$*
PNR_UNIT_REPORTS = $(PNR_UNIT_WORK)/reports/asap7/$*/base

# Unit runs
# The flow's own makefile is not safe under -j at a final target, so each run
# calls it with -j1. `make -jN pnr` still lays out N units at once.
.PHONY: pnr $(addprefix pnr-,$(PNR_RUNS))
pnr: $(addprefix pnr-,$(PNR_RUNS))

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@mkdir -p $(PNR_UNIT_WORK)
	TMPDIR=/tmp $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/unit.mk \
	  PLM_ROOT=$(CURDIR) PNR_RUN=$* WORK_HOME=$(PNR_UNIT_WORK) NUM_CORES=$(PNR_CORES) \
	  $(PNR_UNIT_WORK)/logs/asap7/$*/base/6_report.log
	@echo "$*:"
	@awk -f syn/pnr/check.awk $(PNR_UNIT_REPORTS)/6_pnr_check.rpt

# Full-size RAMs of plm_ds alone, the result RAM by default and PL2 with
# PNR_RAM=pl2. The depths and the floorplan are set in syn/pnr/config.mk.
PNR_RAM ?= result
PNR_WORK ?= $(CURDIR)/$(BUILD)/pnr_ram_$(PNR_RAM)
PNR_LOGS = $(PNR_WORK)/logs/asap7/plm_pnr_ram_$(PNR_RAM)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/plm_pnr_ram_$(PNR_RAM)/base

.PHONY: pnr-ram
pnr-ram:
	@mkdir -p $(PNR_WORK)
	TMPDIR=/tmp $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  PLM_ROOT=$(CURDIR) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) PNR_RAM=$(PNR_RAM) \
	  $(PNR_LOGS)/6_report.log
	@echo "$(PNR_RAM) RAM:"
	@awk -f syn/pnr/check.awk $(PNR_REPORTS)/6_pnr_check.rpt
