// plm_ds tests through the register block, included in plm_ds_tb_top
`ifndef PLM_DS_CORE

localparam bit [31:0] DS_ID_VALUE = 32'h504C_4D44;
localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
localparam bit [ADDR_W-1:0] REG_DS_HIGH_WATER = 'h100;
localparam bit [ADDR_W-1:0] REG_DS_WORDS_USED = 'h140;
localparam bit [ADDR_W-1:0] REG_DS_BANK_ENTRIES = 'h200;
localparam bit [ADDR_W-1:0] REG_DS_STASH_USED = 'h280;

function automatic bit [ADDR_W-1:0] bank_entries_reg(int unsigned bank);
  return REG_DS_BANK_ENTRIES + ADDR_W'(4 * bank);
endfunction

function automatic bit [ADDR_W-1:0] stash_used_reg(int unsigned bank);
  return REG_DS_STASH_USED + ADDR_W'(4 * bank);
endfunction

function automatic bit [ADDR_W-1:0] high_water_reg(int unsigned pool);
  return REG_DS_HIGH_WATER + ADDR_W'(4 * pool);
endfunction

function automatic bit [ADDR_W-1:0] words_used_reg(int unsigned pool);
  return REG_DS_WORDS_USED + ADDR_W'(4 * pool);
endfunction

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

// The plm_v4 offsets of pools 0 to 2 and banks 0 to 7 stay in the plm_ds
// map and read the same counts as the new ones
task automatic check_v4_mirrors(string where);
  bit [31:0] old_value;
  bit [31:0] new_value;
  quiet_point();
  for (int unsigned pool = 0; pool < V4_POOLS; pool++) begin
    u_commands.u_master.read_ok(REG_WORDS_USED + ADDR_W'(4 * pool), old_value);
    u_commands.u_master.read_ok(words_used_reg(pool), new_value);
    if (old_value != new_value)
      board.error(cycle, $sformatf(
                  "%s: words used of pool %0d reads %0d at %03h and %0d at %03h",
                  where,
                  pool,
                  old_value,
                  REG_WORDS_USED + ADDR_W'(4 * pool),
                  new_value,
                  words_used_reg(
                      pool
                  )
                  ));
  end
  for (int unsigned bank = 0; bank < V4_BANKS; bank++) begin
    u_commands.u_master.read_ok(REG_BANK_ENTRIES + ADDR_W'(4 * bank), old_value);
    u_commands.u_master.read_ok(bank_entries_reg(bank), new_value);
    if (old_value != new_value)
      board.error(cycle, $sformatf(
                  "%s: entries of bank %0d read %0d at %03h and %0d at %03h",
                  where,
                  bank,
                  old_value,
                  REG_BANK_ENTRIES + ADDR_W'(4 * bank),
                  new_value,
                  bank_entries_reg(
                      bank
                  )
                  ));
  end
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

// Routes of every long bank group: IPv4 /25 to /32, IPv6 /49 to /64 and
// link lengths under several /32s
task automatic fill_every_bank(int unsigned per_len);
  int unsigned link_lengths[4] = '{72, 96, 120, 128};
  for (int unsigned len = 25; len <= 32; len++)
    for (int unsigned index = 0; index < per_len; index++)
      send_command(make_cmd(OP_INSERT, 0, len, {ip(30, len, index, 8 * index + 128), 96'(0)}, NH_W'(len)));
  for (int unsigned len = 49; len <= 64; len++)
    for (int unsigned index = 0; index < per_len; index++)
      send_command(make_cmd(OP_INSERT, 1, len,
                            {16'h2001, 16'(index), 16'h0, 16'(len), 64'hffff_0000_0000_0000},
                            NH_W'(len)));
  for (int unsigned index = 0; index < per_len; index++)
    foreach (link_lengths[i])
      send_command(make_cmd(OP_INSERT, 1, link_lengths[i],
                            {16'h2400, 16'(index), 96'h0000_0000_abcd_0000_0000_0001}, NH_W'(i)));
  wait_commands();
endtask

// Register block corners on the plm_ds map
task automatic test_ds_axi_registers();
  longint start;

  assert_reset();
  repeat (4) @(posedge clk);
  release_reset();

  // Reset values, in the sweep and after it
  expect_reg(REG_STATUS, '1, STATUS_INIT_BUSY | STATUS_CMD_EMPTY, "STATUS in the sweep");
  expect_reg(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS in the sweep");
  expect_reg(REG_VERSION, '1, VERSION_VALUE, "VERSION in the sweep");
  wait_sweep();
  $display("MEASURE first STATUS without INIT_BUSY %0d cycles after reset", cycle - release_cycle);
  expect_reg(REG_ID, '1, DS_ID_VALUE, "ID");
  expect_reg(REG_VERSION, '1, VERSION_VALUE, "VERSION after the sweep");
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
    sample_occupancy();
    if (occ_words[0] == 1 && occ_words[1] == 31 && occ_words[2] == 63) break;
    if (cycle - start > 20_000)
      fail_now($sformatf(
               "pool words used %0d %0d %0d on an empty table, expected 1 31 63",
               occ_words[0],
               occ_words[1],
               occ_words[2]
               ));
    repeat (64) @(posedge clk);
  end while (1);
  report_occupancy("empty table");
  check_bank_counts("empty table");
  check_v4_mirrors("empty table");

  // Address and data together, split either way, with gaps
  expect_write(REG_CMD_NH, 32'h12345, RESP_OKAY, "together");
  expect_reg(REG_CMD_NH, '1, 32'h12345, "after a write with address and data together");
  expect_write(REG_CMD_NH, 32'h54321, RESP_OKAY, "address first", '1, 0, 3);
  expect_reg(REG_CMD_NH, '1, 32'h54321, "after a write with the address first");
  expect_write(REG_CMD_NH, 32'habcde, RESP_OKAY, "data first", '1, 4, 0);
  expect_reg(REG_CMD_NH, '1, 32'habcde, "after a write with the data first");
  expect_write(REG_CMD_NH, 32'h0f0f0, RESP_OKAY, "both late", '1, 2, 7);
  expect_reg(REG_CMD_NH, '1, 32'h0f0f0, "after a write with both channels late");
  expect_write(REG_CMD_FAMILY, 32'hffff_ffff, RESP_OKAY, "unlisted bits");
  expect_reg(REG_CMD_FAMILY, '1, 32'h1, "unlisted bits of CMD_FAMILY");

  // Byte strobes on the IPv6 prefix words and the ignored low address bits
  for (int unsigned word = 1; word < 4; word++) begin
    bit [ADDR_W-1:0] addr;
    addr = REG_CMD_PREFIX0 + ADDR_W'(4 * word);
    expect_write(addr, 32'h0, RESP_OKAY, "clear");
    expect_write(addr, 32'hffff_ffff, RESP_OKAY, "strobes", 4'b0101);
    expect_reg(addr, '1, 32'h00ff_00ff, "strobes 0101");
    expect_write(addr, 32'h1234_5678, RESP_OKAY, "strobes", 4'b1000);
    expect_reg(addr, '1, 32'h12ff_00ff, "strobes 1000");
    expect_write(addr | 12'h3, 32'h0, RESP_OKAY, "low address bits");
    expect_reg(addr, '1, 32'h0, "write with address bits 1 and 0 set");
  end
  expect_reg(REG_ID | 12'h2, '1, DS_ID_VALUE, "read with address bit 1 set");

  // Read-only registers ignore writes, and the push register reads 0
  expect_write(REG_ID, 32'h0, RESP_OKAY, "ID");
  expect_write(REG_STATUS, 32'hffff_ffff, RESP_OKAY, "STATUS");
  expect_write(words_used_reg(32'(RAM_QL4)), 32'hffff_ffff, RESP_OKAY, "QL4 words used");
  expect_write(bank_entries_reg(DS_BANK_ROOT), 32'hffff_ffff, RESP_OKAY, "root entries");
  expect_reg(REG_ID, '1, DS_ID_VALUE, "ID after a write");
  expect_reg(REG_STATUS, '1, STATUS_CMD_EMPTY, "STATUS after a write");
  expect_reg(bank_entries_reg(DS_BANK_ROOT), '1, 0, "root entries after a write");
  expect_reg(REG_CMD_PUSH, '1, 0, "CMD_PUSH read");
  expect_reg(REG_STATUS, '1, STATUS_CMD_EMPTY, "STATUS after a read of CMD_PUSH");
endtask

task automatic test_ds_axi_transfers();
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
    read_ids.push_back(u_commands.u_master.read_start(high_water_reg(index)));
  end
  foreach (write_ids[i]) begin
    u_commands.u_master.write_response(write_ids[i], resp, taken);
    if (resp != RESP_OKAY) board.error(cycle, "write beside a read refused");
  end
  foreach (read_ids[i]) begin
    u_commands.u_master.read_response(read_ids[i], data, resp, taken);
    if (resp != RESP_OKAY || data != occ_high_water[i]) board.error(cycle, "read beside a write");
  end
  expect_reg(REG_CMD_TAG, '1, 7, "CMD_TAG after reads and writes at once");
  u_commands.staged_known = 0;

  // Offsets outside the map, next to the ends of the new blocks
  bad_addrs = '{
      12'h018,
      12'h04C,
      12'h050,
      12'h078,
      12'h08C,
      12'h0E0,
      12'h0FC,
      high_water_reg(DS_POOLS),
      12'h13C,
      words_used_reg(DS_POOLS),
      12'h1FC,
      bank_entries_reg(DS_BANK_COUNT),
      stash_used_reg(DS_BANK_COUNT),
      12'h300,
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

  // An IPv6 insert staged by hand, then an empty pop
  u_commands.u_master.write_ok(REG_CMD_PREFIX0, 32'h2001_0db8);
  u_commands.u_master.write_ok(REG_CMD_PREFIX1, 32'h0042_0000);
  u_commands.u_master.write_ok(REG_CMD_PREFIX0 + 8, 0);
  u_commands.u_master.write_ok(REG_CMD_PREFIX0 + 12, 0);
  u_commands.u_master.write_ok(REG_CMD_LEN, 48);
  u_commands.u_master.write_ok(REG_CMD_FAMILY, 1);
  u_commands.u_master.write_ok(REG_CMD_NH, 7);
  u_commands.u_master.write_ok(REG_CMD_OPCODE, 1);
  u_commands.u_master.write_ok(REG_CMD_TAG, 32'h42);
  command = '0;
  command.opcode = OP_INSERT;
  command.family = 1;
  command.len = 48;
  command.prefix = 128'h2001_0db8_0042_0000_0000_0000_0000_0000;
  command.nh = 7;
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
  expect6(128'h2001_0db8_0042_0000_1234_0000_0000_0001, 48, 7, "hand-staged insert");
  expect6_miss(128'h2001_0db8_0043_0000_0000_0000_0000_0001, "hand-staged insert");
  expect_lookup({32'h2001_0db8, 96'(0)}, 0, '0, "IPv4 key on the same bits");
  wait_lookups();

  // Completion interrupt
  expect_write(REG_IRQ_STATUS, 32'h7, RESP_OKAY, "clear IRQ_STATUS");
  expect_reg(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS after clearing");
  expect_write(REG_IRQ_ENABLE, IRQ_CPL_AVAIL, RESP_OKAY, "enable CPL_AVAIL");
  expect_irq(0, "enabled with no completion");
  send_command(make_cmd(OP_INSERT, 1, 64, 128'h2001_0db8_0042_0000_5555_0000_0000_0000, 9));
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
endtask

task automatic test_ds_axi_fifos();
  bit [31:0] data;
  bit taken;
  int unsigned accepted;
  int unsigned refused;
  cmd_t command;

  // Both FIFOs full of IPv6 commands: the core stalls and the push is refused
  expect_write(REG_IRQ_ENABLE, IRQ_PUSH_ERROR, RESP_OKAY, "enable PUSH_ERROR");
  u_lookups.valid_percent = 80;
  u_lookups.ready_percent = 70;
  source = SOURCE_GEN;
  accepted = 0;
  refused = 0;
  for (int unsigned index = 0; index < 80; index++) begin
    command = make_cmd(OP_INSERT, 1, 48, {32'h2001_0db9, 16'(index), 80'(0)}, NH_W'(index + 1));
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
  expect_reg(REG_STATUS, 32'h001f_1f07, 32'h0010_1000 | STATUS_CMD_FULL,
             "STATUS with both FIFOs full");
  expect_reg(REG_ERROR, ERROR_PUSH_FULL, ERROR_PUSH_FULL, "ERROR after a refused push");
  expect_reg(REG_IRQ_STATUS, IRQ_PUSH_ERROR, IRQ_PUSH_ERROR, "IRQ_STATUS after a refused push");
  expect_irq(1, "refused push");
  repeat (3000) @(posedge clk);
  expect_reg(REG_STATUS, 32'h001f_1f07, 32'h0010_1000 | STATUS_CMD_FULL,
             "STATUS 3000 cycles later");
  expect_write(REG_ERROR, ERROR_PUSH_FULL, RESP_OKAY, "clear PUSH_FULL");
  expect_reg(REG_ERROR, ERROR_PUSH_FULL, 0, "ERROR.PUSH_FULL after clearing");
  expect_write(REG_IRQ_STATUS, IRQ_PUSH_ERROR, RESP_OKAY, "clear PUSH_ERROR");
  expect_irq(0, "refused push cleared");
  expect_write(REG_IRQ_ENABLE, 0, RESP_OKAY, "disable interrupts");

  // Pops drain the completion FIFO and the core goes on
  refused = u_commands.push_errors;
  send_command(make_cmd(OP_INSERT, 1, 56, 128'h2001_0db8_0042_0000_0000_0000_0000_0000, 5));
  if (u_commands.push_errors == refused)
    board.error(cycle, "a send into full FIFOs was taken at the first push");
  u_commands.drain();
  if (u_commands.collected != u_commands.pushed)
    board.error(cycle, $sformatf(
                "%0d commands pushed, %0d completions", u_commands.pushed, u_commands.collected));
  expect_reg(REG_STATUS, '1, STATUS_CMD_EMPTY, "STATUS after draining full FIFOs");
  source = SOURCE_NONE;
  check_model_routes();
endtask

task automatic test_ds_axi_statuses();
  cmd_t command;
  int unsigned link_lengths[4] = '{80, 96, 112, 128};

  // Every status code of the dual-stack core and its count
  run_expect(make_cmd(OP_INSERT, 1, 48, 128'h2001_0db8_0042_0000_0000_0000_0000_0000, 5),
             ST_EXISTS, "insert twice");
  run_expect(make_cmd(OP_DELETE, 1, 47, 128'h2001_0db8_0042_0000_0000_0000_0000_0000, 0),
             ST_NOT_FOUND, "delete missing");
  run_expect(make_cmd(OP_MODIFY, 0, 20, {ip(10, 1, 16, 0), 96'(0)}, 1), ST_NOT_FOUND,
             "modify missing");
  foreach (link_lengths[i])
    run_expect(make_cmd(OP_INSERT, 1, link_lengths[i],
                        128'h2001_0db8_0042_0000_0000_0000_0000_0000, 1), ST_OK, "link length");
  run_expect(make_cmd(OP_INSERT, 1, 127, 128'h2001_0db8_0042_0000_0000_0000_0000_0000, 1),
             ST_LINK_FULL, "fifth link length");
  command = make_cmd(OP_INSERT, 1, 129, 128'h2001_0db8_0042_0000_0000_0000_0000_0000, 1);
  run_expect(command, ST_BAD_CMD, "length 129");
  command = make_cmd(OP_INSERT, 0, 40, {ip(10, 3, 0, 0), 96'(0)}, 1);
  run_expect(command, ST_BAD_CMD, "IPv4 length 40");
  command.len = 24;
  command.opcode = 3'd7;
  run_expect(command, ST_BAD_CMD, "opcode 7");
  check_error_counts("after each status");
  expect_write(REG_ERROR, 32'h7f, RESP_OKAY, "clear ERROR");
  expect_reg(REG_ERROR, '1, 0, "ERROR after clearing every bit");
endtask

task automatic test_ds_axi_banks();
  // Every bank group and the occupancy registers
  fill_every_bank(3);
  check_bank_counts("every bank");
  check_v4_mirrors("every bank");
  report_occupancy("every bank");
  for (int unsigned len = 49; len <= 64; len += 3)
    send_command(make_cmd(OP_DELETE, 1, len, {16'h2001, 16'(1), 16'h0, 16'(len), 64'hffff_0000_0000_0000}, 0));
  send_command(make_cmd(OP_DELETE, 1, 96, {16'h2400, 16'(2), 96'h0000_0000_abcd_0000_0000_0001}, 0));
  wait_commands();
  check_bank_counts("some deleted");
  check_model_routes();
endtask

// Reset, then check the accesses of the first cycle and the sweep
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

// With drop_valids set it is called at a falling edge
task automatic first_accesses_checked(string where, int unsigned low_cycles = 4,
                                      bit drop_valids = 0);
  int unsigned write_id;
  int unsigned status_id;
  int unsigned pop_id;
  bit [1:0] resp;
  bit lost;
  bit [31:0] data;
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
  u_lookups.send(128'h2001_0db8_0000_0000_0000_0000_0000_0001, 1);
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

  // Every other register at its reset value
  expect_reg(REG_ID, '1, DS_ID_VALUE, $sformatf("%s: ID", where));
  expect_reg(REG_VERSION, '1, VERSION_VALUE, $sformatf("%s: VERSION", where));
  expect_reg(REG_ERROR, '1, 0, $sformatf("%s: ERROR", where));
  expect_reg(REG_IRQ_STATUS, '1, 0, $sformatf("%s: IRQ_STATUS in the sweep", where));
  expect_reg(REG_IRQ_ENABLE, '1, 0, $sformatf("%s: IRQ_ENABLE", where));
  for (int unsigned index = 0; index < 9; index++)
    if (REG_CMD_PREFIX0 + ADDR_W'(4 * index) != REG_CMD_NH)
      expect_reg(REG_CMD_PREFIX0 + ADDR_W'(4 * index), '1, 0, $sformatf(
                 "%s: staging register %0d", where, index));
  for (int unsigned status = 1; status <= 6; status++)
    expect_reg(REG_ERR_FIRST + ADDR_W'(4 * (status - 1)), '1, 0, $sformatf(
               "%s: count of status %0d", where, status));

  // An IPv6 /8 pushed in the sweep waits for its end
  send_command(make_cmd(OP_INSERT, 1, 8, 128'h2400 << 112, 77));
  u_commands.u_master.read_ok(REG_STATUS, data);
  if (data != (STATUS_INIT_BUSY | 32'h100))
    board.error(cycle, $sformatf("%s: STATUS after a push in the sweep reads %08h", where, data));

  wait_sweep();
  expect_reg(REG_IRQ_STATUS, IRQ_SWEEP_DONE, IRQ_SWEEP_DONE, $sformatf("%s: SWEEP_DONE", where));
  u_commands.drain();
  if (board.last_status != ST_OK)
    board.error(cycle, $sformatf(
                "%s: /8 pushed in the sweep completed %s", where, status_name(board.last_status)));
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

task automatic test_ds_reset_traffic();
  start_ds();

  // Reset under lookup traffic and random updates of both families
  gen.v4.scale_short(1000);
  gen.v6.floor_lengths(8, 16, 40);
  u_commands.window = FIFO_DEPTH;
  u_commands.auto_pop = 1;
  u_commands.pop_gap_max = 10;
  u_lookups.valid_percent = 90;
  u_lookups.ready_percent = 70;
  source = SOURCE_GEN;
  vary_backpressure = 1;
  fork
    begin
      for (int unsigned i = 0; i < 300; i++) send_command(gen.insert_new(1'(i % 2)));
      forever send_command(gen.next_update(150, 150, 5));
    end
  join_none
  repeat (5000 + $urandom_range(10000)) @(posedge clk);
  $display("reset after %0d completions with %0d commands and %0d lookups in flight",
           board.completions, u_commands.outstanding(), board.in_flight_lookups());
  disable fork;
  source = SOURCE_NONE;
  vary_backpressure = 0;
  u_commands.u_master.rready_percent = 100;
  u_commands.u_master.bready_percent = 100;
  first_accesses_checked("reset in traffic");
endtask

task automatic test_ds_reset_command();
  bit [31:0] data;

  // Reset in the middle of an IPv6 /3 insert, which expands over 8192
  // segment entries of the IPv6 half
  source = SOURCE_GEN;
  u_lookups.valid_percent = 90;
  u_lookups.ready_percent = 90;
  u_commands.run(make_cmd(OP_INSERT, 0, 8, {ip(10, 0, 0, 0), 96'(0)}, 8));
  send_command(make_cmd(OP_INSERT, 1, 3, 128'h2000 << 112, 3));
  repeat (600) @(posedge clk);
  u_commands.u_master.read_ok(REG_STATUS, data);
  if (data[20:16] != 0 || data[12:8] != 0 || u_commands.outstanding() != 1)
    board.error(cycle, $sformatf("the /3 insert is not running at the reset, STATUS %08h", data));
  source = SOURCE_NONE;
  first_accesses_checked("reset in a command");
endtask

task automatic test_ds_reset_held_responses();
  longint start;

  // Write and read taken with their responses held, and a second of each
  // presented behind them
  u_commands.u_master.bready_percent = 0;
  u_commands.u_master.rready_percent = 0;
  u_commands.u_master.issue_ahead = 1;
  @(posedge clk);
  void'(u_commands.u_master.write_start(REG_CMD_PREFIX0, 32'h2001_0db8));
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

  // Commands and lookups of both families on the fresh table
  source = SOURCE_GEN;
  u_lookups.ready_percent = 80;
  run_expect(make_cmd(OP_INSERT, 0, 16, {ip(10, 1, 0, 0), 96'(0)}, 16), ST_OK,
             "insert after held responses");
  run_expect(make_cmd(OP_INSERT, 1, 32, 128'h2001_0db8 << 96, 32), ST_OK,
             "insert after held responses");
  run_expect(make_cmd(OP_MODIFY, 0, 16, {ip(10, 1, 0, 0), 96'(0)}, 17), ST_OK,
             "modify after held responses");
  check_model_routes();
  run_expect(make_cmd(OP_DELETE, 1, 32, 128'h2001_0db8 << 96, 0), ST_OK,
             "delete after held responses");
  run_expect(make_cmd(OP_DELETE, 0, 16, {ip(10, 1, 0, 0), 96'(0)}, 0), ST_OK,
             "delete after held responses");
  check_model_routes();
  check_error_counts("after held responses");
  source = SOURCE_NONE;
  check_bank_counts("after held responses");
endtask

task automatic test_ds_reset_waiting_lookup();
  longint start;

  // Lookups of both families over a few routes, with the response side
  // refusing often
  source = SOURCE_GEN;
  u_lookups.valid_percent = 90;
  u_lookups.ready_percent = 70;
  for (int unsigned index = 0; index < 4; index++) begin
    send_command(make_cmd(OP_INSERT, 0, 16, {ip(10, index, 0, 0), 96'(0)}, NH_W'(index + 1)));
    send_command(make_cmd(OP_INSERT, 1, 32 + 8 * index, 128'h2001_0db8 << 96, NH_W'(index + 5)));
  end
  wait_commands();
  u_lookups.ready_percent = 15;
  repeat (2000) @(posedge clk);

  // Reset while a request waits, with req_valid falling in the first cycle
  start = cycle;
  do begin
    @(negedge clk);
    if (cycle - start > 1000) fail_now("no lookup request waited at the port");
  end while (!(req_valid && !req_ready));
  source = SOURCE_NONE;
  first_accesses_checked("reset with a lookup waiting", 4, 1);
endtask

task automatic test_ds_reset_short();
  cmd_t short_routes[$];
  cmd_t command;

  // Short IPv6 prefixes, and IPv4 ones beside them, on the fresh table. The
  // /0 of each family takes 65,536 slots to insert or delete, so they go in
  // and out once.
  u_lookups.ready_percent = 80;
  short_routes = '{
      make_cmd(OP_INSERT, 1, 8, 128'h2400 << 112, 108),
      make_cmd(OP_INSERT, 1, 0, '0, 100),
      make_cmd(OP_INSERT, 1, 3, 128'h2000 << 112, 103),
      make_cmd(OP_INSERT, 1, 12, 128'h2a00 << 112, 112),
      make_cmd(OP_INSERT, 1, 16, 128'h2001 << 112, 116),
      make_cmd(OP_INSERT, 1, 32, 128'h2001_0db8 << 96, 132),
      make_cmd(OP_INSERT, 1, 48, 128'h2001_0db8_0001 << 80, 148),
      make_cmd(OP_INSERT, 0, 8, {ip(32, 0, 0, 0), 96'(0)}, 208),
      make_cmd(OP_INSERT, 0, 12, {ip(32, 0, 0, 0), 96'(0)}, 212)
  };
  stream_keys = '{
      '{128'h2001_0db8_0001_0000_0000_0000_0000_0001, 1},
      '{128'h2400_0000_0000_0000_0000_0000_0000_0001, 1},
      '{{ip(32, 1, 13, 184), 96'(0)}, 0}
  };
  stream_next = 0;
  source = SOURCE_LIST;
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
  run_expect(short_routes[0], ST_OK, "insert 2400::/8 again");
  run_expect(short_routes[2], ST_OK, "insert 2000::/3 again");
  check_model_routes();
  command = short_routes[2];
  command.opcode = OP_DELETE;
  run_expect(command, ST_OK, "delete 2000::/3 again");
  check_model_routes();
  check_error_counts("after the reinserts");
  source = SOURCE_NONE;
  check_bank_counts("after the reinserts");
endtask

// Random load and updates of both families through AXI under lookups
task automatic test_ds_axi_random();
  int unsigned table_size;
  int unsigned updates;
  table_size = plusarg_or("TABLE", 600);
  updates = plusarg_or("UPDATES", 1200);
  start_ds();

  gen.v4.scale_long(400);
  gen.v4.scale_short(1000);
  gen.v6.floor_lengths(8, 31, 20);
  gen.v6.scale_lengths(49, 128, 500);
  u_commands.window = FIFO_DEPTH;
  u_commands.auto_pop = 1;
  u_commands.pop_gap_max = 6;
  u_lookups.valid_percent = 90;
  u_lookups.ready_percent = 70;
  source = SOURCE_GEN;
  vary_backpressure = 1;

  for (int unsigned i = 0; i < 2 * table_size; i++) send_command(gen.insert_new(1'(i % 2)));
  check_bank_counts("after the load");
  for (int unsigned i = 0; i < updates; i++) begin
    send_command(gen.next_update(table_size, table_size, 5));
    if (i % 400 == 399) check_bank_counts($sformatf("after %0d updates", i + 1));
  end
  u_commands.drain();

  vary_backpressure = 0;
  u_lookups.ready_percent = 100;
  u_commands.u_master.rready_percent = 100;
  u_commands.u_master.bready_percent = 100;
  check_model_routes();
  check_bank_counts("at the end");
  check_error_counts("at the end");
  if (u_commands.push_errors != 0)
    board.error(cycle, $sformatf(
                "%0d pushes refused with at most %0d commands outstanding",
                u_commands.push_errors,
                FIFO_DEPTH - 1
                ));
  $display("MEASURE %0d IPv4 and %0d IPv6 routes live, %0d lookups checked", board.model.size(),
           board.model.size6(), board.responses);
  $display("MEASURE latency min %0d max %0d counted cycles", board.latency_min, board.latency_max);
endtask

`endif
