// Hash bitmap bits on the key's path, one per IPv4 long bank
interface plm_gate_if;
  import plm_pkg::*;

  // Banks /29 to /32 valid in ST_BANK_HI_ISSUE, banks /25 to /28 in ST_BANK_LO_ISSUE
  logic [V4_BANKS-1:0] enable;

  modport walker(output enable);
  modport probe(input enable);
endinterface
