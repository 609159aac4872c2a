// Long-bank operations requested by the update engine
interface plm_bank_op_if;
  import plm_pkg::*;

  localparam logic [1:0] BANK_FIND = 2'd0;
  localparam logic [1:0] BANK_PLACE = 2'd1;
  localparam logic [1:0] BANK_REMOVE = 2'd2;
  localparam logic [1:0] BANK_MODIFY = 2'd3;

  logic                            req;
  logic [1:0]                      op;
  logic [$clog2(V4_BANKS)-1:0]     bank;
  logic [V4_KEY_W-1:0]             key;
  logic [NH_W-1:0]                 nh;
  logic                            done;
  logic                            found;
  logic                            full;

  modport engine(
      output req,
      output op,
      output bank,
      output key,
      output nh,
      input done,
      input found,
      input full
  );

  modport unit(
      input req,
      input op,
      input bank,
      input key,
      input nh,
      output done,
      output found,
      output full
  );
endinterface
