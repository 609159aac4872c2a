// Update access to one shared RAM, one access per slot
interface plm_mem_if #(
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned DATA_W = 32
);
  logic              slot;
  logic              req;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  logic              rvalid;
  logic [DATA_W-1:0] rdata;

  modport master(
      input slot,
      input rvalid,
      input rdata,
      output req,
      output write,
      output addr,
      output wdata
  );

  modport ram(
      output slot,
      output rvalid,
      output rdata,
      input req,
      input write,
      input addr,
      input wdata
  );

  modport monitor(input slot, input req, input write, input addr, input wdata, input rvalid, input rdata);
endinterface
