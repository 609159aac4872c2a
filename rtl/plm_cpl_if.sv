// Completion stream, one per command in command order
interface plm_cpl_if;
  import plm_pkg::*;

  logic valid;
  logic ready;
  cpl_t cpl;

  modport source(output valid, output cpl, input ready);
  modport sink(input valid, input cpl, output ready);
  modport monitor(input valid, input ready, input cpl);
endinterface
