# Dual-stack core tests on the command stream.
# Included after dv/ds.mk, whose build settings and rules they share.

DSC_TESTS := v6_same_path v6_link_keep v6_link_full v6_ql1_worst v6_merge_budget v6_mixed \
             v6_root_full ds_latency ds_full_rate ds_freeze_sweep ds_publish_freeze ds_block_fill
DS_SEED_v6_same_path := 41
DS_SEED_v6_link_keep := 42
DS_SEED_v6_link_full := 43
DS_SEED_v6_ql1_worst := 44
DS_SEED_v6_merge_budget := 49
DS_SEED_v6_mixed := 45
DS_SEED_ds_latency := 46
DS_SEED_ds_full_rate := 47
DS_SEED_v6_root_full := 50
DS_SEED_ds_freeze_sweep := 51
DS_SEED_ds_publish_freeze := 52
DS_SEED_ds_block_fill := 53

$(DS_BUILD)/core/Vplm_ds_tb_top: $(DS_TB_DEPS) $(DS_RTL_DEPS)
	$(call dv_verilator_build,$(DS_VFLAGS) +define+PLM_DS_CORE,$(DS_RTL) $(DS_TB),$(DS_JOBS))

$(foreach test,$(DSC_TESTS),$(eval $(call ds_test_rules,$(test),core,$(DS_SEED_$(test)),$(DS_ARGS_$(test)))))

# Under make -j a run whose build is still going is skipped, and make comes
# back to it only on its next pass over the goals, after every other build
# and proof task of the test command has started. The core build and its
# runs therefore go through a make of their own, which starts v6_same_path,
# the longest run, as soon as the build is done. Nothing outside this make
# names the core runs, so the two never build the same file.
.PHONY: ds-core-runs test-ds-core
ds-core-runs:
	+@$(MAKE) --no-print-directory $(addprefix ds-run-,$(DSC_TESTS))

test-ds-core: ds-core-runs
	$(call ds_summary,$(DSC_TESTS),dual-stack core tests)
