[tasks]
steady
stall
cover
queue
ds_queue
ds_steady
ds_stall
ds_cover
ds_queue_bmc

[options]
vcd_sim on
steady: mode bmc
steady: depth 20
stall: mode bmc
stall: depth 18
cover: mode cover
cover: depth 20
queue: mode prove
queue: depth 4
ds_queue: mode prove
ds_queue: depth 4
ds_steady: mode bmc
ds_steady: depth 16
ds_stall: mode bmc
ds_stall: depth 14
ds_cover: mode cover
ds_cover: depth 20
ds_queue_bmc: mode bmc
ds_queue_bmc: depth 16

[engines]
smtbmc bitwuzla

[script]
steady: read_slang -G HELPERS=0 -G ONE_RESET=1 -G LOOKUP_STEP=32 -G RESULT_DEPTH=32 -G STEADY=1 --top plm_holdback_formal plm_pkg.sv plm_formal_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_keep_reg.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_alloc_mux.sv plm_holdback_requester.sv plm_holdback_ram.sv plm_holdback_formal.sv
stall: read_slang -G HELPERS=0 -G ONE_RESET=1 -G LOOKUP_STEP=32 -G RESULT_DEPTH=32 --top plm_holdback_formal plm_pkg.sv plm_formal_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_keep_reg.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_alloc_mux.sv plm_holdback_requester.sv plm_holdback_ram.sv plm_holdback_formal.sv
cover: read_slang -G HELPERS=0 -G ONE_RESET=1 -G LOOKUP_STEP=32 -G RESULT_DEPTH=32 --top plm_holdback_formal plm_pkg.sv plm_formal_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_keep_reg.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_alloc_mux.sv plm_holdback_requester.sv plm_holdback_ram.sv plm_holdback_formal.sv
queue: read_slang -G RESULT_DEPTH=32 -G OWNERSHIP=0 --top plm_holdback_formal plm_pkg.sv plm_formal_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_keep_reg.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_alloc_mux.sv plm_holdback_requester.sv plm_holdback_ram.sv plm_holdback_formal.sv
ds_queue: read_slang -G RESULT_DEPTH=32 -G DUAL_STACK=1 -G OWNERSHIP=0 --top plm_holdback_formal plm_pkg.sv plm_formal_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_keep_reg.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_alloc_mux.sv plm_holdback_requester.sv plm_holdback_ram.sv plm_holdback_formal.sv
ds_steady: read_slang -G HELPERS=0 -G ONE_RESET=1 -G LOOKUP_STEP=32 -G RESULT_DEPTH=32 -G DUAL_STACK=1 -G STEADY=1 --top plm_holdback_formal plm_pkg.sv plm_formal_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_keep_reg.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_alloc_mux.sv plm_holdback_requester.sv plm_holdback_ram.sv plm_holdback_formal.sv
ds_stall: read_slang -G HELPERS=0 -G ONE_RESET=1 -G LOOKUP_STEP=32 -G RESULT_DEPTH=32 -G DUAL_STACK=1 --top plm_holdback_formal plm_pkg.sv plm_formal_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_keep_reg.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_alloc_mux.sv plm_holdback_requester.sv plm_holdback_ram.sv plm_holdback_formal.sv
ds_cover: read_slang -G HELPERS=0 -G ONE_RESET=1 -G LOOKUP_STEP=32 -G RESULT_DEPTH=32 -G DUAL_STACK=1 --top plm_holdback_formal plm_pkg.sv plm_formal_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_keep_reg.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_alloc_mux.sv plm_holdback_requester.sv plm_holdback_ram.sv plm_holdback_formal.sv
ds_queue_bmc: read_slang -G HELPERS=0 -G STEADY=1 -G RESULT_DEPTH=32 -G DUAL_STACK=1 -G OWNERSHIP=0 --top plm_holdback_formal plm_pkg.sv plm_formal_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_keep_reg.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_alloc_mux.sv plm_holdback_requester.sv plm_holdback_ram.sv plm_holdback_formal.sv
prep -top plm_holdback_formal

[files]
rtl/plm_pkg.sv
formal/plm_formal_pkg.sv
rtl/plm_pipe_if.sv
rtl/plm_alloc_if.sv
rtl/plm_mem_if.sv
rtl/plm_keep_reg.sv
rtl/plm_ram.sv
rtl/plm_allocator_pool.sv
rtl/plm_allocator.sv
rtl/plm_alloc_mux.sv
formal/plm_holdback_requester.sv
formal/plm_holdback_ram.sv
formal/plm_holdback_formal.sv
