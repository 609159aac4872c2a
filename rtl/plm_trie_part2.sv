// Tree-bitmap walk of the IPv6 part-two trie, /33 to /48, in plm_ds. The QL1
// node is read at the pointer of the root entry, and each deeper level is read
// once the level above has masked and added, when the external bit of the
// key's nibble is set, so the QL4 level ends up holding the deepest match of
// the walk. The hash bits on the key's path gate the IPv6 long banks, four
// lengths from every level.
module plm_trie_part2
  import plm_pkg::*;
#(
    parameter int unsigned QL1_DEPTH = 32768,
    parameter int unsigned QL2_DEPTH = 49152,
    parameter int unsigned QL3_DEPTH = 65536,
    parameter int unsigned QL4_DEPTH = 98304
) (
    input logic clk,
    input logic rst_n,
    plm_pipe_if.stage pipe,
    plm_lookup_if.sink lookup,
    plm_part2_if.sink root,
    plm_mem_if.ram ql1_port,
    plm_mem_if.ram ql2_port,
    plm_mem_if.ram ql3_port,
    plm_mem_if.ram ql4_port,
    plm_gate_if.walker gate,
    plm_match_if.source match
);

  function automatic int unsigned level_depth(int unsigned level);
    unique case (level)
      0:       return QL1_DEPTH;
      1:       return QL2_DEPTH;
      2:       return QL3_DEPTH;
      default: return QL4_DEPTH;
    endcase
  endfunction

  // Match and child read of a level, ready for the next level's issue
  function automatic int unsigned level_done(int unsigned level);
    return ds_ql_issue(level) + ds_ql_latency(level) + LEVEL_EXTRA;
  endfunction

  for (genvar i = 0; i < PART_LEVELS; i++) begin : g_schedule
    localparam int unsigned NEXT = (i + 1 < PART_LEVELS) ? ds_ql_issue(i + 1) : DS_ST_RESULT_ISSUE;

    if (level_done(i) != NEXT) begin : g_error
      $error("plm_trie_part2: QL%0d must hand over its match in the next issue stage", i + 1);
    end
  end

  typedef struct packed {
    logic                     hit;
    logic [LEN_W-1:0]         len;
    logic [RES_PTR_W-1:0]     addr;
    logic [RESULT_LANE_W-1:0] lane;
  } match_t;

  logic v6[2:DS_ST_QL1_ISSUE];

  // Slot ports by level, at the widest pointer
  plm_mem_if #(
      .ADDR_W(CHILD_PTR_W),
      .DATA_W(NODE_W)
  ) level_port[PART_LEVELS] ();

  // Walk, entry i feeds level i
  match_t [  PART_LEVELS:0]                  level_match;
  logic   [PART_LEVELS-1:0][     STRIDE-1:0] path_hash;

  // verilator lint_off UNUSEDSIGNAL
  // QL4 nodes have no children, so the last child read and address are only
  // looked at by the checker.
  logic   [  PART_LEVELS:0]                  level_read;
  logic   [  PART_LEVELS:0][CHILD_PTR_W-1:0] level_addr;
  // verilator lint_on UNUSEDSIGNAL

  // IPv6 lookups
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 2; s <= DS_ST_QL1_ISSUE; s++) v6[s] <= 1'b0;
    end else if (pipe.advance) begin
      v6[2] <= lookup.stage1.valid && lookup.stage1.family == 1'(FAMILY_V6);
      for (int s = 3; s <= DS_ST_QL1_ISSUE; s++) v6[s] <= v6[s-1];
    end
  end

  // Root entry starts the walk
  assign level_read[0]       = v6[DS_ST_QL1_ISSUE] && root.hit;
  assign level_addr[0]       = root.ql1_ptr;
  assign level_match[0]      = '0;

  // Slot ports
  assign level_port[0].req   = ql1_port.req;
  assign level_port[0].write = ql1_port.write;
  assign level_port[0].addr  = CHILD_PTR_W'(ql1_port.addr);
  assign level_port[0].wdata = ql1_port.wdata;
  assign ql1_port.slot       = level_port[0].slot;
  assign ql1_port.rvalid     = level_port[0].rvalid;
  assign ql1_port.rdata      = level_port[0].rdata;

  assign level_port[1].req   = ql2_port.req;
  assign level_port[1].write = ql2_port.write;
  assign level_port[1].addr  = CHILD_PTR_W'(ql2_port.addr);
  assign level_port[1].wdata = ql2_port.wdata;
  assign ql2_port.slot       = level_port[1].slot;
  assign ql2_port.rvalid     = level_port[1].rvalid;
  assign ql2_port.rdata      = level_port[1].rdata;

  assign level_port[2].req   = ql3_port.req;
  assign level_port[2].write = ql3_port.write;
  assign level_port[2].addr  = CHILD_PTR_W'(ql3_port.addr);
  assign level_port[2].wdata = ql3_port.wdata;
  assign ql3_port.slot       = level_port[2].slot;
  assign ql3_port.rvalid     = level_port[2].rvalid;
  assign ql3_port.rdata      = level_port[2].rdata;

  assign level_port[3].req   = ql4_port.req;
  assign level_port[3].write = ql4_port.write;
  assign level_port[3].addr  = CHILD_PTR_W'(ql4_port.addr);
  assign level_port[3].wdata = ql4_port.wdata;
  assign ql4_port.slot       = level_port[3].slot;
  assign ql4_port.rvalid     = level_port[3].rvalid;
  assign ql4_port.rdata      = level_port[3].rdata;

  // QL1 to QL4
  for (genvar i = 0; i < PART_LEVELS; i++) begin : g_level
    localparam int unsigned ISSUE = ds_ql_issue(i);
    localparam int unsigned BASE_LEN = PART2_BASE_LEN + STRIDE * i;

    logic [STRIDE-1:0] nibble[2:ISSUE];

    always_ff @(posedge clk) begin
      if (pipe.advance) begin
        nibble[2] <= lookup.stage1.key[KEY_W-1-BASE_LEN-:STRIDE];
        for (int s = 3; s <= ISSUE; s++) nibble[s] <= nibble[s-1];
      end
    end

    plm_trie_level_ram #(
        .DEPTH   (level_depth(i)),
        .ISSUE   (ISSUE),
        .BASE_LEN(BASE_LEN),
        .LATENCY (ds_ql_latency(i))
    ) u_level (
        .clk       (clk),
        .rst_n     (rst_n),
        .pipe      (pipe),
        .port      (level_port[i]),
        .read      (level_read[i]),
        .read_addr (level_addr[i]),
        .nibble    (nibble[ISSUE]),
        .prior_hit (level_match[i].hit),
        .prior_len (level_match[i].len),
        .prior_addr(level_match[i].addr),
        .prior_lane(level_match[i].lane),
        .path_hash (path_hash[i]),
        .child_read(level_read[i+1]),
        .child_addr(level_addr[i+1]),
        .match_hit (level_match[i+1].hit),
        .match_len (level_match[i+1].len),
        .match_addr(level_match[i+1].addr),
        .match_lane(level_match[i+1].lane)
    );
  end

  // Bank gates, each from the level its hang length falls in
  for (genvar b = 0; b < V6_BANKS; b++) begin : g_gate
    localparam int unsigned HANG_LEN = v6_hang_len(b);
    localparam int unsigned LEVEL = (HANG_LEN - PART2_BASE_LEN - 1) / STRIDE;
    localparam int unsigned POSITION = HANG_LEN - PART2_BASE_LEN - STRIDE * LEVEL - 1;

    if (ds_ql_issue(LEVEL) + ds_ql_latency(LEVEL) + 1 != ds_v6_bank_issue(b)) begin : g_bad_stage
      $error("plm_trie_part2: bank gate %0d is not ready in its issue stage", b);
    end

    assign gate.enable[b] = path_hash[LEVEL][POSITION];
  end

  // Deepest match, valid in the result issue stage
  assign match.hit  = level_match[PART_LEVELS].hit;
  assign match.len  = level_match[PART_LEVELS].len;
  assign match.addr = level_match[PART_LEVELS].addr;
  assign match.lane = level_match[PART_LEVELS].lane;

endmodule
