// Testbench of the plm_v4 top: lookups on the port, commands through AXI
module plm_v4_tb_top;
  import plm_pkg::*;
  import plm_ref_pkg::*;
  import plm_gen_pkg::*;
  import plm_tb_pkg::*;

  // Small build, for tests that need full RAMs
  parameter bit SMALL = 0;
  localparam int unsigned SMALL_PL1_DEPTH = 64;
  localparam int unsigned SMALL_PL2_DEPTH = 128;
  localparam int unsigned SMALL_RESULT_DEPTH = 192;
  localparam int unsigned SMALL_BANK_BUCKETS = 4;

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam longint SWEEP_ADVANCES = 65536;
  localparam longint SWEEP_SLACK = 64;
  localparam int unsigned FIFO_DEPTH = 16;

  // Register offsets and values
  localparam bit [ADDR_W-1:0] REG_ID = 'h000;
  localparam bit [ADDR_W-1:0] REG_VERSION = 'h004;
  localparam bit [ADDR_W-1:0] REG_STATUS = 'h008;
  localparam bit [ADDR_W-1:0] REG_ERROR = 'h00C;
  localparam bit [ADDR_W-1:0] REG_IRQ_STATUS = 'h010;
  localparam bit [ADDR_W-1:0] REG_IRQ_ENABLE = 'h014;
  localparam bit [ADDR_W-1:0] REG_CMD_PREFIX0 = 'h020;
  localparam bit [ADDR_W-1:0] REG_CMD_PREFIX1 = 'h024;
  localparam bit [ADDR_W-1:0] REG_CMD_LEN = 'h030;
  localparam bit [ADDR_W-1:0] REG_CMD_FAMILY = 'h034;
  localparam bit [ADDR_W-1:0] REG_CMD_NH = 'h038;
  localparam bit [ADDR_W-1:0] REG_CMD_OPCODE = 'h03C;
  localparam bit [ADDR_W-1:0] REG_CMD_TAG = 'h040;
  localparam bit [ADDR_W-1:0] REG_CMD_PUSH = 'h044;
  localparam bit [ADDR_W-1:0] REG_CPL_POP = 'h048;
  localparam bit [ADDR_W-1:0] REG_ERR_FIRST = 'h060;
  localparam bit [ADDR_W-1:0] REG_HIGH_WATER = 'h080;
  localparam bit [ADDR_W-1:0] REG_WORDS_USED = 'h090;
  localparam bit [ADDR_W-1:0] REG_BANK_ENTRIES = 'h0A0;
  localparam bit [ADDR_W-1:0] REG_STASH_USED = 'h0C0;

  localparam bit [31:0] ID_VALUE = 32'h504C_4D34;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] STATUS_INIT_BUSY = 32'h1;
  localparam bit [31:0] STATUS_CMD_FULL = 32'h2;
  localparam bit [31:0] STATUS_CMD_EMPTY = 32'h4;
  localparam bit [31:0] IRQ_CPL_AVAIL = 32'h1;
  localparam bit [31:0] IRQ_PUSH_ERROR = 32'h2;
  localparam bit [31:0] IRQ_SWEEP_DONE = 32'h4;
  localparam bit [31:0] ERROR_PUSH_FULL = 32'h1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                  clk;
  logic                  rst_n;
  longint                cycle;

  logic                  req_valid;
  logic                  req_ready;
  logic   [   KEY_W-1:0] req_key;
  // plm_v4 has no family input, but the shared lookup driver drives one
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  req_family;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [   TAG_W-1:0] req_tag;
  logic                  resp_valid;
  logic                  resp_ready;
  logic   [   TAG_W-1:0] resp_tag;
  logic                  resp_hit;
  logic   [    NH_W-1:0] resp_nh;
  logic   [   LEN_W-1:0] resp_len;

  logic                  awvalid;
  logic                  awready;
  logic   [  ADDR_W-1:0] awaddr;
  logic                  wvalid;
  logic                  wready;
  logic   [  DATA_W-1:0] wdata;
  logic   [DATA_W/8-1:0] wstrb;
  logic                  bvalid;
  logic                  bready;
  logic   [         1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic   [  ADDR_W-1:0] araddr;
  logic                  rvalid;
  logic                  rready;
  logic   [  DATA_W-1:0] rdata;
  logic   [         1:0] rresp;
  logic                  irq;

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
    force u_v4.u_core.unit_rst_n = '0;
    force u_v4.csr_rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    release u_v4.u_core.unit_rst_n;
    release u_v4.csr_rst_n;
  end
`endif

  // Design, small or full size
  localparam int unsigned PL1_DEPTH = SMALL ? SMALL_PL1_DEPTH : 30720;
  localparam int unsigned PL2_DEPTH = SMALL ? SMALL_PL2_DEPTH : 157696;
  localparam int unsigned RESULT_DEPTH = SMALL ? SMALL_RESULT_DEPTH : 288768;
  localparam int unsigned BANK_BUCKETS = SMALL ? SMALL_BANK_BUCKETS : 512;

  plm_v4 #(
      .PL1_DEPTH   (PL1_DEPTH),
      .PL2_DEPTH   (PL2_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH),
      .BANK_BUCKETS(BANK_BUCKETS)
  ) u_v4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_key      (req_key[KEY_W-1-:V4_KEY_W]),
      .req_tag      (req_tag),
      .resp_valid   (resp_valid),
      .resp_ready   (resp_ready),
      .resp_tag     (resp_tag),
      .resp_hit     (resp_hit),
      .resp_nh      (resp_nh),
      .resp_len     (resp_len),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awaddr (awaddr),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_araddr (araddr),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .irq          (irq)
  );

  // Drivers and monitors. The top has no family input, so requests carry family 0.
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

  plm_lookup_monitor u_lookup_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .init_busy (1'b0),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_key   (req_key),
      .req_family(1'b0),
      .req_tag   (req_tag),
      .resp_valid(resp_valid),
      .resp_ready(resp_ready),
      .resp_tag  (resp_tag),
      .resp_hit  (resp_hit),
      .resp_nh   (resp_nh),
      .resp_len  (resp_len)
  );

  plm_axi_cmd_bfm #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_commands (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp)
  );

  // Reset edges and lookup port figures of the last reset
  logic   rst_n_last;
  longint release_cycle;
  longint first_ready_cycle;
  longint first_accept_cycle;
  longint irq_low_due;

  initial begin
    rst_n_last  = 0;
    irq_low_due = 1;
  end

  always @(posedge clk) begin
    if (rst_n && !rst_n_last) begin
      release_cycle = cycle;
      first_ready_cycle = -1;
      first_accept_cycle = -1;
    end
    if (rst_n && req_ready && first_ready_cycle < 0) first_ready_cycle = cycle;
    if (rst_n && req_valid && req_ready && first_accept_cycle < 0) first_accept_cycle = cycle;
    if (!rst_n && rst_n_last) irq_low_due = cycle + 1;
    if (irq && !rst_n && cycle >= irq_low_due) board.error(cycle, "irq high in reset");
    rst_n_last = rst_n;
  end

  // Background lookups and backpressure
  bit           traffic;
  bit           vary_backpressure;
  plm_route_gen gen;
  longint       max_cycles;
  string        test_name;
  int unsigned  seed;

  initial begin
    traffic = 0;
    vary_backpressure = 0;
  end

  always @(posedge clk) begin
    if (traffic) begin
      while (u_lookups.queued() < 8) begin
        bit unused_family;
        u_lookups.send(gen.pick_key(unused_family), 0);
      end
    end
  end

  always @(posedge clk) begin
    if (vary_backpressure && cycle % 1000 == 0) begin
      case ($urandom_range(
          6
      ))
        0: u_lookups.ready_percent = 100;
        1: u_lookups.ready_percent = 90;
        2: u_lookups.ready_percent = 70;
        3: u_lookups.ready_percent = 50;
        4: u_lookups.ready_percent = 20;
        5: u_lookups.ready_percent = 5;
        default: u_lookups.ready_percent = 0;
      endcase
      u_commands.u_master.rready_percent = 30 + $urandom_range(70);
      u_commands.u_master.bready_percent = 30 + $urandom_range(70);
    end
  end

  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("ERROR cycle %0d: watchdog, test %s ran too long", cycle, test_name);
      $fatal(1, "FAIL %s", test_name);
    end
  end

  `include "plm_v4_tb_tests.svh"

  initial begin
    board = new();
    board.trace = $test$plusargs("TRACE");
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;
    gen = new(64'(seed));
    $display("test %s seed %0d", test_name, seed);

    // The sweep steps only in advancing cycles, so this sink is in place
    // from the start
    u_lookups.sink_waits = test_name == "v4_sink_waits";

    case (test_name)
      "v4_axi_random", "v4_axi_corners", "v4_reset", "v4_sink_waits":
      ;
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase

    // One statement per test, so that Verilator can place each test in a
    // function of its own. The longest tests run in parts for the same reason.
    if (test_name == "v4_axi_random") test_axi_random();
    if (test_name == "v4_axi_corners") test_axi_corners_registers();
    if (test_name == "v4_axi_corners") test_axi_corners_transfers();
    if (test_name == "v4_axi_corners") test_axi_corners_fifos();
    if (test_name == "v4_axi_corners") test_axi_corners_statuses();
    if (test_name == "v4_reset") test_v4_reset_traffic();
    if (test_name == "v4_reset") test_v4_reset_command();
    if (test_name == "v4_reset") test_v4_reset_held_responses();
    if (test_name == "v4_reset") test_v4_reset_waiting_lookup();
    if (test_name == "v4_reset") test_v4_reset_short();
    if (test_name == "v4_sink_waits") test_v4_sink_waits();

    traffic = 0;
    vary_backpressure = 0;
    u_lookups.ready_percent = 100;
    u_commands.drain();
    wait_lookups();
    repeat (32) @(posedge clk);
    $display("lookups %0d, responses %0d, commands %0d, cycles %0d", board.accepted_lookups,
             board.responses, board.completions, cycle);
    if (board.errors != 0) $fatal(1, "FAIL %s with %0d errors", test_name, board.errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
