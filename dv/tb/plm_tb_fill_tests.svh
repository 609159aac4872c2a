// Occupancy and bank fill tests, included in plm_tb_top

// Random route of one length, its prefix inside base/base_len
function automatic route_t random_route(int unsigned len, bit [31:0] base, int unsigned base_len);
  route_t route;
  bit [31:0] free_bits;
  free_bits = (base_len == 0) ? 32'hffff_ffff : (32'hffff_ffff >> base_len);
  route.len = len;
  route.prefix = v4_mask(base | ($urandom & free_bits), len);
  route.nh = NH_W'($urandom);
  return route;
endfunction

function automatic void add_distinct(ref route_t routes[$], ref bit taken[route_key_t],
                                     input route_t route);
  if (taken.exists(route_key(route.len, route.prefix))) return;
  taken[route_key(route.len, route.prefix)] = 1;
  routes.push_back(route);
endfunction

// Every length once or more, with the long ones partly packed under a few
// shared /24 positions and partly spread over 10.0.0.0/8
function automatic void drain_routes(ref route_t routes[$]);
  bit taken[route_key_t];
  bit [31:0] shared[8];
  routes.delete();
  foreach (shared[i]) shared[i] = v4_mask(ip(10, 0, 0, 0) | ($urandom & 32'h00ff_ffff), 24);
  for (int unsigned len = 0; len <= 32; len++) begin
    int unsigned count;
    if (len < 8) count = 1;
    else if (len < 16) count = 3;
    else if (len <= 24) count = 16;
    else count = 32;
    for (int unsigned i = 0; i < count; i++) begin
      if (len < 8) add_distinct(routes, taken, random_route(len, 0, 0));
      else if (len > 24 && i % 2 == 0)
        add_distinct(routes, taken, random_route(len, shared[$urandom_range(7)], 24));
      else add_distinct(routes, taken, random_route(len, ip(10, 0, 0, 0), 8));
    end
  end
endfunction

function automatic void shuffle_routes(ref route_t routes[$]);
  route_t route;
  int unsigned index;
  for (int unsigned i = routes.size(); i > 1; i--) begin
    index = $urandom_range(i - 1);
    route = routes[i-1];
    routes[i-1] = routes[index];
    routes[index] = route;
  end
endfunction

task automatic check_empty_occupancy(const ref int unsigned empty_words[3], input string where);
  for (int pool = 0; pool < 3; pool++)
    if (32'(pool_words_used[pool]) != empty_words[pool])
      board.error(cycle, $sformatf(
                  "%s: pool_words_used[%0d] %0d, empty table had %0d",
                  where,
                  pool,
                  pool_words_used[pool],
                  empty_words[pool]
                  ));
  for (int unsigned bank = 0; bank < V4_BANKS; bank++)
    if (bank_entries[bank] != 0 || stash_used[bank] != 0)
      board.error(cycle, $sformatf(
                  "%s: /%0d bank holds %0d entries and %0d in the stash",
                  where,
                  V4_BANK_FIRST_LEN + bank,
                  bank_entries[bank],
                  stash_used[bank]
                  ));
endtask

// Load every length, delete everything, and the occupancy must return to
// the empty table figures
task automatic test_drain_empty();
  route_t routes[$];
  int unsigned empty_words[3];
  int unsigned reserve_words[3];
  int unsigned loaded_words[3];

  // Empty table after the first command
  u_lookups.ready_percent  = 90;
  u_commands.ready_percent = 100;
  delete_route(24, ip(10, 0, 0, 0), ST_NOT_FOUND);
  wait_advances(4);
  reserve_words = '{1, 31, 63};
  foreach (empty_words[pool]) begin
    empty_words[pool] = 32'(pool_words_used[pool]);
    if (empty_words[pool] != reserve_words[pool])
      board.error(cycle, $sformatf(
                  "empty table: pool_words_used[%0d] %0d, reserve is %0d",
                  pool,
                  empty_words[pool],
                  reserve_words[pool]
                  ));
  end
  check_empty_occupancy(empty_words, "empty table");

  // Load with lookups inside the routes
  drain_routes(routes);
  stream_keys.delete();
  foreach (routes[i])
    stream_keys.push_back(routes[i].prefix | ($urandom & (32'hffff_ffff >> routes[i].len)));
  stream_next = 0;
  source = SOURCE_LIST;
  foreach (routes[i]) begin
    u_commands.send(make_cmd(OP_INSERT, routes[i].len, routes[i].prefix, routes[i].nh));
    wait_queue(4);
  end
  wait_commands();
  check_bank_counts("after the load");
  foreach (loaded_words[pool]) loaded_words[pool] = 32'(pool_words_used[pool]);
  $display("MEASURE drain: %0d routes loaded, words used PL1 %0d, PL2 %0d, result %0d",
           board.model.size(), loaded_words[0], loaded_words[1], loaded_words[2]);
  if (board.model.size() != routes.size()) board.error(cycle, "routes refused in the load");

  // Delete in another order
  shuffle_routes(routes);
  foreach (routes[i]) begin
    u_commands.send(make_cmd(OP_DELETE, routes[i].len, routes[i].prefix, '0));
    wait_queue(4);
  end
  wait_commands();
  stop_traffic();
  repeat (300) @(posedge clk);
  wait_advances(4);
  if (board.model.size() != 0) board.error(cycle, "model not empty after deleting every route");
  $display("MEASURE drain: after deleting, words used PL1 %0d, PL2 %0d, result %0d",
           pool_words_used[0], pool_words_used[1], pool_words_used[2]);
  check_empty_occupancy(empty_words, "after deleting every route");
  foreach (routes[i]) expect_miss(routes[i].prefix | ($urandom & (32'hffff_ffff >> routes[i].len)));
  wait_lookups();
endtask

// Distinct random /28 routes in one /20 of the small build until the bank
// is full or 90 percent of its bucket places are taken
task automatic test_bank_fill();
  localparam int unsigned LEN = 28;
  localparam int unsigned BANK = LEN - V4_BANK_FIRST_LEN;
  localparam int unsigned PLACES = 2 * BUCKET_WAYS * BANK_BUCKETS;
  route_t routes[$];
  bit taken[route_key_t];
  route_t route;
  status_e status;
  bit [31:0] base;
  int unsigned attempts;
  int unsigned deleted;

  if (!SMALL) fail_now("bank fill test needs the small build");
  board.allow_capacity = 1;
  u_lookups.ready_percent = 80;
  u_commands.ready_percent = 100;
  base = ip(10, 1, 16, 0);
  insert_route(16, base & 32'hffff_0000, 100);
  stream_keys = '{base | 32'h0000_0101};
  stream_next = 0;
  source = SOURCE_LIST;

  // Fill
  status = ST_OK;
  attempts = 0;
  while (status == ST_OK && bank_entries[BANK] * 10 < PLACES * 9 && attempts < 256) begin
    do route = random_route(LEN, base, 20); while (taken.exists(route_key(LEN, route.prefix)));
    attempts++;
    run_command(make_cmd(OP_INSERT, LEN, route.prefix, route.nh), status);
    if (status == ST_OK) begin
      taken[route_key(LEN, route.prefix)] = 1;
      routes.push_back(route);
      stream_keys.push_back(route.prefix | 32'h5);
    end else if (status != ST_BANK_FULL) begin
      board.error(cycle, $sformatf(
                  "insert %s/%0d: status %s", ip_string(route.prefix), LEN, status_name(status)));
    end
    wait_advances(4);
  end
  $display("MEASURE bank fill: %0d routes, last status %s, bank entries %0d of %0d, stash %0d",
           routes.size(), status_name(status), bank_entries[BANK], PLACES, stash_used[BANK]);
  if (status == ST_OK && bank_entries[BANK] * 10 < PLACES * 9)
    board.error(cycle, "bank neither full nor 90 percent used");
  check_bank_counts("after the fill");

  // Every route answers
  source = SOURCE_NONE;
  wait_lookups();
  foreach (routes[i])
    expect_lookup(routes[i].prefix | ($urandom & 32'hf), 0, board.model.lookup(routes[i].prefix, 0),
                  "filled bank");
  wait_lookups();

  // Delete every second route
  source  = SOURCE_LIST;
  deleted = 0;
  for (int unsigned i = 0; i < routes.size(); i += 2) begin
    delete_route(LEN, routes[i].prefix);
    deleted++;
  end
  check_bank_counts("after deleting half");
  $display("MEASURE bank fill: %0d deleted, bank entries %0d, stash %0d", deleted,
           bank_entries[BANK], stash_used[BANK]);
  source = SOURCE_NONE;
  wait_lookups();
  foreach (routes[i])
    expect_lookup(routes[i].prefix | ($urandom & 32'hf), 0, board.model.lookup(routes[i].prefix, 0),
                  "half deleted");
  wait_lookups();

  // Empty the bank
  source = SOURCE_LIST;
  for (int unsigned i = 1; i < routes.size(); i += 2) delete_route(LEN, routes[i].prefix);
  delete_route(16, base & 32'hffff_0000);
  check_bank_counts("after deleting all");
  if (bank_entries[BANK] != 0 || stash_used[BANK] != 0)
    board.error(cycle, "bank not empty after deleting every route");
endtask

// Every route of the model once, with a random key inside it
task automatic check_model_routes();
  source = SOURCE_NONE;
  wait_lookups();
  foreach (board.model.routes[where]) begin
    int unsigned len;
    bit [31:0] prefix;
    len = int'(where[V4_KEY_W+:LEN_W]);
    prefix = where[V4_KEY_W-1:0];
    u_lookups.send({prefix | ($urandom & (len == 0 ? 32'hffff_ffff : 32'hffff_ffff >> len)),
                   $urandom, $urandom, $urandom}, 0);
    if (u_lookups.queued() > 16) @(posedge clk);
  end
  wait_lookups();
endtask

// Free PL2 nodes at a quiet point, reserves and held blocks counted as used
task automatic free_pl2_nodes(output int unsigned free_nodes);
  wait_commands();
  wait_advances(4);
  free_nodes = PL2_DEPTH - 32'(pool_words_used[1]);
endtask

task automatic independence_step(cmd_t command, ref cmd_t commands[$], ref status_e statuses[$],
                                 output status_e status);
  run_command(command, status);
  commands.push_back(command);
  statuses.push_back(status);
endtask

function automatic bit [31:0] region_base(int unsigned region);
  return ip(20, region, 0, 0);
endfunction

// Fill PL2 with two-node and then one-node child arrays until a new region
// is refused. Then each attempt aims at the shape where the only free PL2
// block is one node, a delete frees its buddy, and an insert needing one
// node and one needing two follow. Which regions are buddies cannot be seen
// at the ports, so an attempt deletes a one-node region next to one just
// deleted (regions that were inserted one after the other were most likely
// split from one pair). The second half of the attempt deletes the new
// region again and asks for two nodes first, which succeeds only when the
// shape was reached.
task automatic independence_fill(ref cmd_t commands[$], ref status_e statuses[$],
                                 output int unsigned buddy_pairs);
  int unsigned singles[$];
  int unsigned next_region;
  int unsigned free_nodes;
  int unsigned index;
  int unsigned victim;
  int unsigned grown;
  int unsigned added;
  status_e status;
  status_e grown_status;
  status_e new_status;

  for (int unsigned region = 0; region < 40; region++) begin
    independence_step(make_cmd(OP_INSERT, 24, region_base(region), NH_W'(region)), commands,
                      statuses, status);
    independence_step(make_cmd(OP_INSERT, 24, region_base(region) | 32'h0000_1000, NH_W'(region)),
                      commands, statuses, status);
  end
  next_region = 40;
  do begin
    independence_step(make_cmd(OP_INSERT, 24, region_base(next_region), NH_W'(next_region)),
                      commands, statuses, status);
    if (status == ST_OK) singles.push_back(next_region);
    next_region++;
  end while (status == ST_OK && next_region < 63);
  free_pl2_nodes(free_nodes);
  $display("MEASURE independence: %0d one-node regions, %0d PL2 nodes free, last insert %s",
           singles.size(), free_nodes, status_name(status));

  buddy_pairs = 0;
  for (int unsigned attempt = 0; attempt < 12 && singles.size() > 4; attempt++) begin
    // Exactly one free node, left by deleting a region
    free_pl2_nodes(free_nodes);
    while (free_nodes > 0) begin
      independence_step(make_cmd(OP_INSERT, 24, region_base(next_region), NH_W'(next_region)),
                        commands, statuses, status);
      if (status == ST_OK) singles.push_back(next_region);
      next_region++;
      free_pl2_nodes(free_nodes);
      if (status != ST_OK) break;
    end
    index = 1 + (attempt * 5) % (singles.size() - 2);
    independence_step(make_cmd(OP_DELETE, 24, region_base(singles[index]), '0), commands,
                      statuses, status);
    singles.delete(index);
    if (attempt % 2 == 1) index--;
    victim = singles[index];
    singles.delete(index);
    grown = singles[0];
    free_pl2_nodes(free_nodes);

    // The shape: delete, then one node, then two
    independence_step(make_cmd(OP_DELETE, 24, region_base(victim), '0), commands, statuses,
                      status);
    added = next_region++;
    independence_step(make_cmd(OP_INSERT, 24, region_base(added), NH_W'(added)), commands,
                      statuses, new_status);
    independence_step(make_cmd(OP_INSERT, 24, region_base(grown) | 32'h0000_1000, NH_W'(grown)),
                      commands, statuses, grown_status);
    $display("attempt %0d, %0d PL2 nodes free: delete region %0d %s, new region %0d %s, %s",
             attempt, free_nodes, victim, status_name(status), added, status_name(new_status),
             $sformatf("second child of region %0d %s", grown, status_name(grown_status)));
    if (grown_status == ST_OK) void'(singles.pop_front());

    // Free the new region again and ask for two nodes first
    free_pl2_nodes(free_nodes);
    independence_step(make_cmd(OP_DELETE, 24, region_base(added), '0), commands, statuses,
                      status);
    grown = singles[0];
    independence_step(make_cmd(OP_INSERT, 24, region_base(grown) | 32'h0000_1000, NH_W'(grown)),
                      commands, statuses, grown_status);
    added = next_region++;
    independence_step(make_cmd(OP_INSERT, 24, region_base(added), NH_W'(added)), commands,
                      statuses, new_status);
    $display("attempt %0d, %0d PL2 nodes free: delete the new region %s, %s, new region %0d %s",
             attempt, free_nodes, status_name(status),
             $sformatf("second child of region %0d %s", grown, status_name(grown_status)), added,
             status_name(new_status));
    if (grown_status == ST_OK) begin
      void'(singles.pop_front());
      if (free_nodes == 1) buddy_pairs++;
    end
    if (new_status == ST_OK) singles.push_back(added);
  end
endtask

// Random inserts, deletes and modifies over a fixed pool of routes in the
// filled regions, more inserts than deletes so the RAMs stay full
function automatic void independence_churn(int unsigned count, int unsigned regions,
                                           ref cmd_t commands[$]);
  route_t pool[$];
  bit taken[route_key_t];
  route_t route;
  int unsigned roll;
  int unsigned len;
  bit [31:0] prefix;

  while (pool.size() < 360) begin
    roll = $urandom_range(99);
    if (roll < 20) len = 17 + $urandom_range(3);
    else if (roll < 75) len = 21 + $urandom_range(3);
    else if (roll < 90) len = 25 + $urandom_range(3);
    else len = 29 + $urandom_range(3);
    prefix = region_base($urandom_range(regions - 1)) | 32'($urandom_range(1)) << 12 |
        32'($urandom_range(3)) << 8 | 32'($urandom_range(255));
    route.len = len;
    route.prefix = v4_mask(prefix, len);
    route.nh = NH_W'($urandom);
    add_distinct(pool, taken, route);
  end
  for (int unsigned i = 0; i < count; i++) begin
    route = pool[$urandom_range(pool.size() - 1)];
    roll  = $urandom_range(99);
    if (roll < 55) commands.push_back(make_cmd(OP_INSERT, route.len, route.prefix, route.nh));
    else if (roll < 90) commands.push_back(make_cmd(OP_DELETE, route.len, route.prefix, '0));
    else commands.push_back(make_cmd(OP_MODIFY, route.len, route.prefix, NH_W'($urandom)));
  end
endfunction

// One fixed command stream near the capacity of the small build, first with
// no lookups and then, after a reset, with lookups at full rate and random
// backpressure, one command at a time and then queued. Every status must be
// the same in all three runs.
task automatic test_traffic_independence();
  cmd_t commands[$];
  cmd_t churn[$];
  status_e quiet[$];
  status_e busy[$];
  status_e queued[$];
  status_e status;
  int unsigned buddy_pairs;
  int unsigned fill_count;

  if (!SMALL) fail_now("traffic independence test needs the small build");
  board.allow_capacity = 1;
  u_lookups.ready_percent  = 100;
  u_commands.ready_percent = 100;

  // Without lookups. The fill and buddy rounds steer by the statuses they
  // get, and the churn is drawn in advance, so the second run replays the
  // exact command list.
  independence_fill(commands, quiet, buddy_pairs);
  fill_count = commands.size();
  report_occupancy("independence fill");
  independence_churn(plusarg_or("UPDATES", 1200), 64, churn);
  foreach (churn[i]) independence_step(churn[i], commands, quiet, status);
  report_occupancy("independence churn");
  $display(
      "MEASURE independence: %0d commands (%0d in the fill), ok %0d, exists %0d, notfound %0d, no space %0d, bank full %0d",
      commands.size(), fill_count, board.status_count[ST_OK], board.status_count[ST_EXISTS],
      board.status_count[ST_NOT_FOUND], board.status_count[ST_NO_SPACE],
      board.status_count[ST_BANK_FULL]);
  $display("MEASURE independence: the buddy pair shape was reached in %0d of the attempts",
           buddy_pairs);
  if (board.status_count[ST_NO_SPACE] == 0) board.error(cycle, "the stream never got no space");
  check_model_routes();
  check_bank_counts("independence without lookups");

  // The same commands with lookups into every region
  reset_core(2);
  wait_init();
  stream_keys.delete();
  for (int unsigned region = 0; region < 96; region++) begin
    stream_keys.push_back(region_base(region) | 32'($urandom_range(16'h1fff)));
    stream_keys.push_back(region_base(region) | 32'h0000_0001);
  end
  stream_next = 0;
  u_lookups.valid_percent = 100;
  source = SOURCE_LIST;
  vary_backpressure = 1;
  foreach (commands[i]) begin
    run_command(commands[i], status);
    busy.push_back(status);
  end
  vary_backpressure = 0;
  u_lookups.ready_percent = 100;
  u_commands.ready_percent = 100;
  check_model_routes();
  check_bank_counts("independence with lookups");
  $display("MEASURE independence: %0d lookups answered in the run with lookups", board.responses);

  compare_statuses(commands, quiet, busy, "one at a time with lookups");

  // Once more with lookups and up to five commands queued, so a command
  // starts right behind the one before. The model takes the refusals of the
  // first run as they are accepted.
  reset_core(2);
  wait_init();
  board.capacity_plan = quiet;
  board.statuses.delete();
  board.record_statuses = 1;
  source = SOURCE_LIST;
  vary_backpressure = 1;
  foreach (commands[i]) begin
    u_commands.send(commands[i]);
    wait_queue(4);
  end
  wait_commands();
  vary_backpressure = 0;
  board.record_statuses = 0;
  u_lookups.ready_percent = 100;
  u_commands.ready_percent = 100;
  check_model_routes();
  check_bank_counts("independence with queued commands");
  queued = board.statuses;
  compare_statuses(commands, quiet, queued, "queued with lookups");
endtask

task automatic compare_statuses(const ref cmd_t commands[$], const ref status_e quiet[$],
                                const ref status_e busy[$], input string run);
  int unsigned differ;
  differ = 0;
  if (busy.size() != quiet.size())
    board.error(cycle, $sformatf("%s: %0d statuses, expected %0d", run, busy.size(), quiet.size()));
  foreach (quiet[i]) begin
    if (i < busy.size() && busy[i] != quiet[i]) begin
      if (differ == 0)
        $display("MEASURE independence, %s: first status difference at command %0d of %0d", run,
                 i, commands.size());
      differ++;
      board.error(cycle, $sformatf(
                  "%s, command %0d (%s %s/%0d): %s without lookups, %s here",
                  run,
                  i,
                  board.opcode_name(
                      commands[i].opcode
                  ),
                  ip_string(
                      v4_address(commands[i].prefix)
                  ),
                  commands[i].len,
                  status_name(
                      quiet[i]
                  ),
                  status_name(
                      busy[i]
                  )
                  ));
    end
  end
  $display("MEASURE independence, %s: %0d of %0d statuses differ from the run without lookups",
           run, differ, commands.size());
endtask

// Every /L route under one /(L-12) block, in random order, into the /L bank
// of the full build until the first bank full. The block itself is a route,
// so a refused route answers with it.
task automatic block_fill_length(int unsigned len, bit [31:0] base);
  localparam int unsigned BLOCK_BITS = 12;
  localparam int unsigned PLACES = 2 * BUCKET_WAYS * BANK_BUCKETS;
  localparam int unsigned TARGET = (PLACES * 8 + 9) / 10;
  localparam int unsigned STASH_LIMIT = 8;
  localparam int unsigned RECENT_KEYS = 32;
  int unsigned bank;
  int unsigned base_len;
  bit [31:0] host_mask;
  route_t routes[$];
  route_t route;
  status_e status;
  int unsigned inserted;
  int unsigned entries;
  int unsigned stash;
  int unsigned target_stash;
  int unsigned first_stash_at;
  int unsigned full_at;
  bit target_reached;
  string outcome;

  bank = len - V4_BANK_FIRST_LEN;
  base_len = len - BLOCK_BITS;
  host_mask = 32'hffff_ffff >> len;

  // Covering route and the block in random order
  source = SOURCE_LIST;
  stream_keys = '{base | ($urandom & (32'hffff_ffff >> base_len))};
  stream_next = 0;
  insert_route(base_len, base, NH_W'(1000 + len));
  for (int unsigned low = 0; low < (1 << BLOCK_BITS); low++) begin
    route.len = len;
    route.prefix = base | (low << (32 - len));
    route.nh = NH_W'($urandom);
    routes.push_back(route);
  end
  shuffle_routes(routes);

  // Fill, one command at a time, with lookups in the last routes sent
  // and in one older route per command
  inserted = 0;
  target_reached = 0;
  target_stash = 0;
  first_stash_at = 0;
  full_at = 0;
  entries = 0;
  stash = 0;
  foreach (routes[i]) begin
    stream_keys.push_back(routes[i].prefix | ($urandom & host_mask));
    if (i > 0) stream_keys.push_back(routes[$urandom_range(i-1)].prefix | ($urandom & host_mask));
    while (stream_keys.size() > RECENT_KEYS) void'(stream_keys.pop_front());

    run_command(make_cmd(OP_INSERT, len, routes[i].prefix | ($urandom & host_mask), routes[i].nh),
                status);
    wait_advances(4);
    entries = 32'(bank_entries[bank]);
    stash   = 32'(stash_used[bank]);
    if (entries + stash != board.model.count_by_len[len])
      board.error(cycle, $sformatf(
                  "/%0d bank holds %0d entries and %0d in the stash, model has %0d routes",
                  len,
                  entries,
                  stash,
                  board.model.count_by_len[len]
                  ));

    if (status == ST_OK) inserted++;
    else if (status != ST_BANK_FULL)
      board.error(cycle, $sformatf(
                  "insert %s/%0d: status %s", ip_string(routes[i].prefix), len, status_name(status)
                  ));
    if (first_stash_at == 0 && stash > 0) first_stash_at = entries + stash;
    if (!target_reached && entries + stash >= TARGET) begin
      target_reached = 1;
      target_stash   = stash;
    end
    if (status == ST_BANK_FULL) begin
      full_at = i + 1;
      break;
    end
  end

  outcome = full_at > 0 ? $sformatf("bank full at insert %0d", full_at) : "no bank full";
  $display(
      "MEASURE block fill /%0d under %s/%0d: %0d of %0d inserted, %s, bank entries %0d and stash %0d (%0d of %0d places, %4.1f%%)",
      len, ip_string(base), base_len, inserted, routes.size(), outcome, entries, stash,
      entries + stash, PLACES, 100.0 * (entries + stash) / PLACES);
  if (full_at > 0 && !target_reached)
    board.error(cycle, $sformatf(
                "/%0d bank full with %0d of %0d places used, below %0d",
                len,
                entries + stash,
                PLACES,
                TARGET
                ));
  if (first_stash_at > 0)
    $display("MEASURE block fill /%0d: first stash entry at %0d places used", len, first_stash_at);
  if (target_reached) begin
    $display("MEASURE block fill /%0d: stash %0d at %0d places used", len, target_stash, TARGET);
    if (target_stash > STASH_LIMIT)
      board.error(cycle, $sformatf(
                  "/%0d stash holds %0d entries at %0d places used, more than %0d",
                  len,
                  target_stash,
                  TARGET,
                  STASH_LIMIT
                  ));
  end

  // Every route of the block answers, the refused and untried ones with the block
  check_routes(routes);
  check_bank_counts($sformatf("after the /%0d fill", len));
endtask

// The blocks are drawn before the first command, so a length gets the same
// block whatever the fills before it did. Each length takes its own /8, so
// the blocks share no trie node.
task automatic test_block_fill();
  bit [31:0] bases[V4_BANKS];
  if (SMALL) fail_now("block fill test needs the full build");
  foreach (bases[bank])
    bases[bank] = v4_mask({8'(16 * (bank + 1) + $urandom_range(15)), 24'($urandom)},
                          V4_BANK_FIRST_LEN + bank - 12);
  board.allow_capacity = 1;
  u_lookups.ready_percent = 90;
  u_commands.ready_percent = 100;
  foreach (bases[bank]) block_fill_length(V4_BANK_FIRST_LEN + bank, bases[bank]);
endtask
