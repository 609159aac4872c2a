// Tree-bitmap walk of the part-one trie. The PL1 node is read at the root
// pointer from the segment, and each deeper level is read once the level above
// has masked and added, when the external bit of the key's nibble is set. In
// plm_ds an IPv6 lookup goes on to PL3 and PL4, and the part-two match replaces
// the part-one match when it hits.
// The deepest match picks one result word, whose entry becomes the trie
// candidate, and the hash bits on the key's path gate the IPv4 long banks.
module plm_trie_walker
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    parameter int unsigned PL1_DEPTH = 30720,
    parameter int unsigned PL2_DEPTH = 157696,
    parameter int unsigned PL3_DEPTH = 16384,
    parameter int unsigned PL4_DEPTH = 32768,
    parameter int unsigned RESULT_DEPTH = 288768
) (
    input logic clk,
    input logic rst_n,
    plm_pipe_if.stage pipe,
    plm_lookup_if.sink lookup,
    plm_root_if.sink root,
    plm_mem_if.ram pl1_port,
    plm_mem_if.ram pl2_port,
    plm_mem_if.ram pl3_port,
    plm_mem_if.ram pl4_port,
    plm_mem_if.ram result_port,
    plm_match_if.sink part2_match,
    plm_gate_if.walker gate,
    plm_cand_if.source cand
);

  localparam int unsigned RESULT_ADDR_W = $clog2(RESULT_DEPTH);

  localparam int unsigned PL1_LEN = SEG_BITS;
  localparam int unsigned PL2_LEN = SEG_BITS + STRIDE;
  localparam int unsigned PATH_W = 2 * STRIDE;
  localparam int unsigned PATH_MSB = KEY_W - 1 - SEG_BITS;

  // Stages where each level's path hash and match come out
  localparam int unsigned PL1_HASH = ST_PL1_ISSUE + LAT_PL1 + 1;
  localparam int unsigned PL1_MATCH = ST_PL1_ISSUE + LAT_PL1 + LEVEL_EXTRA;
  localparam int unsigned PL2_HASH = ST_PL2_ISSUE + LAT_PL2 + 1;
  localparam int unsigned PL2_MATCH = ST_PL2_ISSUE + LAT_PL2 + LEVEL_EXTRA;

  localparam int unsigned RESULT_ISSUE = st_result_issue(DUAL_STACK);
  localparam int unsigned RESULT_WORD = RESULT_ISSUE + LAT_RESULT;

  // Schedule checks
  if (LAT_PL1 < 3) begin : g_pl1_latency_error
    $error("plm_trie_walker: PL1 takes its address from the segment word and needs latency 3");
  end

  if (PL1_MATCH != ST_PL2_ISSUE) begin : g_pl2_issue_error
    $error("plm_trie_walker: PL2 must issue when PL1 hands over its child read");
  end

  if (PL1_HASH != ST_BANK_HI_ISSUE || PL2_HASH != ST_BANK_LO_ISSUE) begin : g_gate_error
    $error("plm_trie_walker: the bank gates must be ready in the bank issue stages");
  end

  if (RESULT_WORD + 1 != st_resolve(DUAL_STACK)) begin : g_resolve_error
    $error("plm_trie_walker: the trie candidate must be registered for the resolve stage");
  end

  if (!DUAL_STACK && PL2_MATCH != ST_RESULT_ISSUE) begin : g_result_error
    $error("plm_trie_walker: the result read must issue when PL2 hands over its match");
  end

  // Key nibbles below the segment
  logic [       PATH_W-1:0] path_key         [             2:ST_PL1_ISSUE];
  logic                     lookup_valid     [             2:ST_PL1_ISSUE];
  logic [       STRIDE-1:0] pl2_nibble       [ST_PL1_ISSUE+1:ST_PL2_ISSUE];

  // PL1 level
  logic                     pl1_read;
  logic [       STRIDE-1:0] pl1_path_hash;
  logic                     pl1_child_read;
  logic [  CHILD_PTR_W-1:0] pl1_child_addr;
  logic                     pl1_match_hit;
  logic [        LEN_W-1:0] pl1_match_len;
  logic [    RES_PTR_W-1:0] pl1_match_addr;
  logic [RESULT_LANE_W-1:0] pl1_match_lane;

  // PL2 level
  logic [       STRIDE-1:0] pl2_path_hash;
  logic                     pl2_match_hit;
  logic [        LEN_W-1:0] pl2_match_len;
  logic [    RES_PTR_W-1:0] pl2_match_addr;
  logic [RESULT_LANE_W-1:0] pl2_match_lane;

  // Deepest match of the walk
  logic                     match_hit;
  logic [        LEN_W-1:0] match_len;
  logic [RESULT_LANE_W-1:0] match_lane;

  // verilator lint_off UNUSEDSIGNAL
  // Result pointers are sized for the largest build, so the bits above the
  // RAM address are zero here. In plm_v4 PL2 is the last level, so its child
  // read and address lead nowhere and only the checker looks at them.
  logic [    RES_PTR_W-1:0] match_addr;
  logic [    CHILD_PTR_W:0] pl2_child;
  // verilator lint_on UNUSEDSIGNAL

  // PL3 and PL4 reads, plm_ds only
  logic                     pl3_read;
  logic                     pl3_child_read;

  // verilator lint_off UNUSEDSIGNAL
  // IPv6 part-one nodes never carry hash bits and PL4 nodes have no children,
  // so these level outputs are only looked at by the checker.
  logic [       STRIDE-1:0] pl3_path_hash;
  logic [       STRIDE-1:0] pl4_path_hash;
  logic [    CHILD_PTR_W:0] pl4_child;
  // verilator lint_on UNUSEDSIGNAL

  // Result read and entry select
  logic                     result_slot;
  logic                     result_en;
  logic [RESULT_ADDR_W-1:0] result_addr;
  logic [     RESULT_W-1:0] result_data;
  logic [   LAT_RESULT-1:0] result_slot_read;
  logic                     select_hit       [ RESULT_ISSUE+1:RESULT_WORD];
  logic [        LEN_W-1:0] select_len       [ RESULT_ISSUE+1:RESULT_WORD];
  logic [RESULT_LANE_W-1:0] select_lane      [ RESULT_ISSUE+1:RESULT_WORD];
  logic [         NH_W-1:0] select_nh;

  // Lookup record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 2; s <= ST_PL1_ISSUE; s++) lookup_valid[s] <= 1'b0;
    end else if (pipe.advance) begin
      lookup_valid[2] <= lookup.stage1.valid;
      for (int s = 3; s <= ST_PL1_ISSUE; s++) lookup_valid[s] <= lookup_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      path_key[2] <= lookup.stage1.key[PATH_MSB-:PATH_W];
      for (int s = 3; s <= ST_PL1_ISSUE; s++) path_key[s] <= path_key[s-1];
      pl2_nibble[ST_PL1_ISSUE+1] <= path_key[ST_PL1_ISSUE][STRIDE-1:0];
      for (int s = ST_PL1_ISSUE + 2; s <= ST_PL2_ISSUE; s++) pl2_nibble[s] <= pl2_nibble[s-1];
    end
  end

  // PL1 and PL2
  // PL1 reads at the root pointer straight from the segment RAM's output, so
  // its request is registered inside the RAM (latency 3).
  assign pl1_read = lookup_valid[ST_PL1_ISSUE] && root.valid && root.root.valid;

  plm_trie_level_ram #(
      .DEPTH   (PL1_DEPTH),
      .ISSUE   (ST_PL1_ISSUE),
      .BASE_LEN(PL1_LEN),
      .LATENCY (LAT_PL1)
  ) u_pl1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe      (pipe),
      .port      (pl1_port),
      .read      (pl1_read),
      .read_addr (CHILD_PTR_W'(root.root.ptr)),
      .nibble    (path_key[ST_PL1_ISSUE][PATH_W-1-:STRIDE]),
      .prior_hit (1'b0),
      .prior_len ('0),
      .prior_addr('0),
      .prior_lane('0),
      .path_hash (pl1_path_hash),
      .child_read(pl1_child_read),
      .child_addr(pl1_child_addr),
      .match_hit (pl1_match_hit),
      .match_len (pl1_match_len),
      .match_addr(pl1_match_addr),
      .match_lane(pl1_match_lane)
  );

  plm_trie_level_ram #(
      .DEPTH   (PL2_DEPTH),
      .ISSUE   (ST_PL2_ISSUE),
      .BASE_LEN(PL2_LEN),
      .LATENCY (LAT_PL2)
  ) u_pl2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe      (pipe),
      .port      (pl2_port),
      .read      (pl1_child_read),
      .read_addr (pl1_child_addr),
      .nibble    (pl2_nibble[ST_PL2_ISSUE]),
      .prior_hit (pl1_match_hit),
      .prior_len (pl1_match_len),
      .prior_addr(pl1_match_addr),
      .prior_lane(pl1_match_lane),
      .path_hash (pl2_path_hash),
      .child_read(pl2_child[CHILD_PTR_W]),
      .child_addr(pl2_child[CHILD_PTR_W-1:0]),
      .match_hit (pl2_match_hit),
      .match_len (pl2_match_len),
      .match_addr(pl2_match_addr),
      .match_lane(pl2_match_lane)
  );

  if (DUAL_STACK) begin : g_dual
    localparam int unsigned PL3_LEN = PL2_LEN + STRIDE;
    localparam int unsigned PL4_LEN = PL3_LEN + STRIDE;
    localparam int unsigned DEEP_MSB = PATH_MSB - PATH_W;
    localparam int unsigned PL3_MATCH = DS_ST_PL3_ISSUE + LAT_PL3 + LEVEL_EXTRA;
    localparam int unsigned PL4_MATCH = DS_ST_PL4_ISSUE + LAT_PL4 + LEVEL_EXTRA;

    if (PL2_MATCH != DS_ST_PL3_ISSUE || PL3_MATCH != DS_ST_PL4_ISSUE ||
        PL4_MATCH > DS_ST_RESULT_ISSUE) begin : g_schedule_error
      $error("plm_trie_walker: PL3 and PL4 must issue as the level above hands over");
    end

    typedef struct packed {
      logic                     hit;
      logic [LEN_W-1:0]         len;
      logic [RES_PTR_W-1:0]     addr;
      logic [RESULT_LANE_W-1:0] lane;
    } match_t;

    // IPv6 flag and the PL3 and PL4 nibbles
    logic                       v6             [                2:DS_ST_PL3_ISSUE];
    logic   [       PATH_W-1:0] deep_key       [                2:DS_ST_PL3_ISSUE];
    logic   [       STRIDE-1:0] pl4_nibble     [DS_ST_PL3_ISSUE+1:DS_ST_PL4_ISSUE];

    // PL3 and PL4 levels
    logic                       pl3_match_hit;
    logic   [        LEN_W-1:0] pl3_match_len;
    logic   [    RES_PTR_W-1:0] pl3_match_addr;
    logic   [RESULT_LANE_W-1:0] pl3_match_lane;
    logic   [  CHILD_PTR_W-1:0] pl3_child_addr;
    match_t                     part1          [     PL4_MATCH:DS_ST_RESULT_ISSUE];

    // Lookup family and deep nibbles
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int s = 2; s <= DS_ST_PL3_ISSUE; s++) v6[s] <= 1'b0;
      end else if (pipe.advance) begin
        v6[2] <= lookup.stage1.valid && lookup.stage1.family == 1'(FAMILY_V6);
        for (int s = 3; s <= DS_ST_PL3_ISSUE; s++) v6[s] <= v6[s-1];
      end
    end

    always_ff @(posedge clk) begin
      if (pipe.advance) begin
        deep_key[2] <= lookup.stage1.key[DEEP_MSB-:PATH_W];
        for (int s = 3; s <= DS_ST_PL3_ISSUE; s++) deep_key[s] <= deep_key[s-1];
        pl4_nibble[DS_ST_PL3_ISSUE+1] <= deep_key[DS_ST_PL3_ISSUE][STRIDE-1:0];
        for (int s = DS_ST_PL3_ISSUE + 2; s <= DS_ST_PL4_ISSUE; s++) begin
          pl4_nibble[s] <= pl4_nibble[s-1];
        end
      end
    end

    // IPv4 bank gates, low for IPv6 lookups
    for (genvar b = 0; b < V4_BANKS; b++) begin : g_gate
      localparam int unsigned HANG_LEN = v4_hang_len(b);

      if (HANG_LEN > PL2_LEN) begin : g_pl2
        assign gate.enable[b] = pl2_path_hash[HANG_LEN-PL2_LEN-1] && !v6[ST_BANK_LO_ISSUE];
      end else begin : g_pl1
        assign gate.enable[b] = pl1_path_hash[HANG_LEN-PL1_LEN-1] && !v6[ST_BANK_HI_ISSUE];
      end
    end

    // PL3 and PL4
    assign pl3_read = pl2_child[CHILD_PTR_W] && v6[DS_ST_PL3_ISSUE];

    plm_trie_level_ram #(
        .DEPTH   (PL3_DEPTH),
        .ISSUE   (DS_ST_PL3_ISSUE),
        .BASE_LEN(PL3_LEN),
        .LATENCY (LAT_PL3)
    ) u_pl3 (
        .clk       (clk),
        .rst_n     (rst_n),
        .pipe      (pipe),
        .port      (pl3_port),
        .read      (pl3_read),
        .read_addr (pl2_child[CHILD_PTR_W-1:0]),
        .nibble    (deep_key[DS_ST_PL3_ISSUE][PATH_W-1-:STRIDE]),
        .prior_hit (pl2_match_hit),
        .prior_len (pl2_match_len),
        .prior_addr(pl2_match_addr),
        .prior_lane(pl2_match_lane),
        .path_hash (pl3_path_hash),
        .child_read(pl3_child_read),
        .child_addr(pl3_child_addr),
        .match_hit (pl3_match_hit),
        .match_len (pl3_match_len),
        .match_addr(pl3_match_addr),
        .match_lane(pl3_match_lane)
    );

    plm_trie_level_ram #(
        .DEPTH   (PL4_DEPTH),
        .ISSUE   (DS_ST_PL4_ISSUE),
        .BASE_LEN(PL4_LEN),
        .LATENCY (LAT_PL4)
    ) u_pl4 (
        .clk       (clk),
        .rst_n     (rst_n),
        .pipe      (pipe),
        .port      (pl4_port),
        .read      (pl3_child_read),
        .read_addr (pl3_child_addr),
        .nibble    (pl4_nibble[DS_ST_PL4_ISSUE]),
        .prior_hit (pl3_match_hit),
        .prior_len (pl3_match_len),
        .prior_addr(pl3_match_addr),
        .prior_lane(pl3_match_lane),
        .path_hash (pl4_path_hash),
        .child_read(pl4_child[CHILD_PTR_W]),
        .child_addr(pl4_child[CHILD_PTR_W-1:0]),
        .match_hit (part1[PL4_MATCH].hit),
        .match_len (part1[PL4_MATCH].len),
        .match_addr(part1[PL4_MATCH].addr),
        .match_lane(part1[PL4_MATCH].lane)
    );

    // Part-one match waits for the part-two walk
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int s = PL4_MATCH + 1; s <= DS_ST_RESULT_ISSUE; s++) part1[s] <= '0;
      end else if (pipe.advance) begin
        for (int s = PL4_MATCH + 1; s <= DS_ST_RESULT_ISSUE; s++) part1[s] <= part1[s-1];
      end
    end

    // A part-two match is always the longer one
    assign match_hit  = part2_match.hit || part1[DS_ST_RESULT_ISSUE].hit;
    assign match_len  = part2_match.hit ? part2_match.len : part1[DS_ST_RESULT_ISSUE].len;
    assign match_addr = part2_match.hit ? part2_match.addr : part1[DS_ST_RESULT_ISSUE].addr;
    assign match_lane = part2_match.hit ? part2_match.lane : part1[DS_ST_RESULT_ISSUE].lane;
  end else begin : g_v4
    assign match_hit  = pl2_match_hit;
    assign match_len  = pl2_match_len;
    assign match_addr = pl2_match_addr;
    assign match_lane = pl2_match_lane;

    // Bank gates, each from the level its hang length falls in
    for (genvar b = 0; b < V4_BANKS; b++) begin : g_gate
      localparam int unsigned HANG_LEN = v4_hang_len(b);

      if (HANG_LEN > PL2_LEN) begin : g_pl2
        assign gate.enable[b] = pl2_path_hash[HANG_LEN-PL2_LEN-1];
      end else begin : g_pl1
        assign gate.enable[b] = pl1_path_hash[HANG_LEN-PL1_LEN-1];
      end
    end

    // plm_v4 has no PL3, PL4 or part two
    assign pl3_read        = 1'b0;
    assign pl3_child_read  = 1'b0;
    assign pl3_path_hash   = '0;
    assign pl4_path_hash   = '0;
    assign pl4_child       = '0;
    assign pl3_port.slot   = 1'b0;
    assign pl3_port.rvalid = 1'b0;
    assign pl3_port.rdata  = '0;
    assign pl4_port.slot   = 1'b0;
    assign pl4_port.rvalid = 1'b0;
    assign pl4_port.rdata  = '0;

    // The IPv6 levels are not built, so these ports are tied off in plm_core
    // verilator lint_off UNUSEDSIGNAL
    logic unused_bits;
    assign unused_bits = ^{pl3_port.req, pl3_port.write, pl3_port.addr, pl3_port.wdata,
                           pl4_port.req, pl4_port.write, pl4_port.addr, pl4_port.wdata,
                           part2_match.hit, part2_match.len, part2_match.addr,
                           part2_match.lane};
    // verilator lint_on UNUSEDSIGNAL
  end

  // Result RAM
  assign result_slot = pipe.advance && (pipe.init_busy || pipe.phase == slot_phase(RESULT_ISSUE));
  assign result_en   = result_slot ? result_port.req : pipe.advance && match_hit;
  assign result_addr = result_slot ? result_port.addr : match_addr[RESULT_ADDR_W-1:0];

  plm_ram #(
      .DEPTH  (RESULT_DEPTH),
      .WIDTH  (RESULT_W),
      .LATENCY(LAT_RESULT)
  ) u_result_ram (
      .clk  (clk),
      .rst_n  (rst_n),
      .advance_next(pipe.output_ready),
      .en   (result_en),
      .write(result_slot && result_port.write),
      .addr (result_addr),
      .wdata(result_port.wdata),
      .rdata(result_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) result_slot_read <= '0;
    else if (pipe.advance) begin
      result_slot_read[0] <= result_slot && result_port.req && !result_port.write;
      for (int i = 1; i < LAT_RESULT; i++) result_slot_read[i] <= result_slot_read[i-1];
    end
  end

  assign result_port.slot = result_slot;
  assign result_port.rvalid = pipe.advance && result_slot_read[LAT_RESULT-1];
  assign result_port.rdata = result_data;

  // Lane select from the RAM's output registers, and the candidate
  assign select_nh = result_lane(result_data, select_lane[RESULT_WORD]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = RESULT_ISSUE + 1; s <= RESULT_WORD; s++) select_hit[s] <= 1'b0;
      cand.cand <= '0;
    end else if (pipe.advance) begin
      select_hit[RESULT_ISSUE+1] <= match_hit;
      for (int s = RESULT_ISSUE + 2; s <= RESULT_WORD; s++) select_hit[s] <= select_hit[s-1];
      cand.cand.hit <= select_hit[RESULT_WORD];
      cand.cand.len <= select_hit[RESULT_WORD] ? select_len[RESULT_WORD] : '0;
      cand.cand.nh  <= select_hit[RESULT_WORD] ? select_nh : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      select_len[RESULT_ISSUE+1]  <= match_len;
      select_lane[RESULT_ISSUE+1] <= match_lane;
      for (int s = RESULT_ISSUE + 2; s <= RESULT_WORD; s++) begin
        select_len[s]  <= select_len[s-1];
        select_lane[s] <= select_lane[s-1];
      end
    end
  end

endmodule
