// Freeze and publish tests, included in plm_tb_top

localparam int unsigned FREEZE_LENGTHS[4] = '{1, 2, 3, 5};
localparam int unsigned FREEZE_PULSES[4] = '{2, 3, 8, LATENCY_CYCLES};

// Cycles in which a response was refused
bit     count_frozen;
longint frozen_cycles;

initial begin
  count_frozen  = 0;
  frozen_cycles = 0;
end

always @(posedge clk) begin
  if (count_frozen && resp_valid && !resp_ready) frozen_cycles++;
end

// resp_ready high for offset cycles after the next acceptance, then pulses
// freezes of low_cycles each with one ready cycle between them
task automatic freeze_after_acceptance(int unsigned offset, int unsigned low_cycles,
                                       int unsigned pulses);
  u_lookups.plan_armed = 1;
  u_lookups.plan_ready(1, offset);
  for (int unsigned pulse = 0; pulse < pulses; pulse++) begin
    u_lookups.plan_ready(0, low_cycles);
    if (pulse + 1 < pulses) u_lookups.plan_ready(1, 1);
  end
  while (u_lookups.plan_running()) @(posedge clk);
  repeat (LATENCY_CYCLES + 4) @(posedge clk);
endtask

// Freezes of every length at every offset of the pipeline, with lookups at
// full rate and updates running
task automatic test_freeze_sweep();
  int unsigned cases;
  int unsigned commands;
  load_table(plusarg_or("TABLE", 300));
  wait_commands();
  board.clear_stats();
  start_gen_traffic(100, 100);
  frozen_cycles = 0;
  count_frozen = 1;
  cases = 0;
  commands = board.completions;
  fork
    run_updates(1_000_000, 300, 5);
  join_none

  // Single freezes
  foreach (FREEZE_LENGTHS[i]) begin
    for (int unsigned offset = 0; offset <= LATENCY_CYCLES; offset++) begin
      freeze_after_acceptance(offset, FREEZE_LENGTHS[i], 1);
      cases++;
    end
  end

  // Runs of one-cycle freezes
  foreach (FREEZE_PULSES[i]) begin
    for (int unsigned offset = 0; offset <= LATENCY_CYCLES; offset++) begin
      freeze_after_acceptance(offset, 1, FREEZE_PULSES[i]);
      cases++;
    end
  end

  disable fork;
  u_commands.flush();
  wait_commands();
  count_frozen = 0;
  stop_traffic();
  $display("MEASURE freeze_sweep: %0d patterns, %0d frozen cycles, %0d responses, %0d commands",
           cases, frozen_cycles, board.responses, board.completions - commands);
  $display("MEASURE freeze_sweep: latency %0d to %0d counted cycles, %0d to %0d cycles",
           board.latency_min, board.latency_max, board.cycles_min, board.cycles_max);
  if (board.responses == 0) board.error(cycle, "no response");
  if (board.latency_min != LATENCY_READY_CYCLES || board.latency_max != LATENCY_READY_CYCLES)
    board.error(cycle, "latency not fixed under the freeze patterns");
  if (frozen_cycles < longint'(cases)) board.error(cycle, "fewer frozen cycles than patterns");
endtask

// Nested /12, /24 and /28 rewritten one command at a time while lookups of
// keys inside them run at full rate under random backpressure. The
// scoreboard accepts only the tables before and after the command in flight.
task automatic test_publish_freeze();
  localparam int unsigned PREFIXES = 3;
  int unsigned lengths[PREFIXES] = '{12, 24, 28};
  bit [31:0] prefixes[PREFIXES] = '{ip(10, 16, 0, 0), ip(10, 17, 2, 0), ip(10, 17, 2, 48)};
  int unsigned ready_choices[4] = '{20, 50, 80, 95};
  int unsigned rounds;
  int unsigned commands;
  bit [NH_W-1:0] nh;

  rounds = plusarg_or("ROUNDS", 16);
  insert_route(8, ip(10, 0, 0, 0), 1);
  nh = 2;
  foreach (prefixes[i]) begin
    insert_route(lengths[i], prefixes[i], nh);
    nh++;
  end

  stream_keys = '{
      ip(10, 17, 2, 50),
      ip(10, 17, 2, 100),
      ip(10, 20, 1, 1),
      ip(10, 17, 2, 63),
      ip(10, 17, 3, 1),
      ip(10, 16, 0, 0)
  };
  stream_next = 0;
  board.clear_stats();
  commands = board.completions;
  u_lookups.valid_percent = 100;
  frozen_cycles = 0;
  count_frozen = 1;
  source = SOURCE_LIST;

  for (int unsigned round = 0; round < rounds; round++) begin
    foreach (prefixes[i]) begin
      u_lookups.ready_percent = ready_choices[$urandom_range(3)];
      command_expect(make_cmd(OP_MODIFY, lengths[i], prefixes[i], nh), ST_OK, $sformatf(
                     "modify %s/%0d", ip_string(prefixes[i]), lengths[i]));
      nh++;
      u_lookups.ready_percent = ready_choices[$urandom_range(3)];
      delete_route(lengths[i], prefixes[i]);
      u_lookups.ready_percent = ready_choices[$urandom_range(3)];
      insert_route(lengths[i], prefixes[i], nh);
      nh++;
    end
  end

  count_frozen = 0;
  u_lookups.ready_percent = 100;
  stop_traffic();
  $display("MEASURE publish_freeze: %0d commands, %0d responses, %0d frozen cycles",
           board.completions - commands, board.responses, frozen_cycles);
  $display("MEASURE publish_freeze: %0d responses in flight while a command completed, %0d of them frozen",
           board.spanning_responses, board.frozen_spanning_responses);
  if (board.frozen_spanning_responses == 0)
    board.error(cycle, "no frozen lookup was in flight while a command completed");

  foreach (prefixes[i]) delete_route(lengths[i], prefixes[i]);
  delete_route(8, ip(10, 0, 0, 0));
  expect_miss(ip(10, 17, 2, 50));
  expect_miss(ip(10, 20, 1, 1));
  wait_lookups();
endtask
