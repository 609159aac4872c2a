// plm_trie_walker in its plm_ds form with flat ports, for place and route of
// the walk with its level RAMs
module plm_pnr_trie_walker
  import plm_pkg::*;
#(
    parameter  int unsigned PL1_DEPTH     = 4096,
    parameter  int unsigned PL2_DEPTH     = 4096,
    parameter  int unsigned PL3_DEPTH     = 4096,
    parameter  int unsigned PL4_DEPTH     = 4096,
    parameter  int unsigned RESULT_DEPTH  = 4096,
    localparam int unsigned PL1_ADDR_W    = $clog2(PL1_DEPTH),
    localparam int unsigned PL2_ADDR_W    = $clog2(PL2_DEPTH),
    localparam int unsigned PL3_ADDR_W    = $clog2(PL3_DEPTH),
    localparam int unsigned PL4_ADDR_W    = $clog2(PL4_DEPTH),
    localparam int unsigned RESULT_ADDR_W = $clog2(RESULT_DEPTH)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       output_ready,
    input  logic                                       advance,
    input  logic       [              1:0]             phase,
    input  logic                                       init_busy,
    input  lookup_t                                    stage1,
    input  v4_hashes_t                                 hashes2,
    input  logic                                       root_valid,
    input  seg_root_t                                  root,
    output logic       [              4:0]             node_slot,
    input  logic       [              4:0]             node_req,
    input  logic       [              4:0]             node_write,
    input  logic       [   PL1_ADDR_W-1:0]             pl1_addr,
    input  logic       [   PL2_ADDR_W-1:0]             pl2_addr,
    input  logic       [   PL3_ADDR_W-1:0]             pl3_addr,
    input  logic       [   PL4_ADDR_W-1:0]             pl4_addr,
    input  logic       [RESULT_ADDR_W-1:0]             result_addr,
    input  logic       [              3:0][NODE_W-1:0] pl_wdata,
    input  logic       [     RESULT_W-1:0]             result_wdata,
    output logic       [              4:0]             node_rvalid,
    output logic       [              3:0][NODE_W-1:0] pl_rdata,
    output logic       [     RESULT_W-1:0]             result_rdata,
    input  logic                                       part2_hit,
    input  logic       [        LEN_W-1:0]             part2_len,
    input  logic       [    RES_PTR_W-1:0]             part2_addr,
    input  logic       [RESULT_LANE_W-1:0]             part2_lane,
    output logic       [     V4_BANKS-1:0]             gate_enable,
    output cand_t                                      cand
);

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_root_if root_in ();
  plm_mem_if #(
      .ADDR_W(PL1_ADDR_W),
      .DATA_W(NODE_W)
  ) pl1_port ();
  plm_mem_if #(
      .ADDR_W(PL2_ADDR_W),
      .DATA_W(NODE_W)
  ) pl2_port ();
  plm_mem_if #(
      .ADDR_W(PL3_ADDR_W),
      .DATA_W(NODE_W)
  ) pl3_port ();
  plm_mem_if #(
      .ADDR_W(PL4_ADDR_W),
      .DATA_W(NODE_W)
  ) pl4_port ();
  plm_mem_if #(
      .ADDR_W(RESULT_ADDR_W),
      .DATA_W(RESULT_W)
  ) result_port ();
  plm_match_if part2_match ();
  plm_gate_if gate ();
  plm_cand_if cand_port ();

  assign pipe.output_ready = output_ready;
  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;
  assign lookup.stage1 = stage1;
  assign lookup.hashes2 = hashes2;
  assign root_in.valid = root_valid;
  assign root_in.root = root;

  // RAM slot ports in the order PL1, PL2, PL3, PL4, result
  assign node_slot = {result_port.slot, pl4_port.slot, pl3_port.slot, pl2_port.slot, pl1_port.slot};
  assign node_rvalid = {
    result_port.rvalid, pl4_port.rvalid, pl3_port.rvalid, pl2_port.rvalid, pl1_port.rvalid
  };

  assign pl1_port.req = node_req[0];
  assign pl1_port.write = node_write[0];
  assign pl1_port.addr = pl1_addr;
  assign pl1_port.wdata = pl_wdata[0];
  assign pl_rdata[0] = pl1_port.rdata;

  assign pl2_port.req = node_req[1];
  assign pl2_port.write = node_write[1];
  assign pl2_port.addr = pl2_addr;
  assign pl2_port.wdata = pl_wdata[1];
  assign pl_rdata[1] = pl2_port.rdata;

  assign pl3_port.req = node_req[2];
  assign pl3_port.write = node_write[2];
  assign pl3_port.addr = pl3_addr;
  assign pl3_port.wdata = pl_wdata[2];
  assign pl_rdata[2] = pl3_port.rdata;

  assign pl4_port.req = node_req[3];
  assign pl4_port.write = node_write[3];
  assign pl4_port.addr = pl4_addr;
  assign pl4_port.wdata = pl_wdata[3];
  assign pl_rdata[3] = pl4_port.rdata;

  assign result_port.req = node_req[4];
  assign result_port.write = node_write[4];
  assign result_port.addr = result_addr;
  assign result_port.wdata = result_wdata;
  assign result_rdata = result_port.rdata;

  assign part2_match.hit = part2_hit;
  assign part2_match.len = part2_len;
  assign part2_match.addr = part2_addr;
  assign part2_match.lane = part2_lane;
  assign gate_enable = gate.enable;
  assign cand = cand_port.cand;

  plm_trie_walker #(
      .DUAL_STACK  (1'b1),
      .PL1_DEPTH   (PL1_DEPTH),
      .PL2_DEPTH   (PL2_DEPTH),
      .PL3_DEPTH   (PL3_DEPTH),
      .PL4_DEPTH   (PL4_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_trie_walker (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe       (pipe),
      .lookup     (lookup),
      .root       (root_in),
      .pl1_port   (pl1_port),
      .pl2_port   (pl2_port),
      .pl3_port   (pl3_port),
      .pl4_port   (pl4_port),
      .result_port(result_port),
      .part2_match(part2_match),
      .gate       (gate),
      .cand       (cand_port)
  );

endmodule
