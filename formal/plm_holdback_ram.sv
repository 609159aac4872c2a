// Node or result RAM behind an allocator slot port, holding only the link bits
module plm_holdback_ram
  import plm_pkg::*;
#(
    parameter int unsigned DEPTH   = 32,
    parameter int unsigned LATENCY = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 advance,
    input logic                 slot,
    input logic                 engine_write,
    input logic [RES_PTR_W-1:0] engine_addr,
    input logic [   NODE_W-1:0] scribble,

    plm_mem_if.ram port
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LINK_W = 1 + 2 * ADDR_W;

  // The engine may take a slot to overwrite the first word of a block it holds
  logic               engine_slot;
  logic               pool_slot;
  logic [LATENCY-1:0] read_q;
  logic [ LINK_W-1:0] rdata;

  assign engine_slot = advance && slot && engine_write;
  assign pool_slot   = advance && slot && !engine_write;

  // A read returns as many advances after its slot as the RAM's latency. The
  // pool never has two reads out, and an engine write leaves the word held.
  always_ff @(posedge clk) begin
    if (!rst_n) read_q <= '0;
    else if (advance) read_q <= LATENCY'({read_q, pool_slot && port.req && !port.write});
  end

  plm_ram #(
      .DEPTH(DEPTH),
      .WIDTH(LINK_W)
  ) u_ram (
      .clk  (clk),
      .rst_n  (rst_n),
      .advance_next(1'b0),
      .en   ((pool_slot && port.req) || engine_slot),
      .write(engine_slot || port.write),
      .addr (engine_slot ? ADDR_W'(engine_addr) : ADDR_W'(port.addr)),
      .wdata(engine_slot ? scribble[LINK_W-1:0] : port.wdata[LINK_W-1:0]),
      .rdata(rdata)
  );

  assign port.slot   = pool_slot;
  assign port.rvalid = advance && read_q[LATENCY-1];
  assign port.rdata  = NODE_W'(rdata);

endmodule
