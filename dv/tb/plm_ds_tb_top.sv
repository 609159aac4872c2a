// Testbench of the dual-stack build: the plm_ds top through AXI, or plm_core
// with DUAL_STACK set and its command stream when PLM_DS_CORE is defined
module plm_ds_tb_top;
  import plm_pkg::*;
  import plm_ref_pkg::*;
  import plm_gen_pkg::*;
  import plm_tb_pkg::*;
  import plm_ds_pkg::*;

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned DS_LATENCY_READY_CYCLES = 32;
  localparam longint SWEEP_ADVANCES = 131072;
  localparam longint SWEEP_SLACK = 64;
  localparam longint COMMAND_TIMEOUT = 2_000_000;

  // RAM depths of plm_ds, for the occupancy reports
  localparam int unsigned POOL_DEPTH[DS_POOLS] = '{
      DS_PL1_DEPTH, DS_PL2_DEPTH, DS_RESULT_DEPTH, DS_PL3_DEPTH, DS_PL4_DEPTH,
      DS_QL1_DEPTH, DS_QL2_DEPTH, DS_QL3_DEPTH, DS_QL4_DEPTH
  };
  localparam string POOL_NAME[DS_POOLS] = '{
      "PL1", "PL2", "result", "PL3", "PL4", "QL1", "QL2", "QL3", "QL4"
  };

  // Register offsets and values shared with plm_v4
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

  localparam bit [31:0] STATUS_INIT_BUSY = 32'h1;
  localparam bit [31:0] STATUS_CMD_FULL = 32'h2;
  localparam bit [31:0] STATUS_CMD_EMPTY = 32'h4;
  localparam bit [31:0] IRQ_CPL_AVAIL = 32'h1;
  localparam bit [31:0] IRQ_PUSH_ERROR = 32'h2;
  localparam bit [31:0] IRQ_SWEEP_DONE = 32'h4;
  localparam bit [31:0] ERROR_PUSH_FULL = 32'h1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                                           clk;
  logic                                           rst_n;
  longint                                         cycle;

  logic                                           req_valid;
  logic                                           req_ready;
  logic   [        KEY_W-1:0]                     req_key;
  logic                                           req_family;
  logic   [        TAG_W-1:0]                     req_tag;
  logic                                           resp_valid;
  logic                                           resp_ready;
  logic   [        TAG_W-1:0]                     resp_tag;
  logic                                           resp_hit;
  logic   [         NH_W-1:0]                     resp_nh;
  logic   [        LEN_W-1:0]                     resp_len;

  // Occupancy as last sampled, from the ports or the registers
  int unsigned                                    occ_entries       [DS_BANK_COUNT];
  int unsigned                                    occ_stash         [DS_BANK_COUNT];
  int unsigned                                    occ_high_water    [     DS_POOLS];
  int unsigned                                    occ_words         [     DS_POOLS];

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
`ifdef PLM_DS_CORE
    force u_core.unit_rst_n = '0;
    @(posedge clk);
    @(negedge clk);
    release u_core.unit_rst_n;
`else
    force u_ds.u_core.unit_rst_n = '0;
    force u_ds.csr_rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    release u_ds.u_core.unit_rst_n;
    release u_ds.csr_rst_n;
`endif
  end
`endif

`ifdef PLM_DS_CORE
  logic                                           cmd_valid;
  logic                                           cmd_ready;
  cmd_t                                           cmd;
  logic                                           cpl_valid;
  logic                                           cpl_ready;
  cpl_t                                           cpl;
  logic                                           init_busy;
  logic   [DS_BANK_COUNT-1:0][     STASH_IDX_W:0] stash_used;
  logic   [     DS_POOLS-1:0][       RES_PTR_W:0] pool_high_water;
  logic   [     DS_POOLS-1:0][       RES_PTR_W:0] pool_words_used;
  logic   [DS_BANK_COUNT-1:0][BANK_ENTRIES_W-1:0] bank_entries;

  plm_core #(
      .DUAL_STACK     (1),
      .PL1_DEPTH      (DS_PL1_DEPTH),
      .PL2_DEPTH      (DS_PL2_DEPTH),
      .PL3_DEPTH      (DS_PL3_DEPTH),
      .PL4_DEPTH      (DS_PL4_DEPTH),
      .QL1_DEPTH      (DS_QL1_DEPTH),
      .QL2_DEPTH      (DS_QL2_DEPTH),
      .QL3_DEPTH      (DS_QL3_DEPTH),
      .QL4_DEPTH      (DS_QL4_DEPTH),
      .RESULT_DEPTH   (DS_RESULT_DEPTH),
      .BANK_BUCKETS   (DS_BANK_BUCKETS),
      .V6_BANK_BUCKETS(DS_V6_BANK_BUCKETS),
      .ROOT_BUCKETS   (DS_ROOT_BUCKETS),
      .LINK_BUCKETS   (DS_LINK_BUCKETS),
      .HOLDBACK_DEPTH (DS_HOLDBACK_DEPTH)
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

  plm_cmd_bfm u_commands (
      .clk      (clk),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd      (cmd),
      .cpl_ready(cpl_ready)
  );

  plm_cmd_monitor #(
      .ENTRIES_W(BANK_ENTRIES_W),
      .BANKS    (DS_BANK_COUNT),
      .POOLS    (DS_POOLS)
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

  // Largest bank and stash counts, sampled in every cycle while set
  bit          sample_high_water;
  int unsigned bank_high_water [DS_BANK_COUNT];
  int unsigned stash_high_water[DS_BANK_COUNT];

  initial sample_high_water = 0;

  always @(posedge clk) begin
    if (sample_high_water) begin
      for (int bank = 0; bank < DS_BANK_COUNT; bank++) begin
        if (32'(bank_entries[bank]) > bank_high_water[bank]) bank_high_water[bank] = 32'(bank_entries[bank]);
        if (32'(stash_used[bank]) > stash_high_water[bank]) stash_high_water[bank] = 32'(stash_used[bank]);
      end
    end
  end
`else
  logic                awvalid;
  logic                awready;
  logic [  ADDR_W-1:0] awaddr;
  logic                wvalid;
  logic                wready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                bvalid;
  logic                bready;
  logic [         1:0] bresp;
  logic                arvalid;
  logic                arready;
  logic [  ADDR_W-1:0] araddr;
  logic                rvalid;
  logic                rready;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                irq;
  logic                init_busy;

  plm_ds u_ds (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_key      (req_key),
      .req_family   (req_family),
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

  // The top has no sweep output, so the ready checks of the sweep rest on
  // the first req_ready after reset
  assign init_busy = 1'b0;
`endif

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

  // Reset edges and the first lookup handshakes after the last reset
  // release_cycle and irq_low_due serve the plm_ds top tests only
  /* verilator lint_off UNUSEDSIGNAL */
  logic   rst_n_last;
  longint release_cycle;
  longint first_ready_cycle;
  longint first_accept_cycle;
  longint irq_low_due;
  /* verilator lint_on UNUSEDSIGNAL */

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
`ifndef PLM_DS_CORE
    if (!rst_n && rst_n_last) irq_low_due = cycle + 1;
    if (irq && !rst_n && cycle >= irq_low_due) board.error(cycle, "irq high in reset");
`endif
    rst_n_last = rst_n;
  end

  // Background lookups: generated keys of both families, or a list
  typedef enum int {
    SOURCE_NONE,
    SOURCE_LIST,
    SOURCE_GEN
  } source_e;

  typedef struct {
    bit [KEY_W-1:0] key;
    bit             family;
  } stream_key_t;

  source_e             source;
  stream_key_t         stream_keys       [$];
  int unsigned         stream_next;
  bit                  vary_backpressure;
  plm_ds_gen           gen;
  longint              max_cycles;
  string               test_name;
  int unsigned         seed;

  initial begin
    source = SOURCE_NONE;
    vary_backpressure = 0;
  end

  always @(posedge clk) begin
    if (source != SOURCE_NONE) begin
      while (u_lookups.queued() < 8) begin
        bit family;
        bit [KEY_W-1:0] key;
        if (source == SOURCE_GEN || stream_keys.size() == 0) begin
          key = gen.pick_key(family);
        end else begin
          key = stream_keys[stream_next%stream_keys.size()].key;
          family = stream_keys[stream_next%stream_keys.size()].family;
          stream_next++;
        end
        u_lookups.send(key, family);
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
`ifndef PLM_DS_CORE
      u_commands.u_master.rready_percent = 30 + $urandom_range(70);
      u_commands.u_master.bready_percent = 30 + $urandom_range(70);
`endif
    end
  end

  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("ERROR cycle %0d: watchdog, test %s ran too long", cycle, test_name);
      $fatal(1, "FAIL %s", test_name);
    end
  end

  `include "plm_ds_tb_steps.svh"
  `include "plm_ds_tb_tests.svh"
  `include "plm_ds_tb_axi_tests.svh"
  `include "plm_ds_tb_freeze_tests.svh"

  initial begin
    board = new();
    board.trace = $test$plusargs("TRACE");
    board.model.dual_stack = 1;
    board.latency_ready_cycles = DS_LATENCY_READY_CYCLES;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 6_000_000;
    gen = new(64'(seed), plusarg_or("REGIONS", 64), plusarg_or("BLOCKS", 16),
              plusarg_or("V6_REGIONS", 256), plusarg_or("V6_BLOCKS", 4));
    $display("test %s seed %0d", test_name, seed);

    // The sweep steps only in advancing cycles, so this sink is in place
    // from the start
    u_lookups.sink_waits = test_name == "v6_mixed";

    case (test_name)
`ifdef PLM_DS_CORE
      "v6_same_path", "v6_link_keep", "v6_link_full", "v6_ql1_worst", "v6_merge_budget",
          "v6_mixed", "v6_root_full", "ds_latency", "ds_full_rate", "ds_load", "ds_freeze_sweep",
          "ds_publish_freeze", "ds_block_fill":
      ;
`else
      "ds_axi", "ds_reset", "ds_axi_random":
      ;
`endif
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase

    // One statement per test, so that Verilator can place each test in a
    // function of its own. The longest tests run in parts for the same reason.
`ifdef PLM_DS_CORE
    if (test_name == "v6_same_path") test_v6_same_path();
    if (test_name == "v6_link_keep") test_v6_link_keep();
    if (test_name == "v6_link_full") test_v6_link_full();
    if (test_name == "v6_ql1_worst") test_v6_ql1_worst();
    if (test_name == "v6_merge_budget") test_v6_merge_budget();
    if (test_name == "v6_mixed") test_v6_mixed();
    if (test_name == "v6_root_full") test_v6_root_full();
    if (test_name == "ds_latency") test_ds_latency();
    if (test_name == "ds_full_rate") test_ds_full_rate();
    if (test_name == "ds_load") test_ds_load();
    if (test_name == "ds_freeze_sweep") test_ds_freeze_sweep();
    if (test_name == "ds_publish_freeze") test_ds_publish_freeze();
    if (test_name == "ds_block_fill") test_ds_block_fill();
`else
    if (test_name == "ds_axi") test_ds_axi_registers();
    if (test_name == "ds_axi") test_ds_axi_transfers();
    if (test_name == "ds_axi") test_ds_axi_fifos();
    if (test_name == "ds_axi") test_ds_axi_statuses();
    if (test_name == "ds_axi") test_ds_axi_banks();
    if (test_name == "ds_reset") test_ds_reset_traffic();
    if (test_name == "ds_reset") test_ds_reset_command();
    if (test_name == "ds_reset") test_ds_reset_held_responses();
    if (test_name == "ds_reset") test_ds_reset_waiting_lookup();
    if (test_name == "ds_reset") test_ds_reset_short();
    if (test_name == "ds_axi_random") test_ds_axi_random();
`endif

    source = SOURCE_NONE;
    vary_backpressure = 0;
    u_lookups.ready_percent = 100;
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
