// IPv4 route lookup top: plm_core with its register block
module plm_v4
  import plm_pkg::*;
#(
    parameter int unsigned PL1_DEPTH = 30720,
    parameter int unsigned PL2_DEPTH = 157696,
    parameter int unsigned RESULT_DEPTH = 288768,
    parameter int unsigned BANK_BUCKETS = 1 << H3_V4_INDEX_W,
    parameter int unsigned HOLDBACK_DEPTH = 16,
    localparam int unsigned AXI_ADDR_W = 12,
    localparam int unsigned AXI_DATA_W = 32
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Lookup
    input  logic                    req_valid,
    output logic                    req_ready,
    input  logic [    V4_KEY_W-1:0] req_key,
    input  logic [       TAG_W-1:0] req_tag,
    output logic                    resp_valid,
    input  logic                    resp_ready,
    output logic [       TAG_W-1:0] resp_tag,
    output logic                    resp_hit,
    output logic [        NH_W-1:0] resp_nh,
    output logic [       LEN_W-1:0] resp_len,
    // Control
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output logic [             1:0] s_axi_bresp,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    irq
);

  logic                                    cmd_valid;
  logic                                    cmd_ready;
  cmd_t                                    cmd;
  logic                                    cpl_valid;
  logic                                    cpl_ready;
  cpl_t                                    cpl;
  logic                                    init_busy;
  logic [V4_BANKS-1:0][     STASH_IDX_W:0] stash_used;
  logic [         2:0][       RES_PTR_W:0] pool_high_water;
  logic [         2:0][       RES_PTR_W:0] pool_words_used;
  logic [V4_BANKS-1:0][BANK_ENTRIES_W-1:0] bank_entries;

  // Register block reset and its handshakes before the port gates
  logic csr_rst_n;
  logic csr_awready;
  logic csr_wready;
  logic csr_bvalid;
  logic csr_arready;
  logic csr_rvalid;
  logic csr_irq;

  // The address sits in the top key bits, where plm_ds also puts IPv4
  logic [   KEY_W-1:0]                     core_key;

  assign core_key = {req_key, V4_KEY_LSB'(0)};

  plm_core #(
      .PL1_DEPTH     (PL1_DEPTH),
      .PL2_DEPTH     (PL2_DEPTH),
      .RESULT_DEPTH  (RESULT_DEPTH),
      .BANK_BUCKETS  (BANK_BUCKETS),
      .HOLDBACK_DEPTH(HOLDBACK_DEPTH)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_key        (core_key),
      .req_family     (1'(FAMILY_V4)),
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

  // The register block takes its reset one register from rst_n, like every
  // unit of the core
  plm_keep_reg u_csr_reset (
      .clk  (clk),
      .rst_n(1'b1),
      .en   (1'b1),
      .d    (rst_n),
      .q    (csr_rst_n)
  );

  // rst_n itself holds the AXI handshakes and the interrupt low from the
  // first cycle of reset, before the register block has seen it
  assign s_axi_awready = rst_n && csr_awready;
  assign s_axi_wready  = rst_n && csr_wready;
  assign s_axi_bvalid  = rst_n && csr_bvalid;
  assign s_axi_arready = rst_n && csr_arready;
  assign s_axi_rvalid  = rst_n && csr_rvalid;
  assign irq           = rst_n && csr_rst_n && csr_irq;

  plm_csr u_csr (
      .clk            (clk),
      .rst_n          (csr_rst_n),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (csr_awready),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (csr_wready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_bvalid   (csr_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (csr_arready),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_rvalid   (csr_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .irq            (csr_irq),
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

endmodule
