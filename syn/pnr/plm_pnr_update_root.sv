// plm_update_root with flat ports, for place and route
module plm_pnr_update_root
  import plm_pkg::*;
#(
    parameter  int unsigned QL1_DEPTH    = 32768,
    parameter  int unsigned LINK_BUCKETS = 256,
    localparam int unsigned QL1_ADDR_W   = $clog2(QL1_DEPTH),
    localparam int unsigned LINK_BANK_W  = $clog2(LINK_SLOTS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      output_ready,
    input  logic                      advance,
    input  logic    [            1:0] phase,
    input  logic                      init_busy,
    input  logic                      fence_reached,
    input  logic                      op_req,
    input  logic    [            1:0] op_code,
    input  logic    [            2:0] op_opcode,
    input  logic    [      KEY_W-1:0] op_key,
    input  logic    [      LEN_W-1:0] op_len,
    input  logic    [       NH_W-1:0] op_nh,
    output logic                      op_done,
    output status_e                   op_status,
    output logic                      op_found,
    output logic                      op_created,
    output logic    [CHILD_PTR_W-1:0] op_ql1_ptr,
    output logic                      root_req,
    output logic    [            1:0] root_op,
    output logic    [ ROOT_KEY_W-1:0] root_key,
    output logic    [ROOT_DATA_W-1:0] root_data,
    input  logic                      root_done,
    input  logic                      root_found,
    input  logic    [ROOT_DATA_W-1:0] root_found_data,
    input  logic                      root_full,
    output logic                      link_req,
    output logic    [            1:0] link_op,
    output logic    [LINK_BANK_W-1:0] link_bank,
    output logic    [ LINK_KEY_W-1:0] link_key,
    output logic    [       NH_W-1:0] link_data,
    input  logic                      link_done,
    input  logic                      link_found,
    input  logic    [       NH_W-1:0] link_found_data,
    input  logic                      link_full,
    input  logic                      ql1_slot,
    output logic                      ql1_req,
    output logic                      ql1_write,
    output logic    [ QL1_ADDR_W-1:0] ql1_addr,
    output logic    [     NODE_W-1:0] ql1_wdata,
    input  logic                      ql1_rvalid,
    input  logic    [     NODE_W-1:0] ql1_rdata,
    output logic                      alloc_req,
    output logic    [ RAM_CODE_W-1:0] alloc_ram,
    output logic    [    CLASS_W-1:0] alloc_class,
    output logic                      alloc_reserve,
    input  logic                      alloc_done,
    input  logic                      alloc_ok,
    input  logic    [  RES_PTR_W-1:0] alloc_addr,
    output logic                      free_req,
    output logic                      free_immediate,
    output logic    [ RAM_CODE_W-1:0] free_ram,
    output logic    [    CLASS_W-1:0] free_class,
    output logic    [  RES_PTR_W-1:0] free_addr,
    input  logic                      free_ack,
    input  logic                      holdback_empty
);

  plm_pipe_if pipe ();
  plm_root_op_if op ();
  plm_bank_op_if #(
      .BANKS    (1),
      .KEY_BITS (ROOT_KEY_W),
      .DATA_BITS(ROOT_DATA_W)
  ) root_bank_op ();
  plm_bank_op_if #(
      .BANKS    (LINK_SLOTS),
      .KEY_BITS (LINK_KEY_W),
      .DATA_BITS(NH_W)
  ) link_bank_op ();
  plm_mem_if #(
      .ADDR_W(QL1_ADDR_W),
      .DATA_W(NODE_W)
  ) ql1_port ();
  plm_alloc_if alloc ();

  assign pipe.output_ready = output_ready;
  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;

  assign op.req = op_req;
  assign op.op = op_code;
  assign op.opcode = op_opcode;
  assign op.key = op_key;
  assign op.len = op_len;
  assign op.nh = op_nh;
  assign op_done = op.done;
  assign op_status = op.status;
  assign op_found = op.found;
  assign op_created = op.created;
  assign op_ql1_ptr = op.ql1_ptr;

  // The root group has one bank, so its bank number stays inside
  assign root_req = root_bank_op.req;
  assign root_op = root_bank_op.op;
  assign root_key = root_bank_op.key;
  assign root_data = root_bank_op.data;
  assign root_bank_op.done = root_done;
  assign root_bank_op.found = root_found;
  assign root_bank_op.found_data = root_found_data;
  assign root_bank_op.full = root_full;

  assign link_req = link_bank_op.req;
  assign link_op = link_bank_op.op;
  assign link_bank = link_bank_op.bank;
  assign link_key = link_bank_op.key;
  assign link_data = link_bank_op.data;
  assign link_bank_op.done = link_done;
  assign link_bank_op.found = link_found;
  assign link_bank_op.found_data = link_found_data;
  assign link_bank_op.full = link_full;

  assign ql1_port.slot = ql1_slot;
  assign ql1_req = ql1_port.req;
  assign ql1_write = ql1_port.write;
  assign ql1_addr = ql1_port.addr;
  assign ql1_wdata = ql1_port.wdata;
  assign ql1_port.rvalid = ql1_rvalid;
  assign ql1_port.rdata = ql1_rdata;

  assign alloc_req = alloc.alloc_req;
  assign alloc_ram = alloc.alloc_ram;
  assign alloc_class = alloc.alloc_class;
  assign alloc_reserve = alloc.alloc_reserve;
  assign alloc.alloc_done = alloc_done;
  assign alloc.alloc_ok = alloc_ok;
  assign alloc.alloc_addr = alloc_addr;
  assign free_req = alloc.free_req;
  assign free_immediate = alloc.free_immediate;
  assign free_ram = alloc.free_ram;
  assign free_class = alloc.free_class;
  assign free_addr = alloc.free_addr;
  assign alloc.free_ack = free_ack;
  assign alloc.holdback_empty = holdback_empty;

  plm_update_root #(
      .QL1_DEPTH   (QL1_DEPTH),
      .LINK_BUCKETS(LINK_BUCKETS)
  ) u_update_root (
      .clk          (clk),
      .rst_n        (rst_n),
      .pipe         (pipe),
      .fence_reached(fence_reached),
      .op           (op),
      .root_bank_op (root_bank_op),
      .link_bank_op (link_bank_op),
      .ql1_port     (ql1_port),
      .alloc        (alloc)
  );

endmodule
