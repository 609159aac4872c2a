// Assertions for plm_csr
module plm_csr_check #(
    parameter bit DUAL_STACK = 0,
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32,
    parameter int unsigned FIFO_DEPTH = 16,
    parameter int unsigned IRQ_W = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_axi_awvalid,
    input logic                            s_axi_awready,
    input logic [              ADDR_W-1:0] s_axi_awaddr,
    input logic                            s_axi_wvalid,
    input logic                            s_axi_wready,
    input logic [              DATA_W-1:0] s_axi_wdata,
    input logic [            DATA_W/8-1:0] s_axi_wstrb,
    input logic                            s_axi_bvalid,
    input logic                            s_axi_bready,
    input logic [                     1:0] s_axi_bresp,
    input logic                            s_axi_arvalid,
    input logic                            s_axi_arready,
    input logic [              ADDR_W-1:0] s_axi_araddr,
    input logic                            s_axi_rvalid,
    input logic                            s_axi_rready,
    input logic [              DATA_W-1:0] s_axi_rdata,
    input logic [                     1:0] s_axi_rresp,
    input logic                            irq,
    input logic                            cmd_valid,
    input logic                            cmd_ready,
    input logic                            cpl_valid,
    input logic                            cpl_ready,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] cmd_count,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] cpl_level,
    input logic [               IRQ_W-1:0] irq_status_q,
    input logic [               IRQ_W-1:0] irq_enable_q,
    input logic                            read_selected,
    input logic                            read_select_onehot,
    input logic                            write_selected,
    input logic                            write_select_onehot
);

  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] FULL = LEVEL_W'(FIFO_DEPTH);
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned PUSH_ERROR = 1;
  localparam int unsigned CPL_VALID = 31;

  localparam logic [DATA_W-1:0] ID_VALUE = DUAL_STACK ? 32'h504C_4D44 : 32'h504C_4D34;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [ADDR_W-1:0] ID = 12'h000;
  localparam logic [ADDR_W-1:0] VERSION = 12'h004;
  localparam logic [ADDR_W-1:0] CMD_PUSH = 12'h044;
  localparam logic [ADDR_W-1:0] CPL_POP = 12'h048;

  // Register map as the interface document gives it
  function automatic logic in_map(input logic [ADDR_W-1:0] addr);
    int unsigned offset;
    offset = 32'(addr);
    if (offset <= 32'h014 || (offset >= 32'h020 && offset <= 32'h048)) return 1'b1;
    if (offset >= 32'h060 && offset <= 32'h074) return 1'b1;
    if (offset >= 32'h080 && offset <= 32'h088) return 1'b1;
    if (offset >= 32'h090 && offset <= 32'h098) return 1'b1;
    if (offset >= 32'h0A0 && offset <= 32'h0DC) return 1'b1;
    if (!DUAL_STACK) return 1'b0;
    if (offset >= 32'h100 && offset <= 32'h120) return 1'b1;
    if (offset >= 32'h140 && offset <= 32'h160) return 1'b1;
    if (offset >= 32'h200 && offset <= 32'h270) return 1'b1;
    return offset >= 32'h280 && offset <= 32'h2F0;
  endfunction

  // Offsets a write can change
  function automatic logic writable(input logic [ADDR_W-1:0] addr);
    int unsigned offset;
    offset = 32'(addr);
    return offset inside {32'h00C, 32'h010, 32'h014} || (offset >= 32'h020 && offset <= 32'h044);
  endfunction

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  logic [ADDR_W-1:0] write_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic bvalid_q;
  logic rvalid_q;
  logic b_new;
  logic r_new;
  logic read_has_value;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire  = s_axi_rvalid && s_axi_rready;

  // Responses not held over from the cycle before
  assign b_new   = s_axi_bvalid && !bvalid_q;
  assign r_new   = s_axi_rvalid && !rvalid_q;

  // Requests without a response yet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
      bvalid_q  <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_fire) - 2'(b_fire);
      w_open_q  <= w_open_q + 2'(w_fire) - 2'(b_fire);
      ar_open_q <= ar_open_q + 2'(ar_fire) - 2'(r_fire);
      bvalid_q  <= s_axi_bvalid && !s_axi_bready;
      rvalid_q  <= s_axi_rvalid && !s_axi_rready;
    end
  end

  // Accepted addresses, word aligned
  always_ff @(posedge clk) begin
    if (aw_fire) write_addr_q <= {s_axi_awaddr[ADDR_W-1:2], 2'b00};
    if (ar_fire) read_addr_q <= {s_axi_araddr[ADDR_W-1:2], 2'b00};
  end

  assign read_has_value = in_map(read_addr_q) && read_addr_q != CMD_PUSH;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Nothing accepted or answered in reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |->
      !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid);

  // Master side held until ready
  a_aw_stable :
  assert property (s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(s_axi_awaddr));
  a_w_stable :
  assert property (s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ));
  a_ar_stable :
  assert property (s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(s_axi_araddr));

  // Slave side held until ready
  a_b_stable :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(s_axi_bresp));
  a_r_stable :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));
  a_bresp_legal :
  assert property (s_axi_bvalid |-> s_axi_bresp inside {OKAY, SLVERR});
  a_rresp_legal :
  assert property (s_axi_rvalid |-> s_axi_rresp inside {OKAY, SLVERR});
  a_rdata_zero_on_error :
  assert property (s_axi_rvalid && s_axi_rresp == SLVERR |-> s_axi_rdata == '0);

  // One request at a time, ready low until its response has gone
  a_aw_closed :
  assert property (aw_open_q != 0 |-> !s_axi_awready);
  a_w_closed :
  assert property (w_open_q != 0 |-> !s_axi_wready);
  a_ar_closed :
  assert property (ar_open_q != 0 |-> !s_axi_arready);

  // One response per request, in a later cycle than the request
  a_one_write :
  assert property (aw_open_q <= 1 && w_open_q <= 1);
  a_one_read :
  assert property (ar_open_q <= 1);
  a_b_after_request :
  assert property (s_axi_bvalid |-> aw_open_q == 1 && w_open_q == 1);
  a_r_after_request :
  assert property (s_axi_rvalid |-> ar_open_q == 1);

  // Response codes. The request was executed in the cycle before its response
  // appeared, so the FIFO levels are taken from that cycle.
  a_bresp_code :
  assert property (b_new |-> s_axi_bresp == ((in_map(
      write_addr_q
  ) && !(write_addr_q == CMD_PUSH && $past(
      cmd_count
  ) == FULL)) ? OKAY : SLVERR));
  a_rresp_code :
  assert property (r_new |-> s_axi_rresp == (in_map(read_addr_q) ? OKAY : SLVERR));

  // Read data that depends on nothing written
  a_read_id :
  assert property (r_new && read_addr_q == ID |-> s_axi_rdata == ID_VALUE);
  a_read_version :
  assert property (r_new && read_addr_q == VERSION |-> s_axi_rdata == VERSION_VALUE);
  a_read_push :
  assert property (r_new && read_addr_q == CMD_PUSH |-> s_axi_rdata == '0);
  a_pop_valid :
  assert property (r_new && read_addr_q == CPL_POP |-> s_axi_rdata[CPL_VALID] == ($past(
      cpl_level
  ) != 0));
  a_pop_empty :
  assert property (r_new && read_addr_q == CPL_POP && $past(cpl_level) == 0 |-> s_axi_rdata == '0);

  // A pop takes one completion and a push adds one command
  a_pop_removes :
  assert property (r_new && read_addr_q == CPL_POP && $past(
      cpl_level
  ) != 0 |-> cpl_level == $past(
      cpl_level
  ) - 1'b1 + LEVEL_W'($past(
      cpl_valid && cpl_ready
  )));
  a_push_adds :
  assert property (b_new && write_addr_q == CMD_PUSH && $past(
      cmd_count
  ) != FULL |-> cmd_count == $past(
      cmd_count
  ) + 1'b1 - LEVEL_W'($past(
      cmd_valid && cmd_ready
  )));
  a_push_full_sticky :
  assert property (b_new && write_addr_q == CMD_PUSH && $past(
      cmd_count
  ) == FULL |-> irq_status_q[PUSH_ERROR]);

  // Registered decodes agree with the map. A read of CMD_PUSH selects nothing
  // because the register is write only.
  a_read_select_onehot :
  assert property (ar_open_q != 0 |-> read_select_onehot);
  a_read_select_map :
  assert property (ar_open_q != 0 |-> read_selected == read_has_value);
  a_write_select_onehot :
  assert property (aw_open_q != 0 |-> write_select_onehot);
  a_write_select_map :
  assert property (aw_open_q != 0 |-> write_selected == writable(write_addr_q));

  // Interrupt
  a_irq :
  assert property ($past(rst_n) |-> irq == $past(|(irq_status_q & irq_enable_q)));

endmodule

bind plm_csr plm_csr_check #(
    .DUAL_STACK(DUAL_STACK),
    .ADDR_W    (ADDR_W),
    .DATA_W    (DATA_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .IRQ_W     (IRQ_W)
) u_plm_csr_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axi_awvalid      (s_axi_awvalid),
    .s_axi_awready      (s_axi_awready),
    .s_axi_awaddr       (s_axi_awaddr),
    .s_axi_wvalid       (s_axi_wvalid),
    .s_axi_wready       (s_axi_wready),
    .s_axi_wdata        (s_axi_wdata),
    .s_axi_wstrb        (s_axi_wstrb),
    .s_axi_bvalid       (s_axi_bvalid),
    .s_axi_bready       (s_axi_bready),
    .s_axi_bresp        (s_axi_bresp),
    .s_axi_arvalid      (s_axi_arvalid),
    .s_axi_arready      (s_axi_arready),
    .s_axi_araddr       (s_axi_araddr),
    .s_axi_rvalid       (s_axi_rvalid),
    .s_axi_rready       (s_axi_rready),
    .s_axi_rdata        (s_axi_rdata),
    .s_axi_rresp        (s_axi_rresp),
    .irq                (irq),
    .cmd_valid          (cmd_valid),
    .cmd_ready          (cmd_ready),
    .cpl_valid          (cpl_valid),
    .cpl_ready          (cpl_ready),
    .cmd_count          (cmd_count),
    .cpl_level          (cpl_level),
    .irq_status_q       (irq_status_q),
    .irq_enable_q       (irq_enable_q),
    .read_selected      (|read_select_q),
    .read_select_onehot ($onehot0(read_select_q)),
    .write_selected     (|write_select_q),
    .write_select_onehot($onehot0(write_select_q))
);
