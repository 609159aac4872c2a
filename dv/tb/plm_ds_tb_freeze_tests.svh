// Freeze and publish tests of the dual-stack core, included in plm_ds_tb_top
`ifdef PLM_DS_CORE

localparam int unsigned DS_LATENCY_CYCLES = DS_LATENCY_READY_CYCLES - 1;
localparam int unsigned FREEZE_LENGTHS[4] = '{1, 2, 3, 5};
localparam int unsigned FREEZE_PULSES[4] = '{2, 3, 8, DS_LATENCY_CYCLES};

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
  repeat (DS_LATENCY_CYCLES + 4) @(posedge clk);
endtask

// Freezes of every length at every offset of the pipeline, with lookups of
// both families at full rate and updates running
task automatic test_ds_freeze_sweep();
  int unsigned cases;
  int unsigned commands;
  start_ds();
  gen.v6.scale_lengths(49, 128, 500);
  source = SOURCE_GEN;
  load_table(200, 200);
  board.clear_stats();
  gen.v6_key_percent = 50;
  u_lookups.valid_percent = 100;
  u_lookups.ready_percent = 100;
  frozen_cycles = 0;
  count_frozen = 1;
  cases = 0;
  commands = board.completions;
  fork
    run_updates(1_000_000, 200, 200, 5);
  join_none

  // Single freezes
  foreach (FREEZE_LENGTHS[i]) begin
    for (int unsigned offset = 0; offset <= DS_LATENCY_CYCLES; offset++) begin
      freeze_after_acceptance(offset, FREEZE_LENGTHS[i], 1);
      cases++;
    end
  end

  // Runs of one-cycle freezes
  foreach (FREEZE_PULSES[i]) begin
    for (int unsigned offset = 0; offset <= DS_LATENCY_CYCLES; offset++) begin
      freeze_after_acceptance(offset, 1, FREEZE_PULSES[i]);
      cases++;
    end
  end

  disable fork;
  u_commands.flush();
  wait_commands();
  count_frozen = 0;
  source = SOURCE_NONE;
  wait_lookups();
  $display("MEASURE ds_freeze_sweep: %0d patterns, %0d frozen cycles, %0d responses, %0d commands",
           cases, frozen_cycles, board.responses, board.completions - commands);
  $display("MEASURE ds_freeze_sweep: latency %0d to %0d counted cycles, %0d to %0d cycles",
           board.latency_min, board.latency_max, board.cycles_min, board.cycles_max);
  if (board.responses == 0) board.error(cycle, "no response");
  if (board.latency_min != DS_LATENCY_READY_CYCLES || board.latency_max != DS_LATENCY_READY_CYCLES)
    board.error(cycle, "latency not fixed under the freeze patterns");
  if (frozen_cycles < longint'(cases)) board.error(cycle, "fewer frozen cycles than patterns");
endtask

// Nested IPv6 /40, /56 and /80 (part two, a long bank and a link bank)
// rewritten one command at a time while lookups of keys inside them run at
// full rate under random backpressure. The scoreboard accepts only the
// tables before and after the command in flight.
task automatic test_ds_publish_freeze();
  localparam int unsigned PREFIXES = 3;
  localparam bit [KEY_W-1:0] PATH = 128'h2001_0db8_0100_0200_0300_0000_0000_0001;
  int unsigned lengths[PREFIXES] = '{40, 56, 80};
  int unsigned ready_choices[4] = '{20, 50, 80, 95};
  int unsigned rounds;
  int unsigned commands;
  bit [NH_W-1:0] nh;

  start_ds();
  rounds = plusarg_or("ROUNDS", 16);
  insert6(32, PATH, 1);
  nh = 2;
  foreach (lengths[i]) begin
    insert6(lengths[i], PATH, nh);
    nh++;
  end

  stream_keys.delete();
  stream_keys.push_back('{PATH, 1});
  stream_keys.push_back('{split_at(PATH, 80), 1});
  stream_keys.push_back('{split_at(PATH, 56), 1});
  stream_keys.push_back('{split_at(PATH, 40), 1});
  stream_keys.push_back('{split_at(PATH, 32), 1});
  stream_keys.push_back('{key_inside(PATH, 80), 1});
  stream_next = 0;
  board.clear_stats();
  commands = board.completions;
  u_lookups.valid_percent = 100;
  frozen_cycles = 0;
  count_frozen = 1;
  source = SOURCE_LIST;

  for (int unsigned round = 0; round < rounds; round++) begin
    foreach (lengths[i]) begin
      u_lookups.ready_percent = ready_choices[$urandom_range(3)];
      modify6(lengths[i], PATH, nh);
      nh++;
      u_lookups.ready_percent = ready_choices[$urandom_range(3)];
      delete6(lengths[i], PATH);
      u_lookups.ready_percent = ready_choices[$urandom_range(3)];
      insert6(lengths[i], PATH, nh);
      nh++;
    end
  end

  count_frozen = 0;
  u_lookups.ready_percent = 100;
  source = SOURCE_NONE;
  wait_lookups();
  $display("MEASURE ds_publish_freeze: %0d commands, %0d responses, %0d frozen cycles",
           board.completions - commands, board.responses, frozen_cycles);
  $display("MEASURE ds_publish_freeze: %0d responses in flight while a command completed, %0d of them frozen",
           board.spanning_responses, board.frozen_spanning_responses);
  if (board.frozen_spanning_responses == 0)
    board.error(cycle, "no frozen lookup was in flight while a command completed");

  foreach (lengths[i]) delete6(lengths[i], PATH);
  delete6(32, PATH);
  expect6_miss(PATH, "all deleted");
  expect6_miss(split_at(PATH, 40), "all deleted");
  wait_lookups();
  check_bank_counts("after the publish rounds");
endtask

`endif
