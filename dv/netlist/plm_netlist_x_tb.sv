// Synthesized plm_v4 or plm_ds (PLM_NETLIST_DS) from an all-X start
`timescale 1ns / 1ps

module plm_netlist_x_tb;

`ifdef PLM_NETLIST_DS
  localparam int KEY_W = 128;
  localparam bit [31:0] ID_VALUE = 32'h504C_4D44;
`else
  localparam int KEY_W = 32;
  localparam bit [31:0] ID_VALUE = 32'h504C_4D34;
`endif
  localparam int TAG_W = 24;
  localparam int NH_W = 20;
  localparam int LEN_W = 8;
  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int HANDSHAKE_TIMEOUT = 1000;

  localparam bit [ADDR_W-1:0] REG_ID = 'h000;
  localparam bit [ADDR_W-1:0] REG_VERSION = 'h004;
  localparam bit [ADDR_W-1:0] REG_STATUS = 'h008;
  localparam bit [ADDR_W-1:0] REG_IRQ_STATUS = 'h010;
  localparam bit [ADDR_W-1:0] REG_IRQ_ENABLE = 'h014;
  localparam bit [ADDR_W-1:0] REG_CMD_PREFIX0 = 'h020;
  localparam bit [ADDR_W-1:0] REG_CMD_LEN = 'h030;
  localparam bit [ADDR_W-1:0] REG_CMD_FAMILY = 'h034;
  localparam bit [ADDR_W-1:0] REG_CMD_NH = 'h038;
  localparam bit [ADDR_W-1:0] REG_CMD_OPCODE = 'h03C;
  localparam bit [ADDR_W-1:0] REG_CMD_TAG = 'h040;
  localparam bit [ADDR_W-1:0] REG_CMD_PUSH = 'h044;
  localparam bit [ADDR_W-1:0] REG_CPL_POP = 'h048;
  localparam bit [ADDR_W-1:0] REG_UNMAPPED = 'h300;

  localparam bit [31:0] ID_RESET = ID_VALUE;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] STATUS_RESET = 32'h0000_0005;
  localparam bit [31:0] STATUS_ONE_QUEUED = 32'h0000_0101;
  localparam bit [31:0] IRQ_ALL = 32'h7;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [2:0] OP_INSERT = 3'd1;

  logic                clk;
  logic                rst_n;
  longint              cycle;

  logic                req_valid;
  logic                req_ready;
  logic [   KEY_W-1:0] req_key;
  logic                req_family;
  logic [   TAG_W-1:0] req_tag;
  logic                resp_valid;
  logic                resp_ready;
  logic [   TAG_W-1:0] resp_tag;
  logic                resp_hit;
  logic [    NH_W-1:0] resp_nh;
  logic [   LEN_W-1:0] resp_len;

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

`ifdef PLM_NETLIST_DS
  plm_ds u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_key      (req_key),
      .req_family   (req_family),
      .req_tag      (req_tag),
`else
  plm_v4 u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_key      (req_key),
      .req_tag      (req_tag),
`endif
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

  // Inputs are known from time zero; the design is left at X
  initial begin
    clk        = 0;
    rst_n      = 0;
    cycle      = 0;
    req_valid  = 0;
    req_key    = '0;
    req_family = 0;
    req_tag    = '0;
    resp_ready = 1;
    awvalid    = 0;
    awaddr     = '0;
    wvalid     = 0;
    wdata      = '0;
    wstrb      = '0;
    bready     = 0;
    arvalid    = 0;
    araddr     = '0;
    rready     = 0;
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 256 == 0) begin
      $display("cycle %0d", cycle);
      $fflush();
    end
  end

  // Unknown outputs, first cycle and count of each
  localparam int WATCHED = 15;

  function automatic string watched_name(int index);
    case (index)
      0: return "req_ready";
      1: return "resp_valid";
      2: return "s_axi_awready";
      3: return "s_axi_wready";
      4: return "s_axi_bvalid";
      5: return "s_axi_arready";
      6: return "s_axi_rvalid";
      7: return "irq";
      8: return "resp_tag";
      9: return "resp_hit";
      10: return "resp_nh";
      11: return "resp_len";
      12: return "s_axi_bresp";
      13: return "s_axi_rdata";
      default: return "s_axi_rresp";
    endcase
  endfunction

  int     errors;
  int     unknown_count[WATCHED];
  longint unknown_first[WATCHED];
  bit     checking;
  bit     reset_seen;

  initial begin
    errors     = 0;
    checking   = 0;
    reset_seen = 0;
    for (int i = 0; i < WATCHED; i++) unknown_count[i] = 0;
  end

  function automatic void error(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors == 20) $fatal(1, "FAIL after 20 errors");
  endfunction

  function automatic void note_unknown(int index, bit unknown);
    if (!unknown) return;
    if (unknown_count[index] == 0) begin
      unknown_first[index] = cycle;
      $display("ERROR cycle %0d: %s is X or Z", cycle, watched_name(index));
    end
    unknown_count[index]++;
  endfunction

  // XOR reduction gives X for any X or Z bit
  function automatic bit unknown(logic [127:0] value);
    return (^value) === 1'bx;
  endfunction

  // Handshakes are low from the first cycle of reset and irq from the
  // cycle after. Every control output is known from then on, and the data
  // of a response whenever its valid is high.
  always @(negedge clk) begin
    if (!rst_n && reset_seen) begin
      if (req_ready !== 0 || resp_valid !== 0 || awready !== 0 || wready !== 0 ||
          bvalid !== 0 || arready !== 0 || rvalid !== 0)
        error($sformatf("handshake not low in reset: req_ready %b resp_valid %b awready %b wready %b bvalid %b arready %b rvalid %b",
                        req_ready, resp_valid, awready, wready, bvalid, arready, rvalid));
    end
    if (checking) begin
      note_unknown(0, unknown(req_ready));
      note_unknown(1, unknown(resp_valid));
      note_unknown(2, unknown(awready));
      note_unknown(3, unknown(wready));
      note_unknown(4, unknown(bvalid));
      note_unknown(5, unknown(arready));
      note_unknown(6, unknown(rvalid));
      note_unknown(7, unknown(irq));
      if (resp_valid === 1) begin
        note_unknown(8, unknown(resp_tag));
        note_unknown(9, unknown(resp_hit));
        note_unknown(10, unknown(resp_nh));
        note_unknown(11, unknown(resp_len));
      end
      if (bvalid === 1) note_unknown(12, unknown(bresp));
      if (rvalid === 1) begin
        note_unknown(13, unknown(rdata));
        note_unknown(14, unknown(rresp));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1;
  end

  // AXI4-Lite accesses, one at a time
  task automatic axi_write(input bit [ADDR_W-1:0] addr, input bit [DATA_W-1:0] data,
                           output bit [1:0] resp);
    bit address_done;
    bit data_done;
    int waited;
    address_done = 0;
    data_done = 0;
    waited = 0;
    @(negedge clk);
    awvalid = 1;
    awaddr  = addr;
    wvalid  = 1;
    wdata   = data;
    wstrb   = '1;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (awvalid && awready === 1) address_done = 1;
      if (wvalid && wready === 1) data_done = 1;
      @(negedge clk);
      if (address_done) awvalid = 0;
      if (data_done) wvalid = 0;
      waited++;
      if (waited > HANDSHAKE_TIMEOUT) begin
        error($sformatf("write %03h not accepted", addr));
        awvalid = 0;
        wvalid  = 0;
        return;
      end
    end
    bready = 1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > HANDSHAKE_TIMEOUT) begin
        error($sformatf("no write response for %03h", addr));
        break;
      end
    end while (bvalid !== 1);
    resp = bresp;
    @(negedge clk);
    bready = 0;
  endtask

  task automatic axi_read(input bit [ADDR_W-1:0] addr, output bit [DATA_W-1:0] data,
                          output bit [1:0] resp);
    int waited;
    waited = 0;
    @(negedge clk);
    arvalid = 1;
    araddr  = addr;
    do begin
      @(posedge clk);
      waited++;
      if (waited > HANDSHAKE_TIMEOUT) begin
        error($sformatf("read %03h not accepted", addr));
        break;
      end
    end while (arready !== 1);
    @(negedge clk);
    arvalid = 0;
    rready  = 1;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > HANDSHAKE_TIMEOUT) begin
        error($sformatf("no read data for %03h", addr));
        break;
      end
    end while (rvalid !== 1);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 0;
  endtask

  task automatic write_expect(input bit [ADDR_W-1:0] addr, input bit [DATA_W-1:0] data,
                              input bit [1:0] want);
    bit [1:0] resp;
    axi_write(addr, data, resp);
    if (resp !== want) error($sformatf("write %03h response %b, expected %b", addr, resp, want));
  endtask

  task automatic read_expect(input bit [ADDR_W-1:0] addr, input bit [DATA_W-1:0] mask,
                             input bit [DATA_W-1:0] want, input bit [1:0] want_resp);
    bit [DATA_W-1:0] data;
    bit [1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== want_resp || (data & mask) !== (want & mask))
      error($sformatf("read %03h gives %08h response %b, expected %08h under %08h response %b",
                      addr, data, resp, want, mask, want_resp));
  endtask

  // Stage a command and push it
  task automatic push_command(input bit [2:0] opcode, input bit family, input bit [127:0] prefix,
                              input int len, input bit [NH_W-1:0] nh, input bit [15:0] tag);
    for (int word = 0; word < 4; word++)
      write_expect(REG_CMD_PREFIX0 + ADDR_W'(4 * word), prefix[127-32*word-:32], RESP_OKAY);
    write_expect(REG_CMD_LEN, 32'(len), RESP_OKAY);
    write_expect(REG_CMD_FAMILY, 32'(family), RESP_OKAY);
    write_expect(REG_CMD_NH, 32'(nh), RESP_OKAY);
    write_expect(REG_CMD_OPCODE, 32'(opcode), RESP_OKAY);
    write_expect(REG_CMD_TAG, 32'(tag), RESP_OKAY);
    read_expect(REG_CMD_NH, '1, 32'(nh), RESP_OKAY);
    write_expect(REG_CMD_PUSH, 0, RESP_OKAY);
  endtask

  // The interface sets no minimum reset length, so rst_n is low for one
  // clock edge only. Every access falls in the initialization sweep, which
  // a gate-level run in Icarus cannot reach the end of in useful time.
  initial begin
    longint reset_cycles;
    longint run_cycles;
    longint released;
    int unknown_outputs;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("RUN_CYCLES=%d", run_cycles)) run_cycles = 512;
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    checking = 1;
    released = cycle;

    // Reset values, then a lookup held until the sweep ends
    read_expect(REG_STATUS, '1, STATUS_RESET, RESP_OKAY);
    read_expect(REG_ID, '1, ID_RESET, RESP_OKAY);
    read_expect(REG_VERSION, '1, VERSION_VALUE, RESP_OKAY);
    read_expect(REG_IRQ_STATUS, '1, 0, RESP_OKAY);
    read_expect(REG_CPL_POP, '1, 0, RESP_OKAY);
    @(negedge clk);
    req_valid  = 1;
    req_key    = KEY_W'(32'h0a01_0203) << (KEY_W - 32);
    req_family = 0;
    req_tag    = 24'h00_0042;

    // Register accesses and an insert pushed in the sweep
    write_expect(REG_IRQ_ENABLE, IRQ_ALL, RESP_OKAY);
    read_expect(REG_IRQ_ENABLE, '1, IRQ_ALL, RESP_OKAY);
    read_expect(REG_UNMAPPED, '1, 0, RESP_SLVERR);
    write_expect(REG_UNMAPPED, 32'hffff_ffff, RESP_SLVERR);
    push_command(OP_INSERT, 0, 128'h0a01_0000 << 96, 16, 20'h7, 16'h0042);
    read_expect(REG_STATUS, '1, STATUS_ONE_QUEUED, RESP_OKAY);

    // The command waits and the lookup is held off for the whole sweep
    repeat (run_cycles) begin
      @(negedge clk);
      if (req_ready !== 0) error($sformatf("req_ready %b in the sweep", req_ready));
      if (resp_valid !== 0) error($sformatf("resp_valid %b in the sweep", resp_valid));
      if (irq !== 0) error($sformatf("irq %b in the sweep", irq));
    end
    read_expect(REG_STATUS, '1, STATUS_ONE_QUEUED, RESP_OKAY);
    read_expect(REG_IRQ_STATUS, '1, 0, RESP_OKAY);

    repeat (4) @(posedge clk);
    unknown_outputs = 0;
    for (int i = 0; i < WATCHED; i++) begin
      if (unknown_count[i] != 0) begin
        unknown_outputs++;
        $display("%s unknown in %0d cycles from cycle %0d", watched_name(i), unknown_count[i],
                 unknown_first[i]);
      end
    end
    if (errors != 0 || unknown_outputs != 0) begin
      $display("FAIL with %0d errors, %0d outputs unknown", errors, unknown_outputs);
      $fatal(1);
    end
    $display("PASS, outputs known in %0d cycles from the release of reset", cycle - released);
    $finish;
  end

endmodule
