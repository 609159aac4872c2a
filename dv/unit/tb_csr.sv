// Unit testbench for plm_csr
module tb_csr #(
    parameter bit DUAL_STACK = 0
);
  import plm_pkg::*;

  localparam int unsigned BANK_ENTRIES_W = 17;
  localparam int unsigned BANKS = DUAL_STACK ? DS_BANK_COUNT : V4_BANKS;
  localparam int unsigned POOLS = DUAL_STACK ? DS_POOLS : V4_POOLS;
  localparam logic [31:0] ID_VALUE = DUAL_STACK ? 32'h504C_4D44 : 32'h504C_4D34;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register offsets
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] ERROR = 12'h00C;
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] IRQ_ENABLE = 12'h014;
  localparam logic [11:0] CMD_PREFIX0 = 12'h020;
  localparam logic [11:0] CMD_LEN = 12'h030;
  localparam logic [11:0] CMD_FAMILY = 12'h034;
  localparam logic [11:0] CMD_NH = 12'h038;
  localparam logic [11:0] CMD_OPCODE = 12'h03C;
  localparam logic [11:0] CMD_TAG = 12'h040;
  localparam logic [11:0] CMD_PUSH = 12'h044;
  localparam logic [11:0] CPL_POP = 12'h048;
  localparam logic [11:0] ERR_FIRST = 12'h060;
  localparam logic [11:0] HIGH_WATER0 = 12'h080;
  localparam logic [11:0] WORDS_USED0 = 12'h090;
  localparam logic [11:0] BANK_ENTRIES0 = 12'h0A0;
  localparam logic [11:0] STASH_USED0 = 12'h0C0;
  localparam logic [11:0] DS_HIGH_WATER0 = 12'h100;
  localparam logic [11:0] DS_WORDS_USED0 = 12'h140;
  localparam logic [11:0] DS_BANK_ENTRIES0 = 12'h200;
  localparam logic [11:0] DS_STASH_USED0 = 12'h280;

  localparam logic [31:0] IRQ_CPL_AVAIL = 32'h1;
  localparam logic [31:0] IRQ_PUSH_ERROR = 32'h2;
  localparam logic [31:0] IRQ_SWEEP_DONE = 32'h4;

  typedef enum int {
    TOGETHER,
    AW_FIRST,
    W_FIRST
  } order_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // AXI master side
  logic awvalid = 1'b0;
  logic awready;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [11:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // Core side
  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic cpl_valid;
  logic cpl_ready;
  cpl_t cpl;
  logic init_busy = 1'b1;
  logic [BANKS-1:0][STASH_IDX_W:0] stash_used = '0;
  logic [POOLS-1:0][RES_PTR_W:0] pool_high_water = '0;
  logic [POOLS-1:0][RES_PTR_W:0] pool_words_used = '0;
  logic [BANKS-1:0][BANK_ENTRIES_W-1:0] bank_entries = '0;

  plm_csr #(
      .DUAL_STACK(DUAL_STACK)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_awvalid  (awvalid),
      .s_axi_awready  (awready),
      .s_axi_awaddr   (awaddr),
      .s_axi_wvalid   (wvalid),
      .s_axi_wready   (wready),
      .s_axi_wdata    (wdata),
      .s_axi_wstrb    (wstrb),
      .s_axi_bvalid   (bvalid),
      .s_axi_bready   (bready),
      .s_axi_bresp    (bresp),
      .s_axi_arvalid  (arvalid),
      .s_axi_arready  (arready),
      .s_axi_araddr   (araddr),
      .s_axi_rvalid   (rvalid),
      .s_axi_rready   (rready),
      .s_axi_rdata    (rdata),
      .s_axi_rresp    (rresp),
      .irq            (irq),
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

  int errors = 0;
  int checks = 0;
  bit backpressure = 1'b0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic check_value(input logic [31:0] got, input logic [31:0] want, input string what);
    check(got === want, $sformatf("%s: got %08h, want %08h", what, got, want));
  endtask

  // Core stand-in
  // Every decision is made just after the falling edge and takes effect at
  // the next rising edge, so the testbench never races the design's flops.
  bit core_take = 1'b0;
  logic cmd_ready_r = 1'b0;
  logic cpl_valid_r = 1'b0;
  cpl_t cpl_r;
  bit cpl_fired = 1'b0;
  cpl_t cpl_source[$];
  cpl_t cpl_entered[$];
  cmd_t got_cmds[$];

  assign cmd_ready = rst_n && cmd_ready_r;
  assign cpl_valid = rst_n && cpl_valid_r;
  assign cpl = cpl_r;

  always begin
    @(negedge clk);
    if (cpl_fired) cpl_valid_r = 1'b0;
    cpl_fired = 1'b0;
    if (!cpl_valid_r && cpl_source.size() > 0 && $urandom_range(0, 2) != 0) begin
      cpl_valid_r = 1'b1;
      cpl_r = cpl_source.pop_front();
    end
    cmd_ready_r = core_take && $urandom_range(0, 3) != 0;
    #1;
    if (cmd_valid && cmd_ready) got_cmds.push_back(cmd);
    if (cpl_valid && cpl_ready) begin
      cpl_entered.push_back(cpl_r);
      cpl_fired = 1'b1;
    end
  end

  // Nothing is accepted or answered in reset
  always begin
    @(negedge clk);
    #1;
    if (!rst_n) begin
      check(!awready && !wready && !arready && !bvalid && !rvalid, "AXI active in reset");
      check(!cmd_valid || !cmd_ready, "command transfer in reset");
    end
  end

  // AXI master
  task automatic aw_send(input logic [11:0] addr);
    bit fire;
    awvalid = 1'b1;
    awaddr  = addr;
    forever begin
      #1;
      fire = awready;
      @(negedge clk);
      if (fire) break;
    end
    awvalid = 1'b0;
    awaddr  = 12'($urandom);
  endtask

  task automatic w_send(input logic [31:0] data, input logic [3:0] strb);
    bit fire;
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    forever begin
      #1;
      fire = wready;
      @(negedge clk);
      if (fire) break;
    end
    wvalid = 1'b0;
    wdata  = $urandom;
  endtask

  task automatic b_receive(output logic [1:0] resp);
    bit fire;
    if (backpressure) repeat ($urandom_range(0, 3)) @(negedge clk);
    bready = 1'b1;
    forever begin
      #1;
      fire = bvalid;
      resp = bresp;
      @(negedge clk);
      if (fire) break;
    end
    bready = 1'b0;
  endtask

  task automatic axi_write_full(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, input order_e order, input int gap,
                                output logic [1:0] resp);
    fork
      begin
        if (order == W_FIRST) repeat (gap) @(negedge clk);
        aw_send(addr);
      end
      begin
        if (order == AW_FIRST) repeat (gap) @(negedge clk);
        w_send(data, strb);
      end
    join
    b_receive(resp);
  endtask

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write_full(addr, data, 4'hF, TOGETHER, 0, resp);
    check(resp == OKAY, $sformatf("write %03h response %0d", addr, resp));
  endtask

  task automatic r_receive(output logic [31:0] data, output logic [1:0] resp);
    bit fire;
    rready = 1'b1;
    forever begin
      #1;
      fire = rvalid;
      data = rdata;
      resp = rresp;
      @(negedge clk);
      if (fire) break;
    end
    rready = 1'b0;
  endtask

  task automatic axi_read_full(input logic [11:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    bit fire;
    arvalid = 1'b1;
    araddr  = addr;
    forever begin
      #1;
      fire = arready;
      @(negedge clk);
      if (fire) break;
    end
    arvalid = 1'b0;
    araddr  = 12'($urandom);
    if (backpressure) repeat ($urandom_range(0, 3)) @(negedge clk);
    r_receive(data, resp);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read_full(addr, data, resp);
    check(resp == OKAY, $sformatf("read %03h response %0d", addr, resp));
    check_value(data, want, $sformatf("read %03h", addr));
  endtask

  // Expected values
  logic [31:0] staged[17];

  function automatic logic [31:0] status_word(input bit busy, input int cmd_level,
                                              input int cpl_level);
    status_word = {
      11'b0,
      5'(cpl_level),
      3'b0,
      5'(cmd_level),
      5'b0,
      1'(cmd_level == 0),
      1'(cmd_level == FIFO_DEPTH),
      busy
    };
  endfunction

  function automatic cmd_t expected_cmd(input logic [15:0] tag);
    expected_cmd.opcode = staged[int'(CMD_OPCODE)/4][2:0];
    expected_cmd.family = staged[int'(CMD_FAMILY)/4][0];
    expected_cmd.len = staged[int'(CMD_LEN)/4][7:0];
    expected_cmd.prefix = {staged[8], staged[9], staged[10], staged[11]};
    expected_cmd.nh = staged[int'(CMD_NH)/4][19:0];
    expected_cmd.tag = tag;
  endfunction

  task automatic stage(input logic [11:0] addr, input logic [31:0] value, input logic [31:0] mask);
    axi_write(addr, value);
    staged[int'(addr)/4] = value & mask;
  endtask

  task automatic reset_dut(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic flush_core;
    cpl_source.delete();
    cpl_valid_r = 1'b0;
    cpl_fired   = 1'b0;
    cpl_entered.delete();
    got_cmds.delete();
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Tests
  task automatic test_reset_values;
    logic [31:0] data;
    logic [ 1:0] resp;
    expect_read(ID, ID_VALUE);
    expect_read(VERSION, VERSION_VALUE);
    expect_read(STATUS, status_word(1, 0, 0));
    expect_read(ERROR, 0);
    expect_read(IRQ_STATUS, 0);
    expect_read(IRQ_ENABLE, 0);
    for (int a = 'h20; a <= 'h40; a += 4) expect_read(12'(a), 0);
    for (int s = 0; s < 6; s++) expect_read(ERR_FIRST + 12'(4 * s), 0);
    axi_read_full(CPL_POP, data, resp);
    check(resp == OKAY && data == 0, "pop of empty FIFO after reset");
    expect_read(CMD_PUSH, 0);
    for (int p = 0; p < POOLS; p++) begin
      if (p < V4_POOLS) expect_read(HIGH_WATER0 + 12'(4 * p), 0);
      if (DUAL_STACK) expect_read(DS_WORDS_USED0 + 12'(4 * p), 0);
    end
    for (int b = 0; b < BANKS; b++) begin
      if (b < V4_BANKS) expect_read(STASH_USED0 + 12'(4 * b), 0);
      if (DUAL_STACK) expect_read(DS_BANK_ENTRIES0 + 12'(4 * b), 0);
    end
    check(!irq, "irq after reset");
  endtask

  task automatic test_orders;
    logic [1:0] resp;
    int k = 0;
    for (int a = 'h20; a <= 'h40; a += 4) begin
      for (int o = 0; o < 3; o++) begin
        logic [31:0] value = $urandom;
        int gap = (k % 4);
        axi_write_full(12'(a), value, 4'hF, order_e'(o), gap, resp);
        check(resp == OKAY, $sformatf("write %03h order %0d gap %0d", a, o, gap));
        unique case (12'(a))
          CMD_LEN: staged[a/4] = value & 32'hFF;
          CMD_FAMILY: staged[a/4] = value & 32'h1;
          CMD_NH: staged[a/4] = value & 32'hF_FFFF;
          CMD_OPCODE: staged[a/4] = value & 32'h7;
          CMD_TAG: staged[a/4] = value & 32'hFFFF;
          default: staged[a/4] = value;
        endcase
        expect_read(12'(a), staged[a/4]);
        k++;
      end
    end

    // Byte strobes and ignored byte address bits
    stage(CMD_PREFIX0 + 12'd4, 32'h1122_3344, 32'hFFFF_FFFF);
    axi_write_full(CMD_PREFIX0 + 12'd6, 32'hAABB_CCDD, 4'b0101, AW_FIRST, 1, resp);
    check(resp == OKAY, "strobe write");
    staged[9] = 32'h11BB_33DD;
    expect_read(CMD_PREFIX0 + 12'd7, staged[9]);
  endtask

  task automatic test_sweep_done;
    expect_read(IRQ_STATUS, 0);
    init_busy = 1'b0;
    wait_cycles(2);
    expect_read(STATUS, status_word(0, 0, 0));
    expect_read(IRQ_STATUS, IRQ_SWEEP_DONE);
    check(!irq, "irq while disabled");
    axi_write(IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read(IRQ_ENABLE, 32'h7);
    wait_cycles(1);
    check(irq, "irq after enable");
    axi_write(IRQ_STATUS, IRQ_SWEEP_DONE);
    wait_cycles(1);
    check(!irq, "irq after clear");
    expect_read(IRQ_STATUS, 0);
    axi_write(IRQ_ENABLE, 0);
  endtask

  task automatic test_push_full;
    logic [1:0] resp;
    core_take = 1'b0;
    stage(CMD_PREFIX0, 32'h0A01_0000, 32'hFFFF_FFFF);
    stage(CMD_LEN, 16, 32'hFF);
    stage(CMD_FAMILY, 0, 32'h1);
    stage(CMD_NH, 7, 32'hF_FFFF);
    stage(CMD_OPCODE, 1, 32'h7);
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      stage(CMD_TAG, 32'h100 + 32'(i), 32'hFFFF);
      axi_write(CMD_PUSH, $urandom);
      expect_read(STATUS, status_word(0, i + 1, 0));
    end
    stage(CMD_TAG, 32'h1FF, 32'hFFFF);
    axi_write_full(CMD_PUSH, 0, 4'h0, W_FIRST, 2, resp);
    check(resp == SLVERR, "push to a full FIFO");
    expect_read(ERROR, 32'h1);
    expect_read(IRQ_STATUS, IRQ_PUSH_ERROR);
    axi_write(IRQ_ENABLE, IRQ_PUSH_ERROR);
    wait_cycles(1);
    check(irq, "irq on push error");
    axi_write(ERROR, 32'h1);
    axi_write(IRQ_STATUS, 32'hFFFF_FFFF);
    expect_read(ERROR, 0);
    expect_read(IRQ_STATUS, 0);
    check(!irq, "irq after push error clear");
    axi_write(IRQ_ENABLE, 0);

    // Drain in order
    core_take = 1'b1;
    wait_cycles(3 * FIFO_DEPTH);
    core_take = 1'b0;
    check(got_cmds.size() == FIFO_DEPTH, $sformatf("%0d commands reached the core", got_cmds.size()
          ));
    for (int i = 0; i < FIFO_DEPTH && i < got_cmds.size(); i++) begin
      cmd_t want = expected_cmd(16'h100 + 16'(i));
      check(got_cmds[i] == want, $sformatf("command %0d: got %h, want %h", i, got_cmds[i], want));
    end
    got_cmds.delete();
    expect_read(STATUS, status_word(0, 0, 0));
  endtask

  task automatic pop_expect(input cpl_t want);
    expect_read(CPL_POP, {1'b1, 12'b0, want});
  endtask

  task automatic test_completions;
    logic [31:0] data;
    logic [1:0] resp;
    int count[7] = '{default: 0};
    cpl_t sent[$];
    logic [31:0] seen = 0;

    axi_read_full(CPL_POP, data, resp);
    check(resp == OKAY && data == 0, "pop of empty FIFO");

    // Fill past the FIFO depth, so the stand-in waits on cpl_ready
    for (int i = 0; i < FIFO_DEPTH + 5; i++) begin
      cpl_t c;
      c.status = status_e'(i % 7);
      c.tag = 16'($urandom);
      sent.push_back(c);
      cpl_source.push_back(c);
    end
    wait_cycles(4 * FIFO_DEPTH);
    check(cpl_entered.size() == FIFO_DEPTH, $sformatf("%0d completions entered", cpl_entered.size()
          ));
    expect_read(STATUS, status_word(0, 0, FIFO_DEPTH));
    expect_read(IRQ_STATUS, IRQ_CPL_AVAIL);

    // Clearing CPL_AVAIL does not hold while completions wait
    axi_write(IRQ_STATUS, IRQ_CPL_AVAIL);
    expect_read(IRQ_STATUS, IRQ_CPL_AVAIL);

    foreach (sent[i]) pop_expect(sent[i]);
    axi_read_full(CPL_POP, data, resp);
    check(resp == OKAY && data == 0, "pop after drain");

    foreach (sent[i]) begin
      count[sent[i].status]++;
      if (sent[i].status != ST_OK) seen[sent[i].status] = 1'b1;
    end
    for (int s = 1; s < 7; s++) expect_read(ERR_FIRST + 12'(4 * (s - 1)), count[s]);
    expect_read(ERROR, seen);
    axi_write(ERROR, 32'h0000_0006);
    expect_read(ERROR, seen & ~32'h6);
    axi_write(ERROR, 32'hFFFF_FFFF);
    expect_read(ERROR, 0);

    axi_write(IRQ_STATUS, IRQ_CPL_AVAIL);
    expect_read(IRQ_STATUS, 0);
    cpl_entered.delete();
  endtask

  task automatic test_bad_addresses;
    logic [31:0] data;
    logic [1:0] resp;
    logic [11:0] bad[$] = '{
        12'h018,
        12'h01C,
        12'h04C,
        12'h050,
        12'h078,
        12'h08C,
        12'h09C,
        12'h0E0,
        12'h0FC,
        12'h300,
        12'hFFC
    };

    // The plm_ds offsets are outside the plm_v4 map, and the ends of the
    // plm_ds arrays are outside the plm_ds map
    if (DUAL_STACK) begin
      bad.push_back(DS_HIGH_WATER0 + 12'(4 * POOLS));
      bad.push_back(DS_WORDS_USED0 + 12'(4 * POOLS));
      bad.push_back(DS_BANK_ENTRIES0 + 12'(4 * BANKS));
      bad.push_back(DS_STASH_USED0 + 12'(4 * BANKS));
      bad.push_back(DS_HIGH_WATER0 - 12'd4);
      bad.push_back(DS_BANK_ENTRIES0 - 12'd4);
    end else begin
      bad.push_back(DS_HIGH_WATER0);
      bad.push_back(DS_WORDS_USED0);
      bad.push_back(DS_BANK_ENTRIES0);
      bad.push_back(DS_STASH_USED0 + 12'h10);
    end
    foreach (bad[i]) begin
      axi_read_full(bad[i], data, resp);
      check(resp == SLVERR && data == 0, $sformatf("read of %03h: %0d %08h", bad[i], resp, data));
      axi_write_full(bad[i], 32'hFFFF_FFFF, 4'hF, order_e'(i % 3), i % 3, resp);
      check(resp == SLVERR, $sformatf("write of %03h: %0d", bad[i], resp));
    end

    // Read-only registers ignore writes
    axi_write(ID, 0);
    axi_write(STATUS, 32'hFFFF_FFFF);
    axi_write(ERR_FIRST, 32'h1234);
    expect_read(ID, ID_VALUE);
    expect_read(STATUS, status_word(0, 0, 0));
    foreach (staged[i]) if (i >= 8) expect_read(12'(4 * i), staged[i]);
  endtask

  // The plm_v4 offsets show the first pools and banks in both builds
  task automatic test_occupancy;
    for (int b = 0; b < BANKS; b++) begin
      stash_used[b]   = 5'($urandom);
      bank_entries[b] = 17'($urandom);
    end
    for (int p = 0; p < POOLS; p++) begin
      pool_high_water[p] = 21'($urandom);
      pool_words_used[p] = 21'($urandom);
    end
    wait_cycles(2);
    for (int p = 0; p < V4_POOLS; p++) begin
      expect_read(HIGH_WATER0 + 12'(4 * p), 32'(pool_high_water[p]));
      expect_read(WORDS_USED0 + 12'(4 * p), 32'(pool_words_used[p]));
    end
    for (int b = 0; b < V4_BANKS; b++) begin
      expect_read(BANK_ENTRIES0 + 12'(4 * b), 32'(bank_entries[b]));
      expect_read(STASH_USED0 + 12'(4 * b), 32'(stash_used[b]));
    end
    if (DUAL_STACK) begin
      for (int p = 0; p < POOLS; p++) begin
        expect_read(DS_HIGH_WATER0 + 12'(4 * p), 32'(pool_high_water[p]));
        expect_read(DS_WORDS_USED0 + 12'(4 * p), 32'(pool_words_used[p]));
      end
      for (int b = 0; b < BANKS; b++) begin
        expect_read(DS_BANK_ENTRIES0 + 12'(4 * b), 32'(bank_entries[b]));
        expect_read(DS_STASH_USED0 + 12'(4 * b), 32'(stash_used[b]));
      end
    end

    // Values change while software reads
    for (int round = 0; round < 40; round++) begin
      int unsigned index = $urandom_range(0, BANKS - 1);
      bank_entries[index] = 17'($urandom);
      stash_used[index]   = 5'($urandom);
      wait_cycles(2);
      if (DUAL_STACK) begin
        expect_read(DS_BANK_ENTRIES0 + 12'(4 * index), 32'(bank_entries[index]));
        expect_read(DS_STASH_USED0 + 12'(4 * index), 32'(stash_used[index]));
      end else begin
        expect_read(BANK_ENTRIES0 + 12'(4 * index), 32'(bank_entries[index]));
        expect_read(STASH_USED0 + 12'(4 * index), 32'(stash_used[index]));
      end
    end
  endtask

  // Read and write in the same cycle, the read sees the old value
  task automatic test_same_cycle;
    logic [31:0] data;
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    logic [31:0] old_tag = staged[int'(CMD_TAG)/4];
    cpl_t c;

    fork
      axi_write_full(CMD_TAG, 32'h0000_BEEF, 4'hF, TOGETHER, 0, write_resp);
      axi_read_full(CMD_TAG, data, read_resp);
    join
    check(write_resp == OKAY && read_resp == OKAY, "same-cycle responses");
    check_value(data, old_tag, "read beside a write");
    staged[int'(CMD_TAG)/4] = 32'hBEEF;
    expect_read(CMD_TAG, 32'hBEEF);

    // Push and pop together
    c.status = ST_NOT_FOUND;
    c.tag = 16'h7777;
    cpl_source.push_back(c);
    wait_cycles(6);
    fork
      axi_write_full(CMD_PUSH, 0, 4'hF, TOGETHER, 0, write_resp);
      axi_read_full(CPL_POP, data, read_resp);
    join
    check(write_resp == OKAY && read_resp == OKAY, "push and pop responses");
    check_value(data, {1'b1, 12'b0, c}, "pop beside a push");
    expect_read(STATUS, status_word(0, 1, 0));
    core_take = 1'b1;
    wait_cycles(8);
    core_take = 1'b0;
    check(got_cmds.size() == 1 && got_cmds[0] == expected_cmd(16'hBEEF), "push beside a pop");
    got_cmds.delete();
    cpl_entered.delete();
    axi_write(ERROR, 32'hFF);
    axi_write(IRQ_STATUS, 32'hFF);
  endtask

  // Back-to-back traffic with random ready on B and R
  task automatic test_back_to_back;
    logic [31:0] values[4];
    backpressure = 1'b1;
    for (int round = 0; round < 20; round++) begin
      foreach (values[i]) begin
        values[i]   = $urandom;
        staged[8+i] = values[i];
      end
      fork
        foreach (values[i]) axi_write(CMD_PREFIX0 + 12'(4 * i), values[i]);
        for (int i = 0; i < 4; i++) begin
          logic [31:0] data;
          logic [ 1:0] resp;
          axi_read_full(ID, data, resp);
          check(resp == OKAY && data == ID_VALUE, "back-to-back ID read");
        end
      join
      foreach (values[i]) expect_read(CMD_PREFIX0 + 12'(4 * i), values[i]);
    end
    backpressure = 1'b0;
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset;
    logic [31:0] data;
    logic [1:0] resp;
    bit first_ready;

    core_take = 1'b0;
    axi_write(CMD_PUSH, 0);
    axi_write(CMD_PUSH, 0);
    begin
      cpl_t c;
      c.status = ST_OK;
      c.tag = 16'h55AA;
      cpl_source.push_back(c);
    end
    wait_cycles(6);

    // A write half done and a read waiting on R
    awvalid = 1'b1;
    awaddr  = CMD_TAG;
    #1;
    @(negedge clk);
    awvalid = 1'b0;
    arvalid = 1'b1;
    araddr  = ID;
    #1;
    @(negedge clk);
    arvalid = 1'b0;
    wait_cycles(1);

    rst_n = 1'b0;
    flush_core;
    init_busy = 1'b1;
    awvalid = 1'b1;
    wvalid = 1'b1;
    arvalid = 1'b1;
    awaddr = CMD_TAG;
    araddr = CMD_TAG;
    wdata = 32'h0000_4321;
    wstrb = 4'hF;
    wait_cycles(3);

    // Valid is already high as reset ends
    rst_n = 1'b1;
    #1;
    first_ready = awready && wready && arready;
    check(first_ready, "ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    b_receive(resp);
    check(resp == OKAY, "first write after reset");
    r_receive(data, resp);
    check(resp == OKAY && data == 0, $sformatf("first read after reset got %08h", data));
    foreach (staged[i]) staged[i] = 0;
    staged[int'(CMD_TAG)/4] = 32'h4321;

    expect_read(STATUS, status_word(1, 0, 0));
    expect_read(CMD_TAG, 32'h4321);
    expect_read(CMD_LEN, 0);
    axi_read_full(CPL_POP, data, resp);
    check(resp == OKAY && data == 0, "completion FIFO empty after reset");
    expect_read(ERROR, 0);
    expect_read(IRQ_STATUS, 0);
    core_take = 1'b1;
    wait_cycles(8);
    check(got_cmds.size() == 0, "commands survived reset");
    core_take = 1'b0;
    init_busy = 1'b0;
    wait_cycles(2);
    axi_write(IRQ_STATUS, IRQ_SWEEP_DONE);
  endtask

  int seed = 1;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    foreach (staged[i]) staged[i] = 0;
    wait_cycles(3);
    rst_n = 1'b1;

    test_reset_values();
    test_orders();
    test_sweep_done();
    test_push_full();
    test_completions();
    test_bad_addresses();
    test_occupancy();
    test_same_cycle();
    test_back_to_back();
    test_reset();
    test_orders();
    test_push_full();

    if (errors == 0) $display("PASS tb_csr DUAL_STACK=%0d: %0d checks", DUAL_STACK, checks);
    else
      $display("FAIL tb_csr DUAL_STACK=%0d: %0d of %0d checks failed", DUAL_STACK, errors, checks);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_csr: timeout");
    $finish;
  end

endmodule
