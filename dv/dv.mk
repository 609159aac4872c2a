# Top-level tests of plm_core, run from the repository root

DV_BUILD ?= $(BUILD)/test
DV_KNOWN := dv/known_failures.txt

# Verilator's C++ build is a sub-make, so under make -j it shares the job
# slots of the caller. A plain make builds with one job per core.
DV_JOBS ?= $(if $(filter -j%,$(MAKEFLAGS)),,$(shell nproc))

# Bound cover modules join every top-level bench
DV_COVER_SRC ?= $(wildcard dv/cover/*.sv)

# Every top-level bench is built once, with line and branch coverage of
# rtl/*.sv, and every test run writes its coverage data for make coverage.
# DV_COVERAGE= builds without it.
DV_COVERAGE ?= --coverage-line --coverage-user dv/coverage.vlt

# Large functions of the model, the test chunks of the initial block among
# them, are split so that their C++ files compile in parallel
DV_SPLIT := --output-split-cfuncs 3000

# The C++ of the test builds is compiled at -O1 instead of Verilator's -Os,
# which takes less CPU and runs no slower
DV_OPT ?= OPT_FAST=-O1

# The unit benches hand the same level to the make of their build
DV_UNIT_OPT := $(foreach setting,$(DV_OPT),-MAKEFLAGS $(setting))
DV_UNIT_BUILD := dv/unit/build.sh $(DV_UNIT_OPT)

DV_CHECKERS := $(filter-out $(shell cat rtl/plm_v4.f rtl/sim_models.f 2>/dev/null),$(wildcard rtl/check/*.sv))
DV_RTL ?= -f rtl/plm_v4.f -f rtl/sim_models.f $(DV_CHECKERS) +define+PLM_CHECKERS
DV_RTL_DEPS ?= $(shell cat rtl/plm_v4.f rtl/sim_models.f 2>/dev/null) $(DV_CHECKERS)

DV_TB := dv/model/plm_ref_pkg.sv \
         dv/gen/plm_gen_pkg.sv \
         dv/tb/plm_tb_pkg.sv \
         dv/tb/plm_lookup_driver.sv \
         dv/tb/plm_cmd_bfm.sv \
         dv/tb/plm_lookup_monitor.sv \
         dv/tb/plm_cmd_monitor.sv \
         dv/tb/plm_tb_top.sv \
         $(DV_COVER_SRC)
DV_TB_DEPS := $(DV_TB) $(wildcard dv/tb/*.svh) dv/coverage.vlt

DV_VFLAGS := --cc --exe --main --timing --assert $(DV_COVERAGE) $(DV_SPLIT) \
             --x-initial unique --x-assign unique \
             --timescale 1ns/1ps --top-module plm_tb_top -Idv/tb \
             -Wno-fatal -Wno-lint -Wno-style
DV_RUN_FLAGS := +verilator+rand+reset+2

# Tests: name, build, seed and arguments
DV_CASES := default_route same_path shadow_delete cover_24 long_prefixes statuses block_reuse
DV_TESTS := $(addprefix case_,$(DV_CASES)) reset reset_random random latency throughput slots \
            completion_phases reuse_phases slot_table updates_full_rate stash nospace churn \
            drain_empty bank_fill sink_waits traffic_independence merge_budget freeze_sweep \
            publish_freeze block_fill
DV_SEED_reset := 5
DV_SEED_reset_random := 8
DV_SEED_random := 11
DV_SEED_latency := 3
DV_SEED_throughput := 4
DV_SEED_slots := 2
DV_SEED_churn := 6
DV_SEED_completion_phases := 12
DV_SEED_reuse_phases := 13
DV_SEED_slot_table := 14
DV_SEED_updates_full_rate := 15
DV_SEED_drain_empty := 16
DV_SEED_bank_fill := 17
DV_SEED_sink_waits := 18
DV_SEED_traffic_independence := 19
DV_SEED_merge_budget := 20
DV_SEED_freeze_sweep := 9
DV_SEED_publish_freeze := 10
DV_SEED_block_fill := 7
DV_ARGS_drain_empty := +MAX_CYCLES=8000000
DV_ARGS_block_fill := +MAX_CYCLES=8000000
DV_ARGS_load := +MAX_CYCLES=100000000

dv_build_of = $(if $(filter stash nospace churn bank_fill traffic_independence,$(1)),small,full)
dv_seed_of = $(or $(DV_SEED_$(1)),1)
dv_flags_of = $(DV_RUN_FLAGS) +verilator+seed+$(call dv_seed_of,$(1)) +SEED=$(call dv_seed_of,$(1)) \
  $(call dv_args_of,$(1))
dv_args_of = $(if $(filter case_%,$(1)),+TEST=case +CASE=dv/tests/cases/$(patsubst case_%,%,$(1)).txt,+TEST=$(1)) $(DV_ARGS_$(1))

# Verilate into a folder beside the build, then copy over only the files
# whose text changed. A one-line RTL edit (or a mutant) then compiles one or
# two C++ files instead of the whole model.
define dv_verilator_build
	@mkdir -p $(@D) $(@D)_verilated
	verilator $(1) --Mdir $(@D)_verilated $(2) -o $(notdir $@) > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)
	@for file in $(@D)_verilated/*; do \
	  cmp -s $$file $(@D)/$${file##*/} || cp $$file $(@D)/; \
	done
	+@$(MAKE) -s --no-print-directory -C $(@D) -f $(notdir $@).mk $(if $(3),-j $(3)) \
	  $(DV_OPT) $(notdir $@) >> $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
endef

$(DV_BUILD)/full/Vplm_tb_top: $(DV_TB_DEPS) $(DV_RTL_DEPS)
	$(call dv_verilator_build,$(DV_VFLAGS),$(DV_RTL) $(DV_TB),$(DV_JOBS))

$(DV_BUILD)/small/Vplm_tb_top: $(DV_TB_DEPS) $(DV_RTL_DEPS)
	$(call dv_verilator_build,$(DV_VFLAGS) -GSMALL=1,$(DV_RTL) $(DV_TB),$(DV_JOBS))

# A run records pass or fail and its time, and never stops the make, so every
# test runs. A failing run leaves no coverage data.
define dv_run
	@rm -f $(2).dat
	@start=$$$$(date +%s); \
	if $$< $(3) +verilator+coverage+file+$(2).dat > $(2).log 2>&1; \
	  then echo pass > $(2).result; else echo fail > $(2).result; rm -f $(2).dat; fi; \
	echo $$$$(( $$$$(date +%s) - start )) > $(2).seconds
	@grep -h "^MEASURE" $(2).log | sed 's/^MEASURE/$(1):/' || true
	@echo "$(1): $$$$(cat $(2).result) ($$$$(cat $(2).seconds) s)"
endef

define dv_test_rules
.PHONY: dv-run-$(1) test-$(1)
dv-run-$(1): $(DV_BUILD)/$(call dv_build_of,$(1))/Vplm_tb_top
$(call dv_run,$(1),$(DV_BUILD)/$(1),$(call dv_flags_of,$(1)))

test-$(1): dv-run-$(1)
	@grep -q pass $(DV_BUILD)/$(1).result || (grep -h "ERROR\|FAIL\|Error" $(DV_BUILD)/$(1).log | head -20; exit 1)
endef

$(foreach test,$(DV_TESTS) load,$(eval $(call dv_test_rules,$(test))))

# A listed known failure that fails is reported and does not fail the
# recipe. One that passes again fails it until its line is removed.
.PHONY: dv-test test
dv-test: $(addprefix dv-run-,$(DV_TESTS))
	@passed=0; failed=0; known=0; \
	for test in $(DV_TESTS); do \
	  listed=0; grep -q "^$$test " $(DV_KNOWN) 2>/dev/null && listed=1; \
	  if grep -q pass $(DV_BUILD)/$$test.result; then \
	    if [ $$listed -eq 1 ]; then failed=$$((failed + 1)); \
	      echo "FAILED: $$test passes, remove it from $(DV_KNOWN)"; \
	    else passed=$$((passed + 1)); fi; \
	  elif [ $$listed -eq 1 ]; then \
	    known=$$((known + 1)); echo "known failure: $$(grep "^$$test " $(DV_KNOWN))"; \
	  else failed=$$((failed + 1)); echo "FAILED: $$test (see $(DV_BUILD)/$$test.log)"; fi; \
	done; \
	echo "top-level tests: $$known known failures"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
