[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top plm_response_formal plm_pkg.sv plm_pipe_if.sv plm_lookup_if.sv plm_cand_if.sv plm_frontend.sv plm_resolver.sv plm_response_formal.sv
prep -top plm_response_formal

[files]
rtl/plm_pkg.sv
rtl/plm_pipe_if.sv
rtl/plm_lookup_if.sv
rtl/plm_cand_if.sv
rtl/plm_frontend.sv
rtl/plm_resolver.sv
formal/plm_response_formal.sv
