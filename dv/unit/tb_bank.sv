// Unit testbench for plm_update_bank with plm_hash_probe
module tb_bank;
  import plm_pkg::*;

  parameter int unsigned BUCKETS = 8;

  localparam int unsigned ADDR_W = $clog2(BUCKETS);
  localparam int unsigned COUNT_W = $clog2(2 * BUCKET_WAYS * BUCKETS + 1);
  localparam int unsigned PORTS = 2 * V4_BANKS;
  localparam int unsigned DEPTH = ST_RESOLVE;
  localparam int unsigned OP_TIMEOUT = 5000;
  localparam int unsigned INSERT_PCT = 55;
  localparam int unsigned REMOVE_PCT = 30;
  localparam int unsigned MAX_REPORTED = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_gate_if gate ();
  plm_cand_if cand ();
  plm_bank_op_if op ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(V4_BUCKET_W)
  ) bank_mem[PORTS] ();
  plm_stash_if stash[V4_BANKS] ();

  logic sweep_busy;
  logic [V4_BANKS-1:0][COUNT_W-1:0] bank_entries;
  logic [V4_BANKS-1:0][STASH_IDX_W:0] stash_used;
  logic [PORTS-1:0] port_write;
  logic [V4_BANKS-1:0] stash_write;

  plm_hash_probe #(
      .BANK_BUCKETS(BUCKETS)
  ) u_probe (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe),
      .lookup   (lookup),
      .gate     (gate),
      .bank_port(bank_mem),
      .stash    (stash),
      .cand     (cand)
  );

  plm_update_bank #(
      .BANK_BUCKETS(BUCKETS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .op          (op),
      .bank_port   (bank_mem),
      .stash       (stash),
      .sweep_busy  (sweep_busy),
      .bank_entries(bank_entries)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign port_write[p] = bank_mem[p].slot && bank_mem[p].req && bank_mem[p].write;
  end

  for (genvar b = 0; b < V4_BANKS; b++) begin : g_stash
    assign stash_used[b]  = stash[b].used;
    assign stash_write[b] = stash[b].write;
  end

  // Knobs
  int seed = 1;
  int ops_target = 4000;
  int advance_pct = 75;
  int lookup_pct = 90;
  int only_bank = -1;
  int fill_target = 0;
  int max_cycles = 4000000;
  int min_moves = 0;
  int min_stash = 0;
  int min_full = 0;

  // Front end: slot phases, lookups and their bank hashes
  logic advance_q;
  logic advance_next_q;
  logic [1:0] phase_q;
  logic init_busy_q;
  lookup_t stage1_q;
  v4_hashes_t hashes2_q;
  int stage_id[1:DEPTH];
  bit lookups_on = 1'b0;

  assign pipe.advance = advance_q;
  assign pipe.output_ready = advance_next_q;
  assign pipe.phase = phase_q;
  assign pipe.init_busy = init_busy_q;
  assign pipe.accept_count = '0;
  assign pipe.retire_count = '0;
  assign lookup.stage1 = stage1_q;
  assign lookup.hashes2 = hashes2_q;
  assign gate.enable = '1;

  // Reference: the table after every finished op, and a log of every op
  typedef logic [NH_W-1:0] table_t[logic [V4_KEY_W-1:0]];

  typedef struct {
    int unsigned bank;
    logic [V4_KEY_W-1:0] key;
    bit before_present;
    logic [NH_W-1:0] before_nh;
    bit after_present;
    logic [NH_W-1:0] after_nh;
  } change_t;

  typedef struct {
    logic [V4_KEY_W-1:0] addr;
    int first_state;
  } probe_t;

  table_t model[V4_BANKS];
  change_t changes[$];
  int ops_done = 0;
  bit op_active = 1'b0;
  int unsigned active_bank;
  logic [V4_KEY_W-1:0] active_key;

  probe_t probes[int];
  int next_probe = 0;

  // Lookups that matched only the state after the op in flight
  int after_only[$];

  int errors = 0;
  longint cycles = 0;
  longint checked = 0;
  longint split_cycles = 0;
  int inserts = 0;
  int fulls = 0;
  int stash_places = 0;
  int move_writes = 0;
  int longest_chain = 0;
  int stash_level[0:MAX_CUCKOO_MOVES];

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at cycle %0d: %s", cycles, message);
  endfunction

  // Value of one key in state m, which is the table after the first m ops.
  // State ops_done + 1 is the table after the op in flight.
  function automatic bit value_at(int unsigned bank, logic [V4_KEY_W-1:0] key, int m,
                                  output logic [NH_W-1:0] nh);
    for (int k = m; k < ops_done; k++) begin
      if (changes[k].bank == bank && changes[k].key == key) begin
        nh = changes[k].before_nh;
        return changes[k].before_present;
      end
    end
    if (m == ops_done + 1 && op_active) begin
      if (changes[ops_done].bank == bank && changes[ops_done].key == key) begin
        nh = changes[ops_done].after_nh;
        return changes[ops_done].after_present;
      end
    end
    if (model[bank].exists(key)) begin
      nh = model[bank][key];
      return 1'b1;
    end
    nh = '0;
    return 1'b0;
  endfunction

  function automatic cand_t longest_at(logic [V4_KEY_W-1:0] addr, int m);
    cand_t best;
    logic [NH_W-1:0] nh;
    best = '0;
    for (int b = 0; b < V4_BANKS; b++) begin
      if (value_at(b, v4_mask(addr, V4_BANK_FIRST_LEN + b), m, nh)) begin
        best.hit = 1'b1;
        best.len = LEN_W'(V4_BANK_FIRST_LEN + b);
        best.nh  = nh;
      end
    end
    return best;
  endfunction

  // Keys share their middle bits, so one address matches several banks
  function automatic logic [V4_KEY_W-1:0] random_address();
    if (only_bank >= 0) return $urandom;
    return {6'($urandom_range(63)), 18'h2a5c3, 8'($urandom)};
  endfunction

  function automatic logic [V4_KEY_W-1:0] stored_key(int unsigned bank);
    int unsigned pick;
    int unsigned index;
    logic [V4_KEY_W-1:0] key;
    pick  = $urandom_range(model[bank].num() - 1);
    index = 0;
    key   = '0;
    foreach (model[bank][k]) begin
      if (index == pick) key = k;
      index++;
    end
    return key;
  endfunction

  function automatic logic [V4_KEY_W-1:0] lookup_address();
    int unsigned bank;
    bank = (only_bank >= 0) ? only_bank : $urandom_range(V4_BANKS - 1);
    if (model[bank].num() != 0 && $urandom_range(3) != 0) begin
      return stored_key(bank) | (V4_KEY_W'($urandom) >> (V4_BANK_FIRST_LEN + bank));
    end
    return random_address();
  endfunction

  // Front end
  always @(posedge clk) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
      advance_next_q <= 1'b0;
      phase_q <= '0;
      init_busy_q <= 1'b1;
      stage1_q <= '0;
      hashes2_q <= '0;
      for (int s = 1; s <= DEPTH; s++) stage_id[s] <= -1;
    end else begin
      // The RAMs' advance copies load the output-ready term a cycle ahead
      advance_q   <= advance_next_q;
      advance_next_q <= $urandom_range(99) < advance_pct;
      init_busy_q <= sweep_busy;
      if (advance_q) begin
        phase_q <= phase_q + 1'b1;
        for (int s = 2; s <= DEPTH; s++) stage_id[s] <= stage_id[s-1];
        for (int b = 0; b < V4_BANKS; b++) begin
          for (int s = 0; s < 2; s++) begin
            hashes2_q[b][s] <=
                v4_bank_hash(b, s, v4_mask(stage1_q.key[KEY_W-1-:V4_KEY_W], V4_BANK_FIRST_LEN + b));
          end
        end

        if (phase_q != SLOT_ACCEPT_PHASE && !init_busy_q && lookups_on && $urandom_range(
                99
            ) < lookup_pct) begin
          probe_t probe;
          probe.addr = lookup_address();
          probe.first_state = ops_done;
          probes[next_probe] = probe;
          stage1_q.valid <= 1'b1;
          stage1_q.key <= {probe.addr, (KEY_W - V4_KEY_W)'(0)};
          stage_id[1] <= next_probe;
          next_probe++;
        end else begin
          stage1_q.valid <= 1'b0;
          stage_id[1] <= -1;
        end
      end
    end
  end

  // Lookup check in the resolve stage, against every state the lookup overlapped
  always @(negedge clk) begin
    if (rst_n && advance_q && stage_id[DEPTH] >= 0) begin
      probe_t probe;
      bit before_ok;
      bit after_ok;
      int last;
      cand_t want;
      probe = probes[stage_id[DEPTH]];
      before_ok = 1'b0;
      after_ok = 1'b0;
      for (int m = probe.first_state; m <= ops_done; m++) begin
        if (longest_at(probe.addr, m) == cand.cand) before_ok = 1'b1;
      end
      if (op_active && longest_at(probe.addr, ops_done + 1) == cand.cand) after_ok = 1'b1;

      if (!before_ok && after_ok) after_only.push_back(ops_done);
      if (!before_ok && !after_ok) begin
        last = ops_done + (op_active ? 1 : 0);
        want = longest_at(probe.addr, ops_done);
        fail($sformatf(
             "lookup %08h got %0d /%0d %0h, want %0d /%0d %0h (states %0d to %0d)",
             probe.addr,
             cand.cand.hit,
             cand.cand.len,
             cand.cand.nh,
             want.hit,
             want.len,
             want.nh,
             probe.first_state,
             last
             ));
      end
      checked++;
      probes.delete(stage_id[DEPTH]);
    end
  end

  // Placement: every stored key sits in one of its two buckets or in the stash.
  // While an op runs this is checked every cycle for its bank; at rest every
  // bank is checked for exactly one copy and for its counts.
  bit check_all = 1'b0;

  for (genvar b = 0; b < V4_BANKS; b++) begin : g_check
    always @(negedge clk) begin
      if (rst_n && !init_busy_q && (check_all || (op_active && active_bank == b))) begin
        int copies;
        int valid_total;
        logic [ADDR_W-1:0] index;
        v4_bucket_t word;

        foreach (model[b][key]) begin
          if (op_active && active_bank == b && key == active_key) continue;
          copies = 0;
          for (int s = 0; s < 2; s++) begin
            index = ADDR_W'(v4_bank_hash(b, s, key));
            word  = (s == 0) ? u_probe.g_bank[b].u_bank.g_sub[0].u_ram.g_pipelined.g_group[0].g_flops.mem[index]
                             : u_probe.g_bank[b].u_bank.g_sub[1].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
            for (int w = 0; w < BUCKET_WAYS; w++) begin
              if (word[w].valid && word[w].key == key) begin
                copies++;
                if (word[w].nh != model[b][key]) begin
                  fail($sformatf(
                       "bank %0d key %08h holds next hop %0h, want %0h",
                       b,
                       key,
                       word[w].nh,
                       model[b][key]
                       ));
                end
              end
            end
          end
          for (int e = 0; e < STASH_DEPTH; e++) begin
            if (u_probe.g_bank[b].u_bank.stash_valid_q[e]
                && u_probe.g_bank[b].u_bank.stash_key_q[e] == key) begin
              copies++;
            end
          end

          if (copies == 0)
            fail($sformatf("bank %0d key %08h in neither bucket nor the stash", b, key));
          if (copies > 1) split_cycles++;
          if (check_all && copies != 1) begin
            fail($sformatf("bank %0d key %08h held %0d times at rest", b, key, copies));
          end
        end

        if (check_all) begin
          valid_total = 0;
          for (int i = 0; i < BUCKETS; i++) begin
            for (int w = 0; w < BUCKET_WAYS; w++) begin
              word = u_probe.g_bank[b].u_bank.g_sub[0].u_ram.g_pipelined.g_group[0].g_flops.mem[i];
              if (word[w].valid) valid_total++;
              word = u_probe.g_bank[b].u_bank.g_sub[1].u_ram.g_pipelined.g_group[0].g_flops.mem[i];
              if (word[w].valid) valid_total++;
            end
          end
          if (valid_total != int'(bank_entries[b])) begin
            fail($sformatf(
                 "bank %0d holds %0d bucket entries, its count says %0d",
                 b,
                 valid_total,
                 bank_entries[b]
                 ));
          end
          if (valid_total + int'(stash_used[b]) != model[b].num()) begin
            fail($sformatf(
                 "bank %0d holds %0d entries, reference %0d",
                 b,
                 valid_total + int'(stash_used[b]),
                 model[b].num()
                 ));
          end
        end
      end
    end
  end

  // Bucket writes and stash writes of the op in flight
  int op_writes;
  bit op_stash_write;
  int op_stash_level;

  always @(posedge clk) begin
    if (rst_n && op_active) begin
      op_writes <= op_writes + $countones(port_write);
      if (stash_write != '0) begin
        op_stash_write <= 1'b1;
        op_stash_level <= int'(u_dut.level_q);
      end
    end
  end

  // The stash answer must be there when the returned bucket words are, so an
  // advance in S_PROBE with the port idle is a lost advance
  longint probe_waits = 0;

  always @(posedge clk) begin
    if (rst_n && advance_q && u_dut.state_q.name() == "S_PROBE" && !u_dut.port_busy
        && !u_dut.stash_answer_all[u_dut.bank_q]) begin
      probe_waits++;
      fail($sformatf("bank %0d op waits in S_PROBE for the stash answer", u_dut.bank_q));
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) begin
      $display("FAIL tb_bank: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Op driver, holding req until done as the update engine does
  logic [NH_W-1:0] found_nh;

  task automatic run_op(logic [1:0] opcode, int unsigned bank, logic [V4_KEY_W-1:0] key,
                        logic [NH_W-1:0] nh, output bit found, output bit full);
    int waited;
    @(negedge clk);
    op_writes = 0;
    op_stash_write = 1'b0;
    op.req = 1'b1;
    op.op = opcode;
    op.bank = 3'(bank);
    op.key = key;
    op.data = nh;
    waited = 0;
    forever begin
      @(negedge clk);
      waited++;
      if (op.done && pipe.advance) break;
      if (waited > OP_TIMEOUT) begin
        $display("FAIL tb_bank: op %0d on bank %0d key %08h never finished", opcode, bank, key);
        $finish;
      end
    end
    found = op.found;
    found_nh = op.found_data;
    full = op.full;
    if (opcode != op.BANK_PLACE && full) fail($sformatf("op %0d answered bank full", opcode));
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

  task automatic check_at_rest();
    @(negedge clk);
    #1 check_all = 1'b1;
    @(negedge clk);
    #1 check_all = 1'b0;
  endtask

  task automatic begin_op(change_t change);
    changes.push_back(change);
    active_bank = change.bank;
    active_key  = change.key;
    op_active   = 1'b1;
  endtask

  // Close the op in flight. A lookup that matched only its after state must
  // not have seen an op that then left the table unchanged.
  task automatic end_op(bit applied);
    if (!applied) begin
      changes[ops_done].after_present = changes[ops_done].before_present;
      changes[ops_done].after_nh = changes[ops_done].before_nh;
      foreach (after_only[i]) begin
        if (after_only[i] == ops_done) begin
          fail($sformatf(
               "lookup saw bank %0d key %08h from a place that answered bank full",
               changes[ops_done].bank,
               changes[ops_done].key
               ));
        end
      end
    end
    after_only.delete();
    op_active = 1'b0;
    ops_done++;

    // Random gaps, so lookups span several ops
    if ($urandom_range(3) == 0) wait_advances($urandom_range(DEPTH + 2));
    check_at_rest();
  endtask

  // GF(2) rank of up to 32 vectors of up to 32 bits
  function automatic int unsigned rank_of(logic [31:0] vectors[$]);
    logic [31:0] basis[32];
    int unsigned rank;
    foreach (basis[b]) basis[b] = '0;
    rank = 0;
    foreach (vectors[v]) begin
      logic [31:0] vector = vectors[v];
      for (int b = 31; b >= 0; b--) begin
        if (vector[b]) begin
          if (basis[b] == '0) begin
            basis[b] = vector;
            rank++;
            break;
          end
          vector = vector ^ basis[b];
        end
      end
    end
    return rank;
  endfunction

  // Every run of w consecutive key bits of a sub-table must give w independent
  // index bits, and every run of 2w both index halves of a bank together
  task automatic check_h3_rows();
    int unsigned windows;
    windows = 0;
    for (int unsigned group = GROUP_V4; group <= GROUP_LINK; group++) begin
      int unsigned width = h3_index_w(group);
      int unsigned key_bits = h3_key_bits(group);
      logic [31:0] mask = (32'd1 << width) - 1;
      for (int unsigned bank = 0; bank < h3_sub_tables(group) / 2; bank++) begin
        for (int unsigned first = 0; first + width <= key_bits; first++) begin
          for (int unsigned sub = 0; sub < 2; sub++) begin
            logic [31:0] rows[$];
            for (int unsigned i = first; i < first + width; i++) begin
              rows.push_back(32'(H3_TABLE[h3_row(group, bank, sub, i)]) & mask);
            end
            windows++;
            if (rank_of(rows) != width) begin
              fail($sformatf("H3 group %0d bank %0d sub %0d: key bits from %0d dependent", group,
                             bank, sub, first));
            end
          end
          if (first + 2 * width <= key_bits) begin
            logic [31:0] pairs[$];
            for (int unsigned i = first; i < first + 2 * width; i++) begin
              logic [31:0] index0 = 32'(H3_TABLE[h3_row(group, bank, 0, i)]) & mask;
              logic [31:0] index1 = 32'(H3_TABLE[h3_row(group, bank, 1, i)]) & mask;
              pairs.push_back((index1 << width) | index0);
            end
            windows++;
            if (rank_of(pairs) != 2 * width) begin
              fail($sformatf("H3 group %0d bank %0d: key bits from %0d give dependent pairs", group,
                             bank, first));
            end
          end
        end
      end
    end
    $display("H3 rows: %0d windows checked", windows);
  endtask

  initial begin
    bit found;
    bit full;
    int unsigned bank;
    logic [V4_KEY_W-1:0] key;
    logic [NH_W-1:0] nh;
    int unsigned kind;
    change_t change;

    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    void'($value$plusargs("ops=%d", ops_target));
    void'($value$plusargs("advance_pct=%d", advance_pct));
    void'($value$plusargs("lookup_pct=%d", lookup_pct));
    void'($value$plusargs("only_bank=%d", only_bank));
    void'($value$plusargs("fill=%d", fill_target));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("min_moves=%d", min_moves));
    void'($value$plusargs("min_stash=%d", min_stash));
    void'($value$plusargs("min_full=%d", min_full));
    foreach (stash_level[l]) stash_level[l] = 0;
    check_h3_rows();

    op.req  = 1'b0;
    op.op   = '0;
    op.bank = '0;
    op.key  = '0;
    op.data = '0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (init_busy_q == 1'b0);
    lookups_on = 1'b1;

    for (int n = 0; n < ops_target; n++) begin
      bank = (only_bank >= 0) ? only_bank : $urandom_range(V4_BANKS - 1);
      kind = $urandom_range(99);
      if (model[bank].num() < fill_target) kind = 0;
      if (kind < INSERT_PCT || model[bank].num() == 0) begin
        key = v4_mask(random_address(), V4_BANK_FIRST_LEN + bank);
      end else begin
        key = stored_key(bank);
      end
      nh = NH_W'($urandom);

      // Find first, as the engine does
      change.bank = bank;
      change.key = key;
      change.before_present = model[bank].exists(key);
      change.before_nh = change.before_present ? model[bank][key] : '0;
      change.after_present = change.before_present;
      change.after_nh = change.before_nh;
      begin_op(change);
      run_op(op.BANK_FIND, bank, key, '0, found, full);
      if (found != change.before_present) begin
        fail($sformatf("find bank %0d key %08h found %0d", bank, key, found));
      end
      if (found_nh != change.before_nh) begin
        fail($sformatf("find bank %0d key %08h found next hop %0h, want %0h", bank, key, found_nh,
                       change.before_nh));
      end
      end_op(1'b1);

      if (kind < INSERT_PCT) begin
        if (change.before_present) continue;
        change.after_present = 1'b1;
        change.after_nh = nh;
        begin_op(change);
        run_op(op.BANK_PLACE, bank, key, nh, found, full);
        inserts++;
        if (op_writes > 1) begin
          move_writes += op_writes - 1;
          if (op_writes - 1 > longest_chain) longest_chain = op_writes - 1;
        end
        if (op_stash_write) begin
          stash_places++;
          stash_level[op_stash_level]++;
        end
        if (full) begin
          fulls++;
          if (stash_used[bank] != (STASH_IDX_W + 1)'(STASH_DEPTH)) begin
            fail($sformatf("bank %0d full with %0d stash entries used", bank, stash_used[bank]));
          end
          if (op_writes != 0 || op_stash_write)
            fail($sformatf("bank %0d full after a write", bank));
        end else begin
          if (op_writes + int'(op_stash_write) == 0)
            fail($sformatf("place into bank %0d wrote nothing", bank));
          model[bank][key] = nh;
        end
        end_op(!full);
      end else if (kind < INSERT_PCT + REMOVE_PCT) begin
        change.after_present = 1'b0;
        change.after_nh = '0;
        begin_op(change);
        run_op(op.BANK_REMOVE, bank, key, '0, found, full);
        if (found != change.before_present) begin
          fail($sformatf("remove bank %0d key %08h found %0d", bank, key, found));
        end
        if (model[bank].exists(key)) model[bank].delete(key);
        end_op(1'b1);
      end else begin
        if (change.before_present) change.after_nh = nh;
        begin_op(change);
        run_op(op.BANK_MODIFY, bank, key, nh, found, full);
        if (found != change.before_present) begin
          fail($sformatf("modify bank %0d key %08h found %0d", bank, key, found));
        end
        if (model[bank].exists(key)) model[bank][key] = nh;
        end_op(1'b1);
      end
      if (errors > MAX_REPORTED) break;
    end

    lookups_on = 1'b0;
    wait_advances(DEPTH + 2);
    for (int b = 0; b < V4_BANKS; b++) begin
      $display("bank %0d: %0d entries, %0d in buckets, %0d in the stash", b, model[b].num(),
               bank_entries[b], stash_used[b]);
    end
    $display("%0d inserts, %0d move writes (longest chain %0d), %0d to the stash, %0d bank full",
             inserts, move_writes, longest_chain, stash_places, fulls);
    for (int l = 0; l <= MAX_CUCKOO_MOVES; l++) begin
      $display("stash places after a walk to level %0d: %0d", l, stash_level[l]);
    end
    $display("%0d lookups checked, %0d cycles with a key in two places", checked, split_cycles);
    $display("%0d advances waiting in S_PROBE for the stash answer", probe_waits);

    if (checked == 0) fail("no lookup checked");
    if (move_writes < min_moves)
      fail($sformatf("%0d move writes, want at least %0d", move_writes, min_moves));
    if (stash_places < min_stash)
      fail($sformatf("%0d stash places, want at least %0d", stash_places, min_stash));
    if (fulls < min_full)
      fail($sformatf("%0d bank full answers, want at least %0d", fulls, min_full));
    if (errors == 0) $display("PASS tb_bank: %0d ops in %0d cycles", ops_done, cycles);
    else $display("FAIL tb_bank: %0d errors", errors);
    $finish;
  end

endmodule
