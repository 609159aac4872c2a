// plm_v4 tests, included in plm_v4_tb_top

// Common steps
task automatic fail_now(string message);
  board.error(cycle, message);
  $fatal(1, "FAIL %s", test_name);
endtask

function automatic int unsigned plusarg_or(string name, int unsigned fallback);
  int unsigned value;
  if (!$value$plusargs({name, "=%d"}, value)) value = fallback;
  return value;
endfunction

function automatic bit [31:0] ip(int unsigned a, int unsigned b, int unsigned c, int unsigned d);
  return {a[7:0], b[7:0], c[7:0], d[7:0]};
endfunction

function automatic cmd_t make_cmd(opcode_e opcode, int unsigned len, bit [31:0] prefix,
                                  bit [NH_W-1:0] nh);
  cmd_t command;
  command = '0;
  command.opcode = opcode;
  command.len = LEN_W'(len);
  command.prefix = {prefix, 96'(0)};
  command.nh = nh;
  command.tag = CMD_TAG_W'($urandom);
  return command;
endfunction

task automatic wait_lookups();
  longint start;
  start = cycle;
  while (u_lookups.queued() > 0 || board.in_flight_lookups() > 0) begin
    @(posedge clk);
    if (cycle - start > 1_000_000) fail_now("lookups did not drain");
  end
endtask

// Reset is held for a few cycles and the AXI master drops whatever it held
// The master drops its transfers half a cycle into reset. Dropping them in
// the edge that lowers rst_n races the check of a response in that edge.
task automatic assert_reset();
  @(posedge clk);
  rst_n <= 0;
  @(negedge clk);
  u_commands.reset_state();
endtask

// From a falling edge, every valid falls in the edge that lowers rst_n, as a
// master must do in reset, and the transfers are dropped half a cycle later
task automatic assert_reset_dropping_valids();
  u_commands.u_master.hold_off = 1;
  u_lookups.hold_off = 1;
  @(posedge clk);
  rst_n <= 0;
  @(negedge clk);
  if (awvalid || wvalid || arvalid || req_valid)
    board.error(cycle, "a valid is high in the first cycle of reset");
  u_commands.reset_state();
  u_commands.u_master.hold_off = 0;
  u_lookups.hold_off = 0;
endtask

task automatic release_reset();
  @(posedge clk);
  rst_n <= 1;
  @(posedge clk);
  board.clear_stats();
endtask

task automatic wait_sweep();
  bit [31:0] data;
  longint start;
  start = cycle;
  do begin
    repeat (256) @(posedge clk);
    u_commands.u_master.read_ok(REG_STATUS, data);
    if (cycle - start > 8 * SWEEP_ADVANCES) fail_now("sweep did not end");
  end while ((data & STATUS_INIT_BUSY) != 0);
endtask

task automatic start_v4();
  assert_reset();
  repeat (4) @(posedge clk);
  release_reset();
  wait_sweep();
endtask

task automatic expect_reg(bit [ADDR_W-1:0] addr, bit [31:0] mask, bit [31:0] want, string where);
  bit [31:0] data;
  u_commands.u_master.read_ok(addr, data);
  if ((data & mask) != (want & mask))
    board.error(
        cycle, $sformatf(
        "%s: register %03h reads %08h, expected %08h under mask %08h", where, addr, data, want, mask
        ));
endtask

task automatic expect_write(bit [ADDR_W-1:0] addr, bit [31:0] data, bit [1:0] want, string where,
                            input bit [3:0] strb = '1, input int unsigned addr_gap = 0,
                            input int unsigned data_gap = 0);
  bit [1:0] resp;
  u_commands.u_master.write(addr, data, resp, strb, addr_gap, data_gap);
  if (resp != want)
    board.error(cycle, $sformatf(
                "%s: write %03h = %08h response %0d, expected %0d", where, addr, data, resp, want));
endtask

task automatic expect_irq(bit want, string where);
  repeat (3) @(posedge clk);
  if (irq !== want) board.error(cycle, $sformatf("%s: irq %b, expected %b", where, irq, want));
endtask

task automatic run_expect(cmd_t command, status_e want, string where);
  u_commands.run(command);
  if (board.last_expected != want)
    board.error(cycle, $sformatf(
                "%s: model gives %s, the test expects %s",
                where,
                status_name(
                    board.last_expected
                ),
                status_name(
                    want
                )
                ));
endtask

// Every route of the model once, with a random key inside it
task automatic check_model_routes();
  bit traffic_was;
  traffic_was = traffic;
  traffic = 0;
  wait_lookups();
  foreach (board.model.routes[where]) begin
    bit [31:0] prefix;
    int unsigned len;
    len = int'(where[V4_KEY_W+:LEN_W]);
    prefix = where[V4_KEY_W-1:0];
    u_lookups.send({prefix | ($urandom & (len == 0 ? 32'hffff_ffff : 32'hffff_ffff >> len)), 96'(0)
                   }, 0);
    if (u_lookups.queued() > 16) @(posedge clk);
  end
  wait_lookups();
  traffic = traffic_was;
endtask

// Bank and pool registers against the model, at a quiet point
task automatic check_occupancy(string where);
  bit [31:0] entries;
  bit [31:0] stash;
  bit [31:0] high_water;
  bit [31:0] words_used;
  u_commands.drain();
  repeat (16) @(posedge clk);
  for (int unsigned bank = 0; bank < V4_BANKS; bank++) begin
    u_commands.u_master.read_ok(REG_BANK_ENTRIES + ADDR_W'(4 * bank), entries);
    u_commands.u_master.read_ok(REG_STASH_USED + ADDR_W'(4 * bank), stash);
    if (entries + stash != board.model.count_by_len[V4_BANK_FIRST_LEN+bank])
      board.error(cycle, $sformatf(
                  "%s: bank %0d holds %0d + %0d entries, the model has %0d /%0d routes",
                  where,
                  bank,
                  entries,
                  stash,
                  board.model.count_by_len[V4_BANK_FIRST_LEN+bank],
                  V4_BANK_FIRST_LEN + bank
                  ));
  end
  for (int unsigned pool = 0; pool < 3; pool++) begin
    u_commands.u_master.read_ok(REG_HIGH_WATER + ADDR_W'(4 * pool), high_water);
    u_commands.u_master.read_ok(REG_WORDS_USED + ADDR_W'(4 * pool), words_used);
    if (words_used > high_water || high_water >= (1 << (RES_PTR_W + 1)))
      board.error(cycle, $sformatf(
                  "%s: pool %0d words used %0d, high water %0d", where, pool, words_used, high_water
                  ));
  end
  board.bank_checks++;
endtask

// Error counters and sticky status bits against the completions since reset
task automatic check_error_counts(string where);
  bit [31:0] seen;
  seen = '0;
  for (int unsigned status = 1; status <= 6; status++) begin
    expect_reg(REG_ERR_FIRST + ADDR_W'(4 * (status - 1)), '1, board.status_count[status], $sformatf(
               "%s, count of status %0d", where, status));
    if (board.status_count[status] != 0) seen[status] = 1;
  end
  expect_reg(REG_ERROR, 32'h7e, seen, $sformatf("%s, ERROR.STATUS_SEEN", where));
endtask

// Random load and updates through AXI under lookup traffic
task automatic test_axi_random();
  int unsigned table_size;
  int unsigned updates;
  table_size = plusarg_or("TABLE", 1500);
  updates = plusarg_or("UPDATES", 1500);
  start_v4();

  gen.scale_long(400);
  gen.scale_short(1000);
  u_commands.window = FIFO_DEPTH;
  u_commands.auto_pop = 1;
  u_commands.pop_gap_max = 6;
  u_lookups.valid_percent = 90;
  u_lookups.ready_percent = 70;
  traffic = 1;
  vary_backpressure = 1;

  for (int unsigned i = 0; i < table_size; i++) u_commands.send(gen.insert_new());
  check_occupancy("after the load");
  for (int unsigned i = 0; i < updates; i++) begin
    u_commands.send(gen.next_update(table_size, 5));
    if (i % 500 == 499) check_occupancy($sformatf("after %0d updates", i + 1));
  end
  u_commands.drain();

  vary_backpressure = 0;
  u_lookups.ready_percent = 100;
  u_commands.u_master.rready_percent = 100;
  u_commands.u_master.bready_percent = 100;
  check_model_routes();
  check_occupancy("at the end");
  check_error_counts("at the end");
  if (u_commands.push_errors != 0)
    board.error(cycle, $sformatf(
                "%0d pushes refused with at most %0d commands outstanding",
                u_commands.push_errors,
                FIFO_DEPTH - 1
                ));
  $display(
      "MEASURE %0d routes live, %0d lookups checked, statuses ok %0d exists %0d notfound %0d bad %0d",
      board.model.size(), board.responses, board.status_count[ST_OK], board.status_count[ST_EXISTS],
      board.status_count[ST_NOT_FOUND], board.status_count[ST_BAD_CMD]);
  $display("MEASURE latency min %0d max %0d counted cycles", board.latency_min, board.latency_max);
endtask

// Register block corners at the top
task automatic test_axi_corners_registers();
  longint start;

  assert_reset();
  repeat (4) @(posedge clk);
  release_reset();

  // Reset values, in the sweep and after it
  expect_reg(REG_STATUS, '1, STATUS_INIT_BUSY | STATUS_CMD_EMPTY, "STATUS in the sweep");
  expect_reg(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS in the sweep");
  wait_sweep();
  expect_reg(REG_ID, '1, ID_VALUE, "ID");
  expect_reg(REG_VERSION, '1, VERSION_VALUE, "VERSION");
  expect_reg(REG_STATUS, '1, STATUS_CMD_EMPTY, "STATUS after the sweep");
  expect_reg(REG_ERROR, '1, 0, "ERROR after reset");
  expect_reg(REG_IRQ_STATUS, '1, IRQ_SWEEP_DONE, "IRQ_STATUS after the sweep");
  expect_reg(REG_IRQ_ENABLE, '1, 0, "IRQ_ENABLE after reset");
  for (int unsigned index = 0; index < 9; index++)
    expect_reg(REG_CMD_PREFIX0 + ADDR_W'(4 * index), '1, 0, "staging after reset");
  expect_reg(REG_CPL_POP, '1, 0, "CPL_POP after reset");
  for (int unsigned status = 1; status <= 6; status++)
    expect_reg(REG_ERR_FIRST + ADDR_W'(4 * (status - 1)), '1, 0, "error count after reset");
  expect_irq(0, "after the sweep with no enable");

  // Pool reserves settle shortly after the sweep
  start = cycle;
  do begin
    bit [31:0] words[3];
    for (int unsigned pool = 0; pool < 3; pool++)
    u_commands.u_master.read_ok(REG_WORDS_USED + ADDR_W'(4 * pool), words[pool]);
    if (words[0] == 1 && words[1] == 31 && words[2] == 63) break;
    if (cycle - start > 20_000)
      fail_now($sformatf(
               "pool words used %0d %0d %0d on an empty table, expected 1 31 63",
               words[0],
               words[1],
               words[2]
               ));
    repeat (64) @(posedge clk);
  end while (1);
  check_occupancy("empty table");

  // Address and data together, split either way, with gaps
  expect_write(REG_CMD_NH, 32'h12345, RESP_OKAY, "together");
  expect_reg(REG_CMD_NH, '1, 32'h12345, "after a write with address and data together");
  expect_write(REG_CMD_NH, 32'h54321, RESP_OKAY, "address first", '1, 0, 3);
  expect_reg(REG_CMD_NH, '1, 32'h54321, "after a write with the address first");
  expect_write(REG_CMD_NH, 32'habcde, RESP_OKAY, "data first", '1, 4, 0);
  expect_reg(REG_CMD_NH, '1, 32'habcde, "after a write with the data first");
  expect_write(REG_CMD_NH, 32'h0f0f0, RESP_OKAY, "both late", '1, 2, 7);
  expect_reg(REG_CMD_NH, '1, 32'h0f0f0, "after a write with both channels late");
  expect_write(REG_CMD_NH, 32'hffff_ffff, RESP_OKAY, "unlisted bits");
  expect_reg(REG_CMD_NH, '1, 32'h000f_ffff, "unlisted bits of CMD_NH");

  // Byte strobes and the ignored low address bits
  expect_write(REG_CMD_PREFIX1, 32'h0, RESP_OKAY, "clear");
  expect_write(REG_CMD_PREFIX1, 32'hffff_ffff, RESP_OKAY, "strobes", 4'b0101);
  expect_reg(REG_CMD_PREFIX1, '1, 32'h00ff_00ff, "strobes 0101");
  expect_write(REG_CMD_PREFIX1, 32'h1234_5678, RESP_OKAY, "strobes", 4'b1000);
  expect_reg(REG_CMD_PREFIX1, '1, 32'h12ff_00ff, "strobes 1000");
  expect_write(REG_CMD_PREFIX1 | 12'h3, 32'h0, RESP_OKAY, "low address bits");
  expect_reg(REG_CMD_PREFIX1, '1, 32'h0, "write with address bits 1 and 0 set");
  expect_reg(REG_ID | 12'h2, '1, ID_VALUE, "read with address bit 1 set");

  // Read-only registers ignore writes, and the push register reads 0
  expect_write(REG_ID, 32'h0, RESP_OKAY, "ID");
  expect_write(REG_STATUS, 32'hffff_ffff, RESP_OKAY, "STATUS");
  expect_reg(REG_ID, '1, ID_VALUE, "ID after a write");
  expect_reg(REG_STATUS, '1, STATUS_CMD_EMPTY, "STATUS after a write");
  expect_reg(REG_CMD_PUSH, '1, 0, "CMD_PUSH read");
  expect_reg(REG_STATUS, '1, STATUS_CMD_EMPTY, "STATUS after a read of CMD_PUSH");
endtask

task automatic test_axi_corners_transfers();
  bit [31:0] data;
  bit [1:0] resp;
  bit taken;
  bit valid;
  int unsigned write_ids[$];
  int unsigned read_ids[$];
  longint start;
  bit [ADDR_W-1:0] bad_addrs[$];
  cmd_t command;

  // Back-to-back writes, then back-to-back reads, then both at once
  start = cycle;
  for (int unsigned index = 0; index < 9; index++)
    write_ids.push_back(u_commands.u_master.write_start(
                        REG_CMD_PREFIX0 + ADDR_W'(4 * index), 32'h0101_0101 * (index + 1)));
  foreach (write_ids[i]) begin
    u_commands.u_master.write_response(write_ids[i], resp, taken);
    if (resp != RESP_OKAY) board.error(cycle, "back-to-back write refused");
  end
  for (int unsigned index = 0; index < 9; index++)
    read_ids.push_back(u_commands.u_master.read_start(REG_CMD_PREFIX0 + ADDR_W'(4 * index)));
  foreach (read_ids[i]) begin
    bit [31:0] mask;
    case (i)
      4: mask = 32'hff;
      5: mask = 32'h1;
      6: mask = 32'hf_ffff;
      7: mask = 32'h7;
      8: mask = 32'hffff;
      default: mask = '1;
    endcase
    u_commands.u_master.read_response(read_ids[i], data, resp, taken);
    if (resp != RESP_OKAY || data != ((32'h0101_0101 * (i + 1)) & mask))
      board.error(cycle, $sformatf(
                  "back-to-back read of %03h: response %0d data %08h",
                  REG_CMD_PREFIX0 + ADDR_W'(4 * i),
                  resp,
                  data
                  ));
  end
  $display("MEASURE 9 writes and 9 reads back to back in %0d cycles", cycle - start);
  write_ids.delete();
  read_ids.delete();
  for (int unsigned index = 0; index < 8; index++) begin
    write_ids.push_back(u_commands.u_master.write_start(REG_CMD_TAG, index));
    read_ids.push_back(u_commands.u_master.read_start(REG_ID));
  end
  foreach (write_ids[i]) begin
    u_commands.u_master.write_response(write_ids[i], resp, taken);
    if (resp != RESP_OKAY) board.error(cycle, "write beside a read refused");
  end
  foreach (read_ids[i]) begin
    u_commands.u_master.read_response(read_ids[i], data, resp, taken);
    if (resp != RESP_OKAY || data != ID_VALUE) board.error(cycle, "read beside a write");
  end
  expect_reg(REG_CMD_TAG, '1, 7, "CMD_TAG after reads and writes at once");
  u_commands.staged_known = 0;

  // Offsets outside the map
  bad_addrs = '{
      12'h018,
      12'h01C,
      12'h04C,
      12'h050,
      12'h05C,
      12'h078,
      12'h08C,
      12'h0E0,
      12'h0FC,
      12'h100,
      12'h800,
      12'hFFC
  };
  foreach (bad_addrs[i]) begin
    u_commands.u_master.read(bad_addrs[i], data, resp);
    if (resp != RESP_SLVERR || data != 0)
      board.error(cycle, $sformatf(
                  "read of unmapped %03h: response %0d data %08h, expected SLVERR and 0",
                  bad_addrs[i],
                  resp,
                  data
                  ));
    expect_write(bad_addrs[i], 32'hffff_ffff, RESP_SLVERR, "unmapped offset");
  end
  expect_reg(REG_STATUS, '1, STATUS_CMD_EMPTY, "STATUS after unmapped accesses");

  // The insert of the register description, then an empty pop
  u_commands.u_master.write_ok(REG_CMD_PREFIX0, 32'h0A01_0000);
  for (int unsigned index = 1; index < 4; index++)
    u_commands.u_master.write_ok(REG_CMD_PREFIX0 + ADDR_W'(4 * index), 0);
  u_commands.u_master.write_ok(REG_CMD_LEN, 16);
  u_commands.u_master.write_ok(REG_CMD_FAMILY, 0);
  u_commands.u_master.write_ok(REG_CMD_NH, 7);
  u_commands.u_master.write_ok(REG_CMD_OPCODE, 1);
  u_commands.u_master.write_ok(REG_CMD_TAG, 32'h42);
  command = make_cmd(OP_INSERT, 16, 32'h0A01_0000, 7);
  command.tag = 16'h0042;
  u_commands.staged = u_commands.cmd_words(command);
  u_commands.staged_known = 1;
  u_commands.push_once(command, taken);
  if (!taken) board.error(cycle, "push to an empty FIFO refused");
  u_commands.drain();
  if (u_commands.last_pop != 32'h8000_0042)
    board.error(cycle, $sformatf("CPL_POP %08h, expected 80000042", u_commands.last_pop));
  u_commands.pop(valid);
  if (valid || u_commands.last_pop != 0) board.error(cycle, "pop of an empty FIFO");
  u_lookups.send({ip(10, 1, 200, 3), 96'(0)}, 0);
  u_lookups.send({ip(10, 2, 0, 3), 96'(0)}, 0);
  wait_lookups();

  // Completion interrupt
  expect_write(REG_IRQ_STATUS, 32'h7, RESP_OKAY, "clear IRQ_STATUS");
  expect_reg(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS after clearing");
  expect_write(REG_IRQ_ENABLE, IRQ_CPL_AVAIL, RESP_OKAY, "enable CPL_AVAIL");
  expect_irq(0, "enabled with no completion");
  u_commands.send(make_cmd(OP_INSERT, 16, ip(10, 2, 0, 0), 9));
  start = cycle;
  do begin
    u_commands.u_master.read_ok(REG_STATUS, data);
    if (cycle - start > 100_000) fail_now("insert did not complete");
  end while (data[20:16] == 0);
  expect_irq(1, "completion waiting");
  expect_reg(REG_IRQ_STATUS, '1, IRQ_CPL_AVAIL, "IRQ_STATUS with a completion waiting");
  expect_write(REG_IRQ_STATUS, IRQ_CPL_AVAIL, RESP_OKAY, "clear CPL_AVAIL early");
  expect_reg(REG_IRQ_STATUS, '1, IRQ_CPL_AVAIL, "CPL_AVAIL cleared while a completion waits");
  u_commands.drain();
  expect_write(REG_IRQ_STATUS, IRQ_CPL_AVAIL, RESP_OKAY, "clear CPL_AVAIL");
  expect_reg(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS after the drain");
  expect_irq(0, "after the drain");
  expect_write(REG_IRQ_ENABLE, 32'hffff_fff8, RESP_OKAY, "unlisted enable bits");
  expect_reg(REG_IRQ_ENABLE, '1, 0, "IRQ_ENABLE unlisted bits");
endtask

task automatic test_axi_corners_fifos();
  bit [31:0] data;
  bit taken;
  int unsigned accepted;
  int unsigned refused;
  cmd_t command;

  // Both FIFOs full: the core stalls on the completion FIFO and the push is refused
  expect_write(REG_IRQ_ENABLE, IRQ_PUSH_ERROR, RESP_OKAY, "enable PUSH_ERROR");
  u_lookups.valid_percent = 80;
  u_lookups.ready_percent = 70;
  traffic = 1;
  accepted = 0;
  refused = 0;
  for (int unsigned index = 0; index < 80; index++) begin
    command = make_cmd(OP_INSERT, 24, ip(20, index / 8, index, 0), NH_W'(index + 1));
    if (index % 5 == 4) command.opcode = 3'd0;
    u_commands.stage(command);
    u_commands.push_once(command, taken);

    // A refusal before the completion FIFO fills only means the core is behind
    while (!taken) begin
      refused++;
      u_commands.u_master.read_ok(REG_STATUS, data);
      if (int'(data[20:16]) == FIFO_DEPTH && int'(data[12:8]) == FIFO_DEPTH) break;
      repeat (500) @(posedge clk);
      u_commands.push_once(command, taken);
    end
    if (taken) accepted++;
    else break;
  end
  $display("MEASURE %0d pushes taken, %0d refused, until both FIFOs were full", accepted, refused);
  if (taken) board.error(cycle, "80 pushes with no pop never filled both FIFOs");
  if (accepted < 2 * FIFO_DEPTH)
    board.error(cycle, $sformatf("both FIFOs full after only %0d commands", accepted));
  expect_reg(REG_STATUS, 32'h001f_1f07, 32'h0010_1000 | STATUS_CMD_FULL,
             "STATUS with both FIFOs full");
  expect_reg(REG_ERROR, ERROR_PUSH_FULL, ERROR_PUSH_FULL, "ERROR after a refused push");
  expect_reg(REG_IRQ_STATUS, IRQ_PUSH_ERROR, IRQ_PUSH_ERROR, "IRQ_STATUS after a refused push");
  expect_irq(1, "refused push");
  repeat (3000) @(posedge clk);
  expect_reg(REG_STATUS, 32'h001f_1f07, 32'h0010_1000 | STATUS_CMD_FULL,
             "STATUS 3000 cycles later");
  expect_reg(REG_ERROR, ERROR_PUSH_FULL, ERROR_PUSH_FULL, "ERROR.PUSH_FULL sticky");
  expect_write(REG_ERROR, ERROR_PUSH_FULL, RESP_OKAY, "clear PUSH_FULL");
  expect_reg(REG_ERROR, ERROR_PUSH_FULL, 0, "ERROR.PUSH_FULL after clearing");
  expect_write(REG_IRQ_STATUS, IRQ_PUSH_ERROR, RESP_OKAY, "clear PUSH_ERROR");
  expect_reg(REG_IRQ_STATUS, IRQ_PUSH_ERROR, 0, "IRQ_STATUS.PUSH_ERROR after clearing");
  expect_irq(0, "refused push cleared");
  expect_write(REG_IRQ_ENABLE, 0, RESP_OKAY, "disable interrupts");

  // A send into full FIFOs is refused, pops one completion and retries
  refused = u_commands.push_errors;
  u_commands.send(make_cmd(OP_INSERT, 24, ip(21, 0, 0, 0), 5));
  if (u_commands.push_errors == refused)
    board.error(cycle, "a send into full FIFOs was taken at the first push");
  u_commands.drain();
  if (u_commands.collected != u_commands.pushed)
    board.error(cycle, $sformatf(
                "%0d commands pushed, %0d completions", u_commands.pushed, u_commands.collected));
  expect_reg(REG_STATUS, '1, STATUS_CMD_EMPTY, "STATUS after draining full FIFOs");
  check_model_routes();
endtask

task automatic test_axi_corners_statuses();
  cmd_t command;

  // Statuses and their counts
  run_expect(make_cmd(OP_INSERT, 16, ip(10, 1, 0, 0), 5), ST_EXISTS, "insert twice");
  run_expect(make_cmd(OP_DELETE, 16, ip(10, 9, 0, 0), 0), ST_NOT_FOUND, "delete missing");
  run_expect(make_cmd(OP_MODIFY, 20, ip(10, 1, 16, 0), 1), ST_NOT_FOUND, "modify missing");
  command = make_cmd(OP_INSERT, 16, ip(10, 3, 0, 0), 1);
  command.family = 1;
  run_expect(command, ST_BAD_CMD, "family 1");
  command = make_cmd(OP_INSERT, 40, ip(10, 3, 0, 0), 1);
  run_expect(command, ST_BAD_CMD, "length 40");
  command.len = 24;
  command.opcode = 3'd7;
  run_expect(command, ST_BAD_CMD, "opcode 7");
  check_error_counts("after each status");
  expect_write(REG_ERROR, 32'h7f, RESP_OKAY, "clear ERROR");
  expect_reg(REG_ERROR, '1, 0, "ERROR after clearing every bit");

  // Long prefixes and the bank registers
  for (int unsigned len = 25; len <= 32; len++)
    for (int unsigned index = 0; index < 3; index++)
      u_commands.send(make_cmd(OP_INSERT, len, ip(30, len, index, 8 * index + 128), NH_W'(len)));
  check_occupancy("long prefixes inserted");
  for (int unsigned len = 25; len <= 32; len += 2) begin
    u_commands.send(make_cmd(OP_DELETE, len, ip(30, len, 1, 136), 0));
    u_commands.send(make_cmd(OP_MODIFY, len + 1, ip(30, len + 1, 2, 144), 3));
  end
  check_occupancy("long prefixes deleted");
  check_model_routes();
  traffic = 0;
endtask

task automatic test_v4_reset_traffic();
  start_v4();

  // Reset under lookup traffic and random updates
  gen.scale_short(1000);
  u_commands.window = FIFO_DEPTH;
  u_commands.auto_pop = 1;
  u_commands.pop_gap_max = 10;
  u_lookups.valid_percent = 90;
  u_lookups.ready_percent = 70;
  traffic = 1;
  vary_backpressure = 1;
  fork
    begin
      for (int unsigned i = 0; i < 300; i++) u_commands.send(gen.insert_new());
      forever u_commands.send(gen.next_update(300, 5));
    end
  join_none
  repeat (5000 + $urandom_range(10000)) @(posedge clk);
  $display("reset after %0d completions with %0d commands and %0d lookups in flight",
           board.completions, u_commands.outstanding(), board.in_flight_lookups());
  disable fork;
  traffic = 0;
  vary_backpressure = 0;
  u_commands.u_master.rready_percent = 100;
  u_commands.u_master.bready_percent = 100;
  first_accesses_checked("reset in traffic");
endtask

task automatic test_v4_reset_command();
  bit [31:0] data;

  // Reset in the middle of a /4 insert, which expands over 4096 segment entries
  traffic = 1;
  u_lookups.valid_percent = 90;
  u_lookups.ready_percent = 90;
  u_commands.run(make_cmd(OP_INSERT, 8, ip(10, 0, 0, 0), 8));
  u_commands.send(make_cmd(OP_INSERT, 4, ip(16, 0, 0, 0), 4));
  repeat (600) @(posedge clk);
  u_commands.u_master.read_ok(REG_STATUS, data);
  if (data[20:16] != 0 || data[12:8] != 0 || u_commands.outstanding() != 1)
    board.error(cycle, $sformatf("the /4 insert is not running at the reset, STATUS %08h", data));
  traffic = 0;
  first_accesses_checked("reset in a command");
endtask

task automatic test_v4_reset_held_responses();
  longint start;

  // Write and read taken with their responses held, and a second of each
  // presented behind them
  u_commands.u_master.bready_percent = 0;
  u_commands.u_master.rready_percent = 0;
  u_commands.u_master.issue_ahead = 1;
  @(posedge clk);
  void'(u_commands.u_master.write_start(REG_CMD_PREFIX0, 32'h0A0B_0C0D));
  void'(u_commands.u_master.write_start(REG_CMD_PREFIX1, 32'h1122_3344));
  void'(u_commands.u_master.read_start(REG_ID));
  void'(u_commands.u_master.read_start(REG_VERSION));
  start = cycle;
  do begin
    @(negedge clk);
    if (cycle - start > 100) fail_now("the first write and read were not taken");
  end while (!(bvalid && rvalid && awvalid && wvalid && arvalid));
  repeat (8) begin
    @(negedge clk);
    if (!bvalid || !rvalid) board.error(cycle, "a held response was dropped before reset");
    if (awready || wready || arready)
      board.error(cycle, "a second write or read taken while a response is held");
  end

  // Two cycles of reset, then the fresh block
  u_commands.u_master.bready_percent = 100;
  u_commands.u_master.rready_percent = 100;
  u_commands.u_master.issue_ahead = 0;
  first_accesses_checked("reset with responses held", 2, 1);

  // Commands and lookups on the fresh table
  traffic = 1;
  u_lookups.ready_percent = 80;
  run_expect(make_cmd(OP_INSERT, 16, ip(10, 1, 0, 0), 16), ST_OK, "insert after held responses");
  run_expect(make_cmd(OP_INSERT, 24, ip(10, 1, 2, 0), 24), ST_OK, "insert after held responses");
  run_expect(make_cmd(OP_MODIFY, 16, ip(10, 1, 0, 0), 17), ST_OK, "modify after held responses");
  check_model_routes();
  run_expect(make_cmd(OP_DELETE, 24, ip(10, 1, 2, 0), 0), ST_OK, "delete after held responses");
  run_expect(make_cmd(OP_DELETE, 16, ip(10, 1, 0, 0), 0), ST_OK, "delete after held responses");
  check_model_routes();
  check_error_counts("after held responses");
  traffic = 0;
endtask

task automatic test_v4_reset_waiting_lookup();
  longint start;

  // Lookups over a few routes with the response side refusing often
  traffic = 1;
  u_lookups.valid_percent = 90;
  u_lookups.ready_percent = 70;
  for (int unsigned index = 0; index < 8; index++)
    u_commands.send(make_cmd(OP_INSERT, 16 + index, ip(10, index, 0, 0), NH_W'(index + 1)));
  u_commands.drain();
  u_lookups.ready_percent = 15;
  repeat (2000) @(posedge clk);

  // Reset while a request waits, with req_valid falling in the first cycle
  start = cycle;
  do begin
    @(negedge clk);
    if (cycle - start > 1000) fail_now("no lookup request waited at the port");
  end while (!(req_valid && !req_ready));
  traffic = 0;
  first_accesses_checked("reset with a lookup waiting", 4, 1);
endtask

task automatic test_v4_reset_short();
  cmd_t command;
  cmd_t short_routes[$];

  // Short prefixes and a /0 again on the fresh table
  traffic = 1;
  u_lookups.ready_percent = 80;
  short_routes = '{
      make_cmd(OP_INSERT, 0, 0, 100),
      make_cmd(OP_INSERT, 1, ip(128, 0, 0, 0), 101),
      make_cmd(OP_INSERT, 4, ip(16, 0, 0, 0), 104),
      make_cmd(OP_INSERT, 8, ip(10, 0, 0, 0), 108),
      make_cmd(OP_INSERT, 12, ip(10, 0, 0, 0), 112),
      make_cmd(OP_INSERT, 16, ip(10, 1, 0, 0), 116),
      make_cmd(OP_INSERT, 24, ip(10, 1, 2, 0), 124)
  };
  foreach (short_routes[i]) begin
    command = short_routes[i];
    command.tag = CMD_TAG_W'($urandom);
    run_expect(command, i == 0 ? ST_EXISTS : ST_OK, "reinsert");
  end
  check_model_routes();
  foreach (short_routes[i]) begin
    command = short_routes[i];
    command.opcode = OP_DELETE;
    command.tag = CMD_TAG_W'($urandom);
    run_expect(command, ST_OK, "delete");
    check_model_routes();
  end
  run_expect(command, ST_NOT_FOUND, "delete twice");

  // The /0 was inserted in the sweep, so it goes in and out once more
  run_expect(short_routes[0], ST_OK, "insert /0 again");
  run_expect(short_routes[3], ST_OK, "insert /8 again");
  check_model_routes();
  command = short_routes[0];
  command.opcode = OP_DELETE;
  run_expect(command, ST_OK, "delete /0 again");
  check_model_routes();
  command = short_routes[3];
  command.opcode = OP_DELETE;
  run_expect(command, ST_OK, "delete /8 again");
  check_model_routes();
  check_error_counts("after the reinserts");
  traffic = 0;
endtask

// Reset, then check the accesses of the first cycle and the sweep. With
// drop_valids set it is called at a falling edge.
task automatic first_accesses_checked(string where, int unsigned low_cycles = 4,
                                      bit drop_valids = 0);
  int unsigned write_id;
  int unsigned status_id;
  int unsigned pop_id;
  bit [1:0] resp;
  bit lost;
  bit [31:0] data;
  cmd_t command;
  longint sweep_cycles;

  u_lookups.flush();
  if (drop_valids) assert_reset_dropping_valids();
  else assert_reset();
  repeat (low_cycles - 1) @(posedge clk);

  // Queued in reset, so they are presented as rst_n rises and accepted in the
  // next cycle, the first one the register block runs
  write_id = u_commands.u_master.write_start(REG_CMD_NH, 32'h5a5a5);
  status_id = u_commands.u_master.read_start(REG_STATUS);
  pop_id = u_commands.u_master.read_start(REG_CPL_POP);
  u_lookups.valid_percent = 100;
  u_lookups.ready_percent = 100;
  u_lookups.send({ip(16, 1, 2, 3), 96'(0)}, 0);
  release_reset();

  u_commands.u_master.write_response(write_id, resp, lost);
  if (lost || resp != RESP_OKAY)
    board.error(cycle, $sformatf("%s: first write lost or refused", where));
  check_first_cycle(where, "write address", u_commands.u_master.last_write.addr_cycle);
  check_first_cycle(where, "write data", u_commands.u_master.last_write.data_cycle);
  u_commands.u_master.read_response(status_id, data, resp, lost);
  check_first_cycle(where, "read address", u_commands.u_master.last_read.addr_cycle);
  if (lost || resp != RESP_OKAY || data != (STATUS_INIT_BUSY | STATUS_CMD_EMPTY))
    board.error(cycle, $sformatf("%s: STATUS in the first cycle reads %08h", where, data));
  u_commands.u_master.read_response(pop_id, data, resp, lost);
  if (lost || resp != RESP_OKAY || data != 0)
    board.error(cycle, $sformatf("%s: CPL_POP after reset reads %08h", where, data));
  expect_reg(REG_CMD_NH, '1, 32'h5a5a5, $sformatf("%s: CMD_NH written in the first cycle", where));
  u_commands.staged_known = 0;
  expect_reg(REG_IRQ_STATUS, '1, 0, $sformatf("%s: IRQ_STATUS in the sweep", where));

  // Every other register at its reset value
  expect_reg(REG_ID, '1, ID_VALUE, $sformatf("%s: ID", where));
  expect_reg(REG_VERSION, '1, VERSION_VALUE, $sformatf("%s: VERSION", where));
  expect_reg(REG_ERROR, '1, 0, $sformatf("%s: ERROR", where));
  expect_reg(REG_IRQ_ENABLE, '1, 0, $sformatf("%s: IRQ_ENABLE", where));
  for (int unsigned index = 0; index < 9; index++)
    if (REG_CMD_PREFIX0 + ADDR_W'(4 * index) != REG_CMD_NH)
      expect_reg(REG_CMD_PREFIX0 + ADDR_W'(4 * index), '1, 0, $sformatf(
                 "%s: staging register %0d", where, index));
  for (int unsigned status = 1; status <= 6; status++)
    expect_reg(REG_ERR_FIRST + ADDR_W'(4 * (status - 1)), '1, 0, $sformatf(
               "%s: count of status %0d", where, status));

  // A /0 pushed in the sweep waits for its end
  command = make_cmd(OP_INSERT, 0, 0, 77);
  u_commands.send(command);
  u_commands.u_master.read_ok(REG_STATUS, data);
  if (data != (STATUS_INIT_BUSY | 32'h100))
    board.error(cycle, $sformatf("%s: STATUS after a push in the sweep reads %08h", where, data));

  wait_sweep();
  expect_reg(REG_IRQ_STATUS, IRQ_SWEEP_DONE, IRQ_SWEEP_DONE, $sformatf("%s: SWEEP_DONE", where));
  u_commands.drain();
  if (board.last_status != ST_OK)
    board.error(cycle, $sformatf(
                "%s: /0 pushed in the sweep completed %s", where, status_name(board.last_status)));
  wait_lookups();

  sweep_cycles = first_ready_cycle - release_cycle;
  $display("MEASURE %s, first req_ready %0d cycles after reset", where, sweep_cycles);
  if (sweep_cycles < SWEEP_ADVANCES || sweep_cycles > SWEEP_ADVANCES + SWEEP_SLACK)
    board.error(
        cycle, $sformatf(
        "%s: first req_ready %0d cycles after reset with resp_ready high", where, sweep_cycles));
  if (first_accept_cycle != first_ready_cycle)
    board.error(cycle, $sformatf(
                "%s: the waiting lookup was accepted in cycle %0d, req_ready first rose in %0d",
                where,
                first_accept_cycle,
                first_ready_cycle
                ));
endtask

task automatic check_first_cycle(string where, string what, longint handshake_cycle);
  if (handshake_cycle != release_cycle + 1)
    board.error(cycle, $sformatf(
                "%s: %s accepted in cycle %0d, rst_n rose for cycle %0d",
                where,
                what,
                handshake_cycle,
                release_cycle
                ));
endtask

// A response sink that raises resp_ready only after it has seen resp_valid,
// in place from reset, with route commands through AXI
task automatic test_v4_sink_waits();
  int unsigned table_size;
  table_size = plusarg_or("TABLE", 600);
  start_v4();

  gen.scale_long(400);
  gen.scale_short(1000);
  u_commands.window = FIFO_DEPTH;
  u_commands.auto_pop = 1;
  u_commands.pop_gap_max = 6;
  u_lookups.valid_percent = 90;
  traffic = 1;

  for (int unsigned i = 0; i < table_size; i++) u_commands.send(gen.insert_new());
  check_occupancy("sink waits, after the load");
  for (int unsigned i = 0; i < plusarg_or("UPDATES", 600); i++)
    u_commands.send(gen.next_update(table_size, 5));
  u_commands.drain();
  check_model_routes();
  check_occupancy("sink waits, at the end");
  check_error_counts("sink waits, at the end");
  traffic = 0;
  $display("MEASURE %0d commands, %0d lookups answered, %0d routes live", board.completions,
           board.responses, board.model.size());
  $display("MEASURE latency min %0d max %0d counted cycles, %0d to %0d cycles", board.latency_min,
           board.latency_max, board.cycles_min, board.cycles_max);
  if (board.responses == 0) board.error(cycle, "no lookup answered");
  if (board.latency_min != board.latency_max) board.error(cycle, "latency not fixed");
endtask
