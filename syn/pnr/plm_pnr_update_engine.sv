// plm_update_engine in its plm_ds form with flat ports, for place and route
// of the engine with plm_update_trie and plm_update_access. A plm_mem_mux puts
// the engine ahead of an allocator port on PL1, as in the core. The RAM
// depths only set address widths here, so they are those of plm_ds.
module plm_pnr_update_engine
  import plm_pkg::*;
  import plm_ds_pkg::*;
#(
    localparam int unsigned SEG_ADDR_W    = SEG_BITS + 1,
    localparam int unsigned PL1_ADDR_W    = $clog2(DS_PL1_DEPTH),
    localparam int unsigned PL2_ADDR_W    = $clog2(DS_PL2_DEPTH),
    localparam int unsigned PL3_ADDR_W    = $clog2(DS_PL3_DEPTH),
    localparam int unsigned PL4_ADDR_W    = $clog2(DS_PL4_DEPTH),
    localparam int unsigned QL1_ADDR_W    = $clog2(DS_QL1_DEPTH),
    localparam int unsigned QL2_ADDR_W    = $clog2(DS_QL2_DEPTH),
    localparam int unsigned QL3_ADDR_W    = $clog2(DS_QL3_DEPTH),
    localparam int unsigned QL4_ADDR_W    = $clog2(DS_QL4_DEPTH),
    localparam int unsigned RESULT_ADDR_W = $clog2(DS_RESULT_DEPTH),
    localparam int unsigned V4_BANK_W = $clog2(V4_BANKS),
    localparam int unsigned V6_BANK_W = $clog2(V6_BANKS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        advance,
    input  logic    [              1:0] phase,
    input  logic                        init_busy,
    input  logic    [        SEQ_W-1:0] accept_count,
    input  logic    [        SEQ_W-1:0] retire_count,
    output logic                        init_next,
    input  logic                        cmd_valid,
    output logic                        cmd_ready,
    input  cmd_t                        cmd,
    output logic                        cpl_valid,
    input  logic                        cpl_ready,
    output cpl_t                        cpl,
    input  logic                        root_slot,
    output logic                        root_req,
    output logic                        root_write,
    output logic    [   SEG_ADDR_W-1:0] root_addr,
    output logic    [   SEG_ROOT_W-1:0] root_wdata,
    input  logic                        root_rvalid,
    input  logic    [   SEG_ROOT_W-1:0] root_rdata,
    output logic                        pl1_alloc_slot,
    input  logic                        pl1_alloc_req,
    input  logic                        pl1_alloc_write,
    input  logic    [   PL1_ADDR_W-1:0] pl1_alloc_addr,
    input  logic    [       NODE_W-1:0] pl1_alloc_wdata,
    output logic                        pl1_alloc_rvalid,
    output logic    [       NODE_W-1:0] pl1_alloc_rdata,
    input  logic                        pl1_slot,
    output logic                        pl1_req,
    output logic                        pl1_write,
    output logic    [   PL1_ADDR_W-1:0] pl1_addr,
    output logic    [       NODE_W-1:0] pl1_wdata,
    input  logic                        pl1_rvalid,
    input  logic    [       NODE_W-1:0] pl1_rdata,
    input  logic                        pl2_slot,
    output logic                        pl2_req,
    output logic                        pl2_write,
    output logic    [   PL2_ADDR_W-1:0] pl2_addr,
    output logic    [       NODE_W-1:0] pl2_wdata,
    input  logic                        pl2_rvalid,
    input  logic    [       NODE_W-1:0] pl2_rdata,
    input  logic                        result_slot,
    output logic                        result_req,
    output logic                        result_write,
    output logic    [RESULT_ADDR_W-1:0] result_addr,
    output logic    [     RESULT_W-1:0] result_wdata,
    input  logic                        result_rvalid,
    input  logic    [     RESULT_W-1:0] result_rdata,
    input  logic                        pl3_slot,
    output logic                        pl3_req,
    output logic                        pl3_write,
    output logic    [   PL3_ADDR_W-1:0] pl3_addr,
    output logic    [       NODE_W-1:0] pl3_wdata,
    input  logic                        pl3_rvalid,
    input  logic    [       NODE_W-1:0] pl3_rdata,
    input  logic                        pl4_slot,
    output logic                        pl4_req,
    output logic                        pl4_write,
    output logic    [   PL4_ADDR_W-1:0] pl4_addr,
    output logic    [       NODE_W-1:0] pl4_wdata,
    input  logic                        pl4_rvalid,
    input  logic    [       NODE_W-1:0] pl4_rdata,
    input  logic                        ql1_slot,
    output logic                        ql1_req,
    output logic                        ql1_write,
    output logic    [   QL1_ADDR_W-1:0] ql1_addr,
    output logic    [       NODE_W-1:0] ql1_wdata,
    input  logic                        ql1_rvalid,
    input  logic    [       NODE_W-1:0] ql1_rdata,
    input  logic                        ql2_slot,
    output logic                        ql2_req,
    output logic                        ql2_write,
    output logic    [   QL2_ADDR_W-1:0] ql2_addr,
    output logic    [       NODE_W-1:0] ql2_wdata,
    input  logic                        ql2_rvalid,
    input  logic    [       NODE_W-1:0] ql2_rdata,
    input  logic                        ql3_slot,
    output logic                        ql3_req,
    output logic                        ql3_write,
    output logic    [   QL3_ADDR_W-1:0] ql3_addr,
    output logic    [       NODE_W-1:0] ql3_wdata,
    input  logic                        ql3_rvalid,
    input  logic    [       NODE_W-1:0] ql3_rdata,
    input  logic                        ql4_slot,
    output logic                        ql4_req,
    output logic                        ql4_write,
    output logic    [   QL4_ADDR_W-1:0] ql4_addr,
    output logic    [       NODE_W-1:0] ql4_wdata,
    input  logic                        ql4_rvalid,
    input  logic    [       NODE_W-1:0] ql4_rdata,
    output logic                        alloc_req,
    output logic    [   RAM_CODE_W-1:0] alloc_ram,
    output logic    [      CLASS_W-1:0] alloc_class,
    output logic                        alloc_reserve,
    input  logic                        alloc_done,
    input  logic                        alloc_ok,
    input  logic    [    RES_PTR_W-1:0] alloc_addr,
    output logic                        free_req,
    output logic                        free_immediate,
    output logic    [   RAM_CODE_W-1:0] free_ram,
    output logic    [      CLASS_W-1:0] free_class,
    output logic    [    RES_PTR_W-1:0] free_addr,
    input  logic                        free_ack,
    input  logic                        holdback_empty,
    output logic                        short_req,
    output cmd_t                        short_cmd,
    input  logic                        short_done,
    input  status_e                     short_status,
    output logic                        bank_req,
    output logic    [              1:0] bank_code,
    output logic    [    V4_BANK_W-1:0] bank_number,
    output logic    [     V4_KEY_W-1:0] bank_key,
    output logic    [         NH_W-1:0] bank_data,
    input  logic                        bank_done,
    input  logic                        bank_found,
    input  logic    [         NH_W-1:0] bank_found_data,
    input  logic                        bank_full,
    output logic                        v6_bank_req,
    output logic    [              1:0] v6_bank_code,
    output logic    [    V6_BANK_W-1:0] v6_bank_number,
    output logic    [V6_BANK_KEY_W-1:0] v6_bank_key,
    output logic    [         NH_W-1:0] v6_bank_data,
    input  logic                        v6_bank_done,
    input  logic                        v6_bank_found,
    input  logic    [         NH_W-1:0] v6_bank_found_data,
    input  logic                        v6_bank_full,
    output logic                        root_op_req,
    output logic    [              1:0] root_op_code,
    output logic    [              2:0] root_op_opcode,
    output logic    [        KEY_W-1:0] root_op_key,
    output logic    [        LEN_W-1:0] root_op_len,
    output logic    [         NH_W-1:0] root_op_nh,
    input  logic                        root_op_done,
    input  status_e                     root_op_status,
    input  logic                        root_op_found,
    input  logic                        root_op_created,
    input  logic    [  CHILD_PTR_W-1:0] root_op_ql1_ptr,
    output logic                        fence_reached,
    input  logic                        short_sweep_busy,
    input  logic                        bank_sweep_busy
);

  plm_pipe_if pipe ();
  plm_mem_if #(
      .ADDR_W(SEG_ADDR_W),
      .DATA_W(SEG_ROOT_W)
  ) root_port ();
  plm_mem_if #(
      .ADDR_W(PL1_ADDR_W),
      .DATA_W(NODE_W)
  ) pl1_engine ();
  plm_mem_if #(
      .ADDR_W(PL1_ADDR_W),
      .DATA_W(NODE_W)
  ) pl1_alloc ();
  plm_mem_if #(
      .ADDR_W(PL1_ADDR_W),
      .DATA_W(NODE_W)
  ) pl1_port ();
  plm_mem_if #(
      .ADDR_W(PL2_ADDR_W),
      .DATA_W(NODE_W)
  ) pl2_port ();
  plm_mem_if #(
      .ADDR_W(RESULT_ADDR_W),
      .DATA_W(RESULT_W)
  ) result_port ();
  plm_mem_if #(
      .ADDR_W(PL3_ADDR_W),
      .DATA_W(NODE_W)
  ) pl3_port ();
  plm_mem_if #(
      .ADDR_W(PL4_ADDR_W),
      .DATA_W(NODE_W)
  ) pl4_port ();
  plm_mem_if #(
      .ADDR_W(QL1_ADDR_W),
      .DATA_W(NODE_W)
  ) ql1_port ();
  plm_mem_if #(
      .ADDR_W(QL2_ADDR_W),
      .DATA_W(NODE_W)
  ) ql2_port ();
  plm_mem_if #(
      .ADDR_W(QL3_ADDR_W),
      .DATA_W(NODE_W)
  ) ql3_port ();
  plm_mem_if #(
      .ADDR_W(QL4_ADDR_W),
      .DATA_W(NODE_W)
  ) ql4_port ();
  plm_alloc_if alloc ();
  plm_short_op_if short_op ();
  plm_bank_op_if bank_op ();
  plm_bank_op_if #(
      .BANKS    (V6_BANKS),
      .KEY_BITS (V6_BANK_KEY_W),
      .DATA_BITS(NH_W)
  ) v6_bank_op ();
  plm_root_op_if root_op ();

  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;
  assign pipe.accept_count = accept_count;
  assign pipe.retire_count = retire_count;
  assign init_next = pipe.init_next;

  assign root_port.slot = root_slot;
  assign root_req = root_port.req;
  assign root_write = root_port.write;
  assign root_addr = root_port.addr;
  assign root_wdata = root_port.wdata;
  assign root_port.rvalid = root_rvalid;
  assign root_port.rdata = root_rdata;

  assign pl1_alloc_slot = pl1_alloc.slot;
  assign pl1_alloc.req = pl1_alloc_req;
  assign pl1_alloc.write = pl1_alloc_write;
  assign pl1_alloc.addr = pl1_alloc_addr;
  assign pl1_alloc.wdata = pl1_alloc_wdata;
  assign pl1_alloc_rvalid = pl1_alloc.rvalid;
  assign pl1_alloc_rdata = pl1_alloc.rdata;

  assign pl1_port.slot = pl1_slot;
  assign pl1_req = pl1_port.req;
  assign pl1_write = pl1_port.write;
  assign pl1_addr = pl1_port.addr;
  assign pl1_wdata = pl1_port.wdata;
  assign pl1_port.rvalid = pl1_rvalid;
  assign pl1_port.rdata = pl1_rdata;

  assign pl2_port.slot = pl2_slot;
  assign pl2_req = pl2_port.req;
  assign pl2_write = pl2_port.write;
  assign pl2_addr = pl2_port.addr;
  assign pl2_wdata = pl2_port.wdata;
  assign pl2_port.rvalid = pl2_rvalid;
  assign pl2_port.rdata = pl2_rdata;

  assign result_port.slot = result_slot;
  assign result_req = result_port.req;
  assign result_write = result_port.write;
  assign result_addr = result_port.addr;
  assign result_wdata = result_port.wdata;
  assign result_port.rvalid = result_rvalid;
  assign result_port.rdata = result_rdata;

  assign pl3_port.slot = pl3_slot;
  assign pl3_req = pl3_port.req;
  assign pl3_write = pl3_port.write;
  assign pl3_addr = pl3_port.addr;
  assign pl3_wdata = pl3_port.wdata;
  assign pl3_port.rvalid = pl3_rvalid;
  assign pl3_port.rdata = pl3_rdata;

  assign pl4_port.slot = pl4_slot;
  assign pl4_req = pl4_port.req;
  assign pl4_write = pl4_port.write;
  assign pl4_addr = pl4_port.addr;
  assign pl4_wdata = pl4_port.wdata;
  assign pl4_port.rvalid = pl4_rvalid;
  assign pl4_port.rdata = pl4_rdata;

  assign ql1_port.slot = ql1_slot;
  assign ql1_req = ql1_port.req;
  assign ql1_write = ql1_port.write;
  assign ql1_addr = ql1_port.addr;
  assign ql1_wdata = ql1_port.wdata;
  assign ql1_port.rvalid = ql1_rvalid;
  assign ql1_port.rdata = ql1_rdata;

  assign ql2_port.slot = ql2_slot;
  assign ql2_req = ql2_port.req;
  assign ql2_write = ql2_port.write;
  assign ql2_addr = ql2_port.addr;
  assign ql2_wdata = ql2_port.wdata;
  assign ql2_port.rvalid = ql2_rvalid;
  assign ql2_port.rdata = ql2_rdata;

  assign ql3_port.slot = ql3_slot;
  assign ql3_req = ql3_port.req;
  assign ql3_write = ql3_port.write;
  assign ql3_addr = ql3_port.addr;
  assign ql3_wdata = ql3_port.wdata;
  assign ql3_port.rvalid = ql3_rvalid;
  assign ql3_port.rdata = ql3_rdata;

  assign ql4_port.slot = ql4_slot;
  assign ql4_req = ql4_port.req;
  assign ql4_write = ql4_port.write;
  assign ql4_addr = ql4_port.addr;
  assign ql4_wdata = ql4_port.wdata;
  assign ql4_port.rvalid = ql4_rvalid;
  assign ql4_port.rdata = ql4_rdata;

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

  assign short_req = short_op.req;
  assign short_cmd = short_op.cmd;
  assign short_op.done = short_done;
  assign short_op.status = short_status;

  assign bank_req = bank_op.req;
  assign bank_code = bank_op.op;
  assign bank_number = bank_op.bank;
  assign bank_key = bank_op.key;
  assign bank_data = bank_op.data;
  assign bank_op.done = bank_done;
  assign bank_op.found = bank_found;
  assign bank_op.found_data = bank_found_data;
  assign bank_op.full = bank_full;

  assign v6_bank_req = v6_bank_op.req;
  assign v6_bank_code = v6_bank_op.op;
  assign v6_bank_number = v6_bank_op.bank;
  assign v6_bank_key = v6_bank_op.key;
  assign v6_bank_data = v6_bank_op.data;
  assign v6_bank_op.done = v6_bank_done;
  assign v6_bank_op.found = v6_bank_found;
  assign v6_bank_op.found_data = v6_bank_found_data;
  assign v6_bank_op.full = v6_bank_full;

  assign root_op_req = root_op.req;
  assign root_op_code = root_op.op;
  assign root_op_opcode = root_op.opcode;
  assign root_op_key = root_op.key;
  assign root_op_len = root_op.len;
  assign root_op_nh = root_op.nh;
  assign root_op.done = root_op_done;
  assign root_op.status = root_op_status;
  assign root_op.found = root_op_found;
  assign root_op.created = root_op_created;
  assign root_op.ql1_ptr = root_op_ql1_ptr;

  plm_update_engine #(
      .DUAL_STACK  (1'b1),
      .PL1_DEPTH   (DS_PL1_DEPTH),
      .PL2_DEPTH   (DS_PL2_DEPTH),
      .PL3_DEPTH   (DS_PL3_DEPTH),
      .PL4_DEPTH   (DS_PL4_DEPTH),
      .QL1_DEPTH   (DS_QL1_DEPTH),
      .QL2_DEPTH   (DS_QL2_DEPTH),
      .QL3_DEPTH   (DS_QL3_DEPTH),
      .QL4_DEPTH   (DS_QL4_DEPTH),
      .RESULT_DEPTH(DS_RESULT_DEPTH)
  ) u_update_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .pipe            (pipe),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl             (cpl),
      .root_port       (root_port),
      .pl1_port        (pl1_engine),
      .pl2_port        (pl2_port),
      .pl3_port        (pl3_port),
      .pl4_port        (pl4_port),
      .ql1_port        (ql1_port),
      .ql2_port        (ql2_port),
      .ql3_port        (ql3_port),
      .ql4_port        (ql4_port),
      .result_port     (result_port),
      .alloc           (alloc),
      .short_op        (short_op),
      .bank_op         (bank_op),
      .v6_bank_op      (v6_bank_op),
      .root_op         (root_op),
      .fence_reached   (fence_reached),
      .short_sweep_busy(short_sweep_busy),
      .bank_sweep_busy (bank_sweep_busy)
  );

  plm_mem_mux u_pl1_mux (
      .clk      (clk),
      .rst_n    (rst_n),
      .primary  (pl1_engine),
      .secondary(pl1_alloc),
      .ram      (pl1_port)
  );

endmodule
