# Planted faults of dv/mutants/table.tsv, run from the repository root after
# dv/dv.mk and the unit makefiles. Each row is rebuilt from the baseline
# testbench that its test runs on, so the rows run in parallel under make -j.
MUTANT_WORK ?= $(BUILD)/mutants
MUTANT_TIMEOUT ?= 1200
MUTANT_TABLE := dv/mutants/table.tsv
MUTANT_UNITS := dv/mutants/ci_units

# Every row as id:test, and the ids of the units in ci_units. A row outside
# ci_units still gets its target, so it can be run on its own.
MUTANT_ROWS := $(shell awk -F'\t' 'NR > 1 { print $$1 ":" $$8 }' $(MUTANT_TABLE))
MUTANT_IDS := $(shell awk -F'\t' 'NR == FNR { units[$$1] = 1; next } \
  FNR > 1 && ($$2 in units) { print $$1 }' $(MUTANT_UNITS) $(MUTANT_TABLE))

# A unit target runs several builds, and a row rebuilds every one of them
# before the run, so that a build error is never scored as a kill
mutant_binaries_of = $(strip \
  $(if $(filter unit_allocator,$(1)),$(UNIT_ALLOC_DIR)/Vtb_allocator \
    $(UNIT_ALLOC_DS_DIR)/Vtb_allocator $(UNIT_ALLOC_MUX_DIR)/Vtb_alloc_mux, \
  $(if $(filter unit_alloc_mux,$(1)),$(UNIT_ALLOC_MUX_DIR)/Vtb_alloc_mux, \
  $(if $(filter unit_csr,$(1)),$(UNIT_CSR_DIR)/Vtb_csr $(UNIT_CSR_DIR)/Vtb_csr_ds, \
  $(if $(filter unit_part2,$(1)), \
    $(sort $(foreach run,$(UNIT_PART2_RUNS),$(UNIT_PART2_DIR)/$(UNIT_PART2_FORM_$(run))/Vtb_part2)), \
  $(if $(filter unit_root,$(1)), \
    $(sort $(foreach run,$(UNIT_ROOT_RUNS),$(UNIT_ROOT_DIR)/$(UNIT_ROOT_BUILD_$(run))/Vtb_root)), \
  $(if $(filter unit_probe_v6,$(1)), \
    $(sort $(foreach run,$(UNIT_PROBE_V6_RUNS),$(call unit_probe_v6_binary,$(run)))), \
  $(DV_BUILD)/$(call dv_build_of,$(1))/Vplm_tb_top)))))))

# A kill means something only if the test passes without the fault, so each
# row also waits for its test on the baseline build
mutant_baseline_of = $(if $(filter unit_%,$(1)),$(1),dv-run-$(1))

define mutant_rules
.PHONY: mutant-$(1)
mutant-$(1): $(call mutant_binaries_of,$(2)) | $(call mutant_baseline_of,$(2))
	@MUTANT_WORK=$(MUTANT_WORK) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) dv/mutants/run.sh $(1) $$^
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_rules,$(word 1,$(subst :, ,$(row))),$(word 2,$(subst :, ,$(row))))))

.PHONY: mutants
mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@MUTANT_WORK=$(MUTANT_WORK) dv/mutants/run.sh --summary $(MUTANT_IDS)
