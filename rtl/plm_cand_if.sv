// Match candidate handed to the resolver at the stage its producer states
interface plm_cand_if;
  import plm_pkg::*;

  cand_t cand;

  modport source(output cand);
  modport sink(input cand);
endinterface
