// Top-level testbench of plm_core
module plm_tb_top;
  import plm_pkg::*;
  import plm_ref_pkg::*;
  import plm_gen_pkg::*;
  import plm_tb_pkg::*;

  // Small build for the stash and no space tests
  parameter bit SMALL = 0;
  localparam int unsigned SMALL_PL1_DEPTH = 64;
  localparam int unsigned SMALL_PL2_DEPTH = 128;
  localparam int unsigned SMALL_RESULT_DEPTH = 192;
  localparam int unsigned SMALL_BANK_BUCKETS = 4;

  // RAM depths of the build, for the occupancy reports
  localparam int unsigned PL1_DEPTH = SMALL ? SMALL_PL1_DEPTH : 30720;
  localparam int unsigned PL2_DEPTH = SMALL ? SMALL_PL2_DEPTH : 157696;
  localparam int unsigned RESULT_DEPTH = SMALL ? SMALL_RESULT_DEPTH : 288768;
  localparam int unsigned BANK_BUCKETS = SMALL ? SMALL_BANK_BUCKETS : 512;

  localparam longint SWEEP_ADVANCES = 65536;
  localparam longint SWEEP_SLACK = 64;
  localparam longint COMMAND_TIMEOUT = 1_000_000;

  logic                                      clk;
  logic                                      rst_n;
  longint                                    cycle;

  logic                                      req_valid;
  logic                                      req_ready;
  logic   [   KEY_W-1:0]                     req_key;
  logic                                      req_family;
  logic   [   TAG_W-1:0]                     req_tag;
  logic                                      resp_valid;
  logic                                      resp_ready;
  logic   [   TAG_W-1:0]                     resp_tag;
  logic                                      resp_hit;
  logic   [    NH_W-1:0]                     resp_nh;
  logic   [   LEN_W-1:0]                     resp_len;
  logic                                      cmd_valid;
  logic                                      cmd_ready;
  cmd_t                                      cmd;
  logic                                      cpl_valid;
  logic                                      cpl_ready;
  cpl_t                                      cpl;
  logic                                      init_busy;
  logic   [V4_BANKS-1:0][     STASH_IDX_W:0] stash_used;
  logic   [         2:0][       RES_PTR_W:0] pool_high_water;
  logic   [         2:0][       RES_PTR_W:0] pool_words_used;
  logic   [V4_BANKS-1:0][BANK_ENTRIES_W-1:0] bank_entries;

  initial begin
    clk   = 0;
    rst_n = 0;
    cycle = 0;
  end

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // The reset copies of the units power up at random like every flop, and a
  // copy that starts high lets its unit's checker judge random state at the
  // first edge. They are held low until that edge has loaded rst_n into them.
  // A gate-level build has no checkers and no copies by these names.
`ifdef PLM_CHECKERS
  initial begin
    force u_core.unit_rst_n = '0;
    @(posedge clk);
    @(negedge clk);
    release u_core.unit_rst_n;
  end
`endif

  // Design
  plm_core #(
      .PL1_DEPTH   (PL1_DEPTH),
      .PL2_DEPTH   (PL2_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH),
      .BANK_BUCKETS(BANK_BUCKETS)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_key        (req_key),
      .req_family     (req_family),
      .req_tag        (req_tag),
      .resp_valid     (resp_valid),
      .resp_ready     (resp_ready),
      .resp_tag       (resp_tag),
      .resp_hit       (resp_hit),
      .resp_nh        (resp_nh),
      .resp_len       (resp_len),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .cpl_valid      (cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl            (cpl),
      .init_busy      (init_busy),
      .stash_used     (stash_used),
      .pool_high_water(pool_high_water),
      .pool_words_used(pool_words_used),
      .bank_entries   (bank_entries)
  );

  // Drivers and monitors
  plm_lookup_driver u_lookups (
      .clk       (clk),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_key   (req_key),
      .req_family(req_family),
      .req_tag   (req_tag),
      .resp_valid(resp_valid),
      .resp_ready(resp_ready)
  );

  plm_cmd_bfm u_commands (
      .clk      (clk),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd      (cmd),
      .cpl_ready(cpl_ready)
  );

  plm_lookup_monitor u_lookup_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .init_busy (init_busy),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_key   (req_key),
      .req_family(req_family),
      .req_tag   (req_tag),
      .resp_valid(resp_valid),
      .resp_ready(resp_ready),
      .resp_tag  (resp_tag),
      .resp_hit  (resp_hit),
      .resp_nh   (resp_nh),
      .resp_len  (resp_len)
  );

  plm_cmd_monitor #(
      .ENTRIES_W(BANK_ENTRIES_W)
  ) u_cmd_monitor (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .init_busy      (init_busy),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .cpl_valid      (cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl            (cpl),
      .stash_used     (stash_used),
      .pool_high_water(pool_high_water),
      .pool_words_used(pool_words_used),
      .bank_entries   (bank_entries)
  );

  // Background lookups
  typedef enum int {
    SOURCE_NONE,
    SOURCE_LIST,
    SOURCE_GEN
  } source_e;

  source_e             source;
  bit           [31:0] stream_keys [$];
  int unsigned         stream_next;
  plm_route_gen        gen;
  longint              max_cycles;
  string               test_name;
  int unsigned         seed;

  initial source = SOURCE_NONE;

  always @(posedge clk) begin
    if (source != SOURCE_NONE) begin
      while (u_lookups.queued() < 8) begin
        bit family;
        bit [KEY_W-1:0] key;
        if (source == SOURCE_GEN) begin
          key = gen.pick_key(family);
        end else begin
          key = {stream_keys[stream_next%stream_keys.size()], $urandom, $urandom, $urandom};
          family = 0;
          stream_next++;
        end
        u_lookups.send(key, family);
      end
    end
  end

  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("ERROR cycle %0d: watchdog, test %s ran too long", cycle, test_name);
      $fatal(1, "FAIL %s", test_name);
    end
  end

  // Common steps
  task automatic fail_now(string message);
    board.error(cycle, message);
    $fatal(1, "FAIL %s", test_name);
  endtask

  task automatic reset_core(int unsigned hold_cycles);
    @(posedge clk);
    rst_n <= 0;
    repeat (hold_cycles) @(posedge clk);
    rst_n <= 1;
  endtask

  task automatic wait_init();
    longint start;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > 8 * SWEEP_ADVANCES) fail_now("sweep did not end");
    end while (!rst_n || init_busy);

    // Let the monitor record the end of the sweep first
    @(posedge clk);
    if (u_cmd_monitor.init_advances < SWEEP_ADVANCES ||
        u_cmd_monitor.init_advances > SWEEP_ADVANCES + SWEEP_SLACK)
      board.error(cycle, $sformatf("sweep took %0d advancing cycles", u_cmd_monitor.init_advances));
  endtask

  task automatic wait_commands();
    longint start;
    start = cycle;
    while (u_commands.queued() > 0 || board.in_flight_commands() > 0) begin
      @(posedge clk);
      if (cycle - start > COMMAND_TIMEOUT) fail_now("commands did not complete");
    end
  endtask

  task automatic wait_lookups();
    longint start;
    start = cycle;
    while (u_lookups.queued() > 0 || board.in_flight_lookups() > 0) begin
      @(posedge clk);
      if (cycle - start > COMMAND_TIMEOUT) fail_now("lookups did not drain");
    end
  endtask

  task automatic wait_queue(int unsigned depth);
    longint start;
    start = cycle;
    while (u_commands.queued() > depth) begin
      @(posedge clk);
      if (cycle - start > COMMAND_TIMEOUT) fail_now("command stream stalled");
    end
  endtask

  task automatic run_command(cmd_t command, output status_e status);
    u_commands.send(command);
    wait_commands();
    status = board.last_status;
  endtask

  // The model answer is checked against the case before the design answers
  task automatic expect_lookup(bit [31:0] address, bit family, cand_t want, string where);
    cand_t model_answer;
    model_answer = board.model.lookup(address, family);
    if (model_answer != want)
      board.error(cycle, $sformatf(
                  "%s: lookup %s, model gives %s, case expects %s",
                  where,
                  ip_string(
                      address
                  ),
                  answer_string(
                      model_answer
                  ),
                  answer_string(
                      want
                  )
                  ));
    u_lookups.send({address, $urandom, $urandom, $urandom}, family);
  endtask

  function automatic cmd_t make_cmd(opcode_e opcode, int unsigned len, bit [31:0] prefix,
                                    bit [NH_W-1:0] nh);
    cmd_t command;
    command = '0;
    command.opcode = opcode;
    command.len = LEN_W'(len);
    command.prefix = {prefix, $urandom, $urandom, $urandom};
    command.nh = nh;
    command.tag = CMD_TAG_W'($urandom);
    return command;
  endfunction

  task automatic command_expect(cmd_t command, status_e want, string where);
    status_e unused_status;
    run_command(command, unused_status);
    if (board.last_expected != want)
      board.error(cycle, $sformatf(
                  "%s: model gives %s, expected %s",
                  where,
                  status_name(
                      board.last_expected
                  ),
                  status_name(
                      want
                  )
                  ));
  endtask

  task automatic insert_route(int unsigned len, bit [31:0] prefix, bit [NH_W-1:0] nh,
                              status_e want = ST_OK);
    command_expect(make_cmd(OP_INSERT, len, prefix, nh), want, $sformatf(
                   "insert %s/%0d", ip_string(prefix), len));
  endtask

  task automatic delete_route(int unsigned len, bit [31:0] prefix, status_e want = ST_OK);
    command_expect(make_cmd(OP_DELETE, len, prefix, '0), want, $sformatf(
                   "delete %s/%0d", ip_string(prefix), len));
  endtask

  task automatic expect_route(bit [31:0] address, int unsigned len, bit [NH_W-1:0] nh);
    cand_t want;
    want.hit = 1;
    want.len = LEN_W'(len);
    want.nh  = nh;
    expect_lookup(address, 0, want, "check");
  endtask

  task automatic expect_miss(bit [31:0] address);
    expect_lookup(address, 0, '0, "check");
  endtask

  task automatic start_gen_traffic(int unsigned valid_percent, int unsigned ready_percent);
    u_lookups.valid_percent = valid_percent;
    u_lookups.ready_percent = ready_percent;
    source = SOURCE_GEN;
  endtask

  task automatic stop_traffic();
    source = SOURCE_NONE;
    wait_lookups();
  endtask

  function automatic string pass_or_fail(bit pass);
    return pass ? "pass" : "FAIL";
  endfunction

  `include "plm_tb_cases.svh"
  `include "plm_tb_tests.svh"
  `include "plm_tb_update_tests.svh"
  `include "plm_tb_fill_tests.svh"
  `include "plm_tb_freeze_tests.svh"

  initial begin
    board = new();
    board.trace = $test$plusargs("TRACE");
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;
    gen = new(64'(seed));
    $display("test %s seed %0d", test_name, seed);

    // This sink must be in place before the sweep, because the sweep steps
    // only in advancing cycles
    u_lookups.sink_waits = test_name == "sink_waits";

    reset_core(4);
    wait_init();

    case (test_name)
      "case", "reset", "reset_random", "random", "latency", "throughput", "slots", "stash",
          "nospace", "churn", "load", "completion_phases", "reuse_phases", "slot_table",
          "updates_full_rate", "drain_empty", "bank_fill", "sink_waits", "traffic_independence",
          "merge_budget", "freeze_sweep", "publish_freeze", "block_fill":
      ;
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase

    // One statement per test, so that Verilator can place each test in a
    // function of its own
    if (test_name == "case") test_case();
    if (test_name == "reset") test_reset();
    if (test_name == "reset_random") test_reset_random();
    if (test_name == "random") test_random();
    if (test_name == "latency") test_latency();
    if (test_name == "throughput") test_throughput();
    if (test_name == "slots") test_slots();
    if (test_name == "stash") test_stash();
    if (test_name == "nospace") test_no_space();
    if (test_name == "churn") test_churn();
    if (test_name == "load") test_load();
    if (test_name == "completion_phases") test_completion_phases();
    if (test_name == "reuse_phases") test_reuse_phases();
    if (test_name == "slot_table") test_slot_table();
    if (test_name == "updates_full_rate") test_updates_full_rate();
    if (test_name == "drain_empty") test_drain_empty();
    if (test_name == "bank_fill") test_bank_fill();
    if (test_name == "sink_waits") test_sink_waits();
    if (test_name == "traffic_independence") test_traffic_independence();
    if (test_name == "merge_budget") test_merge_budget();
    if (test_name == "freeze_sweep") test_freeze_sweep();
    if (test_name == "publish_freeze") test_publish_freeze();
    if (test_name == "block_fill") test_block_fill();

    source = SOURCE_NONE;
    wait_commands();
    wait_lookups();
    repeat (32) @(posedge clk);
    $display("lookups %0d, responses %0d, commands %0d, cycles %0d", board.accepted_lookups,
             board.responses, board.completions, cycle);
    if (board.errors != 0) $fatal(1, "FAIL %s with %0d errors", test_name, board.errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
