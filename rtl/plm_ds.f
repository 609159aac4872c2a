rtl/plm_pkg.sv
rtl/plm_ds_pkg.sv
rtl/plm_pipe_if.sv
rtl/plm_lookup_if.sv
rtl/plm_cand_if.sv
rtl/plm_root_if.sv
rtl/plm_gate_if.sv
rtl/plm_part2_if.sv
rtl/plm_match_if.sv
rtl/plm_root_op_if.sv
rtl/plm_mem_if.sv
rtl/plm_stash_if.sv
rtl/plm_cmd_if.sv
rtl/plm_cpl_if.sv
rtl/plm_alloc_if.sv
rtl/plm_bank_op_if.sv
rtl/plm_short_op_if.sv
rtl/plm_keep_reg.sv
rtl/plm_ram.sv
rtl/plm_fifo.sv
rtl/plm_mem_mux.sv
rtl/plm_pipe_copy.sv
rtl/plm_frontend.sv
rtl/plm_segment.sv
rtl/plm_trie_level.sv
rtl/plm_trie_level_ram.sv
rtl/plm_trie_walker.sv
rtl/plm_trie_part2.sv
rtl/plm_hash_bank.sv
rtl/plm_hash_probe.sv
rtl/plm_hash_probe_v6.sv
rtl/plm_resolver.sv
rtl/plm_update_expand.sv
rtl/plm_update_bank.sv
rtl/plm_update_access.sv
rtl/plm_update_bucket.sv
rtl/plm_update_trie_plan.sv
rtl/plm_update_trie_blocks.sv
rtl/plm_update_trie.sv
rtl/plm_update_engine.sv
rtl/plm_update_root.sv
rtl/plm_allocator_pool.sv
rtl/plm_allocator.sv
rtl/plm_alloc_mux.sv
rtl/plm_core.sv
rtl/plm_csr.sv
rtl/plm_ds.sv
