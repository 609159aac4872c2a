// Coded tests, included in plm_tb_top

bit vary_backpressure;

initial vary_backpressure = 0;

// Change the response and completion ready rates every thousand cycles
always @(posedge clk) begin
  int unsigned choice;
  if (vary_backpressure && cycle % 1000 == 0) begin
    choice = $urandom_range(6);
    case (choice)
      0: u_lookups.ready_percent = 100;
      1: u_lookups.ready_percent = 90;
      2: u_lookups.ready_percent = 70;
      3: u_lookups.ready_percent = 50;
      4: u_lookups.ready_percent = 20;
      5: u_lookups.ready_percent = 5;
      default: u_lookups.ready_percent = 0;
    endcase
    u_commands.ready_percent = 20 + $urandom_range(80);
  end
end

function automatic int unsigned plusarg_or(string name, int unsigned fallback);
  int unsigned value;
  if (!$value$plusargs({name, "=%d"}, value)) value = fallback;
  return value;
endfunction

function automatic bit [31:0] ip(int unsigned a, int unsigned b, int unsigned c, int unsigned d);
  return {a[7:0], b[7:0], c[7:0], d[7:0]};
endfunction

task automatic load_table(int unsigned count);
  for (int unsigned i = 0; i < count; i++) begin
    u_commands.send(gen.insert_new());
    wait_queue(4);
    if (i % 65536 == 65535) $display("cycle %0d: %0d routes sent", cycle, i + 1);
  end
endtask

task automatic run_updates(int unsigned count, int unsigned target, int unsigned error_percent);
  for (int unsigned i = 0; i < count; i++) begin
    u_commands.send(gen.next_update(target, error_percent));
    wait_queue(4);
  end
endtask

// Every live route once, with a key inside it
task automatic check_live_routes();
  source = SOURCE_NONE;
  wait_lookups();
  foreach (gen.live[i]) begin
    u_lookups.send({
                   gen.live[i].prefix | ($urandom & (32'hffff_ffff >> gen.live[i].len)),
                   $urandom,
                   $urandom,
                   $urandom
                   }, 0);
    if (u_lookups.queued() > 16) @(posedge clk);
  end
  wait_lookups();
endtask

// Reset under traffic and in mid-command, then the first accesses after the sweep
task automatic test_reset();
  status_e unused_status;

  u_lookups.ready_percent = 70;
  stream_keys = '{
      ip(10, 1, 2, 3),
      ip(10, 2, 0, 1),
      ip(10, 1, 5, 5),
      ip(12, 0, 0, 1),
      ip(10, 1, 2, 200),
      ip(11, 3, 3, 3)
  };
  stream_next = 0;
  source = SOURCE_LIST;
  insert_route(8, ip(10, 0, 0, 0), 1);
  insert_route(16, ip(10, 1, 0, 0), 2);
  insert_route(24, ip(10, 1, 2, 0), 3);
  insert_route(25, ip(10, 1, 2, 128), 4);
  insert_route(0, 0, 5);

  // Reset in the middle of an expansion run
  u_commands.send(make_cmd(OP_INSERT, 8, ip(11, 0, 0, 0), 6));
  while (u_commands.queued() > 0) @(posedge clk);
  repeat (100 + $urandom_range(200)) @(posedge clk);
  if (board.in_flight_commands() == 0) board.error(cycle, "the /8 run ended before the reset");
  if (board.in_flight_lookups() == 0) board.error(cycle, "no lookup in flight at the reset");
  source = SOURCE_NONE;
  u_lookups.flush();
  u_commands.flush();

  // The lookup and the command arrive while reset is held, so that both
  // are still waiting when it is released, whatever the pipeline timing
  @(posedge clk);
  rst_n <= 0;
  @(posedge clk);
  u_lookups.send({ip(10, 2, 0, 1), 96'(0)}, 0);
  u_commands.send(make_cmd(OP_INSERT, 8, ip(10, 0, 0, 0), 7));
  repeat (2) @(posedge clk);
  rst_n <= 1;
  wait_init();
  u_lookups.ready_percent = 100;
  wait_commands();
  wait_lookups();
  $display("MEASURE sweep %0d advancing cycles, %0d cycles", u_cmd_monitor.init_advances,
           u_cmd_monitor.init_done_cycle - u_cmd_monitor.reset_release_cycle);
  $display("MEASURE first lookup ready %0d cycles after the sweep, first command ready %0d",
           u_lookup_monitor.first_ready_cycle - u_cmd_monitor.init_done_cycle,
           u_cmd_monitor.first_ready_cycle - u_cmd_monitor.init_done_cycle);
  if (u_lookup_monitor.first_accept_cycle != u_lookup_monitor.first_ready_cycle)
    board.error(cycle, "waiting lookup not taken in the first ready cycle");
  if (u_cmd_monitor.first_accept_cycle != u_cmd_monitor.first_ready_cycle)
    board.error(cycle, "waiting command not taken in the first ready cycle");
  if (board.completions != 1 || board.last_status != ST_OK)
    board.error(cycle, "first command after reset did not complete ok");

  // The table is empty apart from the /8 taken after reset
  u_lookups.ready_percent = 70;
  source = SOURCE_LIST;
  insert_route(16, ip(10, 1, 0, 0), 8);
  insert_route(0, 0, 9);
  source = SOURCE_NONE;
  wait_lookups();
  expect_route(ip(10, 1, 5, 5), 16, 8);
  expect_route(ip(10, 2, 0, 1), 8, 7);
  expect_route(ip(12, 0, 0, 1), 0, 9);
  expect_route(ip(10, 1, 2, 3), 16, 8);
  expect_route(ip(10, 1, 2, 200), 16, 8);
  expect_route(ip(11, 3, 3, 3), 0, 9);
  wait_lookups();
  insert_route(8, ip(10, 0, 0, 0), 10, ST_EXISTS);
  delete_route(8, ip(10, 0, 0, 0));
  expect_route(ip(10, 2, 0, 1), 0, 9);
  expect_route(ip(10, 1, 2, 3), 16, 8);
  wait_lookups();
  delete_route(8, ip(10, 0, 0, 0), ST_NOT_FOUND);
  delete_route(8, ip(11, 0, 0, 0), ST_NOT_FOUND);
  delete_route(24, ip(10, 1, 2, 0), ST_NOT_FOUND);
  delete_route(16, ip(10, 1, 0, 0));
  delete_route(0, 0);
  expect_miss(ip(10, 1, 5, 5));
  expect_miss(ip(12, 0, 0, 1));
  wait_lookups();

  // Reset during the sweep
  reset_core(2);
  repeat (1000 + $urandom_range(1000)) @(posedge clk);
  reset_core(2);
  wait_init();

  // Reset under traffic with short routes loaded, then the same routes again
  source = SOURCE_LIST;
  insert_route(0, 0, 11);
  insert_route(8, ip(10, 0, 0, 0), 12);
  insert_route(16, ip(10, 1, 0, 0), 13);
  insert_route(12, ip(10, 16, 0, 0), 14);
  repeat (200) @(posedge clk);
  reset_core(2 + $urandom_range(3));
  wait_init();
  insert_route(8, ip(10, 0, 0, 0), 15);
  insert_route(0, 0, 16);
  insert_route(16, ip(10, 1, 0, 0), 17);
  source = SOURCE_NONE;
  wait_lookups();
  expect_route(ip(10, 2, 0, 1), 8, 15);
  expect_route(ip(10, 16, 0, 1), 8, 15);
  expect_route(ip(12, 0, 0, 1), 0, 16);
  wait_lookups();
  delete_route(12, ip(10, 16, 0, 0), ST_NOT_FOUND);
  delete_route(8, ip(10, 0, 0, 0));
  expect_route(ip(10, 2, 0, 1), 0, 16);
  expect_route(ip(10, 1, 0, 1), 16, 17);
  wait_lookups();
  delete_route(0, 0);
  expect_miss(ip(10, 2, 0, 1));
  wait_lookups();
  run_command(make_cmd(OP_DELETE, 16, ip(10, 1, 0, 0), 0), unused_status);
endtask

// Resets at random points of a generated load with lookups and commands in
// flight. The table must be empty after each one.
task automatic test_reset_random();
  for (int unsigned round = 0; round < plusarg_or("ROUNDS", 4); round++) begin
    gen = new(64'(seed + round));
    gen.scale_long(400);
    gen.scale_short(1000);
    u_commands.valid_percent = 90;
    start_gen_traffic(90, 80);
    vary_backpressure = 1;
    fork
      begin
        load_table(400);
        run_updates(1_000_000, 400, 5);
      end
    join_none
    repeat (2000 + $urandom_range(20000)) @(posedge clk);
    $display("round %0d: reset after %0d commands with %0d commands and %0d lookups in flight",
             round, board.completions, board.in_flight_commands(), board.in_flight_lookups());
    disable fork;
    source = SOURCE_NONE;
    vary_backpressure = 0;
    u_lookups.flush();
    u_commands.flush();

    // The sweep steps only in advancing cycles, so keep resp_ready mostly high
    u_lookups.ready_percent  = 90;
    u_commands.ready_percent = 100;
    reset_core(2 + $urandom_range(2));
    wait_init();
    wait_commands();
    wait_lookups();

    // Every route of the old table must be gone
    check_live_routes();
    check_bank_counts($sformatf("after reset %0d", round));
  end
endtask

// Random lookups and backpressure while a generated table is loaded and churned
task automatic test_random();
  int unsigned table_size;
  int unsigned updates;
  table_size = plusarg_or("TABLE", 3000);
  updates = plusarg_or("UPDATES", 3000);
  gen.scale_long(400);
  gen.scale_short(1000);
  u_commands.valid_percent = 80;
  start_gen_traffic(90, 70);
  vary_backpressure = 1;

  // Bank counts are compared at a quiet point every 500 commands
  for (int unsigned sent = 0; sent < table_size; sent += 500) begin
    load_table((table_size - sent < 500) ? table_size - sent : 500);
    check_bank_counts($sformatf("load, %0d commands", board.completions));
  end
  for (int unsigned sent = 0; sent < updates; sent += 500) begin
    run_updates((updates - sent < 500) ? updates - sent : 500, table_size, 5);
    check_bank_counts($sformatf("updates, %0d commands", board.completions));
  end
  vary_backpressure = 0;
  u_lookups.ready_percent = 100;
  u_commands.ready_percent = 100;
  check_live_routes();
  $display(
      "MEASURE random: %0d routes live, %0d lookups checked, statuses ok %0d exists %0d notfound %0d bad %0d",
      board.model.size(), board.responses, board.status_count[ST_OK], board.status_count[ST_EXISTS],
      board.status_count[ST_NOT_FOUND], board.status_count[ST_BAD_CMD]);
  $display(
      "MEASURE random: bank counts compared with the model at %0d quiet points, %0d long routes live",
      board.bank_checks, long_routes());
  $display("MEASURE latency under random backpressure: min %0d max %0d counted cycles",
           board.latency_min, board.latency_max);
endtask

function automatic int unsigned long_routes();
  int unsigned count;
  count = 0;
  for (int unsigned len = V4_BANK_FIRST_LEN; len <= MAX_LEN; len++) begin
    count += board.model.count_by_len[len];
  end
  return count;
endfunction

// Latency under random backpressure, then in cycles at full rate. It is
// counted in cycles with resp_ready high or resp_valid low, and the random
// resp_ready ignores resp_valid, so idle cycles with ready low are counted too.
task automatic test_latency();
  load_table(plusarg_or("TABLE", 500));
  wait_commands();
  board.clear_stats();
  start_gen_traffic(100, 50);
  vary_backpressure = 1;
  run_updates(plusarg_or("UPDATES", 1000), 500, 5);
  wait_commands();
  vary_backpressure = 0;
  stop_traffic();
  $display(
      "MEASURE latency under random backpressure: min %0d max %0d counted cycles over %0d responses",
      board.latency_min, board.latency_max, board.responses);
  if (board.latency_min != board.latency_max || board.latency_max != LATENCY_READY_CYCLES)
    board.error(cycle, "latency not fixed");

  board.clear_stats();
  u_lookups.ready_percent  = 100;
  u_commands.ready_percent = 100;
  start_gen_traffic(100, 100);
  run_updates(200, 500, 0);
  wait_commands();
  stop_traffic();
  $display("MEASURE latency with resp_ready high: min %0d max %0d cycles over %0d responses",
           board.cycles_min, board.cycles_max, board.responses);
  if (board.cycles_min != board.cycles_max || board.cycles_max != 64'(LATENCY_CYCLES))
    board.error(cycle, $sformatf("latency with resp_ready high is not %0d cycles", LATENCY_CYCLES));
endtask

// Accepted lookups per cycle at full input rate while updates run
task automatic test_throughput();
  int unsigned window;
  int unsigned accepted;
  window = 4 * plusarg_or("WINDOW", 4000);
  load_table(plusarg_or("TABLE", 300));
  wait_commands();
  start_gen_traffic(100, 100);
  repeat (64) @(posedge clk);
  accepted = board.accepted_lookups;
  fork
    run_updates(1_000_000, 300, 0);
  join_none
  repeat (window) @(posedge clk);
  accepted = board.accepted_lookups - accepted;
  disable fork;
  $display("MEASURE throughput: %0d lookups in %0d cycles, %0.4f per cycle, %0d commands completed",
           accepted, window, real'(accepted) / real'(window), board.completions);
  if (accepted != window * 3 / 4) board.error(cycle, "lookup rate is not three in four cycles");
  u_commands.flush();
  wait_commands();
  stop_traffic();
  $display("MEASURE latency: min %0d max %0d counted cycles, %0d to %0d cycles, over %0d responses",
           board.latency_min, board.latency_max, board.cycles_min, board.cycles_max,
           board.responses);
  if (board.latency_min != board.latency_max) board.error(cycle, "latency not fixed");
endtask

// Largest slot count per prefix length against 2^(16-L) + 96
task automatic report_slots();
  real budget;
  bit  over;
  over = 0;
  $display("MEASURE slots per command by prefix length");
  $display("MEASURE   len  commands  mean slots  max slots  budget");
  for (int len = 0; len <= MAX_LEN; len++) begin
    if (board.slot_commands[len] == 0) continue;
    budget = 2.0 ** (16 - len) + 96.0;
    $display("MEASURE   /%-3d %8d  %10.1f  %9.2f  %6.1f %s", len, board.slot_commands[len],
             board.slot_sum[len] / board.slot_commands[len], board.slot_max[len], budget,
             pass_or_fail(board.slot_max[len] <= budget));
    if (board.slot_max[len] > budget) over = 1;
  end
  if (over) board.error(cycle, "a command took more slots than its budget");
endtask

// Slots per command over the generated update stream, with lookups at full rate
task automatic test_slots();
  longint start;
  int unsigned commands;
  real updates_per_second;

  start_gen_traffic(100, 100);
  board.measure_slots = 1;
  start = cycle;
  load_table(plusarg_or("TABLE", 2000));
  run_updates(plusarg_or("UPDATES", 2000), plusarg_or("TABLE", 2000), 0);
  wait_commands();
  commands = board.completions;
  updates_per_second = 425.0e6 * real'(commands) / real'(cycle - start);
  stop_traffic();

  report_slots();
  $display("MEASURE %0d commands in %0d cycles, %0.2f M updates/s at 425 MHz", commands,
           cycle - start, updates_per_second / 1.0e6);
  if (updates_per_second < 1.0e6) board.error(cycle, "update rate below one million per second");
endtask

// Keys of one bank that share both bucket indices with the first key found
function automatic void colliding_keys(int unsigned bank, bit [31:0] base, int unsigned base_len,
                                       int unsigned count, ref bit [31:0] keys[$]);
  int unsigned len;
  bit [31:0] key;
  bit [BANK_IDX_MAX_W-1:0] mask;
  bit [BANK_IDX_MAX_W-1:0] index0;
  bit [BANK_IDX_MAX_W-1:0] index1;
  bit [BANK_IDX_MAX_W-1:0] hash0;
  bit [BANK_IDX_MAX_W-1:0] hash1;
  len  = V4_BANK_FIRST_LEN + bank;
  mask = BANK_IDX_MAX_W'(SMALL_BANK_BUCKETS - 1);
  keys.delete();
  for (longint i = 0; i < (64'd1 << (len - base_len)) && keys.size() < count; i++) begin
    key   = v4_mask(base | 32'(i << (32 - len)), len);
    hash0 = v4_bank_hash(bank, 0, key) & mask;
    hash1 = v4_bank_hash(bank, 1, key) & mask;
    if (keys.size() == 0) begin
      index0 = hash0;
      index1 = hash1;
    end
    if (hash0 == index0 && hash1 == index1) keys.push_back(key);
  end
endfunction

task automatic check_stash(int unsigned bank, int unsigned low, int unsigned high, string where);
  repeat (4) @(posedge clk);
  for (int unsigned b = 0; b < V4_BANKS; b++) begin
    int unsigned used;
    used = 32'(stash_used[b]);
    if (b == bank && (used < low || used > high))
      board.error(cycle, $sformatf(
                  "%s: stash_used[%0d] %0d, not %0d to %0d", where, b, used, low, high));
    if (b != bank && used != 0)
      board.error(cycle, $sformatf("%s: stash_used[%0d] %0d, expected 0", where, b, used));
  end
endtask

// One bucket pair filled, then the stash, then bank full
task automatic fill_bank(int unsigned bank, bit [31:0] base, int unsigned base_len);
  localparam int unsigned PAIR_PLACES = 2 * BUCKET_WAYS;
  localparam int unsigned KEYS = PAIR_PLACES + STASH_DEPTH + 2;
  bit [31:0] keys[$];
  int unsigned len;
  int unsigned used;

  len = V4_BANK_FIRST_LEN + bank;
  colliding_keys(bank, base, base_len, KEYS, keys);
  if (keys.size() < KEYS) fail_now($sformatf("only %0d colliding keys for /%0d", keys.size(), len));
  $display("bank %0d: %0d keys /%0d under %s/%0d share buckets %0d and %0d", bank, KEYS, len,
           ip_string(base), base_len, 32'(v4_bank_hash(bank, 0, keys[0])) % SMALL_BANK_BUCKETS,
           32'(v4_bank_hash(bank, 1, keys[0])) % SMALL_BANK_BUCKETS);

  stream_keys = keys;
  stream_next = 0;
  source = SOURCE_LIST;
  insert_route(16, base & 32'hffff_0000, 100);

  for (int unsigned i = 0; i < PAIR_PLACES + STASH_DEPTH; i++) begin
    insert_route(len, keys[i], NH_W'(i + 1));
    used = (i + 1 > PAIR_PLACES) ? i + 1 - PAIR_PLACES : 0;
    check_stash(bank, used, used, $sformatf("after %0d inserts", i + 1));
  end
  insert_route(len, keys[PAIR_PLACES+STASH_DEPTH], 999, ST_BANK_FULL);
  check_stash(bank, STASH_DEPTH, STASH_DEPTH, "after bank full");
  check_bank_counts("after bank full");

  source = SOURCE_NONE;
  wait_lookups();
  for (int unsigned i = 0; i < PAIR_PLACES + STASH_DEPTH; i++)
    expect_route(keys[i] | ($urandom & (32'hffff_ffff >> len)), len, NH_W'(i + 1));
  expect_route(keys[PAIR_PLACES+STASH_DEPTH], 16, 100);
  wait_lookups();

  // Modify and delete with the stash full
  source = SOURCE_LIST;
  command_expect(make_cmd(OP_MODIFY, len, keys[PAIR_PLACES+STASH_DEPTH-1], 500), ST_OK,
                 "modify the newest key");
  command_expect(make_cmd(OP_MODIFY, len, keys[0], 501), ST_OK, "modify the oldest key");
  delete_route(len, keys[0]);
  check_stash(bank, STASH_DEPTH - 1, STASH_DEPTH, "after one delete");
  insert_route(len, keys[PAIR_PLACES+STASH_DEPTH], 600);
  insert_route(len, keys[PAIR_PLACES+STASH_DEPTH+1], 601, ST_BANK_FULL);
  check_stash(bank, STASH_DEPTH - 1, STASH_DEPTH, "after reinsert");

  source = SOURCE_NONE;
  wait_lookups();
  for (int unsigned i = 1; i <= PAIR_PLACES + STASH_DEPTH; i++)
    expect_lookup(keys[i], 0, board.model.lookup(keys[i], 0), "full pair");
  expect_route(keys[0], 16, 100);
  wait_lookups();

  // Empty it again
  source = SOURCE_LIST;
  for (int unsigned i = 1; i <= PAIR_PLACES + STASH_DEPTH; i++) delete_route(len, keys[i]);
  check_stash(bank, 0, 0, "after deleting all");
  delete_route(16, base & 32'hffff_0000);
  source = SOURCE_NONE;
  wait_lookups();
  foreach (keys[i]) expect_miss(keys[i]);
  wait_lookups();
endtask

// Bank, base and base length of each fill. One call in a loop keeps a single
// inlined copy of fill_bank, which is long.
task automatic test_stash();
  int unsigned bank[3] = '{7, 4, 3};
  int unsigned base_len[3] = '{16, 16, 18};
  bit [31:0] base[3];
  if (!SMALL) fail_now("stash test needs the small build");
  board.allow_capacity = 1;
  u_lookups.ready_percent = 80;
  base = '{ip(10, 1, 0, 0), ip(10, 2, 0, 0), ip(10, 3, 0, 0)};
  for (int i = 0; i < 3; i++) fill_bank(bank[i], base[i], base_len[i]);
endtask

// Fill the small RAMs with /18, /19 and /20 routes in one /16 after another until
// an insert is refused, and record every status
task automatic fill_to_no_space(ref status_e statuses[$], input int unsigned limit);
  status_e status;
  statuses.delete();
  for (int unsigned region = 0; region < 256 && statuses.size() < limit; region++) begin
    bit [31:0] base;
    base = ip(20, region, 0, 0);
    stream_keys = '{base | 32'h0000_0101, base | 32'h0000_2101, base | 32'h0000_3101};
    for (int unsigned step = 0; step < 3 && statuses.size() < limit; step++) begin
      run_command(make_cmd(OP_INSERT, 18 + step, base | (32'(step) << 13), NH_W'(region * 4 + step)
                  ), status);
      statuses.push_back(status);
      if (status != ST_OK) return;
    end
  end
endtask

task automatic delete_filled(int unsigned count);
  status_e status;
  // The middle route first, so its bucket shrinks while the RAMs are full
  for (int unsigned pass = 0; pass < 3; pass++) begin
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned step;
      step = i % 3;
      if (step != (pass + 1) % 3) continue;
      run_command(make_cmd(OP_DELETE, 18 + step, ip(20, i / 3, 0, 0) | (32'(step) << 13), 0),
                  status);
      if (status != ST_OK)
        board.error(cycle, $sformatf("delete at a full RAM: status %s", status_name(status)));
    end
  end
endtask

task automatic test_no_space();
  status_e with_traffic[$];
  status_e without_traffic[$];
  int unsigned refused;

  if (!SMALL) fail_now("no space test needs the small build");
  board.allow_capacity = 1;
  u_lookups.ready_percent = 70;
  stream_keys = '{ip(20, 0, 1, 1)};
  stream_next = 0;
  source = SOURCE_LIST;
  fill_to_no_space(with_traffic, 768);
  refused = with_traffic.size() - 1;
  if (with_traffic[refused] != ST_NO_SPACE)
    fail_now($sformatf("no space not reached after %0d inserts", with_traffic.size()));
  $display("MEASURE no space after %0d inserts (%0d /16 regions)", refused, refused / 3);

  source = SOURCE_NONE;
  wait_lookups();
  for (int unsigned i = 0; i <= refused; i++) begin
    bit [31:0] address;
    address = ip(20, i / 3, 0, 0) | (32'(i % 3) << 13) | 32'h0000_0101;
    expect_lookup(address, 0, board.model.lookup(address, 0), "full RAM");
  end
  wait_lookups();
  source = SOURCE_LIST;
  delete_filled(refused);

  // The same commands without lookups give the same statuses
  source = SOURCE_NONE;
  wait_lookups();
  fill_to_no_space(without_traffic, with_traffic.size());
  if (without_traffic != with_traffic)
    board.error(cycle, "statuses differ with and without lookup traffic");
  delete_filled(refused);
endtask

// Mixed commands near the capacity of the small build, one at a time so a
// refused insert is always the newest command, run once with lookups and
// once without. Both runs must give the same statuses.
task automatic churn_pass(bit traffic, int unsigned count, ref status_e statuses[$],
                          ref cmd_t commands[$]);
  status_e status;
  cmd_t command;
  gen = new(64'(seed), 8);
  gen.scale_long(800);
  statuses.delete();
  commands.delete();
  if (traffic) start_gen_traffic(90, 70);
  vary_backpressure = traffic;
  for (int unsigned i = 0; i < count; i++) begin
    command = gen.next_update(plusarg_or("TABLE", 400), 3);
    run_command(command, status);
    statuses.push_back(status);
    commands.push_back(command);
  end
  vary_backpressure = 0;
  u_lookups.ready_percent = 100;
  check_live_routes();
  check_bank_counts(traffic ? "churn with lookups" : "churn without lookups");
endtask

task automatic test_churn();
  status_e with_traffic[$];
  status_e without_traffic[$];
  cmd_t commands[$];
  int unsigned refused;
  int unsigned count;
  string message;
  string route;
  string with_name;
  string without_name;

  if (!SMALL) fail_now("churn test needs the small build");
  board.allow_capacity = 1;
  count = plusarg_or("UPDATES", 3000);
  churn_pass(1, count, with_traffic, commands);
  refused = board.status_count[ST_NO_SPACE] + board.status_count[ST_BANK_FULL];
  $display("MEASURE churn: %0d commands, no space %0d, bank full %0d, routes live %0d", count,
           board.status_count[ST_NO_SPACE], board.status_count[ST_BANK_FULL], board.model.size());
  if (refused == 0) board.error(cycle, "churn never reached a full RAM or bank");

  reset_core(2);
  wait_init();
  churn_pass(plusarg_or("SECOND_TRAFFIC", 0) != 0, count, without_traffic, commands);
  foreach (with_traffic[i]) begin
    if (without_traffic[i] != with_traffic[i]) begin
      route = {board.opcode_name(commands[i].opcode), " "};
      route = {route, ip_string(v4_address(commands[i].prefix))};
      with_name = status_name(with_traffic[i]);
      without_name = status_name(without_traffic[i]);
      message = $sformatf(
          "command %0d (%s/%0d): %s with lookups, %s without",
          i,
          route,
          commands[i].len,
          with_name,
          without_name
      );
      board.error(cycle, message);
      break;
    end
  end
endtask

// Advancing cycles, so that the occupancy ports have caught up
task automatic wait_advances(int unsigned count);
  longint start;
  longint first_cycle;
  start = board.advances;
  first_cycle = cycle;
  while (board.advances - start < 64'(count)) begin
    @(posedge clk);
    if (cycle - first_cycle > COMMAND_TIMEOUT) fail_now("pipeline did not advance");
  end
endtask

// Bucket entries and stash entries of each bank against the live long routes
task automatic check_bank_counts(string where);
  int unsigned used;
  wait_commands();
  wait_advances(4);
  for (int unsigned bank = 0; bank < V4_BANKS; bank++) begin
    used = 32'(bank_entries[bank]) + 32'(stash_used[bank]);
    if (used != board.model.count_by_len[V4_BANK_FIRST_LEN+bank])
      board.error(cycle, $sformatf(
                  "%s: /%0d bank holds %0d entries and %0d in the stash, model has %0d routes",
                  where,
                  V4_BANK_FIRST_LEN + bank,
                  bank_entries[bank],
                  stash_used[bank],
                  board.model.count_by_len[V4_BANK_FIRST_LEN+bank]
                  ));
  end
  board.bank_checks++;
endtask

task automatic report_occupancy(string label);
  int unsigned depth[3];
  string name[3];
  int unsigned places;
  int unsigned high_water;
  int unsigned words_used;
  int unsigned entries;
  int unsigned stash;
  depth  = '{PL1_DEPTH, PL2_DEPTH, RESULT_DEPTH};
  name   = '{"PL1", "PL2", "result"};
  places = 2 * BUCKET_WAYS * BANK_BUCKETS;
  wait_commands();
  wait_advances(4);
  for (int pool = 0; pool < 3; pool++) begin
    high_water = 32'(pool_high_water[pool]);
    words_used = 32'(pool_words_used[pool]);
    $display("MEASURE %s: %-6s high water %7d (%5.1f%%), words used %7d (%5.1f%%) of %0d", label,
             name[pool], high_water, 100.0 * high_water / depth[pool], words_used,
             100.0 * words_used / depth[pool], depth[pool]);
  end
  for (int unsigned bank = 0; bank < V4_BANKS; bank++) begin
    entries = 32'(bank_entries[bank]);
    stash   = 32'(stash_used[bank]);
    $display("MEASURE %s: /%0d bank entries %5d of %0d (%4.1f%%), stash %2d of %0d, routes %0d",
             label, V4_BANK_FIRST_LEN + bank, entries, places, 100.0 * entries / places, stash,
             STASH_DEPTH, board.model.count_by_len[V4_BANK_FIRST_LEN+bank]);
  end
endtask

// A key inside every listed route
task automatic check_routes(const ref route_t routes[$]);
  source = SOURCE_NONE;
  wait_lookups();
  foreach (routes[i]) begin
    u_lookups.send({
                   routes[i].prefix | ($urandom & (32'hffff_ffff >> routes[i].len)),
                   $urandom,
                   $urandom,
                   $urandom
                   }, 0);
    if (u_lookups.queued() > 16) @(posedge clk);
  end
  wait_lookups();
endtask

// Delete a shuffled tenth of the live routes, then insert them again in
// another order
task automatic churn_tenth(output int unsigned count);
  route_t routes[$];
  int unsigned index;
  route_t route;

  count = gen.live.size() / 10;
  for (int unsigned i = 0; i < count; i++) begin
    index = gen.below(gen.live.size());
    route = gen.live[index];
    gen.remove_live(index);
    routes.push_back(route);
    u_commands.send(gen.make_cmd(OP_DELETE, route.len, route.prefix, '0));
    wait_queue(4);
  end

  for (int unsigned i = count; i > 1; i--) begin
    index = gen.below(i);
    route = routes[i-1];
    routes[i-1] = routes[index];
    routes[index] = route;
  end
  foreach (routes[i]) begin
    gen.add_live(routes[i]);
    u_commands.send(gen.make_cmd(OP_INSERT, routes[i].len, routes[i].prefix, routes[i].nh));
    wait_queue(4);
  end
  wait_commands();
  check_routes(routes);
endtask

// Refusals and bank high water of the load test
string       load_phase;
int unsigned load_commands_seen;
int unsigned load_refused;
int unsigned load_bank_high[V4_BANKS];
int unsigned load_stash_high[V4_BANKS];

initial load_phase = "";

// Sampled on the falling edge, after the monitors have taken the rising one.
// At most one completion transfers per cycle, so last_status belongs to it.
always @(negedge clk) begin
  if (load_phase != "") begin
    if (board.completions != load_commands_seen) begin
      if (board.completions != load_commands_seen + 1)
        board.error(cycle, "load watch missed a completion");
      load_commands_seen = board.completions;
      if (board.last_status != ST_OK) begin
        load_refused++;
        if (load_refused <= 8)
          $display("MEASURE %s: command %0d refused with %s at cycle %0d", load_phase,
                   load_commands_seen, status_name(board.last_status), cycle);
        if (load_refused == 1)
          for (int pool = 0; pool < 3; pool++)
            $display("MEASURE %s: at the first refusal pool %0d high water %0d, words used %0d",
                     load_phase, pool, pool_high_water[pool], pool_words_used[pool]);
      end
    end
    for (int unsigned bank = 0; bank < V4_BANKS; bank++) begin
      if (32'(bank_entries[bank]) > load_bank_high[bank]) load_bank_high[bank] = 32'(bank_entries[bank]);
      if (32'(stash_used[bank]) > load_stash_high[bank]) load_stash_high[bank] = 32'(stash_used[bank]);
    end
  end
end

task automatic report_bank_high(string label);
  int unsigned places;
  places = 2 * BUCKET_WAYS * BANK_BUCKETS;
  for (int unsigned bank = 0; bank < V4_BANKS; bank++)
    $display("MEASURE %s: /%0d bank high water %5d of %0d (%4.1f%%), stash high water %2d of %0d",
             label, V4_BANK_FIRST_LEN + bank, load_bank_high[bank], places,
             100.0 * load_bank_high[bank] / places, load_stash_high[bank], STASH_DEPTH);
endtask

// Generated table of full size, loaded at full command rate, then a tenth of
// it deleted and inserted again
task automatic test_load();
  int unsigned table_size;
  int unsigned regions;
  int unsigned blocks;
  int unsigned churned;
  longint start;
  table_size = plusarg_or("TABLE", 524288);
  regions = plusarg_or("REGIONS", table_size / 16);
  blocks = plusarg_or("BLOCKS", 4);
  gen = new(64'(seed), regions, blocks);
  $display("MEASURE load: %0d routes in %0d regions with %0d blocks each", table_size, regions,
           blocks);

  // Command numbers count from the first command of the load
  load_commands_seen = board.completions;
  load_refused = 0;
  foreach (load_bank_high[bank]) begin
    load_bank_high[bank] = 0;
    load_stash_high[bank] = 0;
  end
  load_phase = "load";

  start_gen_traffic(100, 100);
  load_table(table_size);
  wait_commands();
  check_live_routes();
  $display("MEASURE load: %0d routes, statuses ok %0d, no space %0d, bank full %0d, %0d cycles",
           board.model.size(), board.status_count[ST_OK], board.status_count[ST_NO_SPACE],
           board.status_count[ST_BANK_FULL], cycle);
  report_occupancy("load");
  report_bank_high("load");
  check_bank_counts("after the load");
  if (board.status_count[ST_OK] != table_size) board.error(cycle, "commands refused in the load");

  start = cycle;
  load_phase = "churn";
  start_gen_traffic(100, 100);
  churn_tenth(churned);
  $display(
      "MEASURE churn: %0d routes deleted and inserted again, statuses ok %0d of %0d, %0d cycles",
      churned, board.status_count[ST_OK] - table_size, 2 * churned, cycle - start);
  report_occupancy("churn");
  report_bank_high("churn");
  load_phase = "";
  check_bank_counts("after the churn");
  if (board.status_count[ST_OK] != table_size + 2 * churned)
    board.error(cycle, "commands refused in the churn");
endtask

// A response sink that raises resp_ready only after it has seen resp_valid,
// from the first cycle after reset. The sweep must end and every lookup and
// command must still go through.
task automatic test_sink_waits();
  int unsigned table_size;
  table_size = plusarg_or("TABLE", 1000);
  $display("MEASURE sink waits: sweep took %0d advancing cycles", u_cmd_monitor.init_advances);
  gen.scale_long(400);
  gen.scale_short(1000);
  u_commands.valid_percent = 80;
  u_commands.ready_percent = 70;
  start_gen_traffic(90, 100);
  load_table(table_size);
  check_bank_counts("sink waits, after the load");
  run_updates(plusarg_or("UPDATES", 1000), table_size, 5);
  check_bank_counts("sink waits, after the updates");
  check_live_routes();
  $display("MEASURE sink waits: %0d commands, %0d lookups answered, %0d routes live",
           board.completions, board.responses, board.model.size());
  $display("MEASURE sink waits: latency min %0d max %0d counted cycles, %0d to %0d cycles",
           board.latency_min, board.latency_max, board.cycles_min, board.cycles_max);
  if (board.responses == 0) board.error(cycle, "no lookup answered");
  if (board.latency_min != board.latency_max) board.error(cycle, "latency not fixed");
endtask
