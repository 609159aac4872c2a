// Dual-stack tests on the core command stream, included in plm_ds_tb_top
`ifdef PLM_DS_CORE

localparam bit [KEY_W-1:0] DOC_PATH = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;

// The key that shares exactly its first len bits with path
function automatic bit [KEY_W-1:0] split_at(bit [KEY_W-1:0] path, int unsigned len);
  bit [KEY_W-1:0] key;
  key = path;
  if (len < KEY_W) key[KEY_W-1-len] = ~key[KEY_W-1-len];
  return key;
endfunction

// A lookup at every length of the path, each answered by the longest
// present length at or below it. The background stream pauses, so that
// these lookups drain before the next command.
task automatic check_path(bit [KEY_W-1:0] path, const ref bit [NH_W-1:0] nh_by_len[int],
                          input string where);
  source_e source_was;
  source_was = source;
  source = SOURCE_NONE;
  for (int unsigned len = 0; len <= KEY_W; len++) begin
    cand_t want;
    want = '0;
    foreach (nh_by_len[route_len])
      if (route_len <= len && (!want.hit || route_len > want.len)) want = hit(route_len, nh_by_len[route_len]);
    expect_lookup(split_at(path, len), 1, want, $sformatf("%s, split at bit %0d", where, len));
    if (u_lookups.queued() > 16) @(posedge clk);
  end
  wait_lookups();
  source = source_was;
endtask

task automatic path_stream(bit [KEY_W-1:0] path);
  stream_keys.delete();
  foreach (board.model.count6_by_len[len])
    if (len % 8 == 0 || len == 33 || len == 65) stream_keys.push_back('{split_at(path, len), 1});
  stream_keys.push_back('{path, 1});
  stream_keys.push_back('{{path[KEY_W-1-:V4_KEY_W], 96'(0)}, 0});
  stream_next = 0;
  source = SOURCE_LIST;
endtask

// ::/0, a /32 and a /128 on one path, with IPv4 routes on the same
// leading bits, then a route at every boundary of the IPv6 table
task automatic test_v6_same_path();
  bit [NH_W-1:0] present[int];
  int unsigned lengths[$];
  int unsigned order[$];

  start_ds();
  u_lookups.ready_percent = 90;

  // Families do not mix
  insert4(0, 0, 90);
  insert4(32, DOC_PATH[127:96], 91);
  expect6_miss(DOC_PATH, "IPv6 key with IPv4 routes only");
  expect_lookup(v4_key(DOC_PATH[127:96]), 0, hit(32, 91), "IPv4 key on the same bits");
  wait_lookups();
  path_stream(DOC_PATH);

  // Three routes, deleted shortest first, then longest first, then the middle first
  lengths = '{0, 32, 128};
  for (int pass = 0; pass < 3; pass++) begin
    present.delete();
    foreach (lengths[i]) begin
      insert6(lengths[i], DOC_PATH, NH_W'(lengths[i] + 1));
      present[lengths[i]] = NH_W'(lengths[i] + 1);
      check_path(DOC_PATH, present, $sformatf("pass %0d, /%0d inserted", pass, lengths[i]));
    end
    case (pass)
      0: order = '{0, 32, 128};
      1: order = '{128, 32, 0};
      default: order = '{32, 0, 128};
    endcase
    foreach (order[i]) begin
      delete6(order[i], DOC_PATH);
      present.delete(order[i]);
      check_path(DOC_PATH, present, $sformatf("pass %0d, /%0d deleted", pass, order[i]));
    end
    delete6(128, DOC_PATH, ST_NOT_FOUND);
  end
  expect_lookup(v4_key(DOC_PATH[127:96]), 0, hit(32, 91), "IPv4 key after the IPv6 deletes");

  // A route at every boundary: segment, part one, part two, banks and links
  lengths = '{16, 17, 20, 32, 33, 36, 40, 44, 48, 49, 52, 61, 64, 65, 96, 128};
  present.delete();
  foreach (lengths[i]) begin
    insert6(lengths[i], DOC_PATH, NH_W'(1000 + lengths[i]));
    present[lengths[i]] = NH_W'(1000 + lengths[i]);
  end
  check_path(DOC_PATH, present, "every boundary");
  check_bank_counts("every boundary");
  foreach (lengths[i]) begin
    modify6(lengths[i], DOC_PATH, NH_W'(2000 + lengths[i]));
    present[lengths[i]] = NH_W'(2000 + lengths[i]);
  end
  check_path(DOC_PATH, present, "every boundary modified");
  lengths.shuffle();
  foreach (lengths[i]) begin
    delete6(lengths[i], DOC_PATH);
    present.delete(lengths[i]);
    check_path(DOC_PATH, present, $sformatf("boundary /%0d deleted", lengths[i]));
  end
  source = SOURCE_NONE;
  wait_lookups();
  check_bank_counts("path empty");
endtask

// Link routes for a walk of four cuckoo moves: /96s under one /32, so that
// every one falls in the link bank of that length's slot
localparam int unsigned WALK_LEN = 96;
localparam int unsigned LINK_INDEX_W = $clog2(DS_LINK_BUCKETS);
localparam int unsigned LINK_PAIR_W = 2 * LINK_INDEX_W;

// Both buckets of a link route, sub-table 1 in the high half
function automatic bit [LINK_PAIR_W-1:0] link_buckets(int unsigned bank, bit [KEY_W-1:0] prefix,
                                                      int unsigned len);
  bit [LINK_PAIR_W-1:0] pair;
  for (int unsigned sub = 0; sub < 2; sub++)
    pair[sub*LINK_INDEX_W+:LINK_INDEX_W] = LINK_INDEX_W'(32'(bank_hash(
        GROUP_LINK, bank, sub, LINK_KEY_W, {key_mask(prefix, len), LEN_W'(len)})) % DS_LINK_BUCKETS);
  return pair;
endfunction

// A new /96 under the /32 of root whose two buckets are want. The bucket
// bits are linear in the key bits, so bits 95 to 32 start random and are
// then corrected from an elimination over their rows.
task automatic link_route_at(int unsigned bank, bit [KEY_W-1:0] root, bit [LINK_PAIR_W-1:0] want,
                             output bit [KEY_W-1:0] prefix);
  bit [LINK_PAIR_W-1:0] pivot_row [LINK_PAIR_W];
  bit [      KEY_W-1:0] pivot_bits[LINK_PAIR_W];
  bit                   pivot_used[LINK_PAIR_W];
  bit [LINK_PAIR_W-1:0] zero_buckets;
  bit [LINK_PAIR_W-1:0] rest;
  pivot_used = '{default: 0};
  zero_buckets  = link_buckets(bank, '0, WALK_LEN);
  for (int unsigned i = KEY_W - WALK_LEN; i < KEY_W - ROOT_KEY_W; i++) begin
    bit [LINK_PAIR_W-1:0] row;
    bit [KEY_W-1:0] bits;
    bits = KEY_W'(1) << i;
    row  = link_buckets(bank, bits, WALK_LEN) ^ zero_buckets;
    for (int p = LINK_PAIR_W - 1; p >= 0; p--) begin
      if (!row[p]) continue;
      if (!pivot_used[p]) begin
        pivot_used[p] = 1;
        pivot_row[p]  = row;
        pivot_bits[p] = bits;
        break;
      end
      row  ^= pivot_row[p];
      bits ^= pivot_bits[p];
    end
  end

  for (int unsigned tries = 0; tries < 100; tries++) begin
    prefix = key_mask(root, ROOT_KEY_W) |
        (random_bits() & key_mask('1, WALK_LEN) & ~key_mask('1, ROOT_KEY_W));
    rest = want ^ link_buckets(bank, prefix, WALK_LEN);
    for (int p = LINK_PAIR_W - 1; p >= 0; p--) begin
      if (!rest[p]) continue;
      if (!pivot_used[p]) fail_now("a link bucket bit is out of reach of the free key bits");
      rest   ^= pivot_row[p];
      prefix ^= pivot_bits[p];
    end
    if (link_buckets(bank, prefix, WALK_LEN) != want) fail_now("a link route hashes elsewhere");
    if (!board.model.present6(WALK_LEN, prefix)) return;
  end
  fail_now("no new link route for the buckets");
endtask

// Bucket pairs of the walk, sub-table 1 first
localparam bit [LINK_INDEX_W-1:0] WALK_A0 = 1;
localparam bit [LINK_INDEX_W-1:0] WALK_A2 = 2;
localparam bit [LINK_INDEX_W-1:0] WALK_A4 = 3;
localparam bit [LINK_INDEX_W-1:0] WALK_B0 = 4;
localparam bit [LINK_INDEX_W-1:0] WALK_B1 = 5;
localparam bit [LINK_INDEX_W-1:0] WALK_B3 = 6;
localparam bit [LINK_INDEX_W-1:0] WALK_SPARE = 7;
localparam int unsigned WALK_GROUPS = 6;
localparam bit [LINK_PAIR_W-1:0] WALK_PAIRS[WALK_GROUPS] = '{
    {WALK_SPARE, WALK_A4},
    {WALK_B3, WALK_A4},
    {WALK_B3, WALK_A2},
    {WALK_B1, WALK_A2},
    {WALK_B1, WALK_A0},
    {WALK_B0, WALK_A0}
};

// An insert whose cuckoo walk makes four moves. Buckets a0, a2 and a4 lie
// in sub-table 0, b0, b1 and b3 in sub-table 1. Each group of routes shares
// one bucket pair and is inserted while one of its two buckets is full, so
// it lands in the other one, whatever the bank's placement order. Eight
// routes on a4 and a spare bucket fill both, and the chain is then built
// back from b3 to b0. Once the eight are deleted, a route on a0 and b0 finds
// both full, and every victim on the way from a0 has one bucket to go to:
// b1, a2, b3 and then the empty a4. The walk from b0 runs through a0 into
// the same full buckets. The route can only reach a bucket by four moves.
task automatic four_move_walk(bit [KEY_W-1:0] root);
  bit [KEY_W-1:0] fillers[$];
  bit [KEY_W-1:0] chain[$];
  bit [KEY_W-1:0] prefix;
  bit [KEY_W-1:0] walker;
  bit [ROOT_KEY_W-1:0] root_bits;
  int unsigned bank;
  int unsigned entries_before;
  int unsigned stash_before;
  int unsigned placed;

  root_bits = root[KEY_W-1-:ROOT_KEY_W];
  bank = link_slot_start(root_bits);
  quiet_point();
  entries_before = occ_entries[DS_BANK_LINK_BASE+bank];
  stash_before = occ_stash[DS_BANK_LINK_BASE+bank];
  placed = 0;

  foreach (WALK_PAIRS[group]) begin
    for (int unsigned i = 0; i < (group == 0 ? 2 : 1) * BUCKET_WAYS; i++) begin
      link_route_at(bank, root, WALK_PAIRS[group], prefix);
      insert6(WALK_LEN, prefix, NH_W'(600 + placed));
      if (group == 0) fillers.push_back(prefix);
      else chain.push_back(prefix);
      placed++;
      if (!board.model.link_slots.exists(root_bits) ||
          board.model.link_slots[root_bits][bank] != LEN_W'(WALK_LEN))
        fail_now("the /96 routes are not in the link slot of the walk");
    end
    quiet_point();
    if (occ_entries[DS_BANK_LINK_BASE+bank] != entries_before + placed ||
        occ_stash[DS_BANK_LINK_BASE+bank] != stash_before)
      board.error(cycle, $sformatf(
                  "walk group %0d: link bank %0d holds %0d + %0d entries, expected %0d + %0d",
                  group, bank, occ_entries[DS_BANK_LINK_BASE+bank],
                  occ_stash[DS_BANK_LINK_BASE+bank], entries_before + placed, stash_before));
  end
  foreach (fillers[i]) delete6(WALK_LEN, fillers[i]);
  placed -= fillers.size();

  // Lookups on every route of the chain while the walk moves them
  link_route_at(bank, root, {WALK_B0, WALK_A0}, walker);
  stream_keys.delete();
  foreach (chain[i]) stream_keys.push_back('{key_inside(chain[i], WALK_LEN), 1});
  stream_keys.push_back('{key_inside(walker, WALK_LEN), 1});
  stream_next = 0;
  source = SOURCE_LIST;
  insert6(WALK_LEN, walker, NH_W'(600 + placed + fillers.size()));
  placed++;
  quiet_point();
  if (occ_entries[DS_BANK_LINK_BASE+bank] != entries_before + placed ||
      occ_stash[DS_BANK_LINK_BASE+bank] != stash_before)
    board.error(cycle, $sformatf(
                "four-move walk: link bank %0d holds %0d + %0d entries, expected %0d + %0d", bank,
                occ_entries[DS_BANK_LINK_BASE+bank], occ_stash[DS_BANK_LINK_BASE+bank],
                entries_before + placed, stash_before));
  source = SOURCE_NONE;
  check_bank_counts("four-move walk");
  check_model_routes();

  foreach (chain[i]) delete6(WALK_LEN, chain[i]);
  delete6(WALK_LEN, walker);
  check_bank_counts("walk routes deleted");
endtask

// A /48 and an /80 under one /32. The /80 must outlive the /48, and its
// link slot must come free with its last route.
task automatic test_v6_link_keep();
  bit [KEY_W-1:0] r48;
  bit [KEY_W-1:0] r80;
  bit [KEY_W-1:0] r64;
  bit [KEY_W-1:0] outside;
  int unsigned empty_words[DS_POOLS];

  start_ds();
  u_lookups.ready_percent = 90;
  delete6(48, DOC_PATH, ST_NOT_FOUND);
  quiet_point();
  foreach (empty_words[pool]) empty_words[pool] = occ_words[pool];

  r48 = 128'h2001_0db8_0001_0000_0000_0000_0000_0000;
  r80 = 128'h2001_0db8_0001_0000_abcd_0000_0000_0000;
  outside = 128'h2001_0db8_0001_0000_1234_0000_0000_0000;
  stream_keys = '{'{key_inside(r80, 80), 1}, '{outside, 1}, '{key_inside(r48, 40), 1}};
  stream_next = 0;
  source = SOURCE_LIST;

  insert6(48, r48, 48);
  insert6(80, r80, 80);
  expect6(key_inside(r80, 80), 80, 80, "both");
  expect6(outside, 48, 48, "both");
  check_bank_counts("a /48 and an /80");

  delete6(48, r48);
  expect6(key_inside(r80, 80), 80, 80, "/48 deleted");
  expect6(r80, 80, 80, "/48 deleted");
  expect6_miss(outside, "/48 deleted");
  check_bank_counts("/48 deleted");
  if (occ_entries[DS_BANK_ROOT] + occ_stash[DS_BANK_ROOT] != 1)
    board.error(cycle, "the root entry of the /32 went with the /48");

  // Three more lengths fill the link with the /80, so a fifth is refused
  insert6(96, r80, 96);
  insert6(112, r80, 112);
  insert6(128, r80, 128);
  insert6(72, r80, 72, ST_LINK_FULL);
  expect6(key_inside(r80, 80), 80, 80, "link full");

  // The last /80 goes, its slot comes free and a new length takes it
  delete6(80, r80);
  expect6_miss(key_inside(r80, 80), "/80 deleted");
  insert6(72, r80, 72);
  expect6(key_inside(r80, 80), 72, 72, "/72 in the freed slot");
  insert6(80, r80, 81, ST_LINK_FULL);
  check_bank_counts("/72 in the freed slot");

  delete6(72, r80);
  delete6(96, r80);
  delete6(112, r80);
  delete6(128, r80);
  expect6_miss(r80, "everything deleted");
  source = SOURCE_NONE;
  wait_lookups();
  repeat (300) @(posedge clk);
  check_bank_counts("everything deleted");
  for (int pool = 0; pool < DS_POOLS; pool++)
    if (occ_words[pool] != empty_words[pool])
      board.error(cycle, $sformatf(
                  "everything deleted: %s words used %0d, the empty table had %0d",
                  POOL_NAME[pool],
                  occ_words[pool],
                  empty_words[pool]
                  ));

  // Modifies of absent routes: on the empty table, then under a covering
  // /8 and beside a /64 that sets the hash bit of their position
  r64 = r48 | 128'h0000_0000_0000_00ff_0000_0000_0000_0000;
  modify6(0, r48, 1, ST_NOT_FOUND);
  modify6(16, r48, 16, ST_NOT_FOUND);
  modify6(64, r64, 64, ST_NOT_FOUND);
  insert6(8, r48, 8);
  insert6(64, r64, 64);
  modify6(16, r48, 16, ST_NOT_FOUND);
  modify6(64, r48, 65, ST_NOT_FOUND);
  modify6(49, r48, 49, ST_NOT_FOUND);
  expect6(key_inside(r64, 64), 64, 64, "after the absent modifies");
  expect6(r48, 8, 8, "after the absent modifies");
  delete6(64, r64);
  delete6(8, r48);
  expect6_miss(r64, "absent modifies cleared");
  wait_lookups();

  four_move_walk(128'h2001_0dc0_0000_0000_0000_0000_0000_0000);
endtask

// Four lengths above /64 under one /32, a fifth refused with nothing changed
task automatic test_v6_link_full();
  bit [KEY_W-1:0] base;
  bit [KEY_W-1:0] other;
  bit [KEY_W-1:0] second80;
  int unsigned words_before[DS_POOLS];
  int unsigned entries_before[DS_BANK_COUNT];
  int unsigned stash_before[DS_BANK_COUNT];

  start_ds();
  u_lookups.ready_percent = 90;
  base = 128'h2001_0db8_abcd_0000_1111_2222_3333_4444;
  other = 128'h2001_0db9_abcd_0000_1111_2222_3333_4444;
  second80 = base ^ 128'h0000_0000_0000_0000_0001_0000_0000_0000;
  stream_keys = '{'{base, 1}, '{second80, 1}, '{other, 1}, '{split_at(base, 100), 1}};
  stream_next = 0;
  source = SOURCE_LIST;

  insert6(48, base, 48);
  insert6(72, base, 72);
  insert6(80, base, 80);
  insert6(80, second80, 81);
  insert6(96, base, 96);
  insert6(128, base, 128);
  check_bank_counts("four link lengths");
  words_before = occ_words;
  entries_before = occ_entries;
  stash_before = occ_stash;

  // Refused, with no change to the table or the occupancy
  insert6(100, base, 100, ST_LINK_FULL);
  insert6(65, second80, 65, ST_LINK_FULL);
  insert6(96, base, 97, ST_EXISTS);
  expect6(base, 128, 128, "after the refusals");
  expect6(split_at(base, 100), 96, 96, "after the refusals");
  expect6(split_at(base, 95), 80, 80, "after the refusals");
  expect6(second80, 80, 81, "after the refusals");
  quiet_point();
  if (occ_words != words_before || occ_entries != entries_before || occ_stash != stash_before)
    board.error(cycle, "occupancy changed by a link full insert");

  // A modify and a delete of a listed length go through
  modify6(72, base, 172);
  expect6(split_at(base, 78), 72, 172, "modified /72");
  insert6(100, other, 100);
  expect6(other, 100, 100, "another /32");

  // One of two /80s gone still leaves the length listed
  delete6(80, base);
  insert6(100, base, 100, ST_LINK_FULL);
  expect6(split_at(base, 95), 72, 172, "one /80 deleted");
  expect6(second80, 80, 81, "one /80 deleted");
  delete6(80, second80);
  insert6(100, base, 100);
  expect6(split_at(base, 100), 100, 100, "the fifth length after the /80s");
  insert6(80, base, 80, ST_LINK_FULL);
  check_bank_counts("fifth length in");
  check_model_routes();
endtask

// Slots of one command, against the budget of its length
task automatic measure_row(string row, cmd_t command);
  real budget;
  send_command(command);
  wait_commands();
  if (board.last_expected != ST_OK)
    board.error(cycle, $sformatf("%s: model gives %s", row, status_name(board.last_expected)));
  if (command.len <= 16) fail_now("slot rows are for routes past /16");
  budget = 96.0;
  $display("MEASURE %-70s %6.2f slots, budget %5.1f %s", row, board.last_slots, budget,
           pass_or_fail(board.last_slots <= budget));
  if (board.last_slots > budget)
    board.error(cycle, $sformatf("%s: %0.2f slots, over the budget", row, board.last_slots));
endtask

// Prefix of k bits (1 to 4) below the /32 of base, value v, and the bank
// prefix that hangs off that position (/64 off a /33 down to /61 off a /36)
function automatic bit [KEY_W-1:0] below_32(bit [KEY_W-1:0] base, int unsigned k, int unsigned v);
  return key_mask(base, 32) | (KEY_W'(v) << (96 - k));
endfunction

function automatic bit [KEY_W-1:0] hung_off_32(bit [KEY_W-1:0] base, int unsigned k,
                                               int unsigned v);
  return below_32(base, k, v) | (KEY_W'(1) << (63 + k));
endfunction

// New IPv4 /16 regions with one /24 each until one raises the result
// high-water pointer. Its one-word bucket starts a fresh 32-word chunk, so
// freeing it merges five times.
task automatic fresh_result_chunk(ref int unsigned next_region, output bit [31:0] region);
  int unsigned high_water;
  for (int unsigned tries = 0; tries < 2000; tries++) begin
    quiet_point();
    high_water = occ_high_water[RAM_RESULT];
    region = ip(40 + next_region / 256, next_region % 256, 0, 0);
    next_region++;
    insert4(24, region, NH_W'(next_region));
    quiet_point();
    if (occ_high_water[RAM_RESULT] != high_water) return;
  end
  fail_now("no new region took a fresh result chunk");
endtask

task automatic merge_row6(string row, cmd_t command, ref int unsigned next_region);
  bit [31:0] region;
  fresh_result_chunk(next_region, region);
  repeat (64) @(posedge clk);
  send_command(make_cmd(OP_DELETE, 0, 24, {region, 96'(0)}, '0));
  measure_row(row, command);
endtask

// The QL1 bucket at its largest: 30 next hops and 30 hash counts (60
// entries in 20 words), copied alone and right after a delete whose freed
// block merges. The link counts live outside the bucket, so the four link
// lengths add no entries.
task automatic test_v6_ql1_worst();
  bit [KEY_W-1:0] node;
  int unsigned next_region;

  start_ds();
  u_lookups.ready_percent = 100;
  node = 128'h2001_0db8_0000_0000_0000_0000_0000_0000;
  next_region = 0;
  stream_keys = '{
      '{below_32(node, 4, 15) | 128'h1, 1},
      '{hung_off_32(node, 4, 14) | 128'h9, 1},
      '{hung_off_32(node, 1, 0) | 128'h3, 1},
      '{node | 128'h0000_0000_0000_0000_0000_0000_0000_0080, 1},
      '{{ip(10, 20, 0, 9), 96'(0)}, 0}
  };
  stream_next = 0;
  source = SOURCE_LIST;

  // 29 next hops, 29 hash counts and four link lengths
  for (int unsigned k = 1; k <= 4; k++) begin
    for (int unsigned v = 0; v < (1 << k); v++) begin
      if (!(k == 4 && v == 15)) insert6(32 + k, below_32(node, k, v), NH_W'(k * 16 + v));
      if (!(k == 4 && v == 14)) insert6(65 - k, hung_off_32(node, k, v), NH_W'(100 + k * 16 + v));
    end
  end
  insert6(80, node | 128'h80, 80);
  insert6(96, node | 128'h80, 96);
  insert6(112, node | 128'h80, 112);
  insert6(128, node | 128'h80, 128);
  insert6(36, below_32(node, 4, 15), 79);
  check_bank_counts("59-entry QL1 bucket");

  // Alone first, then right after a merging delete
  measure_row("long insert, hash bit clear, 60th entry of a QL1 node",
              make_cmd(OP_INSERT, 1, 61, hung_off_32(node, 4, 14), 61));
  measure_row("trie delete, QL1 node from 60 to 59 entries", make_cmd(
              OP_DELETE, 1, 36, below_32(node, 4, 15), 0));
  measure_row("trie insert, QL1 node from 59 to 60 entries", make_cmd(
              OP_INSERT, 1, 36, below_32(node, 4, 15), 36));
  measure_row("long delete, last under its position, QL1 node of 60 entries", make_cmd(
              OP_DELETE, 1, 61, hung_off_32(node, 4, 14), 0));
  merge_row6("long insert, hash bit clear, 60th entry, after a merging delete", make_cmd(
             OP_INSERT, 1, 61, hung_off_32(node, 4, 14), 61), next_region);
  merge_row6("trie delete, 60 to 59 entries, after a merging delete", make_cmd(
             OP_DELETE, 1, 36, below_32(node, 4, 15), 0), next_region);
  merge_row6("trie insert, 59 to 60 entries, after a merging delete", make_cmd(
             OP_INSERT, 1, 36, below_32(node, 4, 15), 36), next_region);
  merge_row6("link delete, last of its length, QL1 node of 60 entries, after a merging delete",
             make_cmd(OP_DELETE, 1, 112, node | 128'h80, 0), next_region);
  merge_row6("link insert, new length, QL1 node of 60 entries, after a merging delete", make_cmd(
             OP_INSERT, 1, 120, node | 128'h80, 120), next_region);
  merge_row6("long delete, last under its position, 60 entries, after a merging delete",
             make_cmd(OP_DELETE, 1, 61, hung_off_32(node, 4, 14), 0), next_region);
  $display("MEASURE QL1 worst: %0d regions added to reach fresh result chunks", next_region);

  source = SOURCE_NONE;
  wait_lookups();
  check_bank_counts("QL1 worst");
  check_model_routes();
endtask

// The worst IPv6 insert of the design review: a /61 whose hash bit is clear
// under a QL1 node of 59 entries, into a loaded /61 bank, right after the
// delete of the only /49 of another /32, whose blocks were taken from
// fresh chunks of the result, QL2, QL3 and QL4 pools. The measured insert
// waits for those blocks to pass hold-back and merge before it allocates.

// IPv6 long banks have 256 buckets per sub-table (doc/interface.rst)
localparam int unsigned V6_BUCKETS = 256;
localparam int unsigned LOADED_BUCKETS = 8;
localparam int unsigned LOADED_PLACES = 2 * LOADED_BUCKETS * BUCKET_WAYS;
localparam int unsigned BANK_61 = DS_BANK_V6_BASE + 61 - V6_BANK_FIRST_LEN;

localparam int unsigned CHUNK_POOLS = 4;
localparam int unsigned CHUNK_POOL[CHUNK_POOLS] = '{32'(RAM_RESULT), 32'(RAM_QL2), 32'(RAM_QL3), 32'(RAM_QL4)};
localparam int CHUNK_UNITS[CHUNK_POOLS] = '{32, 16, 16, 16};

bit loaded_bucket[2][V6_BUCKETS];

// Bucket of an IPv6 long prefix in sub-table sub, the low bits of its H3 hash
function automatic int unsigned v6_bucket(bit [KEY_W-1:0] prefix, int unsigned len,
                                          int unsigned sub);
  bit [V6_BANK_KEY_W-1:0] key;
  bit [BANK_IDX_MAX_W-1:0] hash;
  key  = V6_BANK_KEY_W'(key_mask(prefix, len) >> (KEY_W - V6_BANK_KEY_W));
  hash = bank_hash(GROUP_V6, len - V6_BANK_FIRST_LEN, sub, V6_BANK_KEY_W, LINK_KEY_W'(key));
  return int'(hash) % V6_BUCKETS;
endfunction

// The /61 below /36 position v of the /32 of base, with the 25 bits past
// the position given by tail
function automatic bit [KEY_W-1:0] off_36(bit [KEY_W-1:0] base, int unsigned v, bit [24:0] tail);
  return below_32(base, 4, v) | (KEY_W'(tail) << 67);
endfunction

// The loaded set: the first buckets of each sub-table that no /61 of the
// node can use. Routes whose two buckets both lie in the set can only move
// inside it, so the set fills without touching the node's own /61s.
task automatic pick_loaded_buckets(bit [KEY_W-1:0] node);
  bit taken[2][V6_BUCKETS];
  for (int unsigned v = 0; v < 16; v++)
    for (int unsigned sub = 0; sub < 2; sub++)
      taken[sub][v6_bucket(hung_off_32(node, 4, v), 61, sub)] = 1;
  for (int unsigned sub = 0; sub < 2; sub++) begin
    int unsigned picked;
    picked = 0;
    for (int unsigned bucket = 0; bucket < V6_BUCKETS; bucket++) begin
      loaded_bucket[sub][bucket] = !taken[sub][bucket] && picked < LOADED_BUCKETS;
      if (loaded_bucket[sub][bucket]) picked++;
    end
  end
endtask

// A new /61 below position v whose two buckets lie in the loaded set and
// differ from the buckets of avoid (none when avoid is zero)
task automatic loaded_61(bit [KEY_W-1:0] node, int unsigned v, bit [KEY_W-1:0] avoid,
                         output bit [KEY_W-1:0] prefix);
  for (int unsigned tries = 0; tries < 10_000_000; tries++) begin
    int unsigned bucket0;
    int unsigned bucket1;
    prefix  = off_36(node, v, 25'($urandom));
    bucket0 = v6_bucket(prefix, 61, 0);
    bucket1 = v6_bucket(prefix, 61, 1);
    if (!loaded_bucket[0][bucket0] || !loaded_bucket[1][bucket1]) continue;
    if (board.model.present6(61, prefix)) continue;
    if (avoid != '0 && (bucket0 == v6_bucket(avoid, 61, 0) || bucket1 == v6_bucket(avoid, 61, 1)))
      continue;
    return;
  end
  fail_now("no /61 found for the loaded buckets");
endtask

// /61 routes on the loaded set below the node's positions with a hash bit,
// until one place of the set is left or a route goes to the stash
task automatic load_bank_61(bit [KEY_W-1:0] node);
  int unsigned entries_before;
  int unsigned stash_before;
  int unsigned routes;
  pick_loaded_buckets(node);
  quiet_point();
  entries_before = occ_entries[BANK_61];
  stash_before = occ_stash[BANK_61];
  routes = 0;
  while (occ_entries[BANK_61] - entries_before < LOADED_PLACES - 1 &&
         occ_stash[BANK_61] == stash_before) begin
    int unsigned v;
    bit [KEY_W-1:0] prefix;
    v = routes % 15;
    if (v >= 14) v++;
    loaded_61(node, v, '0, prefix);
    insert6(61, prefix, NH_W'(1000 + routes));
    quiet_point();
    routes++;
    if (routes > 2 * LOADED_PLACES) fail_now("the loaded /61 buckets did not fill");
  end
  $display("MEASURE /61 bank loaded: %0d routes, %0d buckets, %0d of %0d places, %0d in the stash",
           routes, 2 * LOADED_BUCKETS, occ_entries[BANK_61] - entries_before, LOADED_PLACES,
           occ_stash[BANK_61] - stash_before);
endtask

// An insert that allocates one unit in each of the first pools of
// CHUNK_POOL. left counts the allocations each pool can still serve from
// its open chunk, or is -1 while unknown. A pool takes fresh memory only
// when no free block of any size is left, so right after its high-water
// pointer rises exactly the rest of that chunk is free.
task automatic chunk_insert(cmd_t command, int unsigned pools, ref int left[CHUNK_POOLS],
                            output bit rose[CHUNK_POOLS]);
  int unsigned high_water[CHUNK_POOLS];
  quiet_point();
  for (int p = 0; p < CHUNK_POOLS; p++) high_water[p] = occ_high_water[CHUNK_POOL[p]];
  run_expect(command, ST_OK, $sformatf("insert %s/%0d", key_string(command.prefix, command.family),
                                       command.len));
  quiet_point();
  for (int p = 0; p < CHUNK_POOLS; p++) begin
    rose[p] = occ_high_water[CHUNK_POOL[p]] != high_water[p];
    if (p >= pools) begin
      if (rose[p]) left[p] = -1;
    end else if (rose[p]) begin
      left[p] = CHUNK_UNITS[p] - 1;
    end else if (left[p] > 0) begin
      left[p]--;
    end else begin
      left[p] = -1;
    end
  end
endtask

// Inserts under new /32s and IPv4 regions until every pool has used up its
// open chunk, so that its next allocation takes fresh memory. A /48 under a
// new /32 takes one unit of each pool, a /44 and a /40 skip QL4 and QL3,
// and an IPv4 /20 in a new region takes one result word.
task automatic use_up_chunks(ref int left[CHUNK_POOLS], ref int unsigned next_32,
                             ref int unsigned next_region, output int unsigned probes);
  bit unused_rose[CHUNK_POOLS];
  probes = 0;
  while (left[0] != 0 || left[1] != 0 || left[2] != 0 || left[3] != 0) begin
    int unsigned pools;
    if (left[3] != 0) pools = 4;
    else if (left[2] != 0) pools = 3;
    else if (left[1] != 0) pools = 2;
    else pools = 1;
    if (pools == 1) begin
      chunk_insert(make_cmd(OP_INSERT, 0, 20, {ip(60 + next_region / 256, next_region % 256, 0, 0),
                                               96'(0)}, NH_W'(next_region)), pools, left, unused_rose);
      next_region++;
    end else begin
      chunk_insert(make_cmd(OP_INSERT, 1, 32 + 4 * pools,
                            {16'h2a00, 16'(next_32), 16'h1234, 80'(0)}, NH_W'(next_32)),
                   pools, left, unused_rose);
      next_32++;
    end
    probes++;
    if (probes > 4000) fail_now("the pools did not use up their chunks");
  end
endtask

// A /32 whose only /49 takes fresh chunks, with an /80 beside it when the
// root entry must stay. The /49 is deleted and the command follows at once.
// Earlier rows freed blocks, so the open chunks are learnt again first.
task automatic merge_row_root(string row, bit keep_root, cmd_t command,
                              ref int unsigned next_32, ref int unsigned next_region);
  bit [KEY_W-1:0] route49;
  bit rose[CHUNK_POOLS];
  // Passed by reference only, which the lint does not count as a use
  /* verilator lint_off UNUSEDSIGNAL */
  int left[CHUNK_POOLS];
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned probes;
  int unsigned stash_before;
  int unsigned entries_before;
  rose = '{0, 0, 0, 0};
  for (int unsigned tries = 0; tries < 4 && !(rose[0] && rose[1] && rose[2] && rose[3]); tries++)
  begin
    bit [KEY_W-1:0] base;
    base = {16'h2b00, 16'(next_32), 96'(0)};
    next_32++;
    route49 = base | {32'h0, 16'h5678, 1'b1, 79'h0};
    if (keep_root) insert6(80, base | {32'h0, 48'h1111_2222_3333, 48'h0}, 80);
    left = '{-1, -1, -1, -1};
    use_up_chunks(left, next_32, next_region, probes);
    chunk_insert(make_cmd(OP_INSERT, 1, 49, route49, 49), CHUNK_POOLS, left, rose);
    $display("MEASURE %s: /49 after %0d fill inserts, fresh chunks %b in result, QL2, QL3, QL4",
             row, probes, {rose[0], rose[1], rose[2], rose[3]});
  end
  if (!rose[0]) fail_now($sformatf("%s: the /49 never took a fresh result chunk", row));

  stream_keys.push_back('{key_inside(route49, 49), 1});
  stream_keys.push_back('{key_inside(command.prefix, 32'(command.len)), 1});
  stash_before = occ_stash[BANK_61];
  entries_before = occ_entries[BANK_61];
  repeat (64) @(posedge clk);
  send_command(make_cmd(OP_DELETE, 1, 49, route49, '0));
  measure_row(row, command);
  check_bank_counts(row);
  report_place(row, entries_before, stash_before);
endtask

task automatic report_place(string row, int unsigned entries_before, int unsigned stash_before);
  quiet_point();
  $display("MEASURE %s: /61 bank %0d to %0d entries, stash %0d to %0d", row, entries_before,
           occ_entries[BANK_61], stash_before, occ_stash[BANK_61]);
endtask

task automatic test_v6_merge_budget();
  bit [KEY_W-1:0] node;
  bit [KEY_W-1:0] measured[3];
  int unsigned next_32;
  int unsigned next_region;
  int unsigned stash_before;
  int unsigned entries_before;
  string row;

  start_ds();
  u_lookups.ready_percent = 100;
  node = 128'h2001_0db8_0000_0000_0000_0000_0000_0000;
  next_32 = 0;
  next_region = 0;
  stream_keys = '{
      '{below_32(node, 4, 15) | 128'h1, 1},
      '{hung_off_32(node, 4, 13) | 128'h9, 1},
      '{hung_off_32(node, 1, 0) | 128'h3, 1}
  };
  stream_next = 0;
  source = SOURCE_LIST;

  // 30 next hops and 29 hash counts, position 14 of /36 left clear
  for (int unsigned k = 1; k <= 4; k++) begin
    for (int unsigned v = 0; v < (1 << k); v++) begin
      insert6(32 + k, below_32(node, k, v), NH_W'(k * 16 + v));
      if (!(k == 4 && v == 14)) insert6(65 - k, hung_off_32(node, k, v), NH_W'(100 + k * 16 + v));
    end
  end
  check_bank_counts("59-entry QL1 bucket");

  load_bank_61(node);
  check_bank_counts("loaded /61 bank");
  loaded_61(node, 14, '0, measured[0]);
  loaded_61(node, 14, measured[0], measured[1]);
  loaded_61(node, 14, measured[1], measured[2]);
  foreach (measured[i]) stream_keys.push_back('{key_inside(measured[i], 61), 1});

  // Alone, then after a /49 delete that keeps and one that releases the
  // root entry of its /32. Each /61 is deleted again before the next row,
  // and the next one avoids the buckets it leaves free.
  entries_before = occ_entries[BANK_61];
  stash_before = occ_stash[BANK_61];
  row = "long insert, hash bit clear, 60th entry of a QL1 node, loaded bank";
  measure_row(row, make_cmd(OP_INSERT, 1, 61, measured[0], 61));
  report_place(row, entries_before, stash_before);
  delete6(61, measured[0]);
  merge_row_root("long insert, 60th QL1 entry, loaded bank, after a /49 delete keeping its root",
                 1, make_cmd(OP_INSERT, 1, 61, measured[1], 61), next_32, next_region);
  delete6(61, measured[1]);
  merge_row_root("long insert, 60th QL1 entry, loaded bank, after a /49 delete releasing its root",
                 0, make_cmd(OP_INSERT, 1, 61, measured[2], 61), next_32, next_region);
  $display("MEASURE merge budget: %0d /32s and %0d IPv4 regions added", next_32, next_region);

  source = SOURCE_NONE;
  wait_lookups();
  check_bank_counts("IPv6 merge budget");
  check_model_routes();
endtask

// Both families at once, with a response sink that waits for valid from
// reset, random command and completion rates and refused commands
task automatic test_v6_mixed();
  int unsigned v4_routes;
  int unsigned v6_routes;
  int unsigned updates;
  v4_routes = plusarg_or("TABLE", 800);
  v6_routes = plusarg_or("V6_TABLE", 800);
  updates = plusarg_or("UPDATES", 1600);
  start_ds();

  gen.v4.scale_long(400);
  gen.v4.scale_short(1000);
  gen.v6.floor_lengths(8, 16, 20);
  gen.v6.floor_lengths(17, 31, 30);
  gen.v6.scale_lengths(49, 128, 500);
  gen.v6.floor_lengths(65, 128, 4);
  u_commands.valid_percent = 80;
  u_commands.ready_percent = 70;
  u_lookups.valid_percent = 90;
  source = SOURCE_GEN;

  load_table(v4_routes, v6_routes);
  check_bank_counts("after the load");
  for (int unsigned done = 0; done < updates; done += 400) begin
    run_updates(400, v4_routes, v6_routes, 5);
    check_bank_counts($sformatf("after %0d updates", done + 400));
  end
  check_model_routes();
  $display("MEASURE %0d IPv4 and %0d IPv6 routes live, %0d lookups checked", board.model.size(),
           board.model.size6(), board.responses);
  $display("MEASURE statuses ok %0d exists %0d notfound %0d linkfull %0d bad %0d",
           board.status_count[ST_OK], board.status_count[ST_EXISTS],
           board.status_count[ST_NOT_FOUND], board.status_count[ST_LINK_FULL],
           board.status_count[ST_BAD_CMD]);
  $display("MEASURE latency min %0d max %0d counted cycles, %0d to %0d cycles", board.latency_min,
           board.latency_max, board.cycles_min, board.cycles_max);
  if (board.responses == 0) board.error(cycle, "no lookup answered");
endtask

localparam int unsigned ROOT_BUCKETS = 4096;
localparam int unsigned ROOT_PLACES = 2 * BUCKET_WAYS + STASH_DEPTH;

// Both root buckets of a /32, as one word
function automatic bit [23:0] root_buckets(bit [31:0] root);
  bit [11:0] bucket[2];
  for (int unsigned sub = 0; sub < 2; sub++)
    bucket[sub] = 12'(int'(bank_hash(GROUP_ROOT, 0, sub, ROOT_KEY_W, LINK_KEY_W'(root)))
                      % ROOT_BUCKETS);
  return {bucket[1], bucket[0]};
endfunction

// /32s that share both root buckets with base. The H3 hash is linear, so
// base XOR any vector whose hash is zero lands in the same buckets. The
// zero-hash vectors come from an elimination over the rows of the 32 bits.
task automatic colliding_roots(bit [31:0] base, int unsigned count, output bit [31:0] roots[$]);
  bit [23:0] pivot_row[24];
  bit [31:0] pivot_bits[24];
  bit        pivot_used[24];
  bit [31:0] kernel[$];
  pivot_used = '{default: 0};
  for (int unsigned i = 0; i < 32; i++) begin
    bit [23:0] row;
    bit [31:0] bits;
    row  = root_buckets(32'(1) << i);
    bits = 32'(1) << i;
    for (int p = 23; p >= 0; p--) begin
      if (!row[p]) continue;
      if (!pivot_used[p]) begin
        pivot_used[p] = 1;
        pivot_row[p]  = row;
        pivot_bits[p] = bits;
        break;
      end
      row  ^= pivot_row[p];
      bits ^= pivot_bits[p];
    end
    if (row == '0) kernel.push_back(bits);
  end

  roots = '{base};
  for (int unsigned mix = 1; mix < (1 << kernel.size()) && roots.size() < count; mix++) begin
    bit [31:0] root;
    root = base;
    foreach (kernel[k]) if (mix[k]) root ^= kernel[k];
    if (root_buckets(root) != root_buckets(base)) fail_now("a kernel /32 hashes elsewhere");
    roots.push_back(root);
  end
  if (roots.size() < count) fail_now("too few colliding /32s");
endtask

// The root hash full: 24 /32s on one bucket pair fill its eight places and
// the stash, and the next /32 of any IPv6 class above /32 is refused
task automatic test_v6_root_full();
  bit [31:0] roots[$];
  bit [KEY_W-1:0] prefix[$];
  int unsigned words_before[DS_POOLS];
  int unsigned entries_before[DS_BANK_COUNT];
  int unsigned stash_before[DS_BANK_COUNT];

  start_ds();
  board.allow_capacity = 1;
  u_lookups.ready_percent = 90;
  colliding_roots(32'h2001_0db8, ROOT_PLACES + 3, roots);
  foreach (roots[i]) prefix.push_back({roots[i], 16'h0001, 16'h00ab, 64'h0});
  stream_keys = '{'{prefix[0], 1}, '{prefix[ROOT_PLACES - 1], 1}, '{prefix[ROOT_PLACES], 1}};
  stream_next = 0;
  source = SOURCE_LIST;

  for (int unsigned i = 0; i < ROOT_PLACES; i++) insert6(48, prefix[i], NH_W'(100 + i));
  check_bank_counts("root buckets and stash full");
  if (occ_entries[DS_BANK_ROOT] != 2 * BUCKET_WAYS || occ_stash[DS_BANK_ROOT] != STASH_DEPTH)
    board.error(cycle, $sformatf("root hash holds %0d + %0d entries, expected %0d + %0d",
                                 occ_entries[DS_BANK_ROOT], occ_stash[DS_BANK_ROOT],
                                 2 * BUCKET_WAYS, STASH_DEPTH));
  words_before = occ_words;
  entries_before = occ_entries;
  stash_before = occ_stash;

  // One refusal per class that needs a root entry, with nothing changed
  insert6(48, prefix[ROOT_PLACES], 48, ST_BANK_FULL);
  insert6(56, prefix[ROOT_PLACES + 1], 56, ST_BANK_FULL);
  insert6(96, prefix[ROOT_PLACES + 2], 96, ST_BANK_FULL);
  expect6_miss(prefix[ROOT_PLACES], "refused /48");
  expect6_miss(prefix[ROOT_PLACES + 1], "refused /56");
  expect6_miss(prefix[ROOT_PLACES + 2], "refused /96");
  quiet_point();
  if (occ_words != words_before || occ_entries != entries_before || occ_stash != stash_before)
    board.error(cycle, "occupancy changed by a bank full insert");
  check_model_routes();

  // Deletes and modifies of absent routes under a /32 with a root entry
  delete6(72, prefix[0], ST_NOT_FOUND);
  modify6(96, prefix[0], 96, ST_NOT_FOUND);
  delete6(56, prefix[0], ST_NOT_FOUND);

  // A /32 in the stash leaves, and its place takes the refused link route
  delete6(48, prefix[ROOT_PLACES - 1]);
  insert6(96, prefix[ROOT_PLACES + 2], 96);
  expect6(prefix[ROOT_PLACES + 2], 96, 96, "link route in the freed place");
  insert6(48, prefix[ROOT_PLACES], 48, ST_BANK_FULL);
  check_bank_counts("link route in the freed place");

  source = SOURCE_NONE;
  delete6(96, prefix[ROOT_PLACES + 2]);
  for (int unsigned i = 0; i < ROOT_PLACES - 1; i++) delete6(48, prefix[i]);
  check_bank_counts("everything deleted");
  check_model_routes();
endtask

// Latency of each family alone and mixed, under random backpressure with
// commands running, then with resp_ready held high
task automatic test_ds_latency();
  string phases[3] = '{"IPv4", "IPv6", "mixed"};
  int unsigned key_percent[3] = '{0, 100, 50};
  start_ds();
  gen.v6.scale_lengths(49, 128, 500);
  source = SOURCE_GEN;
  load_table(300, 300);
  foreach (phases[phase]) begin
    gen.v6_key_percent = key_percent[phase];
    for (int held = 0; held < 2; held++) begin
      source = SOURCE_GEN;
      vary_backpressure = held == 0;
      u_lookups.ready_percent = 100;
      board.clear_stats();
      fork
        run_updates(200, 300, 300, 5);
      join_none
      repeat (20000) @(posedge clk);
      disable fork;
      wait_commands();
      vary_backpressure = 0;
      source = SOURCE_NONE;
      u_lookups.ready_percent = 100;
      wait_lookups();
      $display("MEASURE %s, %s: latency %0d to %0d counted cycles, %0d to %0d cycles, %0d responses",
               phases[phase], held != 0 ? "resp_ready high" : "random backpressure",
               board.latency_min, board.latency_max, board.cycles_min, board.cycles_max,
               board.responses);
      if (board.responses == 0) board.error(cycle, "no response");
      if (board.latency_min != board.latency_max) board.error(cycle, "latency not fixed");
      if (held != 0 && (board.cycles_min != 64'(DS_LATENCY_READY_CYCLES - 1) ||
                   board.cycles_max != 64'(DS_LATENCY_READY_CYCLES - 1)))
        board.error(cycle, $sformatf(
                    "latency with resp_ready high is not %0d cycles", DS_LATENCY_READY_CYCLES - 1));
    end
  end
endtask

// Three lookups in four cycles of both families while a command always waits
task automatic test_ds_full_rate();
  int unsigned window;
  int unsigned lookups;
  int unsigned commands;
  longint advanced;
  start_ds();
  window = 4 * plusarg_or("WINDOW", 10000);
  u_lookups.valid_percent = 100;
  u_lookups.ready_percent = 100;
  source = SOURCE_GEN;
  load_table(1000, 1000);
  fork
    run_updates(1_000_000, 1000, 1000, 0);
  join_none
  repeat (64) @(posedge clk);
  lookups  = board.accepted_lookups;
  commands = board.completions;
  advanced = board.advances;
  repeat (window) @(posedge clk);
  lookups  = board.accepted_lookups - lookups;
  commands = board.completions - commands;
  advanced = board.advances - advanced;
  disable fork;
  u_commands.flush();
  wait_commands();
  source = SOURCE_NONE;
  wait_lookups();
  $display("MEASURE %0d lookups in %0d advancing cycles of %0d, %0.4f per cycle", lookups,
           advanced, window, real'(lookups) / real'(advanced));
  $display("MEASURE %0d commands in %0d cycles, %0.1f cycles each, %0.2f M updates/s at 425 MHz",
           commands, window, real'(window) / real'(commands),
           425.0 * real'(commands) / real'(window));
  if (4 * lookups != 3 * advanced)
    board.error(cycle, "lookup rate with updates running is not three in four cycles");
  if (commands == 0) board.error(cycle, "no command completed in the window");
endtask

// The full dual-stack table in shuffled order, then an IPv6 churn
task automatic test_ds_load();
  int unsigned v4_routes;
  int unsigned v6_routes;
  int unsigned churn;
  cmd_t commands[$];
  route6_t gone[$];
  longint start;

  v4_routes = plusarg_or("TABLE", 524288);
  v6_routes = plusarg_or("V6_TABLE", 131072);
  churn = plusarg_or("CHURN", v6_routes / 10);
  gen = new(64'(seed), plusarg_or("REGIONS", v4_routes / 16), plusarg_or("BLOCKS", 4),
            plusarg_or("V6_REGIONS", v6_routes / 8), plusarg_or("V6_BLOCKS", 4));
  $display("MEASURE load: %0d IPv4 routes in %0d regions, %0d IPv6 routes in %0d regions",
           v4_routes, gen.v4.regions.size(), v6_routes, gen.v6.regions.size());
  start_ds();

  for (int unsigned i = 0; i < v4_routes; i++) commands.push_back(gen.insert_new(0));
  for (int unsigned i = 0; i < v6_routes; i++) commands.push_back(gen.insert_new(1));
  commands.shuffle();

  foreach (bank_high_water[bank]) begin
    bank_high_water[bank]  = 0;
    stash_high_water[bank] = 0;
  end
  sample_high_water = 1;
  u_lookups.valid_percent = 100;
  u_lookups.ready_percent = 100;
  source = SOURCE_GEN;
  start = cycle;
  foreach (commands[i]) begin
    send_command(commands[i]);
    wait_queue(4);
    // Flushed, so a run of hours shows its progress in the log
    if (i % 16384 == 16383) begin
      $display("load: %0d commands sent, cycle %0d", i + 1, cycle);
      $fflush();
    end
  end
  wait_commands();
  $display("MEASURE load: %0d IPv4 and %0d IPv6 routes, ok %0d, no space %0d, bank full %0d, link full %0d, %0d cycles",
           board.model.size(), board.model.size6(), board.status_count[ST_OK],
           board.status_count[ST_NO_SPACE], board.status_count[ST_BANK_FULL],
           board.status_count[ST_LINK_FULL], cycle - start);
  if (board.status_count[ST_OK] != commands.size()) board.error(cycle, "commands refused in the load");
  report_occupancy("load");
  report_bank_high("load");
  check_bank_counts("after the load");
  check_model_routes();

  // Delete a tenth of the IPv6 routes and insert them again in another order
  start = cycle;
  for (int unsigned i = 0; i < churn && gen.v6.live.size() > 0; i++) begin
    int unsigned index;
    route6_t route;
    index = gen.v6.below(gen.v6.live.size());
    route = gen.v6.live[index];
    gen.v6.remove_live(index);
    gone.push_back(route);
    send_command(gen.v6.make_cmd(OP_DELETE, route.len, route.prefix, '0));
    wait_queue(4);
  end
  gone.shuffle();
  foreach (gone[i]) begin
    gen.v6.add_live(gone[i]);
    send_command(gen.v6.make_cmd(OP_INSERT, gone[i].len, gone[i].prefix, gone[i].nh));
    wait_queue(4);
  end
  wait_commands();
  $display("MEASURE churn: %0d IPv6 routes deleted and inserted again, ok %0d of %0d, %0d cycles",
           gone.size(), board.status_count[ST_OK] - commands.size(), 2 * gone.size(),
           cycle - start);
  if (board.status_count[ST_OK] != commands.size() + 2 * gone.size())
    board.error(cycle, "commands refused in the churn");
  report_occupancy("churn");
  report_bank_high("churn");
  check_bank_counts("after the churn");
  sample_high_water = 0;
endtask

task automatic report_bank_high(string where);
  for (int bank = 0; bank < DS_BANK_COUNT; bank++)
    $display("MEASURE %s: %-12s high water %0d entries, %0d in the stash", where, bank_name(bank),
             bank_high_water[bank], stash_high_water[bank]);
endtask

// Every prefix of one length under a common shorter prefix, in random order,
// one insert at a time, until the first bank full. The bank must hold 80
// percent of its bucket places, counting the stash, before it answers bank
// full, and at most 8 entries in its stash when it first gets there.
localparam int unsigned FILL_STASH_MAX = 8;

task automatic block_fill(string name, int unsigned bank, bit [KEY_W-1:0] base,
                          int unsigned base_len, int unsigned len);
  bit [KEY_W-1:0] prefixes[$];
  bit [ROOT_KEY_W-1:0] root;
  int unsigned places;
  int unsigned target;
  int unsigned inserted;
  int unsigned stash_at_target;
  bit reached;
  bit full;

  places = 2 * BUCKET_WAYS * (bank >= DS_BANK_LINK_BASE ? DS_LINK_BUCKETS : DS_V6_BANK_BUCKETS);
  target = (4 * places + 4) / 5;
  root = base[KEY_W-1-:ROOT_KEY_W];
  for (int unsigned value = 0; value < (1 << (len - base_len)); value++)
    prefixes.push_back(key_mask(base, base_len) | (KEY_W'(value) << (KEY_W - len)));
  prefixes.shuffle();

  // Lookups inside the block, and inside every route once it is in
  stream_keys.delete();
  for (int unsigned i = 0; i < 16; i++) stream_keys.push_back('{key_inside(base, base_len), 1});
  stream_next = 0;
  source = SOURCE_LIST;

  quiet_point();
  if (occ_entries[bank] + occ_stash[bank] != 0)
    board.error(cycle, $sformatf("%s: %s holds %0d + %0d entries before the fill", name,
                                 bank_name(bank), occ_entries[bank], occ_stash[bank]));

  inserted = 0;
  stash_at_target = 0;
  reached = 0;
  full = 0;
  foreach (prefixes[i]) begin
    send_command(make_cmd(OP_INSERT, 1, len, prefixes[i], NH_W'((len << 12) + i)));
    wait_commands();
    if (board.last_status == ST_BANK_FULL) begin
      full = 1;
      stream_keys.push_back('{key_inside(prefixes[i], len), 1});
      break;
    end
    if (board.last_status != ST_OK) begin
      board.error(cycle, $sformatf("%s: insert %s/%0d answered %s", name, ip6_string(
                                   prefixes[i]), len, status_name(board.last_status)));
      break;
    end
    inserted++;
    stream_keys.push_back('{key_inside(prefixes[i], len), 1});

    // The slot comes from the model, which follows the start slot of the /32
    if (inserted == 1 && len > LINK_BASE_LEN && (!board.model.link_slots.exists(root) ||
        board.model.link_slots[root][bank-DS_BANK_LINK_BASE] != LEN_W'(len)))
      fail_now($sformatf("%s: /%0d is not in the slot of %s", name, len, bank_name(bank)));

    quiet_point();
    if (!reached && occ_entries[bank] + occ_stash[bank] >= target) begin
      reached = 1;
      stash_at_target = occ_stash[bank];
    end
  end

  quiet_point();
  $display("MEASURE block fill, %s: %s after %0d routes, %0d in buckets and %0d in the stash, %0d of %0d places (%0.1f%%), stash %s at 80 percent",
           name, full ? "first bank full" : "no bank full", inserted, occ_entries[bank],
           occ_stash[bank], occ_entries[bank] + occ_stash[bank], places,
           100.0 * real'(occ_entries[bank] + occ_stash[bank]) / real'(places),
           reached ? $sformatf("%0d", stash_at_target) : "not reached");
  if (full && !reached)
    board.error(cycle, $sformatf("%s: bank full at %0d of %0d places, below the %0d of 80 percent",
                                 name, occ_entries[bank] + occ_stash[bank], places, target));
  if (reached && stash_at_target > FILL_STASH_MAX)
    board.error(cycle, $sformatf("%s: %0d stash entries at 80 percent, more than %0d", name,
                                 stash_at_target, FILL_STASH_MAX));
  check_bank_counts(name);
endtask

// A block of 2,048 routes into an IPv6 bank twice and into a link bank
task automatic test_ds_block_fill();
  bit [KEY_W-1:0] link_base;

  start_ds();
  board.allow_capacity = 1;
  u_lookups.ready_percent = 90;

  block_fill("IPv6 /55 under one /44", DS_BANK_V6_BASE + 55 - V6_BANK_FIRST_LEN,
             128'h2001_0db8_0a50_0000_0000_0000_0000_0000, 44, 55);
  block_fill("IPv6 /63 under one /52", DS_BANK_V6_BASE + 63 - V6_BANK_FIRST_LEN,
             128'h2001_0db9_1234_5000_0000_0000_0000_0000, 52, 63);

  // The start slot of 2001:dba::/32 is 0, so a /70 and a /74 take slots 0
  // and 1, and the /78 routes slot 2
  link_base = 128'h2001_0dba_0000_0000_a000_0000_0000_0000;
  insert6(70, 128'h2001_0dba_0000_0001_0000_0000_0000_0000, 70);
  insert6(74, 128'h2001_0dba_0000_0002_0000_0000_0000_0000, 74);
  block_fill("link /78 under one /67", DS_BANK_LINK_BASE + 2, link_base, 67, 78);

  source = SOURCE_NONE;
  wait_lookups();
  check_model_routes();
endtask

`endif
