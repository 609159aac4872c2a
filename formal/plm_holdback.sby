[tasks]
steady
stall
cover

[options]
steady: mode bmc
steady: depth 20
stall: mode bmc
stall: depth 18
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
steady: read_slang -G RESULT_DEPTH=32 -G STEADY=1 --top plm_holdback_formal plm_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_holdback_formal.sv
stall: read_slang -G RESULT_DEPTH=32 --top plm_holdback_formal plm_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_holdback_formal.sv
cover: read_slang -G RESULT_DEPTH=32 --top plm_holdback_formal plm_pkg.sv plm_pipe_if.sv plm_alloc_if.sv plm_mem_if.sv plm_ram.sv plm_allocator_pool.sv plm_allocator.sv plm_holdback_formal.sv
prep -top plm_holdback_formal

[files]
rtl/plm_pkg.sv
rtl/plm_pipe_if.sv
rtl/plm_alloc_if.sv
rtl/plm_mem_if.sv
rtl/plm_ram.sv
rtl/plm_allocator_pool.sv
rtl/plm_allocator.sv
formal/plm_holdback_formal.sv
