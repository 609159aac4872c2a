// Part-one root pointer, straight from the segment RAM's output registers in
// stage ST_PL1_ISSUE
interface plm_root_if;
  import plm_pkg::*;

  logic      valid;
  seg_root_t root;

  modport source(output valid, output root);
  modport sink(input valid, input root);
endinterface
