[tasks]
prove
cover
prove_ds
cover_ds
bmc_ds

[options]
vcd_sim on
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
prove_ds: mode prove
prove_ds: depth 4
cover_ds: mode cover
cover_ds: depth 40
bmc_ds: mode bmc
bmc_ds: depth 36

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --top plm_response_formal plm_pkg.sv plm_pipe_if.sv plm_lookup_if.sv plm_cand_if.sv plm_frontend.sv plm_resolver.sv plm_response_formal.sv
cover: read_slang -G HELPERS=0 --top plm_response_formal plm_pkg.sv plm_pipe_if.sv plm_lookup_if.sv plm_cand_if.sv plm_frontend.sv plm_resolver.sv plm_response_formal.sv
prove_ds: read_slang -G DUAL_STACK=1 --top plm_response_formal plm_pkg.sv plm_pipe_if.sv plm_lookup_if.sv plm_cand_if.sv plm_frontend.sv plm_resolver.sv plm_response_formal.sv
cover_ds: read_slang -G HELPERS=0 -G DUAL_STACK=1 --top plm_response_formal plm_pkg.sv plm_pipe_if.sv plm_lookup_if.sv plm_cand_if.sv plm_frontend.sv plm_resolver.sv plm_response_formal.sv
bmc_ds: read_slang -G HELPERS=0 -G DUAL_STACK=1 --top plm_response_formal plm_pkg.sv plm_pipe_if.sv plm_lookup_if.sv plm_cand_if.sv plm_frontend.sv plm_resolver.sv plm_response_formal.sv
prep -top plm_response_formal

[files]
rtl/plm_pkg.sv
rtl/plm_pipe_if.sv
rtl/plm_lookup_if.sv
rtl/plm_cand_if.sv
rtl/plm_frontend.sv
rtl/plm_resolver.sv
formal/plm_response_formal.sv
