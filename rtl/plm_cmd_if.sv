// Route command stream
interface plm_cmd_if;
  import plm_pkg::*;

  logic valid;
  logic ready;
  cmd_t cmd;

  modport source(output valid, output cmd, input ready);
  modport sink(input valid, input cmd, output ready);
  modport monitor(input valid, input ready, input cmd);
endinterface
