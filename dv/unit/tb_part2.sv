// Update-side master of one slot port for tb_part2
module tb_part2_port #(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned DATA_W = 117
) (
    input logic clk,
    input logic rst_n,
    plm_mem_if.master port
);

  typedef struct {
    bit                write;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
  } op_t;

  op_t               ops     [$];
  logic [DATA_W-1:0] pending [$];

  logic              req_q = 1'b0;
  logic              write_q = 1'b0;
  logic [ADDR_W-1:0] addr_q = '0;
  logic [DATA_W-1:0] data_q = '0;

  int                errors = 0;
  int                writes = 0;
  int                reads = 0;

  assign port.req   = req_q;
  assign port.write = write_q;
  assign port.addr  = addr_q;
  assign port.wdata = write_q ? data_q : '0;

  // A read carries its expected word in data_q
  task automatic push(bit write, int unsigned where, logic [DATA_W-1:0] data);
    ops.push_back('{write: write, addr: ADDR_W'(where), data: data});
  endtask

  function automatic bit idle();
    return ops.size() == 0 && !req_q && pending.size() == 0;
  endfunction

  // Hold an access until a slot takes it, as the update engine does
  always @(posedge clk) begin
    logic [DATA_W-1:0] expected;
    op_t               next;

    if (!rst_n) begin
      req_q <= 1'b0;
    end else begin
      if (port.rvalid) begin
        if (pending.size() == 0) begin
          errors++;
          $display("ERROR tb_part2: read data without a read");
        end else begin
          expected = pending.pop_front();
          reads++;
          if (port.rdata !== expected) begin
            errors++;
            if (errors <= 10) $display("ERROR tb_part2: slot read gave %h, expected %h",
                                       port.rdata, expected);
          end
        end
      end

      if (req_q && port.slot) begin
        if (write_q) writes++;
        else pending.push_back(data_q);
      end

      if (!req_q || port.slot) begin
        if (ops.size() > 0) begin
          next = ops.pop_front();
          req_q <= 1'b1;
          write_q <= next.write;
          addr_q <= next.addr;
          data_q <= next.data;
        end else begin
          req_q <= 1'b0;
        end
      end
    end
  end

endmodule

// Unit testbench of the dual-stack trie walk: plm_segment with both family
// halves, plm_trie_walker with PL1 to PL4 and plm_trie_part2 with QL1 to QL4,
// joined as in plm_ds. The testbench plays the front end and the root hash.
module tb_part2;
  import plm_pkg::*;

  localparam int unsigned PL_DEPTH = 512;
  localparam int unsigned QL_DEPTH = 512;
  localparam int unsigned RESULT_DEPTH = 1024;
  localparam int unsigned LEVELS = PART_LEVELS;
  localparam int unsigned NODE_ADDR_W = $clog2(PL_DEPTH);
  localparam int unsigned RESULT_ADDR_W = $clog2(RESULT_DEPTH);
  localparam int unsigned LAST = DS_ST_RESOLVE;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned SEG_ADDR_W = SEG_BITS + 1;
  localparam int unsigned SEGMENTS = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Knobs
  int seed = 1;
  int lookups_target = 20000;
  int advance_percent = 85;
  int unsigned roots = 24;

  // Pipeline control and records
  typedef struct packed {
    logic                     hit;
    logic [LEN_W-1:0]         len;
    logic [RES_PTR_W-1:0]     addr;
    logic [RESULT_LANE_W-1:0] lane;
  } tb_match_t;

  typedef struct packed {
    logic                   valid;
    logic                   v6;
    logic [KEY_W-1:0]       key;
    logic                   seg_valid;
    logic [PL1_PTR_W-1:0]   seg_ptr;
    cand_t                  seg_cand;
    logic                   root_hit;
    logic [CHILD_PTR_W-1:0] ql1_ptr;
    logic [V4_BANKS-1:0]    v4_gate;
    logic [V6_BANKS-1:0]    v6_gate;
    tb_match_t              part2;
    cand_t                  cand;
  } record_t;

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_root_if seg_root ();
  plm_part2_if part2_root ();
  plm_match_if part2_match ();
  plm_gate_if v4_gate ();
  plm_gate_if #(.BANKS(V6_BANKS)) v6_gate ();
  plm_cand_if trie_cand ();
  plm_cand_if seg_cand ();

  plm_mem_if #(.ADDR_W(NODE_ADDR_W), .DATA_W(NODE_W)) pl_mem[LEVELS] ();
  plm_mem_if #(.ADDR_W(NODE_ADDR_W), .DATA_W(NODE_W)) ql_mem[LEVELS] ();
  plm_mem_if #(.ADDR_W(RESULT_ADDR_W), .DATA_W(RESULT_W)) result_mem ();
  plm_mem_if #(.ADDR_W(SEG_ADDR_W), .DATA_W(SEG_PREFIX_W)) prefix_mem ();
  plm_mem_if #(.ADDR_W(SEG_ADDR_W), .DATA_W(SEG_ROOT_W)) root_mem ();

  logic             advance = 1'b0;
  logic             advance_next = 1'b0;
  logic [1:0]       phase = '0;
  logic             init_busy = 1'b1;
  record_t          record[1:LAST];

  assign pipe.advance      = advance;
  assign pipe.output_ready = advance_next;
  assign pipe.phase        = phase;
  assign pipe.init_busy    = init_busy;
  assign pipe.accept_count = '0;
  assign pipe.retire_count = '0;

  assign lookup.stage1 = '{
          valid: record[1].valid,
          family: record[1].v6,
          seq: '0,
          tag: '0,
          key: record[1].key
      };
  assign lookup.hashes2 = '0;

  // Root hash answer in its stage
  assign part2_root.hit = record[DS_ST_QL1_ISSUE].root_hit;
  assign part2_root.ql1_ptr = record[DS_ST_QL1_ISSUE].ql1_ptr;

  // Units under test
  plm_segment #(
      .DUAL_STACK(1'b1)
  ) u_segment (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe       (pipe),
      .lookup     (lookup),
      .prefix_port(prefix_mem),
      .root_port  (root_mem),
      .cand       (seg_cand),
      .root       (seg_root)
  );

  plm_trie_walker #(
      .DUAL_STACK  (1'b1),
      .PL1_DEPTH   (PL_DEPTH),
      .PL2_DEPTH   (PL_DEPTH),
      .PL3_DEPTH   (PL_DEPTH),
      .PL4_DEPTH   (PL_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_walker (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe       (pipe),
      .lookup     (lookup),
      .root       (seg_root),
      .pl1_port   (pl_mem[0]),
      .pl2_port   (pl_mem[1]),
      .pl3_port   (pl_mem[2]),
      .pl4_port   (pl_mem[3]),
      .result_port(result_mem),
      .part2_match(part2_match),
      .gate       (v4_gate),
      .cand       (trie_cand)
  );

  plm_trie_part2 #(
      .QL1_DEPTH(QL_DEPTH),
      .QL2_DEPTH(QL_DEPTH),
      .QL3_DEPTH(QL_DEPTH),
      .QL4_DEPTH(QL_DEPTH)
  ) u_part2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe    (pipe),
      .lookup  (lookup),
      .root    (part2_root),
      .ql1_port(ql_mem[0]),
      .ql2_port(ql_mem[1]),
      .ql3_port(ql_mem[2]),
      .ql4_port(ql_mem[3]),
      .gate    (v6_gate),
      .match   (part2_match)
  );

  // Update-side masters
  for (genvar level = 0; level < LEVELS; level++) begin : g_master
    tb_part2_port #(
        .ADDR_W(NODE_ADDR_W),
        .DATA_W(NODE_W)
    ) u_pl (
        .clk  (clk),
        .rst_n(rst_n),
        .port (pl_mem[level])
    );

    tb_part2_port #(
        .ADDR_W(NODE_ADDR_W),
        .DATA_W(NODE_W)
    ) u_ql (
        .clk  (clk),
        .rst_n(rst_n),
        .port (ql_mem[level])
    );
  end

  tb_part2_port #(
      .ADDR_W(RESULT_ADDR_W),
      .DATA_W(RESULT_W)
  ) u_result_master (
      .clk  (clk),
      .rst_n(rst_n),
      .port (result_mem)
  );

  tb_part2_port #(
      .ADDR_W(SEG_ADDR_W),
      .DATA_W(SEG_PREFIX_W)
  ) u_prefix_master (
      .clk  (clk),
      .rst_n(rst_n),
      .port (prefix_mem)
  );

  tb_part2_port #(
      .ADDR_W(SEG_ADDR_W),
      .DATA_W(SEG_ROOT_W)
  ) u_root_master (
      .clk  (clk),
      .rst_n(rst_n),
      .port (root_mem)
  );

  task automatic push_node(bit part2, int level, int unsigned where, node_t node);
    unique case ({part2, 2'(level)})
      3'b000: g_master[0].u_pl.push(1'b1, where, node);
      3'b001: g_master[1].u_pl.push(1'b1, where, node);
      3'b010: g_master[2].u_pl.push(1'b1, where, node);
      3'b011: g_master[3].u_pl.push(1'b1, where, node);
      3'b100: g_master[0].u_ql.push(1'b1, where, node);
      3'b101: g_master[1].u_ql.push(1'b1, where, node);
      3'b110: g_master[2].u_ql.push(1'b1, where, node);
      default: g_master[3].u_ql.push(1'b1, where, node);
    endcase
  endtask

  task automatic push_node_read(bit part2, int level, int unsigned where, node_t node);
    unique case ({part2, 2'(level)})
      3'b000: g_master[0].u_pl.push(1'b0, where, node);
      3'b001: g_master[1].u_pl.push(1'b0, where, node);
      3'b010: g_master[2].u_pl.push(1'b0, where, node);
      3'b011: g_master[3].u_pl.push(1'b0, where, node);
      3'b100: g_master[0].u_ql.push(1'b0, where, node);
      3'b101: g_master[1].u_ql.push(1'b0, where, node);
      3'b110: g_master[2].u_ql.push(1'b0, where, node);
      default: g_master[3].u_ql.push(1'b0, where, node);
    endcase
  endtask

  function automatic bit masters_idle();
    bit all_idle;
    all_idle = u_result_master.idle() && u_prefix_master.idle() && u_root_master.idle();
    all_idle &= g_master[0].u_pl.idle() && g_master[0].u_ql.idle();
    all_idle &= g_master[1].u_pl.idle() && g_master[1].u_ql.idle();
    all_idle &= g_master[2].u_pl.idle() && g_master[2].u_ql.idle();
    all_idle &= g_master[3].u_pl.idle() && g_master[3].u_ql.idle();
    return all_idle;
  endfunction

  function automatic int master_errors();
    int total;
    total = u_result_master.errors + u_prefix_master.errors + u_root_master.errors;
    total += g_master[0].u_pl.errors + g_master[0].u_ql.errors;
    total += g_master[1].u_pl.errors + g_master[1].u_ql.errors;
    total += g_master[2].u_pl.errors + g_master[2].u_ql.errors;
    total += g_master[3].u_pl.errors + g_master[3].u_ql.errors;
    return total;
  endfunction

  function automatic int master_reads();
    int total;
    total = u_result_master.reads + u_prefix_master.reads + u_root_master.reads;
    total += g_master[0].u_pl.reads + g_master[0].u_ql.reads;
    total += g_master[1].u_pl.reads + g_master[1].u_ql.reads;
    total += g_master[2].u_pl.reads + g_master[2].u_ql.reads;
    total += g_master[3].u_pl.reads + g_master[3].u_ql.reads;
    return total;
  endfunction

  // Table model: part one (PL1 to PL4) and part two (QL1 to QL4)
  node_t                table_node   [2][LEVELS][PL_DEPTH];
  int unsigned          table_used   [2][LEVELS];
  logic  [RESULT_W-1:0] table_result [RESULT_DEPTH];
  int unsigned          v4_roots     [$];
  int unsigned          v6_roots     [$];
  int unsigned          ql1_roots    [$];

  // Segment entries of a few first-16-bit values, which both families share
  // with different contents in their own halves
  logic  [SEG_BITS-1:0] seg_value    [SEGMENTS];
  seg_root_t            seg_roots    [2][SEGMENTS];
  seg_prefix_t          seg_prefixes [2][SEGMENTS];

  function automatic logic [29:0] random_bits(int unsigned percent);
    logic [29:0] bits;
    for (int i = 0; i < 30; i++) bits[i] = $urandom_range(99) < percent;
    return bits;
  endfunction

  // One node, with its child array allocated in the next level
  function automatic node_t random_node(bit part2, int level, bit children);
    node_t       node;
    int unsigned count;
    node = '0;
    node.int_bm = random_bits(25);
    node.result_ptr = RES_PTR_W'($urandom_range(RESULT_DEPTH - 16));
    // Part-one hash bits are left in the IPv6 PL1 and PL2 nodes, because the
    // walker must mask the IPv4 gates for IPv6 lookups
    if (part2 || level < 2) node.hash_bm = random_bits(20);
    if (!children) return node;
    count = $urandom_range(5);
    if (table_used[part2][level+1] + count > PL_DEPTH) count = 0;
    for (int n = 0; n < int'(count); n++) node.ext_bm[$urandom_range(15)] = 1'b1;
    count = $countones(node.ext_bm);
    node.child_ptr = CHILD_PTR_W'(table_used[part2][level+1]);
    table_used[part2][level+1] += count;
    return node;
  endfunction

  // Trees grown level by level. The first PL1 roots and their children are
  // IPv4 nodes. IPv4 PL2 nodes and every PL4 and QL4 node get no children, as
  // the update engine builds them.
  task automatic build_table();
    int unsigned last;
    bit          children;
    bit          v4_node  [LEVELS][PL_DEPTH];
    node_t       node;

    for (int part = 0; part < 2; part++) begin
      for (int level = 0; level < int'(LEVELS); level++) table_used[part][level] = 0;
    end

    for (int r = 0; r < int'(roots); r++) begin
      v4_roots.push_back(r);
      v6_roots.push_back(roots + r);
      ql1_roots.push_back(r);
    end
    table_used[0][0] = 2 * roots;
    table_used[1][0] = roots;

    for (int level = 0; level < int'(LEVELS); level++) begin
      for (int addr = 0; addr < int'(PL_DEPTH); addr++) v4_node[level][addr] = 1'b0;
    end
    for (int r = 0; r < int'(roots); r++) v4_node[0][r] = 1'b1;

    for (int part = 0; part < 2; part++) begin
      for (int level = 0; level < int'(LEVELS); level++) begin
        last = table_used[part][level];
        for (int unsigned addr = 0; addr < last; addr++) begin
          children = level < int'(LEVELS) - 1 && !(part == 0 && level == 1 && v4_node[1][addr]);
          node = random_node(part == 1, level, children);
          table_node[part][level][addr] = node;
          if (part == 0 && level == 0 && v4_node[0][addr]) begin
            for (int c = 0; c < $countones(node.ext_bm); c++) v4_node[1][node.child_ptr+c] = 1'b1;
          end
        end
      end
    end

    for (int i = 0; i < int'(SEGMENTS); i++) begin
      seg_value[i] = SEG_BITS'(i * 997 + $urandom_range(996));
      for (int family = 0; family < 2; family++) begin
        seg_roots[family][i].valid = $urandom_range(9) != 0;
        seg_roots[family][i].ptr = PL1_PTR_W'(family == 1 ? v6_roots[$urandom_range(roots - 1)] :
                                                            v4_roots[$urandom_range(roots - 1)]);
        seg_prefixes[family][i] = seg_prefix_t'(SEG_PREFIX_W'($urandom));
        u_root_master.push(1'b1, {1'(family), seg_value[i]}, seg_roots[family][i]);
        u_prefix_master.push(1'b1, {1'(family), seg_value[i]}, seg_prefixes[family][i]);
      end
    end

    for (int unsigned addr = 0; addr < RESULT_DEPTH; addr++) begin
      table_result[addr] = {$urandom, $urandom};
      u_result_master.push(1'b1, addr, table_result[addr]);
    end

    for (int part = 0; part < 2; part++) begin
      for (int level = 0; level < int'(LEVELS); level++) begin
        for (int unsigned addr = 0; addr < table_used[part][level]; addr++) begin
          push_node(part == 1, level, addr, table_node[part][level][addr]);
        end
      end
    end
  endtask

  // Reference walk of one trie part. Every level keeps the deepest internal
  // match so far, and the rank of a match is the number of internal bits at
  // lower positions.
  function automatic void walk(input bit part2, input int unsigned levels,
                               input int unsigned start, input logic [KEY_W-1:0] key,
                               inout tb_match_t match, output logic [STRIDE*LEVELS:0] hash);
    int unsigned first_len;
    int unsigned base;
    int unsigned addr;
    int unsigned nibble;
    int unsigned position;
    int unsigned rank;
    node_t       node;

    first_len = part2 ? PART2_BASE_LEN : SEG_BITS;
    base = first_len;
    addr = start;
    hash = '0;
    for (int level = 0; level < int'(levels); level++) begin
      node = table_node[part2][level][addr];
      nibble = int'(key[KEY_W-1-base-:STRIDE]);
      for (int k = 1; k <= int'(STRIDE); k++) begin
        position = (1 << k) - 2 + (nibble >> (STRIDE - k));
        hash[base+k-first_len] = node.hash_bm[position];
        if (node.int_bm[position]) begin
          rank = $countones(node.int_bm & ((30'd1 << position) - 30'd1));
          match.hit = 1'b1;
          match.len = LEN_W'(base + k);
          match.addr = node.result_ptr + RES_PTR_W'(rank / 3);
          match.lane = RESULT_LANE_W'(rank % 3);
        end
      end
      if (!node.ext_bm[nibble]) break;
      addr = node.child_ptr + $countones(node.ext_bm & ((16'd1 << nibble) - 16'd1));
      base += STRIDE;
    end
  endfunction

  // A key that mostly follows the tree, so that deep levels are reached
  function automatic logic [KEY_W-1:0] steer(bit part2, int unsigned levels, int unsigned start,
                                             logic [KEY_W-1:0] key);
    int unsigned base;
    int unsigned addr;
    int unsigned nibble;
    node_t       node;
    logic [KEY_W-1:0] steered;

    steered = key;
    base = part2 ? PART2_BASE_LEN : SEG_BITS;
    addr = start;
    for (int level = 0; level < int'(levels); level++) begin
      node = table_node[part2][level][addr];
      nibble = $urandom_range(15);
      if (node.ext_bm != '0 && $urandom_range(9) < 8) begin
        while (!node.ext_bm[nibble]) nibble = (nibble + 1) % 16;
      end
      steered[KEY_W-1-base-:STRIDE] = STRIDE'(nibble);
      if (!node.ext_bm[nibble]) break;
      addr = node.child_ptr + $countones(node.ext_bm & ((16'd1 << nibble) - 16'd1));
      base += STRIDE;
    end
    return steered;
  endfunction

  // Lookup counters
  int lookups = 0;
  int v6_lookups = 0;
  int part2_hits = 0;
  int part1_hits = 0;
  int deep_part1_hits = 0;
  int v4_gates = 0;
  int v6_gates = 0;
  int errors = 0;

  function automatic record_t new_lookup();
    record_t                      r;
    tb_match_t                    part1;
    logic [STRIDE*LEVELS:0]       hash;
    logic [KEY_W-1:0]             key;
    logic [RESULT_W-1:0]          word;
    int unsigned                  segment;

    r = '0;
    r.valid = 1'b1;
    r.v6 = $urandom_range(1);
    key = {$urandom, $urandom, $urandom, $urandom};
    segment = $urandom_range(SEGMENTS - 1);
    key[KEY_W-1-:SEG_BITS] = seg_value[segment];
    r.seg_valid = seg_roots[r.v6][segment].valid;
    r.seg_ptr = seg_roots[r.v6][segment].ptr;
    r.seg_cand = '{
        hit: seg_prefixes[r.v6][segment].valid,
        len: LEN_W'(seg_prefixes[r.v6][segment].len),
        nh: seg_prefixes[r.v6][segment].nh
    };
    key = steer(1'b0, r.v6 ? LEVELS : 2, r.seg_ptr, key);
    r.root_hit = r.v6 && $urandom_range(9) < 8;
    r.ql1_ptr = r.root_hit ? CHILD_PTR_W'(ql1_roots[$urandom_range(roots - 1)]) :
                             CHILD_PTR_W'($urandom);
    if (r.root_hit) key = steer(1'b1, LEVELS, r.ql1_ptr, key);
    r.key = key;

    // Part one, PL3 and PL4 for IPv6 only
    part1 = '0;
    if (r.seg_valid) begin
      walk(1'b0, r.v6 ? LEVELS : 2, r.seg_ptr, key, part1, hash);
      if (!r.v6) begin
        for (int b = 0; b < int'(V4_BANKS); b++) begin
          r.v4_gate[b] = hash[V4_BANK_FIRST_LEN - 1 - b - SEG_BITS];
        end
      end
    end

    // Part two from the root entry
    if (r.root_hit) begin
      walk(1'b1, LEVELS, r.ql1_ptr, key, r.part2, hash);
      for (int b = 0; b < int'(V6_BANKS); b++) begin
        r.v6_gate[b] = hash[V6_BANK_FIRST_LEN - 1 - b - PART2_BASE_LEN];
      end
    end

    // Candidate from the one result read
    if (r.part2.hit) begin
      word = table_result[r.part2.addr];
      r.cand = '{hit: 1'b1, len: r.part2.len, nh: word[NH_W*r.part2.lane+:NH_W]};
      part2_hits++;
    end else if (part1.hit) begin
      word = table_result[part1.addr];
      r.cand = '{hit: 1'b1, len: part1.len, nh: word[NH_W*part1.lane+:NH_W]};
      part1_hits++;
      if (part1.len > LEN_W'(SEG_BITS + 2 * STRIDE)) deep_part1_hits++;
    end
    if (r.v4_gate != '0) v4_gates++;
    if (r.v6_gate != '0) v6_gates++;
    lookups++;
    if (r.v6) v6_lookups++;
    return r;
  endfunction

  // Junk in every field of an empty stage, which the walkers must ignore
  function automatic record_t bubble();
    record_t      r;
    logic [319:0] junk;
    junk = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
            $urandom, $urandom};
    r = record_t'(junk[$bits(record_t)-1:0]);
    r.valid = 1'b0;
    r.v4_gate = '0;
    r.v6_gate = '0;
    r.part2 = '0;
    r.cand = '0;
    return r;
  endfunction

  // Front end: three lookups in four advances, none while the table is written
  bit accepting = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
      advance_next <= 1'b0;
      phase <= '0;
      for (int s = 1; s <= int'(LAST); s++) record[s] <= bubble();
    end else begin
      // The RAMs' advance copies load the output-ready term a cycle ahead
      advance <= advance_next;
      advance_next <= $urandom_range(99) < advance_percent;
      if (advance) begin
        phase <= phase + 2'd1;
        for (int s = 2; s <= int'(LAST); s++) record[s] <= record[s-1];
        if (accepting && phase != SLOT_ACCEPT_PHASE && $urandom_range(9) != 0) begin
          record[1] <= new_lookup();
        end else begin
          record[1] <= bubble();
        end
      end
    end
  end

  // Outputs against the records of their stages
  function automatic void report(string what, logic [127:0] got, logic [127:0] expected);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR tb_part2: %s is %h, expected %h", what, got, expected);
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < int'(V4_BANKS); b++) begin
        int unsigned stage;
        stage = (V4_BANK_FIRST_LEN - 1 - b > SEG_BITS + STRIDE) ? ST_BANK_LO_ISSUE : ST_BANK_HI_ISSUE;
        if (v4_gate.enable[b] !== record[stage].v4_gate[b]) begin
          report($sformatf("IPv4 gate %0d", b), 128'(v4_gate.enable[b]),
                 128'(record[stage].v4_gate[b]));
        end
      end

      for (int b = 0; b < int'(V6_BANKS); b++) begin
        int unsigned stage;
        stage = ds_v6_bank_issue(b);
        if (v6_gate.enable[b] !== record[stage].v6_gate[b]) begin
          report($sformatf("IPv6 gate %0d", b), 128'(v6_gate.enable[b]),
                 128'(record[stage].v6_gate[b]));
        end
      end

      if (part2_match.hit !== record[DS_ST_RESULT_ISSUE].part2.hit ||
          part2_match.hit && {part2_match.len, part2_match.addr, part2_match.lane} !==
          {record[DS_ST_RESULT_ISSUE].part2.len, record[DS_ST_RESULT_ISSUE].part2.addr,
           record[DS_ST_RESULT_ISSUE].part2.lane}) begin
        report("part-two match",
               128'({part2_match.hit, part2_match.len, part2_match.addr, part2_match.lane}),
               128'(record[DS_ST_RESULT_ISSUE].part2));
      end

      if (record[ST_PL1_ISSUE].valid && seg_cand.cand !== record[ST_PL1_ISSUE].seg_cand) begin
        report("segment candidate", 128'(seg_cand.cand), 128'(record[ST_PL1_ISSUE].seg_cand));
      end

      if (trie_cand.cand !== record[DS_ST_RESOLVE].cand) begin
        report("trie candidate", 128'(trie_cand.cand), 128'(record[DS_ST_RESOLVE].cand));
      end
    end
  end

  // Slot traffic while lookups run: reads of live nodes and result words, and
  // writes and reads of nodes past the trees, which no lookup reaches
  task automatic slot_traffic(int count);
    node_t        node;
    int unsigned  where;
    logic         family;
    logic [127:0] junk;
    for (int i = 0; i < count; i++) begin
      for (int part = 0; part < 2; part++) begin
        for (int level = 0; level < int'(LEVELS); level++) begin
          if (table_used[part][level] > 0) begin
            where = $urandom_range(table_used[part][level] - 1);
            push_node_read(part == 1, level, where, table_node[part][level][where]);
          end
          if (table_used[part][level] < PL_DEPTH) begin
            where = $urandom_range(PL_DEPTH - 1, table_used[part][level]);
            junk = {$urandom, $urandom, $urandom, $urandom};
            node = node_t'(junk[NODE_W-1:0]);
            push_node(part == 1, level, where, node);
            push_node_read(part == 1, level, where, node);
          end
        end
      end
      where = $urandom_range(RESULT_DEPTH - 1);
      u_result_master.push(1'b0, where, table_result[where]);
      where = $urandom_range(SEGMENTS - 1);
      family = $urandom_range(1);
      u_root_master.push(1'b0, {family, seg_value[where]}, seg_roots[family][where]);
      u_prefix_master.push(1'b0, {family, seg_value[where]}, seg_prefixes[family][where]);
    end
  endtask

  initial begin
    int cycles;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("lookups=%d", lookups_target));
    void'($value$plusargs("advance=%d", advance_percent));
    process::self().srandom(seed);
    $display("tb_part2: seed %0d, %0d lookups, advance %0d%%", seed, lookups_target,
             advance_percent);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Table through the slot ports, every advance a slot
    build_table();
    cycles = 0;
    while (!masters_idle() && cycles < 200000) begin
      @(posedge clk);
      cycles++;
    end
    @(posedge clk iff advance);
    init_busy <= 1'b0;
    @(posedge clk iff advance);

    // Lookups with slot traffic beside them
    accepting = 1'b1;
    slot_traffic(200);
    cycles = 0;
    while (lookups < lookups_target && cycles < 50 * lookups_target) begin
      @(posedge clk);
      cycles++;
    end
    accepting = 1'b0;
    repeat (4 * LAST) @(posedge clk iff advance);
    cycles = 0;
    while (!masters_idle() && cycles < 200000) begin
      @(posedge clk);
      cycles++;
    end

    errors += master_errors();
    $display("tb_part2: %0d lookups (%0d IPv6), %0d part-two hits, %0d part-one hits (%0d below /24)",
             lookups, v6_lookups, part2_hits, part1_hits, deep_part1_hits);
    $display("tb_part2: %0d lookups with IPv4 gates, %0d with IPv6 gates, %0d slot reads checked",
             v4_gates, v6_gates, master_reads());
    if (!masters_idle()) begin
      errors++;
      $display("ERROR tb_part2: slot accesses left over");
    end
    if (lookups < lookups_target || part2_hits == 0 || deep_part1_hits == 0 || v4_gates == 0 ||
        v6_gates == 0) begin
      errors++;
      $display("ERROR tb_part2: the run did not reach every kind of lookup");
    end
    if (errors == 0) $display("PASS tb_part2");
    else $display("FAIL tb_part2: %0d errors", errors);
    $finish;
  end

endmodule
