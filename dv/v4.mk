# plm_v4 top-level tests, run from the repository root

DV4_BUILD ?= $(BUILD)/test_v4
DV4_JOBS ?= $(DV_JOBS)
DV4_KNOWN := dv/known_failures.txt

DV4_CHECKERS := $(filter-out $(shell cat rtl/plm_v4.f rtl/sim_models.f 2>/dev/null),$(wildcard rtl/check/*.sv))
DV4_RTL := -f rtl/plm_v4.f -f rtl/sim_models.f $(DV4_CHECKERS) +define+PLM_CHECKERS
DV4_RTL_DEPS := $(shell cat rtl/plm_v4.f rtl/sim_models.f 2>/dev/null) $(DV4_CHECKERS)

DV4_TB := dv/model/plm_ref_pkg.sv \
          dv/gen/plm_gen_pkg.sv \
          dv/tb/plm_tb_pkg.sv \
          dv/tb/plm_lookup_driver.sv \
          dv/tb/plm_lookup_monitor.sv \
          dv/tb/plm_axi_master.sv \
          dv/tb/plm_axi_cmd_bfm.sv \
          dv/tb/plm_v4_tb_top.sv \
          $(DV_COVER_SRC)
DV4_TB_DEPS := $(DV4_TB) dv/tb/plm_v4_tb_tests.svh dv/coverage.vlt

# The plm_v4 bench builds every RAM above 4,096 bits from the macro model, so
# that the tiled plm_ram runs with the rest of the design
DV4_VFLAGS := --cc --exe --main --timing --assert $(DV_COVERAGE) $(DV_SPLIT) +define+PLM_MACROS \
              --x-initial unique --x-assign unique \
              --timescale 1ns/1ps --top-module plm_v4_tb_top -Idv/tb \
              -Wno-fatal -Wno-lint -Wno-style
DV4_RUN_FLAGS := +verilator+rand+reset+2

DV4_TESTS := v4_axi_random v4_axi_corners v4_reset v4_sink_waits
DV4_SEED_v4_axi_random := 21
DV4_SEED_v4_axi_corners := 22
DV4_SEED_v4_reset := 23
DV4_SEED_v4_sink_waits := 24

$(DV4_BUILD)/full/Vplm_v4_tb_top: $(DV4_TB_DEPS) $(DV4_RTL_DEPS)
	$(call dv_verilator_build,$(DV4_VFLAGS),$(DV4_RTL) $(DV4_TB),$(DV4_JOBS))

define dv4_test_rules
.PHONY: dv4-run-$(1) $(1)
dv4-run-$(1): $(DV4_BUILD)/full/Vplm_v4_tb_top
$(call dv_run,$(1),$(DV4_BUILD)/$(1),$(DV4_RUN_FLAGS) +verilator+seed+$(DV4_SEED_$(1)) +SEED=$(DV4_SEED_$(1)) +TEST=$(1))

$(1): dv4-run-$(1)
	@grep -q pass $(DV4_BUILD)/$(1).result || (grep -h "ERROR\|FAIL\|Error" $(DV4_BUILD)/$(1).log | head -20; exit 1)
endef

$(foreach test,$(DV4_TESTS),$(eval $(call dv4_test_rules,$(test))))

# A listed known failure that fails is reported and does not fail the
# recipe. One that passes again fails it until its line is removed.
.PHONY: test-v4
test-v4: $(addprefix dv4-run-,$(DV4_TESTS))
	@passed=0; failed=0; known=0; \
	for test in $(DV4_TESTS); do \
	  listed=0; grep -q "^$$test " $(DV4_KNOWN) 2>/dev/null && listed=1; \
	  if grep -q pass $(DV4_BUILD)/$$test.result; then \
	    if [ $$listed -eq 1 ]; then failed=$$((failed + 1)); \
	      echo "FAILED: $$test passes, remove it from $(DV4_KNOWN)"; \
	    else passed=$$((passed + 1)); fi; \
	  elif [ $$listed -eq 1 ]; then \
	    known=$$((known + 1)); echo "known failure: $$(grep "^$$test " $(DV4_KNOWN))"; \
	  else failed=$$((failed + 1)); echo "FAILED: $$test (see $(DV4_BUILD)/$$test.log)"; fi; \
	done; \
	echo "plm_v4 tests: $$passed passed, $$failed failed, $$known known failures"; \
	test $$failed -eq 0
