// plm_trie_part2 with flat ports, for place and route of the IPv6 part-two
// walk with its level RAMs
module plm_pnr_trie_part2
  import plm_pkg::*;
#(
    parameter  int unsigned QL1_DEPTH  = 4096,
    parameter  int unsigned QL2_DEPTH  = 4096,
    parameter  int unsigned QL3_DEPTH  = 4096,
    parameter  int unsigned QL4_DEPTH  = 4096,
    localparam int unsigned QL1_ADDR_W = $clog2(QL1_DEPTH),
    localparam int unsigned QL2_ADDR_W = $clog2(QL2_DEPTH),
    localparam int unsigned QL3_ADDR_W = $clog2(QL3_DEPTH),
    localparam int unsigned QL4_ADDR_W = $clog2(QL4_DEPTH)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       output_ready,
    input  logic                                       advance,
    input  logic       [              1:0]             phase,
    input  logic                                       init_busy,
    input  lookup_t                                    stage1,
    input  v4_hashes_t                                 hashes2,
    input  logic                                       root_hit,
    input  logic       [  CHILD_PTR_W-1:0]             root_ql1_ptr,
    output logic       [              3:0]             ql_slot,
    input  logic       [              3:0]             ql_req,
    input  logic       [              3:0]             ql_write,
    input  logic       [   QL1_ADDR_W-1:0]             ql1_addr,
    input  logic       [   QL2_ADDR_W-1:0]             ql2_addr,
    input  logic       [   QL3_ADDR_W-1:0]             ql3_addr,
    input  logic       [   QL4_ADDR_W-1:0]             ql4_addr,
    input  logic       [              3:0][NODE_W-1:0] ql_wdata,
    output logic       [              3:0]             ql_rvalid,
    output logic       [              3:0][NODE_W-1:0] ql_rdata,
    output logic       [     V6_BANKS-1:0]             gate_enable,
    output logic                                       match_hit,
    output logic       [        LEN_W-1:0]             match_len,
    output logic       [    RES_PTR_W-1:0]             match_addr,
    output logic       [RESULT_LANE_W-1:0]             match_lane
);

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_part2_if root ();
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
  plm_gate_if #(.BANKS(V6_BANKS)) gate ();
  plm_match_if match ();

  assign pipe.output_ready = output_ready;
  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;
  assign lookup.stage1 = stage1;
  assign lookup.hashes2 = hashes2;
  assign root.hit = root_hit;
  assign root.ql1_ptr = root_ql1_ptr;

  // RAM slot ports in level order
  assign ql_slot = {ql4_port.slot, ql3_port.slot, ql2_port.slot, ql1_port.slot};
  assign ql_rvalid = {ql4_port.rvalid, ql3_port.rvalid, ql2_port.rvalid, ql1_port.rvalid};
  assign ql_rdata = {ql4_port.rdata, ql3_port.rdata, ql2_port.rdata, ql1_port.rdata};

  assign ql1_port.req = ql_req[0];
  assign ql1_port.write = ql_write[0];
  assign ql1_port.addr = ql1_addr;
  assign ql1_port.wdata = ql_wdata[0];

  assign ql2_port.req = ql_req[1];
  assign ql2_port.write = ql_write[1];
  assign ql2_port.addr = ql2_addr;
  assign ql2_port.wdata = ql_wdata[1];

  assign ql3_port.req = ql_req[2];
  assign ql3_port.write = ql_write[2];
  assign ql3_port.addr = ql3_addr;
  assign ql3_port.wdata = ql_wdata[2];

  assign ql4_port.req = ql_req[3];
  assign ql4_port.write = ql_write[3];
  assign ql4_port.addr = ql4_addr;
  assign ql4_port.wdata = ql_wdata[3];

  assign gate_enable = gate.enable;
  assign match_hit = match.hit;
  assign match_len = match.len;
  assign match_addr = match.addr;
  assign match_lane = match.lane;

  plm_trie_part2 #(
      .QL1_DEPTH(QL1_DEPTH),
      .QL2_DEPTH(QL2_DEPTH),
      .QL3_DEPTH(QL3_DEPTH),
      .QL4_DEPTH(QL4_DEPTH)
  ) u_trie_part2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe    (pipe),
      .lookup  (lookup),
      .root    (root),
      .ql1_port(ql1_port),
      .ql2_port(ql2_port),
      .ql3_port(ql3_port),
      .ql4_port(ql4_port),
      .gate    (gate),
      .match   (match)
  );

endmodule
