# plm_ds top-level tests through AXI4-Lite, run from the repository root

DS_BUILD ?= $(BUILD)/test_ds
DS_JOBS ?= $(DV_JOBS)
DS_KNOWN := dv/known_failures.txt
DS_FILES ?= rtl/plm_ds.f

DS_CHECKERS := $(filter-out $(shell cat $(DS_FILES) rtl/sim_models.f 2>/dev/null),$(wildcard rtl/check/*.sv))
DS_RTL := -f $(DS_FILES) -f rtl/sim_models.f $(DS_CHECKERS) +define+PLM_CHECKERS
DS_RTL_DEPS := $(shell cat $(DS_FILES) rtl/sim_models.f 2>/dev/null) $(DS_CHECKERS)

DS_TB := dv/model/plm_ref_pkg.sv \
         dv/gen/plm_gen_pkg.sv \
         dv/tb/plm_tb_pkg.sv \
         dv/tb/plm_lookup_driver.sv \
         dv/tb/plm_lookup_monitor.sv \
         dv/tb/plm_cmd_bfm.sv \
         dv/tb/plm_cmd_monitor.sv \
         dv/tb/plm_axi_master.sv \
         dv/tb/plm_axi_cmd_bfm.sv \
         dv/tb/plm_ds_tb_top.sv \
         $(DV_COVER_SRC)
DS_TB_DEPS := $(DS_TB) $(wildcard dv/tb/plm_ds_tb_*.svh) dv/coverage.vlt

DS_VFLAGS := --cc --exe --main --timing --assert $(DV_COVERAGE) $(DV_SPLIT) \
             --x-initial unique --x-assign unique \
             --timescale 1ns/1ps --top-module plm_ds_tb_top -Idv/tb \
             -Wno-fatal -Wno-lint -Wno-style
DS_RUN_FLAGS := +verilator+rand+reset+2

DS_TESTS := ds_axi ds_reset ds_axi_random
DS_SEED_ds_axi := 31
DS_SEED_ds_reset := 32
DS_SEED_ds_axi_random := 33

$(DS_BUILD)/top/Vplm_ds_tb_top: $(DS_TB_DEPS) $(DS_RTL_DEPS)
	$(call dv_verilator_build,$(DS_VFLAGS),$(DS_RTL) $(DS_TB),$(DS_JOBS))

define ds_test_rules
.PHONY: ds-run-$(1) $(1)
ds-run-$(1): $(DS_BUILD)/$(2)/Vplm_ds_tb_top
$(call dv_run,$(1),$(DS_BUILD)/$(1),$(DS_RUN_FLAGS) +verilator+seed+$(3) +SEED=$(3) +TEST=$(1) $(4))

$(1): ds-run-$(1)
	@grep -q pass $(DS_BUILD)/$(1).result || (grep -h "ERROR\|FAIL\|Error" $(DS_BUILD)/$(1).log | head -20; exit 1)
endef

$(foreach test,$(DS_TESTS),$(eval $(call ds_test_rules,$(test),top,$(DS_SEED_$(test)),)))

# A listed known failure that fails is reported and does not fail the
# recipe. One that passes again fails it until its line is removed.
define ds_summary
	@passed=0; failed=0; known=0; \
	for test in $(1); do \
	  listed=0; grep -q "^$$test " $(DS_KNOWN) 2>/dev/null && listed=1; \
	  if grep -q pass $(DS_BUILD)/$$test.result; then \
	    if [ $$listed -eq 1 ]; then failed=$$((failed + 1)); \
	      echo "FAILED: $$test passes, remove it from $(DS_KNOWN)"; \
	    else passed=$$((passed + 1)); fi; \
	  elif [ $$listed -eq 1 ]; then \
	    known=$$((known + 1)); echo "known failure: $$(grep "^$$test " $(DS_KNOWN))"; \
	  else failed=$$((failed + 1)); echo "FAILED: $$test (see $(DS_BUILD)/$$test.log)"; fi; \
	done; \
	echo "$(2): $$passed passed, $$failed failed, $$known known failures"; \
	test $$failed -eq 0
endef

.PHONY: test-ds
test-ds: $(addprefix ds-run-,$(DS_TESTS))
	$(call ds_summary,$(DS_TESTS),plm_ds tests)
