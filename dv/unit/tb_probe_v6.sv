// Unit testbench for plm_hash_probe_v6
module tb_probe_v6;
  import plm_pkg::*;

  parameter int unsigned BUCKETS = 8;

  localparam int unsigned ADDR_W = $clog2(BUCKETS);
  localparam int unsigned DEPTH = DS_ST_RESOLVE;
  localparam int unsigned PART2_STAGE = DS_ST_QL1_ISSUE;
  localparam int unsigned MAX_REPORTED = 20;

  // Tables: IPv6 banks 0 to 15, the root hash, link banks 0 to 3
  localparam int unsigned TABLE_ROOT = V6_BANKS;
  localparam int unsigned TABLE_LINK = V6_BANKS + 1;
  localparam int unsigned TABLES = TABLE_LINK + LINK_SLOTS;
  localparam int unsigned V6_BUCKET_W = BUCKET_WAYS * V6_ENTRY_W;
  localparam int unsigned ROOT_BUCKET_W = BUCKET_WAYS * ROOT_ENTRY_W;
  localparam int unsigned LINK_BUCKET_W = BUCKET_WAYS * LINK_ENTRY_W;
  localparam int unsigned UNIVERSE = 4;
  localparam int unsigned LINK_LEN_CHOICES = 8;
  localparam logic [LINK_LEN_CHOICES-1:0][LEN_W-1:0] LINK_LENS = {
    8'd128, 8'd127, 8'd112, 8'd100, 8'd96, 8'd80, 8'd72, 8'd65
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_gate_if #(.BANKS(V6_BANKS)) gate ();
  plm_part2_if part2 ();
  plm_cand_if cand ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(V6_BUCKET_W)
  ) v6_mem[2*V6_BANKS] ();
  plm_stash_if #(
      .KEY_BITS (V6_BANK_KEY_W),
      .DATA_BITS(NH_W)
  ) v6_stash[V6_BANKS] ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(ROOT_BUCKET_W)
  ) root_mem[2] ();
  plm_stash_if #(
      .KEY_BITS (ROOT_KEY_W),
      .DATA_BITS(ROOT_DATA_W)
  ) root_stash[1] ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(LINK_BUCKET_W)
  ) link_mem[2*LINK_SLOTS] ();
  plm_stash_if #(
      .KEY_BITS (LINK_KEY_W),
      .DATA_BITS(NH_W)
  ) link_stash[LINK_SLOTS] ();

  plm_hash_probe_v6 #(
      .V6_BANK_BUCKETS(BUCKETS),
      .ROOT_BUCKETS   (BUCKETS),
      .LINK_BUCKETS   (BUCKETS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .lookup      (lookup),
      .gate        (gate),
      .part2       (part2),
      .v6_bank_port(v6_mem),
      .v6_stash    (v6_stash),
      .root_port   (root_mem),
      .root_stash  (root_stash),
      .link_port   (link_mem),
      .link_stash  (link_stash),
      .cand        (cand)
  );

  // Update side, one table word or stash entry per write. Port 2 * t + s is
  // sub-table s of table t.
  localparam int unsigned PORTS = 2 * TABLES;

  typedef struct {
    bit valid;
    logic [LINK_KEY_W-1:0] key;
    logic [ROOT_DATA_W-1:0] data;
  } entry_t;

  logic [PORTS-1:0] port_req;
  logic [PORTS-1:0][ADDR_W-1:0] port_addr;
  logic [PORTS-1:0][LINK_BUCKET_W-1:0] port_wdata;
  logic [PORTS-1:0] port_slot;
  logic [TABLES-1:0] stash_write;
  logic [STASH_IDX_W-1:0] stash_index;
  logic stash_valid;
  logic [LINK_KEY_W-1:0] stash_key;
  logic [ROOT_DATA_W-1:0] stash_data;

  for (genvar b = 0; b < V6_BANKS; b++) begin : g_v6
    for (genvar s = 0; s < 2; s++) begin : g_sub
      assign v6_mem[2*b+s].req = port_req[2*b+s];
      assign v6_mem[2*b+s].write = 1'b1;
      assign v6_mem[2*b+s].addr = port_addr[2*b+s];
      assign v6_mem[2*b+s].wdata = port_wdata[2*b+s][V6_BUCKET_W-1:0];
      assign port_slot[2*b+s] = v6_mem[2*b+s].slot;
    end
    assign v6_stash[b].query_key = '0;
    assign v6_stash[b].write = stash_write[b];
    assign v6_stash[b].write_index = stash_index;
    assign v6_stash[b].write_valid = stash_valid;
    assign v6_stash[b].write_key = stash_key[V6_BANK_KEY_W-1:0];
    assign v6_stash[b].write_data = stash_data[NH_W-1:0];
  end

  for (genvar s = 0; s < 2; s++) begin : g_root
    assign root_mem[s].req = port_req[2*TABLE_ROOT+s];
    assign root_mem[s].write = 1'b1;
    assign root_mem[s].addr = port_addr[2*TABLE_ROOT+s];
    assign root_mem[s].wdata = port_wdata[2*TABLE_ROOT+s][ROOT_BUCKET_W-1:0];
    assign port_slot[2*TABLE_ROOT+s] = root_mem[s].slot;
  end

  assign root_stash[0].query_key = '0;
  assign root_stash[0].write = stash_write[TABLE_ROOT];
  assign root_stash[0].write_index = stash_index;
  assign root_stash[0].write_valid = stash_valid;
  assign root_stash[0].write_key = stash_key[ROOT_KEY_W-1:0];
  assign root_stash[0].write_data = stash_data;

  for (genvar j = 0; j < LINK_SLOTS; j++) begin : g_link
    for (genvar s = 0; s < 2; s++) begin : g_sub
      assign link_mem[2*j+s].req = port_req[2*(TABLE_LINK+j)+s];
      assign link_mem[2*j+s].write = 1'b1;
      assign link_mem[2*j+s].addr = port_addr[2*(TABLE_LINK+j)+s];
      assign link_mem[2*j+s].wdata = port_wdata[2*(TABLE_LINK+j)+s];
      assign port_slot[2*(TABLE_LINK+j)+s] = link_mem[2*j+s].slot;
    end
    assign link_stash[j].query_key = '0;
    assign link_stash[j].write = stash_write[TABLE_LINK+j];
    assign link_stash[j].write_index = stash_index;
    assign link_stash[j].write_valid = stash_valid;
    assign link_stash[j].write_key = stash_key;
    assign link_stash[j].write_data = stash_data[NH_W-1:0];
  end

  // Knobs
  int seed = 1;
  int ops_target = 3000;
  int advance_pct = 75;
  int lookup_pct = 90;
  int v4_pct = 10;
  int stash_pct = 20;
  int max_cycles = 4000000;
  int min_each = 200;

  // Front end
  logic advance_q;
  logic advance_next_q;
  logic [1:0] phase_q;
  logic init_busy_q = 1'b1;
  lookup_t stage1_q;
  logic [V6_BANKS-1:0] gate_q;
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
  assign gate.enable = gate_q;

  // Reference: every table entry after each finished write, and a log of
  // every write
  typedef logic [LINK_KEY_W+7:0] table_key_t;

  typedef struct {
    table_key_t key;
    bit before_present;
    logic [ROOT_DATA_W-1:0] before_data;
    bit after_present;
    logic [ROOT_DATA_W-1:0] after_data;
  } change_t;

  typedef struct {
    logic [KEY_W-1:0] key;
    bit family;
    logic [V6_BANKS-1:0] gates;
    int first_state;
    bit part2_seen;
    bit part2_hit;
    logic [CHILD_PTR_W-1:0] part2_ptr;
  } probe_t;

  typedef struct packed {
    logic part2_hit;
    logic [CHILD_PTR_W-1:0] part2_ptr;
    cand_t cand;
  } answer_t;

  logic [ROOT_DATA_W-1:0] model[table_key_t];
  change_t changes[$];
  int ops_done = 0;
  bit op_active = 1'b0;

  // Place of each stored entry: a stash entry below STASH_DEPTH, else
  // STASH_DEPTH + (sub * BUCKETS + index) * BUCKET_WAYS + way
  int place[table_key_t];
  entry_t buckets[TABLES][2][BUCKETS][BUCKET_WAYS];
  entry_t stash_entries[TABLES][STASH_DEPTH];

  probe_t probes[int];
  int next_probe = 0;

  logic [UNIVERSE-1:0][31:0] root_keys;
  logic [UNIVERSE-1:0][31:0] middle_keys;
  logic [UNIVERSE-1:0][63:0] low_keys;

  int errors = 0;
  longint cycles = 0;
  longint checked = 0;
  longint v4_checked = 0;
  longint spanning = 0;
  longint part2_hits = 0;
  longint bank_hits = 0;
  longint link_hits = 0;
  longint stash_hits = 0;
  longint misses = 0;
  int stash_places = 0;
  int fulls = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at cycle %0d: %s", cycles, message);
  endfunction

  function automatic int unsigned group_of(int unsigned table_id);
    if (table_id == TABLE_ROOT) return GROUP_ROOT;
    if (table_id >= TABLE_LINK) return GROUP_LINK;
    return GROUP_V6;
  endfunction

  function automatic int unsigned bank_of(int unsigned table_id);
    if (table_id == TABLE_ROOT) return 0;
    if (table_id >= TABLE_LINK) return table_id - TABLE_LINK;
    return table_id;
  endfunction

  function automatic int unsigned key_bits_of(int unsigned table_id);
    if (table_id == TABLE_ROOT) return ROOT_KEY_W;
    if (table_id >= TABLE_LINK) return LINK_KEY_W;
    return V6_BANK_KEY_W;
  endfunction

  function automatic int unsigned data_bits_of(int unsigned table_id);
    return (table_id == TABLE_ROOT) ? ROOT_DATA_W : NH_W;
  endfunction

  function automatic table_key_t table_key(int unsigned table_id, logic [LINK_KEY_W-1:0] key);
    return {8'(table_id), key};
  endfunction

  function automatic logic [ADDR_W-1:0] bucket_of(int unsigned table_id, int unsigned sub,
                                                  logic [LINK_KEY_W-1:0] key);
    logic [BANK_IDX_MAX_W-1:0] hash;
    hash = bank_hash(group_of(table_id), bank_of(table_id), sub, key_bits_of(table_id), key);
    return hash[ADDR_W-1:0];
  endfunction

  // Value of one entry in state m, the table after the first m writes. State
  // ops_done + 1 is the table after the write in flight.
  function automatic bit value_at(table_key_t key, int m, output logic [ROOT_DATA_W-1:0] data);
    for (int k = m; k < ops_done; k++) begin
      if (changes[k].key == key) begin
        data = changes[k].before_data;
        return changes[k].before_present;
      end
    end
    if (m == ops_done + 1 && op_active && changes[ops_done].key == key) begin
      data = changes[ops_done].after_data;
      return changes[ops_done].after_present;
    end
    if (model.exists(key)) begin
      data = model[key];
      return 1'b1;
    end
    data = '0;
    return 1'b0;
  endfunction

  function automatic logic [V6_BANK_KEY_W-1:0] v6_key(logic [KEY_W-1:0] key, int unsigned len);
    logic [KEY_W-1:0] masked;
    masked = key_mask(key, len);
    return masked[KEY_W-1-:V6_BANK_KEY_W];
  endfunction

  function automatic answer_t answer_at(probe_t probe, int m);
    answer_t answer;
    logic [ROOT_DATA_W-1:0] data;
    root_data_t root;
    logic [LEN_W-1:0] len;
    answer = '0;
    if (probe.family != 1'(FAMILY_V6)) return answer;

    for (int b = 0; b < V6_BANKS; b++) begin
      if (probe.gates[b] && value_at(
              table_key(b, LINK_KEY_W'(v6_key(probe.key, V6_BANK_FIRST_LEN + b))), m, data
          )) begin
        answer.cand = '{hit: 1'b1, len: LEN_W'(V6_BANK_FIRST_LEN + b), nh: data[NH_W-1:0]};
      end
    end

    if (value_at(table_key(TABLE_ROOT, LINK_KEY_W'(probe.key[KEY_W-1-:ROOT_KEY_W])), m, data)) begin
      root = data;
      answer.part2_hit = 1'b1;
      answer.part2_ptr = root.ql1_ptr;
      for (int j = 0; j < LINK_SLOTS; j++) begin
        len = root.link_len[j];
        if (len != 0 && value_at(
                table_key(TABLE_LINK + j, {key_mask(probe.key, len), len}), m, data
            ) && (!answer.cand.hit || len > answer.cand.len)) begin
          answer.cand = '{hit: 1'b1, len: len, nh: data[NH_W-1:0]};
        end
      end
    end
    return answer;
  endfunction

  // Keys come from a small universe, so lookups hit often
  function automatic logic [KEY_W-1:0] universe_key();
    return {
      root_keys[$urandom_range(UNIVERSE-1)],
      middle_keys[$urandom_range(UNIVERSE-1)],
      low_keys[$urandom_range(UNIVERSE-1)]
    };
  endfunction

  function automatic logic [KEY_W-1:0] lookup_key();
    logic [KEY_W-1:0] key;
    key = universe_key();
    if ($urandom_range(1) == 0) key[$urandom_range(KEY_W-1)] ^= 1'b1;
    return key;
  endfunction

  // Front end
  always @(posedge clk) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
      advance_next_q <= 1'b0;
      phase_q   <= '0;
      stage1_q  <= '0;
      gate_q    <= V6_BANKS'($urandom);
      for (int s = 1; s <= DEPTH; s++) stage_id[s] <= -1;
    end else begin
      // The RAMs' advance copies load the output-ready term a cycle ahead
      advance_q <= advance_next_q;
      advance_next_q <= $urandom_range(99) < advance_pct;
      if (advance_q) begin
        phase_q <= phase_q + 1'b1;
        for (int s = 2; s <= DEPTH; s++) stage_id[s] <= stage_id[s-1];

        // Gates of the lookups entering each bank's issue stage, random for bubbles
        for (int b = 0; b < V6_BANKS; b++) begin
          int id;
          id = stage_id[ds_v6_bank_issue(b)-1];
          gate_q[b] <= (id >= 0) ? probes[id].gates[b] : 1'($urandom);
        end

        if (phase_q != SLOT_ACCEPT_PHASE && !init_busy_q && lookups_on && $urandom_range(
                99
            ) < lookup_pct) begin
          probe_t probe;
          probe.key = lookup_key();
          probe.family = ($urandom_range(99) < v4_pct) ? 1'(FAMILY_V4) : 1'(FAMILY_V6);
          probe.gates = V6_BANKS'($urandom) | V6_BANKS'($urandom);
          probe.first_state = ops_done;
          probe.part2_seen = 1'b0;
          probes[next_probe] = probe;
          stage1_q <= '{
              valid: 1'b1,
              family: probe.family,
              seq: SEQ_W'(next_probe),
              tag: TAG_W'(next_probe),
              key: probe.key
          };
          stage_id[1] <= next_probe;
          next_probe++;
        end else begin
          stage1_q.valid <= 1'b0;
          stage1_q.key <= {$urandom, $urandom, $urandom, $urandom};
          stage1_q.family <= 1'($urandom);
          stage_id[1] <= -1;
        end
      end
    end
  end

  // Part two in stage 6
  always @(negedge clk) begin
    if (rst_n && advance_q && stage_id[PART2_STAGE] >= 0) begin
      probes[stage_id[PART2_STAGE]].part2_seen = 1'b1;
      probes[stage_id[PART2_STAGE]].part2_hit  = part2.hit;
      probes[stage_id[PART2_STAGE]].part2_ptr  = part2.ql1_ptr;
    end
  end

  // Candidate in the resolve stage, against each state the lookup overlapped
  always @(negedge clk) begin
    if (rst_n && advance_q && stage_id[DEPTH] >= 0) begin
      probe_t probe;
      answer_t got;
      answer_t want;
      bit matched;
      int last;
      probe = probes[stage_id[DEPTH]];
      got = '{part2_hit: probe.part2_hit, part2_ptr: probe.part2_ptr, cand: cand.cand};
      last = ops_done + (op_active ? 1 : 0);
      matched = 1'b0;
      for (int m = probe.first_state; m <= last; m++) begin
        if (answer_at(probe, m) == got) matched = 1'b1;
      end
      want = answer_at(probe, probe.first_state);
      if (!probe.part2_seen) fail($sformatf("lookup %0d never passed stage 6", stage_id[DEPTH]));
      if (!matched) begin
        fail($sformatf(
             "lookup %032h family %0d gates %04h got root %0d %0h cand %0d /%0d %0h, want root %0d %0h cand %0d /%0d %0h (states %0d to %0d)",
             probe.key,
             probe.family,
             probe.gates,
             got.part2_hit,
             got.part2_ptr,
             got.cand.hit,
             got.cand.len,
             got.cand.nh,
             want.part2_hit,
             want.part2_ptr,
             want.cand.hit,
             want.cand.len,
             want.cand.nh,
             probe.first_state,
             last
             ));
      end
      if (last > probe.first_state) spanning++;
      if (probe.family == 1'(FAMILY_V6)) begin
        checked++;
        if (got.part2_hit) part2_hits++;
        if (!got.cand.hit) misses++;
        else if (got.cand.len > LEN_W'(V6_BANK_FIRST_LEN + V6_BANKS - 1)) link_hits++;
        else bank_hits++;
        if (got.cand.hit && winner_in_stash(probe.key, got.cand.len)) stash_hits++;
      end else begin
        v4_checked++;
      end
      probes.delete(stage_id[DEPTH]);
    end
  end

  // Whether the entry that gave a candidate sits in a stash now
  function automatic bit winner_in_stash(logic [KEY_W-1:0] key, logic [LEN_W-1:0] len);
    table_key_t entry;
    if (len < LEN_W'(LINK_FIRST_LEN)) begin
      entry = table_key(len - V6_BANK_FIRST_LEN, LINK_KEY_W'(v6_key(key, len)));
      return place.exists(entry) && place[entry] < STASH_DEPTH;
    end
    for (int j = 0; j < LINK_SLOTS; j++) begin
      entry = table_key(TABLE_LINK + j, {key_mask(key, len), len});
      if (place.exists(entry) && place[entry] < STASH_DEPTH) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) begin
      $display("FAIL tb_probe_v6: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Bucket word of one sub-table, entry 0 in the low bits
  function automatic logic [LINK_BUCKET_W-1:0] bucket_word(int unsigned table_id, int unsigned sub,
                                                           int unsigned index);
    logic [LINK_BUCKET_W-1:0] word;
    int unsigned key_bits;
    int unsigned data_bits;
    int unsigned entry_w;
    key_bits = key_bits_of(table_id);
    data_bits = data_bits_of(table_id);
    entry_w = 1 + key_bits + data_bits;
    word = '0;
    for (int w = 0; w < BUCKET_WAYS; w++) begin
      entry_t entry;
      entry = buckets[table_id][sub][index][w];
      for (int i = 0; i < data_bits; i++) word[w*entry_w+i] = entry.data[i];
      for (int i = 0; i < key_bits; i++) word[w*entry_w+data_bits+i] = entry.key[i];
      word[w*entry_w+data_bits+key_bits] = entry.valid;
    end
    return word;
  endfunction

  // One bucket write through the slot port, held until a slot takes it
  task automatic write_bucket(int unsigned table_id, int unsigned sub, int unsigned index);
    int unsigned port;
    port = 2 * table_id + sub;
    @(negedge clk);
    port_addr[port]  = ADDR_W'(index);
    port_wdata[port] = bucket_word(table_id, sub, index);
    port_req[port]   = 1'b1;
    while (!port_slot[port]) @(negedge clk);
    @(posedge clk);
    #1 port_req[port] = 1'b0;
  endtask

  task automatic write_stash(int unsigned table_id, int unsigned index);
    @(negedge clk);
    while (!advance_q) @(negedge clk);
    stash_index = STASH_IDX_W'(index);
    stash_valid = stash_entries[table_id][index].valid;
    stash_key = stash_entries[table_id][index].key;
    stash_data = stash_entries[table_id][index].data;
    stash_write[table_id] = 1'b1;
    @(posedge clk);
    #1 stash_write[table_id] = 1'b0;
  endtask

  // The previous write must be out of every lookup still in flight, so a
  // lookup overlaps at most one write (the fence of the update engine).
  task automatic fence();
    bit waiting;
    forever begin
      waiting = 1'b0;
      foreach (probes[id]) if (probes[id].first_state < ops_done) waiting = 1'b1;
      if (!waiting) break;
      @(negedge clk);
    end
  endtask

  task automatic begin_change(table_key_t key, bit after_present,
                              logic [ROOT_DATA_W-1:0] after_data);
    change_t change;
    fence();
    change.key = key;
    change.before_present = model.exists(key);
    change.before_data = change.before_present ? model[key] : '0;
    change.after_present = after_present;
    change.after_data = after_data;
    changes.push_back(change);
    op_active = 1'b1;
  endtask

  task automatic end_change(table_key_t key, bit after_present, logic [ROOT_DATA_W-1:0] after_data);
    if (after_present) model[key] = after_data;
    else if (model.exists(key)) model.delete(key);
    op_active = 1'b0;
    ops_done++;
  endtask

  // Write the place of one entry after its shadow changed
  task automatic write_place(int unsigned table_id, int where);
    int rest;
    if (where < STASH_DEPTH) begin
      write_stash(table_id, where);
    end else begin
      rest = where - STASH_DEPTH;
      write_bucket(table_id, rest / (BUCKETS * BUCKET_WAYS), (rest / BUCKET_WAYS) % BUCKETS);
    end
  endtask

  function automatic entry_t entry_at(int unsigned table_id, int where);
    int rest;
    if (where < STASH_DEPTH) return stash_entries[table_id][where];
    rest = where - STASH_DEPTH;
    return buckets[table_id][rest/(BUCKETS*BUCKET_WAYS)][(rest/BUCKET_WAYS)%BUCKETS][rest%BUCKET_WAYS];
  endfunction

  function automatic void set_entry(int unsigned table_id, int where, entry_t entry);
    int rest;
    if (where < STASH_DEPTH) begin
      stash_entries[table_id][where] = entry;
    end else begin
      rest = where - STASH_DEPTH;
      buckets[table_id][rest/(BUCKETS*BUCKET_WAYS)][(rest/BUCKET_WAYS)%BUCKETS][rest%BUCKET_WAYS] =
          entry;
    end
  endfunction

  // A free place for a new key: one of its two buckets, or the stash
  function automatic int free_place(int unsigned table_id, logic [LINK_KEY_W-1:0] key);
    int candidates[$];
    int first_sub;
    logic [ADDR_W-1:0] index;
    if ($urandom_range(99) >= stash_pct) begin
      first_sub = $urandom_range(1);
      for (int n = 0; n < 2; n++) begin
        int sub;
        sub   = first_sub ^ n;
        index = bucket_of(table_id, sub, key);
        for (int w = 0; w < BUCKET_WAYS; w++) begin
          if (!buckets[table_id][sub][index][w].valid) begin
            candidates.push_back(STASH_DEPTH + (sub * BUCKETS + int'(index)) * BUCKET_WAYS + w);
          end
        end
        if (candidates.size() != 0) return candidates[$urandom_range(candidates.size()-1)];
      end
    end
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (!stash_entries[table_id][e].valid) return e;
    end
    return -1;
  endfunction

  // Insert, modify or remove one entry, with a single write
  task automatic change_entry(int unsigned table_id, logic [LINK_KEY_W-1:0] key, bit present,
                              logic [ROOT_DATA_W-1:0] data);
    table_key_t entry_key;
    int where;
    entry_t entry;
    entry_key = table_key(table_id, key);
    if (place.exists(entry_key)) begin
      where = place[entry_key];
    end else begin
      if (!present) return;
      where = free_place(table_id, key);
      if (where < 0) begin
        fulls++;
        return;
      end
      if (where < STASH_DEPTH) stash_places++;
    end

    begin_change(entry_key, present, data);
    entry = '{valid: present, key: present ? key : '0, data: present ? data : '0};
    if (!present) entry = '{valid: 1'b0, key: entry_at(table_id, where).key, data: '0};
    set_entry(table_id, where, entry);
    write_place(table_id, where);
    if (present) place[entry_key] = where;
    else place.delete(entry_key);
    end_change(entry_key, present, data);
  endtask

  function automatic root_data_t random_root();
    root_data_t root;
    logic [LINK_SLOTS-1:0][LEN_W-1:0] lens;
    int unsigned pick;
    bit taken;
    root.ql1_ptr = CHILD_PTR_W'($urandom);
    for (int j = 0; j < LINK_SLOTS; j++) begin
      lens[j] = '0;
      if ($urandom_range(3) != 0) begin
        pick  = $urandom_range(LINK_LEN_CHOICES - 1);
        taken = 1'b0;
        for (int k = 0; k < j; k++) if (lens[k] == LINK_LENS[pick]) taken = 1'b1;
        if (!taken) lens[j] = LINK_LENS[pick];
      end
    end
    root.link_len = lens;
    return root;
  endfunction

  // One random table change
  task automatic random_change();
    int unsigned kind;
    int unsigned table_id;
    int unsigned len;
    logic [KEY_W-1:0] address;
    logic [LINK_KEY_W-1:0] key;
    logic [ROOT_DATA_W-1:0] data;
    logic [ROOT_DATA_W-1:0] root_word;
    root_data_t root;
    bit present;

    kind = $urandom_range(99);
    address = universe_key();
    present = $urandom_range(99) < 65;
    if (kind < 40) begin
      table_id = $urandom_range(V6_BANKS - 1);
      key = LINK_KEY_W'(v6_key(address, V6_BANK_FIRST_LEN + table_id));
      data = ROOT_DATA_W'(NH_W'($urandom));
    end else if (kind < 75) begin
      // Mostly at a length that the root entry lists in that slot
      table_id = TABLE_LINK + $urandom_range(LINK_SLOTS - 1);
      len = LINK_LENS[$urandom_range(LINK_LEN_CHOICES-1)];
      if (value_at(
              table_key(TABLE_ROOT, LINK_KEY_W'(address[KEY_W-1-:ROOT_KEY_W])), ops_done, root_word
          ) && $urandom_range(
              3
          ) != 0) begin
        root = root_word;
        if (root.link_len[table_id-TABLE_LINK] != 0) len = root.link_len[table_id-TABLE_LINK];
      end
      key  = {key_mask(address, len), LEN_W'(len)};
      data = ROOT_DATA_W'(NH_W'($urandom));
    end else begin
      table_id = TABLE_ROOT;
      key = LINK_KEY_W'(address[KEY_W-1-:ROOT_KEY_W]);
      data = random_root();
    end
    change_entry(table_id, key, present, data);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    void'($value$plusargs("ops=%d", ops_target));
    void'($value$plusargs("advance_pct=%d", advance_pct));
    void'($value$plusargs("lookup_pct=%d", lookup_pct));
    void'($value$plusargs("v4_pct=%d", v4_pct));
    void'($value$plusargs("stash_pct=%d", stash_pct));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("min_each=%d", min_each));

    for (int i = 0; i < UNIVERSE; i++) begin
      root_keys[i]   = $urandom | 32'h1;
      middle_keys[i] = $urandom;
      low_keys[i]    = {$urandom, $urandom};
    end
    for (int t = 0; t < TABLES; t++) begin
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < BUCKETS; i++) begin
          for (int w = 0; w < BUCKET_WAYS; w++) buckets[t][s][i][w] = '{default: '0};
        end
      end
      for (int e = 0; e < STASH_DEPTH; e++) stash_entries[t][e] = '{default: '0};
    end
    port_req  = '0;
    port_addr = '0;
    for (int p = 0; p < PORTS; p++) port_wdata[p] = '0;
    stash_write = '0;
    stash_index = '0;
    stash_valid = 1'b0;
    stash_key   = '0;
    stash_data  = '0;

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // Initialization sweep: every bucket written empty, one per advancing cycle
    for (int i = 0; i < BUCKETS; i++) begin
      @(negedge clk);
      port_addr = {PORTS{ADDR_W'(i)}};
      port_req  = '1;
      while (!advance_q) @(negedge clk);
      @(posedge clk);
      #1 port_req = '0;
    end
    @(negedge clk);
    init_busy_q = 1'b0;

    // Some entries before the first lookup, then changes while lookups run
    for (int n = 0; n < ops_target / 4; n++) random_change();
    lookups_on = 1'b1;
    for (int n = 0; n < ops_target; n++) begin
      random_change();
      if ($urandom_range(3) == 0) repeat ($urandom_range(2 * DEPTH)) @(negedge clk);
      if (errors > MAX_REPORTED) break;
    end

    lookups_on = 1'b0;
    while (probes.num() != 0) @(negedge clk);
    $display("%0d entries, %0d writes, %0d stash places, %0d places refused", model.num(),
             ops_done, stash_places, fulls);
    $display(
        "%0d IPv6 lookups checked (%0d root hits, %0d IPv6 bank, %0d link, %0d miss, %0d from a stash), %0d IPv4, %0d overlapping a write",
        checked, part2_hits, bank_hits, link_hits, misses, stash_hits, v4_checked, spanning);

    if (part2_hits < min_each) fail($sformatf("%0d root hits, want %0d", part2_hits, min_each));
    if (bank_hits < min_each) fail($sformatf("%0d IPv6 bank hits, want %0d", bank_hits, min_each));
    if (link_hits < min_each) fail($sformatf("%0d link hits, want %0d", link_hits, min_each));
    if (misses < min_each) fail($sformatf("%0d misses, want %0d", misses, min_each));
    if (stash_hits < min_each / 4)
      fail($sformatf("%0d stash hits, want %0d", stash_hits, min_each / 4));
    if (spanning < min_each)
      fail($sformatf("%0d lookups overlapped a write, want %0d", spanning, min_each));
    if (v4_checked == 0) fail("no IPv4 lookup checked");
    if (errors == 0)
      $display("PASS tb_probe_v6: %0d lookups in %0d cycles", checked + v4_checked, cycles);
    else $display("FAIL tb_probe_v6: %0d errors", errors);
    $finish;
  end

endmodule
