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
    if (pool_words_used[pool] != empty_words[pool])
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
    empty_words[pool] = pool_words_used[pool];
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
  foreach (loaded_words[pool]) loaded_words[pool] = pool_words_used[pool];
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
