// Unit testbench for plm_update_expand with plm_segment
module tb_expand
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 1'b0
);

  // Entry i of the reference is {family, segment index} in plm_ds
  localparam int unsigned FAMILIES = DUAL_STACK ? 2 : 1;
  localparam int unsigned SEG_ADDR_W = SEG_BITS + int'(DUAL_STACK);
  localparam int unsigned ENTRIES = 1 << SEG_ADDR_W;
  localparam int unsigned DEPTH = ST_SEG_ISSUE + 2;
  localparam int unsigned LANES = 4;
  localparam int unsigned STORED_W = SEG_LEN_W + 1;
  localparam int unsigned SHORT_LENS = SEG_BITS;
  localparam int unsigned INSERT_PCT = 50;
  localparam int unsigned DELETE_PCT = 30;
  localparam int unsigned MAX_REPORTED = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_short_op_if op ();
  plm_mem_if #(
      .ADDR_W(SEG_ADDR_W),
      .DATA_W(SEG_PREFIX_W)
  ) prefix_mem ();
  plm_mem_if #(
      .ADDR_W(SEG_ADDR_W),
      .DATA_W(SEG_ROOT_W)
  ) root_mem ();
  plm_cand_if cand ();
  plm_root_if root ();
  logic sweep_busy;

  plm_segment #(
      .DUAL_STACK(DUAL_STACK)
  ) u_segment (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe       (pipe),
      .lookup     (lookup),
      .prefix_port(prefix_mem),
      .root_port  (root_mem),
      .cand       (cand),
      .root       (root)
  );

  plm_update_expand #(
      .DUAL_STACK(DUAL_STACK)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe       (pipe),
      .op         (op),
      .prefix_port(prefix_mem),
      .sweep_busy (sweep_busy)
  );

  assign root_mem.req   = 1'b0;
  assign root_mem.write = 1'b0;
  assign root_mem.addr  = '0;
  assign root_mem.wdata = '0;

  // Knobs
  int seed = 1;
  int ops_target = 400;
  int advance_pct = 75;
  int min_len = 6;
  int max_cycles = 20000000;

  // Front end
  logic advance_q;
  logic advance_next_q;
  logic [1:0] phase_q;
  logic init_busy_q;
  lookup_t stage1_q;
  int stage_id[1:DEPTH];
  bit lookups_on = 1'b0;

  assign pipe.advance = advance_q;
  assign pipe.output_ready = advance_next_q;
  assign pipe.phase = phase_q;
  assign pipe.init_busy = init_busy_q;
  assign pipe.accept_count = '0;
  assign pipe.retire_count = '0;
  assign lookup.stage1 = stage1_q;
  assign lookup.hashes2 = '0;

  // Reference: routes by length and value, and the segment they expand to
  // before and after the command in flight
  typedef logic [NH_W-1:0] route_table_t[int];

  typedef struct {
    int unsigned index;
    int first_state;
  } probe_t;

  route_table_t routes[FAMILIES][SEG_BITS+1];
  seg_prefix_t after_segment[ENTRIES];
  seg_prefix_t before_segment[ENTRIES];
  int ops_done = 0;
  bit op_active = 1'b0;
  int unsigned range_first;
  int unsigned range_last;

  probe_t probes[int];
  int next_probe = 0;
  longint checked = 0;
  longint cycles = 0;
  int errors = 0;
  int statuses[8];

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at cycle %0d: %s", cycles, message);
  endfunction

  function automatic seg_prefix_t longest(int unsigned family, int unsigned index);
    seg_prefix_t best;
    int value;
    best = '0;
    for (int len = 0; len <= SEG_BITS; len++) begin
      value = (len == 0) ? 0 : int'(index >> (SEG_BITS - len));
      if (routes[family][len].exists(value)) begin
        best.valid = 1'b1;
        best.len = SEG_LEN_W'(len);
        best.nh = routes[family][len][value];
      end
    end
    return best;
  endfunction

  function automatic cand_t as_cand(seg_prefix_t entry);
    cand_t result;
    result = '0;
    if (entry.valid) begin
      result.hit = 1'b1;
      result.len = LEN_W'(entry.len);
      result.nh  = entry.nh;
    end
    return result;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
      advance_next_q <= 1'b0;
      phase_q <= '0;
      init_busy_q <= 1'b1;
      stage1_q <= '0;
      for (int s = 1; s <= DEPTH; s++) stage_id[s] <= -1;
    end else begin
      // The RAMs' advance copies load the output-ready term a cycle ahead
      advance_q   <= advance_next_q;
      advance_next_q <= $urandom_range(99) < advance_pct;
      init_busy_q <= sweep_busy;
      if (advance_q) begin
        phase_q <= phase_q + 1'b1;
        for (int s = 2; s <= DEPTH; s++) stage_id[s] <= stage_id[s-1];
        if (phase_q != SLOT_ACCEPT_PHASE && !init_busy_q && lookups_on) begin
          probe_t probe;

          // Half the lookups land in the range being rewritten
          if (op_active && $urandom_range(1) == 0)
            probe.index = $urandom_range(range_last, range_first);
          else probe.index = $urandom_range(ENTRIES - 1);
          probe.first_state  = ops_done;
          probes[next_probe] = probe;
          stage1_q.valid <= 1'b1;
          stage1_q.family <= DUAL_STACK && probe.index >= SEG_DEPTH;
          stage1_q.key <= {
            SEG_BITS'(probe.index), (KEY_W - SEG_BITS)'({$urandom, $urandom, $urandom, $urandom})
          };
          stage_id[1] <= next_probe;
          next_probe++;
        end else begin
          stage1_q.valid <= 1'b0;
          stage_id[1] <= -1;
        end
      end
    end
  end

  // A lookup sees its entry from just before or just after the command in
  // flight. Once the command has finished, a new lookup sees only the after state.
  always @(negedge clk) begin
    if (rst_n && advance_q && stage_id[DEPTH] >= 0) begin
      probe_t probe;
      cand_t  got;
      cand_t  later;
      cand_t  prior;
      probe = probes[stage_id[DEPTH]];
      got   = cand.cand;
      if (!got.hit) got = '0;
      later = as_cand(after_segment[probe.index]);
      prior = as_cand(before_segment[probe.index]);
      if (!op_active && probe.first_state == ops_done) prior = later;
      if (got != later && got != prior) begin
        fail($sformatf(
             "lookup %05h got %0d /%0d %0h, want %0d /%0d %0h or %0d /%0d %0h",
             probe.index,
             got.hit,
             got.len,
             got.nh,
             later.hit,
             later.len,
             later.nh,
             prior.hit,
             prior.len,
             prior.nh
             ));
      end
      checked++;
      probes.delete(stage_id[DEPTH]);
    end
  end

  // Segment and the unit's own stored lengths against the reference
  task automatic compare_segment();
    int bad;
    bad = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      seg_prefix_t got;
      logic [LANES*STORED_W-1:0] word;
      logic [STORED_W-1:0] stored;
      bit wrong;
      got = u_segment.u_prefix_ram.g_pipelined.g_group[0].g_flops.mem[i];
      word = u_dut.u_len_ram.g_direct.g_flops.mem[i/LANES];
      stored = word[STORED_W*(i%LANES)+:STORED_W];
      wrong = after_segment[i].valid ? got != after_segment[i] : got.valid;
      if (stored[SEG_LEN_W] != after_segment[i].valid) wrong = 1'b1;
      if (after_segment[i].valid && stored[SEG_LEN_W-1:0] != after_segment[i].len) wrong = 1'b1;
      if (wrong) begin
        bad++;
        if (bad <= 3) begin
          fail($sformatf(
               "entry %05h segment %0d /%0d %0h stored %0d /%0d, want %0d /%0d %0h",
               i,
               got.valid,
               got.len,
               got.nh,
               stored[SEG_LEN_W],
               stored[SEG_LEN_W-1:0],
               after_segment[i].valid,
               after_segment[i].len,
               after_segment[i].nh
               ));
        end
      end
    end
    if (bad > 3) fail($sformatf("%0d segment entries wrong in all", bad));
  endtask

  // The unit's own next-hop table of every length below 16, the family on top
  bit compare_short = 1'b0;

  for (genvar k = 0; k < SHORT_LENS; k++) begin : g_short
    always @(negedge clk) begin
      if (compare_short) begin
        for (int family = 0; family < FAMILIES; family++) begin
          for (int value = 0; value < (1 << k); value++) begin
            logic [NH_W:0] got;
            bit present;
            got = u_dut.g_short[k].u_ram.g_direct.g_flops.mem[(family << k) | value];
            present = routes[family][k].exists(value);
            if (got[NH_W] != present ||
                (present && got[NH_W-1:0] != routes[family][k][value])) begin
              fail($sformatf(
                   "own /%0d table of family %0d entry %0h holds %0d %0h",
                   k,
                   family,
                   value,
                   got[NH_W],
                   got[NH_W-1:0]
                   ));
            end
          end
        end
      end
    end
  end

  task automatic compare_all();
    compare_segment();
    @(negedge clk);
    #1 compare_short = 1'b1;
    @(negedge clk);
    #1 compare_short = 1'b0;
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) begin
      $display("FAIL tb_expand: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  task automatic run_op(logic [2:0] opcode, int unsigned family, int unsigned len,
                        int unsigned value, logic [NH_W-1:0] nh, output status_e status);
    @(negedge clk);
    op.req = 1'b1;
    op.cmd = '0;
    op.cmd.opcode = opcode;
    op.cmd.family = 1'(family);
    op.cmd.len = LEN_W'(len);
    op.cmd.prefix = '0;
    if (len != 0) op.cmd.prefix[KEY_W-1-:SEG_BITS] = SEG_BITS'(value << (SEG_BITS - len));
    op.cmd.nh  = nh;
    op.cmd.tag = CMD_TAG_W'($urandom);
    forever begin
      @(negedge clk);
      if (op.done && pipe.advance) break;
    end
    status = op.status;
    @(posedge clk);
    #1 op.req = 1'b0;
  endtask

  task automatic wait_advances(int count);
    int seen;
    seen = 0;
    while (seen < count) begin
      @(negedge clk);
      if (advance_q) seen++;
    end
  endtask

  initial begin
    status_e status;
    status_e want;
    int unsigned family;
    int unsigned len;
    int unsigned value;
    int unsigned kind;
    logic [2:0] opcode;
    logic [NH_W-1:0] nh;

    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    void'($value$plusargs("ops=%d", ops_target));
    void'($value$plusargs("advance_pct=%d", advance_pct));
    void'($value$plusargs("min_len=%d", min_len));
    void'($value$plusargs("max_cycles=%d", max_cycles));

    op.req = 1'b0;
    op.cmd = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      after_segment[i]  = '0;
      before_segment[i] = '0;
    end
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (init_busy_q == 1'b0);
    compare_all();
    lookups_on = 1'b1;

    for (int n = 0; n < ops_target; n++) begin
      // Mostly long runs of /12 to /16, a few shorter ones, now and then a /0 to
      // /3. In plm_ds the family is drawn for every command.
      kind = $urandom_range(99);
      family = DUAL_STACK ? $urandom_range(1) : 0;
      if ($urandom_range(9) == 0) len = $urandom_range(SEG_BITS, min_len);
      else len = $urandom_range(SEG_BITS, 12);
      if (n % 97 == 0) len = $urandom_range(3);
      value = (len == 0) ? 0 : $urandom_range((1 << len) - 1);
      if (kind >= INSERT_PCT && routes[family][len].num() != 0 && $urandom_range(3) != 0) begin
        int unsigned pick;
        int unsigned index;
        pick  = $urandom_range(routes[family][len].num() - 1);
        index = 0;
        foreach (routes[family][len][k]) begin
          if (index == pick) value = k;
          index++;
        end
      end
      nh = NH_W'($urandom);
      if (kind < INSERT_PCT) opcode = 3'(OP_INSERT);
      else if (kind < INSERT_PCT + DELETE_PCT) opcode = 3'(OP_DELETE);
      else opcode = 3'(OP_MODIFY);

      if (opcode == 3'(OP_INSERT)) want = routes[family][len].exists(value) ? ST_EXISTS : ST_OK;
      else want = routes[family][len].exists(value) ? ST_OK : ST_NOT_FOUND;

      // Segment after the command
      for (int i = 0; i < ENTRIES; i++) before_segment[i] = after_segment[i];
      if (want == ST_OK) begin
        if (opcode == 3'(OP_DELETE)) routes[family][len].delete(value);
        else routes[family][len][value] = nh;
      end
      range_first = family * SEG_DEPTH + ((len == 0) ? 0 : value << (SEG_BITS - len));
      range_last  = range_first + (1 << (SEG_BITS - len)) - 1;
      for (int unsigned i = range_first; i <= range_last; i++) begin
        after_segment[i] = longest(family, i % SEG_DEPTH);
      end

      op_active = 1'b1;
      run_op(opcode, family, len, value, nh, status);
      op_active = 1'b0;
      ops_done++;
      statuses[status]++;
      if (status != want) begin
        fail($sformatf(
             "op %0d family %0d /%0d %0h answered status %0d, want %0d",
             opcode,
             family,
             len,
             value,
             status,
             want
             ));
      end
      wait_advances(DEPTH + 2);
      for (int i = range_first; i <= range_last; i++) before_segment[i] = after_segment[i];
      compare_all();
      if (errors > MAX_REPORTED) break;
    end

    lookups_on = 1'b0;
    $display("%0d commands: %0d ok, %0d exists, %0d not found, %0d lookups checked", ops_done,
             statuses[ST_OK], statuses[ST_EXISTS], statuses[ST_NOT_FOUND], checked);
    if (checked == 0) fail("no lookup checked");
    if (errors == 0) $display("PASS tb_expand: %0d commands in %0d cycles", ops_done, cycles);
    else $display("FAIL tb_expand: %0d errors", errors);
    $finish;
  end

endmodule
