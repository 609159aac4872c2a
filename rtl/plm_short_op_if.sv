// Short-prefix commands (/0 to /16) handed to the expansion unit
interface plm_short_op_if;
  import plm_pkg::*;

  logic    req;
  cmd_t    cmd;
  logic    done;
  status_e status;

  modport engine(output req, output cmd, input done, input status);
  modport unit(input req, input cmd, output done, output status);
endinterface
