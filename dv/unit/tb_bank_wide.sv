// Unit testbench for plm_update_bank in the wide groups, against slot-port
// RAM and stash models
module tb_bank_wide;
  import plm_pkg::*;

  parameter int unsigned GROUP = GROUP_LINK;
  parameter int unsigned BUCKETS = 4;

  localparam int unsigned BANKS =
      (GROUP == GROUP_ROOT) ? 1 : (GROUP == GROUP_LINK) ? LINK_SLOTS :
      (GROUP == GROUP_V6) ? V6_BANKS : V4_BANKS;
  localparam int unsigned KEY_BITS =
      (GROUP == GROUP_ROOT) ? ROOT_KEY_W : (GROUP == GROUP_LINK) ? LINK_KEY_W :
      (GROUP == GROUP_V6) ? V6_BANK_KEY_W : V4_KEY_W;
  localparam int unsigned DATA_BITS = (GROUP == GROUP_ROOT) ? ROOT_DATA_W : NH_W;
  localparam int unsigned ENTRY_W = 1 + KEY_BITS + DATA_BITS;
  localparam int unsigned WORD_W = BUCKET_WAYS * ENTRY_W;
  localparam int unsigned ADDR_W = $clog2(BUCKETS);
  localparam int unsigned COUNT_W = $clog2(2 * BUCKET_WAYS * BUCKETS + 1);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PORTS = 2 * BANKS;
  localparam logic [1:0] SLOT_PHASE = 2'd2;
  localparam int unsigned OP_TIMEOUT = 5000;
  localparam int unsigned MAX_REPORTED = 20;

  typedef logic [KEY_BITS-1:0] key_t;
  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [WORD_W-1:0] word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  plm_pipe_if pipe ();
  plm_bank_op_if #(
      .BANKS    (BANKS),
      .KEY_BITS (KEY_BITS),
      .DATA_BITS(DATA_BITS)
  ) op ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(WORD_W)
  ) bank_mem[PORTS] ();
  plm_stash_if #(
      .KEY_BITS (KEY_BITS),
      .DATA_BITS(DATA_BITS)
  ) stash[BANKS] ();

  logic sweep_busy;
  logic [BANKS-1:0][COUNT_W-1:0] bank_entries;

  plm_update_bank #(
      .GROUP       (GROUP),
      .BANKS       (BANKS),
      .KEY_BITS    (KEY_BITS),
      .DATA_BITS   (DATA_BITS),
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

  // Knobs
  int seed = 1;
  int ops_target = 3000;
  int advance_pct = 75;
  int only_bank = -1;
  int fill_target = 0;
  int max_cycles = 4000000;
  int min_moves = 0;
  int min_stash = 0;
  int min_full = 0;
  int min_stash_ops = 0;

  // Pipeline control
  logic advance_q;
  logic advance_next_q;
  logic [1:0] phase_q;
  logic init_busy_q;
  longint cycles = 0;
  longint sweep_advances = 0;

  assign pipe.advance = advance_q;
  assign pipe.output_ready = advance_next_q;
  assign pipe.phase = phase_q;
  assign pipe.init_busy = init_busy_q;
  assign pipe.accept_count = '0;
  assign pipe.retire_count = '0;

  always @(posedge clk) begin
    cycles++;
    if (!rst_n) begin
      advance_q   <= 1'b0;
      advance_next_q <= 1'b0;
      phase_q     <= '0;
      init_busy_q <= 1'b1;
    end else begin
      // The RAMs' advance copies load the output-ready term a cycle ahead
      advance_q   <= advance_next_q;
      advance_next_q <= $urandom_range(99) < advance_pct;
      init_busy_q <= sweep_busy;
      if (advance_q) phase_q <= phase_q + 1'b1;
      if (advance_q && sweep_busy) sweep_advances++;
    end
  end

  // Bucket RAMs behind the slot ports. A read returns LAT_BANK advances after
  // its slot, and in the other advancing cycles the output moves on to the
  // word of a lookup at a random address or to zero, as the probe's RAM does,
  // so read data is good only in the advancing cycle that returns it.
  word_t mem[BANKS][2][BUCKETS];
  word_t rdata_q[PORTS][LAT_BANK];
  bit read_pending_q[PORTS][LAT_BANK];
  logic slot;
  logic [PORTS-1:0] port_write;

  assign slot = advance_q && (init_busy_q || phase_q == SLOT_PHASE);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign bank_mem[p].slot = slot;
    assign bank_mem[p].rvalid = read_pending_q[p][LAT_BANK-1] && advance_q;
    assign bank_mem[p].rdata = rdata_q[p][LAT_BANK-1];
    assign port_write[p] = slot && bank_mem[p].req && bank_mem[p].write;

    always @(posedge clk) begin
      if (!rst_n) begin
        for (int stage = 0; stage < LAT_BANK; stage++) read_pending_q[p][stage] <= 1'b0;
      end else if (advance_q) begin
        read_pending_q[p][0] <= slot && bank_mem[p].req && !bank_mem[p].write;
        for (int stage = 1; stage < LAT_BANK; stage++) begin
          read_pending_q[p][stage] <= read_pending_q[p][stage-1];
          rdata_q[p][stage] <= rdata_q[p][stage-1];
        end
        if (slot && bank_mem[p].req) begin
          if (bank_mem[p].write) mem[p/2][p%2][bank_mem[p].addr] <= bank_mem[p].wdata;
          rdata_q[p][0] <= bank_mem[p].write ? '0 : mem[p/2][p%2][bank_mem[p].addr];
        end else if ($urandom_range(1) == 0) begin
          rdata_q[p][0] <= mem[p/2][p%2][$urandom_range(BUCKETS-1)];
        end else begin
          rdata_q[p][0] <= '0;
        end
      end
    end
  end

  // Stash model, the lowest matching or free entry first. A bank answers a
  // query while its compare stage holds no lookup, and holds that answer for
  // one advance unless the stash is written. The model takes the worst case,
  // a lookup in every cycle but the slot, so it answers in the slot's bubble
  // LAT_BANK advances after the slot and in the advance after, and gives noise
  // in every other cycle.
  logic stash_free_stage;
  logic [63:0] stash_noise_q;

  assign stash_free_stage = phase_q == SLOT_PHASE + 2'(LAT_BANK);

  always @(posedge clk) stash_noise_q <= {$urandom, $urandom};

  bit stash_valid[BANKS][STASH_DEPTH];
  key_t stash_key[BANKS][STASH_DEPTH];
  data_t stash_data[BANKS][STASH_DEPTH];
  logic [BANKS-1:0] stash_write;
  logic [BANKS-1:0][STASH_IDX_W:0] stash_used;
  logic [BANKS-1:0] live_hit;
  logic [BANKS-1:0][STASH_IDX_W-1:0] live_index;
  data_t [BANKS-1:0] live_data;
  logic [BANKS-1:0] held_q;
  logic [BANKS-1:0] held_hit_q;
  logic [BANKS-1:0][STASH_IDX_W-1:0] held_index_q;
  data_t [BANKS-1:0] held_data_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_stash
    assign stash_write[b] = stash[b].write && advance_q;
    assign stash_used[b]  = stash[b].used;

    always_comb begin
      live_hit[b] = 1'b0;
      live_index[b] = '0;
      live_data[b] = '0;
      stash[b].free_found = 1'b0;
      stash[b].free_index = '0;
      stash[b].used = '0;
      for (int e = STASH_DEPTH - 1; e >= 0; e--) begin
        if (stash_valid[b][e] && stash_key[b][e] == stash[b].query_key) begin
          live_hit[b]   = 1'b1;
          live_index[b] = STASH_IDX_W'(e);
          live_data[b]  = stash_data[b][e];
        end
        if (!stash_valid[b][e]) begin
          stash[b].free_found = 1'b1;
          stash[b].free_index = STASH_IDX_W'(e);
        end
        if (stash_valid[b][e]) stash[b].used = stash[b].used + 1'b1;
      end

      if (stash_free_stage) begin
        stash[b].query_valid = 1'b1;
        stash[b].query_hit = live_hit[b];
        stash[b].query_index = live_index[b];
        stash[b].query_data = live_data[b];
      end else if (held_q[b]) begin
        stash[b].query_valid = 1'b1;
        stash[b].query_hit = held_hit_q[b];
        stash[b].query_index = held_index_q[b];
        stash[b].query_data = held_data_q[b];
      end else begin
        stash[b].query_valid = 1'b0;
        stash[b].query_hit = stash_noise_q[0];
        stash[b].query_index = stash_noise_q[1+:STASH_IDX_W];
        stash[b].query_data = DATA_BITS'(stash_noise_q[63:8]);
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        held_q[b] <= 1'b0;
      end else if (advance_q) begin
        held_q[b] <= stash_free_stage && !stash_write[b];
        if (stash_free_stage) begin
          held_hit_q[b]   <= live_hit[b];
          held_index_q[b] <= live_index[b];
          held_data_q[b]  <= live_data[b];
        end
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        for (int e = 0; e < STASH_DEPTH; e++) stash_valid[b][e] <= 1'b0;
      end else if (stash_write[b]) begin
        stash_valid[b][stash[b].write_index] <= stash[b].write_valid;
        stash_key[b][stash[b].write_index]   <= stash[b].write_key;
        stash_data[b][stash[b].write_index]  <= stash[b].write_data;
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

  // Entry w of a bucket word, sliced by hand from the documented layout
  function automatic bit entry_valid(word_t word, int w);
    return word[w*ENTRY_W+ENTRY_W-1];
  endfunction

  function automatic key_t entry_key(word_t word, int w);
    return word[w*ENTRY_W+DATA_BITS+:KEY_BITS];
  endfunction

  function automatic data_t entry_data(word_t word, int w);
    return word[w*ENTRY_W+:DATA_BITS];
  endfunction

  function automatic logic [ADDR_W-1:0] home(int unsigned bank, int unsigned sub, key_t key);
    return ADDR_W'(bank_hash(GROUP, bank, sub, KEY_BITS, LINK_KEY_W'(key)));
  endfunction

  // Reference table and statistics
  typedef data_t table_t[key_t];

  table_t model[BANKS];
  int errors = 0;
  int ops_done = 0;
  int inserts = 0;
  int fulls = 0;
  int stash_places = 0;
  int move_writes = 0;
  int longest_chain = 0;
  int stash_ops = 0;
  int finds_hit = 0;
  longint split_cycles = 0;
  bit op_active = 1'b0;
  int unsigned active_bank;
  key_t active_key;
  bit check_all = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at cycle %0d: %s", cycles, message);
  endfunction

  function automatic bit in_stash(int unsigned bank, key_t key);
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (stash_valid[bank][e] && stash_key[bank][e] == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Keys of a group, masked as the callers mask them. Link keys use only a
  // few address patterns so that equal addresses meet with several lengths.
  function automatic key_t random_key(int unsigned bank);
    key_t key;
    unique case (GROUP)
      GROUP_LINK: begin
        logic [KEY_W-1:0] address;
        int unsigned len;
        address = {$urandom, $urandom, $urandom, $urandom};
        if ($urandom_range(3) == 0) address[KEY_W-1-:64] = 64'h2001_0db8_0000_0042;
        len = LINK_FIRST_LEN + $urandom_range(KEY_W - LINK_FIRST_LEN);
        key = key_t'({key_mask(address, len), LEN_W'(len)});
      end
      GROUP_V6: begin
        key = key_t'({$urandom, $urandom});
        key = key & ~(key_t'({KEY_BITS{1'b1}}) >> (V6_BANK_FIRST_LEN + bank));
      end
      GROUP_V4: key = key_t'(v4_mask($urandom, V4_BANK_FIRST_LEN + bank));
      default:  key = key_t'($urandom);
    endcase
    return key;
  endfunction

  function automatic data_t random_data();
    return data_t'({$urandom, $urandom});
  endfunction

  function automatic key_t stored_key(int unsigned bank);
    int unsigned pick;
    int unsigned index;
    key_t key;
    pick  = $urandom_range(model[bank].num() - 1);
    index = 0;
    key   = '0;
    foreach (model[bank][k]) begin
      if (index == pick) key = k;
      index++;
    end
    return key;
  endfunction

  // Placement: every stored key sits in one of its two buckets or in the
  // stash with its own data. While an op runs this is checked every cycle for
  // its bank. At rest every bank is checked for exactly one copy, for its
  // bucket count and for stray entries.
  for (genvar b = 0; b < BANKS; b++) begin : g_check
    always @(negedge clk) begin
      if (rst_n && !init_busy_q && (check_all || (op_active && active_bank == b))) begin
        int copies;
        int valid_total;
        int stash_total;
        word_t word;

        foreach (model[b][key]) begin
          if (op_active && active_bank == b && key == active_key) continue;
          copies = 0;
          for (int s = 0; s < 2; s++) begin
            word = mem[b][s][home(b, s, key)];
            for (int w = 0; w < BUCKET_WAYS; w++) begin
              if (entry_valid(word, w) && entry_key(word, w) == key) begin
                copies++;
                if (entry_data(word, w) != model[b][key]) begin
                  fail($sformatf(
                       "bank %0d key %h holds data %h, want %h",
                       b,
                       key,
                       entry_data(
                           word, w
                       ),
                       model[b][key]
                       ));
                end
              end
            end
          end
          for (int e = 0; e < STASH_DEPTH; e++) begin
            if (stash_valid[b][e] && stash_key[b][e] == key) begin
              copies++;
              if (stash_data[b][e] != model[b][key]) begin
                fail($sformatf(
                     "bank %0d key %h holds data %h in the stash, want %h",
                     b,
                     key,
                     stash_data[b][e],
                     model[b][key]
                     ));
              end
            end
          end

          if (copies == 0)
            fail($sformatf("bank %0d key %h in neither bucket nor the stash", b, key));
          if (copies > 1) split_cycles++;
          if (check_all && copies != 1) begin
            fail($sformatf("bank %0d key %h held %0d times at rest", b, key, copies));
          end
        end

        if (check_all) begin
          valid_total = 0;
          for (int s = 0; s < 2; s++) begin
            for (int i = 0; i < int'(BUCKETS); i++) begin
              for (int w = 0; w < BUCKET_WAYS; w++) begin
                if (entry_valid(mem[b][s][i], w)) begin
                  valid_total++;
                  if (home(b, s, entry_key(mem[b][s][i], w)) != ADDR_W'(i)) begin
                    fail($sformatf(
                         "bank %0d sub-table %0d bucket %0d holds key %h of another bucket",
                         b,
                         s,
                         i,
                         entry_key(
                             mem[b][s][i], w
                         )
                         ));
                  end
                end
              end
            end
          end
          stash_total = 0;
          for (int e = 0; e < STASH_DEPTH; e++) stash_total += int'(stash_valid[b][e]);
          if (valid_total != int'(bank_entries[b])) begin
            fail($sformatf(
                 "bank %0d holds %0d bucket entries, its count says %0d",
                 b,
                 valid_total,
                 bank_entries[b]
                 ));
          end
          if (valid_total + stash_total != model[b].num()) begin
            fail($sformatf(
                 "bank %0d holds %0d entries, reference %0d",
                 b,
                 valid_total + stash_total,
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

  always @(posedge clk) begin
    if (rst_n && op_active) begin
      op_writes <= op_writes + $countones(port_write);
      if (stash_write != '0) op_stash_write <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cycles > max_cycles) begin
      $display("FAIL tb_bank_wide: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Op driver, holding req until done as the update engine does
  task automatic run_op(logic [1:0] opcode, int unsigned bank, key_t key, data_t data,
                        output bit found, output data_t found_data, output bit full);
    int waited;
    @(negedge clk);
    op_writes = 0;
    op_stash_write = 1'b0;
    active_bank = bank;
    active_key = key;
    op_active = 1'b1;
    op.req = 1'b1;
    op.op = opcode;
    op.bank = BANK_W'(bank);
    op.key = key;
    op.data = data;
    waited = 0;
    forever begin
      @(negedge clk);
      waited++;
      if (op.done && pipe.advance) break;
      if (waited > OP_TIMEOUT) begin
        $display("FAIL tb_bank_wide: op %0d on bank %0d key %h never finished", opcode, bank, key);
        $finish;
      end
    end
    found = op.found;
    found_data = op.found_data;
    full = op.full;
    if (opcode != op.BANK_PLACE && full) fail($sformatf("op %0d answered bank full", opcode));
    @(posedge clk);
    #1 op.req = 1'b0;
  endtask

  task automatic check_at_rest();
    op_active = 1'b0;
    ops_done++;
    if ($urandom_range(3) == 0) repeat ($urandom_range(8)) @(posedge clk);
    @(negedge clk);
    #1 check_all = 1'b1;
    @(negedge clk);
    #1 check_all = 1'b0;
  endtask

  // The answer of a find, remove or modify against the reference
  task automatic check_found(string name, int unsigned bank, key_t key, bit found,
                             data_t found_data);
    bit present;
    present = model[bank].exists(key);
    if (found != present) fail($sformatf("%s bank %0d key %h found %0d", name, bank, key, found));
    if (present && found_data != model[bank][key]) begin
      fail(
          $sformatf(
          "%s bank %0d key %h found data %h, want %h", name, bank, key, found_data, model[bank][key]
          ));
    end
    if (!present && found_data != '0) begin
      fail($sformatf("%s bank %0d key %h not found with data %h", name, bank, key, found_data));
    end
  endtask

  // The RAM starts with junk, so only the sweep can empty it
  initial begin
    for (int b = 0; b < int'(BANKS); b++) begin
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < int'(BUCKETS); i++) begin
          for (int w = 0; w < WORD_W; w += 32) mem[b][s][i][w+:32] = $urandom;
        end
      end
    end
  end

  initial begin
    bit found;
    bit full;
    data_t found_data;
    int unsigned bank;
    int unsigned kind;
    key_t key;
    data_t data;
    bit stashed;

    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    void'($value$plusargs("ops=%d", ops_target));
    void'($value$plusargs("advance_pct=%d", advance_pct));
    void'($value$plusargs("only_bank=%d", only_bank));
    void'($value$plusargs("fill=%d", fill_target));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("min_moves=%d", min_moves));
    void'($value$plusargs("min_stash=%d", min_stash));
    void'($value$plusargs("min_full=%d", min_full));
    void'($value$plusargs("min_stash_ops=%d", min_stash_ops));

    op.req  = 1'b0;
    op.op   = '0;
    op.bank = '0;
    op.key  = '0;
    op.data = '0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (init_busy_q == 1'b0);

    // Sweep
    if (sweep_advances != longint'(BUCKETS)) begin
      fail($sformatf("sweep took %0d advancing cycles, want %0d", sweep_advances, BUCKETS));
    end
    for (int b = 0; b < int'(BANKS); b++) begin
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < int'(BUCKETS); i++) begin
          if (mem[b][s][i] != '0)
            fail($sformatf("bank %0d bucket %0d not cleared by the sweep", b, i));
        end
      end
    end

    for (int n = 0; n < ops_target; n++) begin
      bank = (only_bank >= 0) ? only_bank : $urandom_range(BANKS - 1);
      kind = $urandom_range(99);
      if (model[bank].num() < fill_target) kind = 0;
      if (kind < 50 || model[bank].num() == 0) key = random_key(bank);
      else key = stored_key(bank);
      data = random_data();
      stashed = in_stash(bank, key);

      // Find first, as the engine does
      run_op(op.BANK_FIND, bank, key, '0, found, found_data, full);
      check_found("find", bank, key, found, found_data);
      if (found) finds_hit++;
      check_at_rest();

      if (kind < 50) begin
        if (model[bank].exists(key)) continue;
        run_op(op.BANK_PLACE, bank, key, data, found, found_data, full);
        inserts++;
        if (op_writes > 1) begin
          move_writes += op_writes - 1;
          if (op_writes - 1 > longest_chain) longest_chain = op_writes - 1;
        end
        if (op_stash_write) stash_places++;
        if (full) begin
          fulls++;
          if (stash_used[bank] != (STASH_IDX_W + 1)'(STASH_DEPTH)) begin
            fail($sformatf("bank %0d full with %0d stash entries used", bank, stash_used[bank]));
          end
          if (op_writes != 0 || op_stash_write)
            fail($sformatf("bank %0d full after a write", bank));
        end else begin
          if (op_writes + int'(op_stash_write) == 0) begin
            fail($sformatf("place into bank %0d wrote nothing", bank));
          end
          model[bank][key] = data;
        end
        check_at_rest();
      end else if (kind < 75) begin
        run_op(op.BANK_REMOVE, bank, key, '0, found, found_data, full);
        check_found("remove", bank, key, found, found_data);
        if (stashed) stash_ops++;
        if (model[bank].exists(key)) model[bank].delete(key);
        check_at_rest();
      end else begin
        run_op(op.BANK_MODIFY, bank, key, data, found, found_data, full);
        check_found("modify", bank, key, found, found_data);
        if (stashed) stash_ops++;
        if (model[bank].exists(key)) model[bank][key] = data;
        check_at_rest();
      end
      if (errors > MAX_REPORTED) break;
    end

    for (int b = 0; b < int'(BANKS); b++) begin
      $display("bank %0d: %0d entries, %0d in buckets, %0d in the stash", b, model[b].num(),
               bank_entries[b], stash_used[b]);
    end
    $display("%0d inserts, %0d move writes (longest chain %0d), %0d to the stash, %0d bank full",
             inserts, move_writes, longest_chain, stash_places, fulls);
    $display("%0d finds hit, %0d stash removes or modifies, %0d cycles with a key in two places",
             finds_hit, stash_ops, split_cycles);
    $display("%0d advances waiting in S_PROBE for the stash answer", probe_waits);

    if (finds_hit == 0) fail("no find hit");
    if (move_writes < min_moves)
      fail($sformatf("%0d move writes, want at least %0d", move_writes, min_moves));
    if (stash_places < min_stash)
      fail($sformatf("%0d stash places, want at least %0d", stash_places, min_stash));
    if (fulls < min_full)
      fail($sformatf("%0d bank full answers, want at least %0d", fulls, min_full));
    if (stash_ops < min_stash_ops)
      fail($sformatf("%0d stash removes or modifies, want at least %0d", stash_ops, min_stash_ops));
    if (errors == 0) $display("PASS tb_bank_wide: %0d ops in %0d cycles", ops_done, cycles);
    else $display("FAIL tb_bank_wide: %0d errors", errors);
    $finish;
  end

endmodule
