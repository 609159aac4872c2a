// Assertions for plm_csr
module plm_csr_check #(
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
    input logic                            cpl_ready,
    input logic                            push,
    input logic                            push_error,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] cmd_count,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] cpl_level,
    input logic [               IRQ_W-1:0] irq_status_q,
    input logic [               IRQ_W-1:0] irq_enable_q
);

  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] FULL = LEVEL_W'(FIFO_DEPTH);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire  = s_axi_rvalid && s_axi_rready;

  // Requests without a response yet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_fire) - 2'(b_fire);
      w_open_q  <= w_open_q + 2'(w_fire) - 2'(b_fire);
      ar_open_q <= ar_open_q + 2'(ar_fire) - 2'(r_fire);
    end
  end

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
  assert property (s_axi_bvalid |-> s_axi_bresp inside {2'b00, 2'b10});
  a_rresp_legal :
  assert property (s_axi_rvalid |-> s_axi_rresp inside {2'b00, 2'b10});
  a_rdata_zero_on_error :
  assert property (s_axi_rvalid && s_axi_rresp == 2'b10 |-> s_axi_rdata == '0);

  // One response per request, one request at a time
  a_one_write :
  assert property (aw_open_q <= 1 && w_open_q <= 1);
  a_one_read :
  assert property (ar_open_q <= 1);
  a_b_after_request :
  assert property (s_axi_bvalid |-> aw_open_q == 1 && w_open_q == 1);
  a_r_after_request :
  assert property (s_axi_rvalid |-> ar_open_q == 1);

  // FIFO bounds
  a_cmd_bound :
  assert property (cmd_count <= FULL);
  a_cpl_bound :
  assert property (cpl_level <= FULL);
  a_cmd_valid :
  assert property (cmd_valid == (cmd_count != 0));
  a_cpl_ready :
  assert property (cpl_ready == (cpl_level != FULL));
  a_push_error :
  assert property (push_error == (push && cmd_count == FULL));
  a_push_error_sticky :
  assert property (push_error |=> irq_status_q[1]);

  // Interrupt
  a_irq :
  assert property ($past(rst_n) |-> irq == $past(|(irq_status_q & irq_enable_q)));

endmodule

bind plm_csr plm_csr_check #(
    .ADDR_W    (ADDR_W),
    .DATA_W    (DATA_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .IRQ_W     (IRQ_W)
) u_plm_csr_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .irq          (irq),
    .cmd_valid    (cmd_valid),
    .cpl_ready    (cpl_ready),
    .push         (push),
    .push_error   (push_error),
    .cmd_count    (cmd_count),
    .cpl_level    (cpl_level),
    .irq_status_q (irq_status_q),
    .irq_enable_q (irq_enable_q)
);
