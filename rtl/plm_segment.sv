// Segment stage: /0 to /16 prefixes and the part-one root pointers.
// Both RAMs are read in stage 1 at the first 16 address bits, and the candidate
// and the root pointer are taken straight from the RAMs' output registers in
// stage 3. In plm_ds the family bit sits above those 16 bits, so each family
// reads its own half. In the update slot of stage 1, and in every advancing
// cycle of the initialization sweep, each RAM serves its own update port
// instead.
module plm_segment
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0
) (
    input logic clk,
    input logic rst_n,
    plm_pipe_if.stage pipe,
    plm_lookup_if.sink lookup,
    plm_mem_if.ram prefix_port,
    plm_mem_if.ram root_port,
    plm_cand_if.source cand,
    plm_root_if.source root
);

  localparam logic [1:0] SLOT_PHASE = slot_phase(ST_SEG_ISSUE);
  localparam int unsigned WORD_STAGE = ST_SEG_ISSUE + LAT_SEG;
  localparam int unsigned ADDR_W = SEG_BITS + int'(DUAL_STACK);
  localparam int unsigned DEPTH = 1 << ADDR_W;

  logic slot;
  logic lookup_read;
  logic [ADDR_W-1:0] lookup_addr;

  logic prefix_en;
  logic prefix_write;
  logic [ADDR_W-1:0] prefix_addr;
  seg_prefix_t prefix_rdata;
  logic [LAT_SEG-1:0] prefix_pending_q;

  logic root_en;
  logic root_write;
  logic [ADDR_W-1:0] root_addr;
  seg_root_t root_rdata;
  logic [LAT_SEG-1:0] root_pending_q;

  if (WORD_STAGE != ST_PL1_ISSUE) begin : g_schedule_error
    $error("plm_segment: the root pointer must sit on the RAM output in the PL1 issue stage");
  end

  assign slot = pipe.advance && (pipe.init_busy || pipe.phase == SLOT_PHASE);
  assign lookup_read = pipe.advance && lookup.stage1.valid;

  if (DUAL_STACK) begin : g_family
    assign lookup_addr = {lookup.stage1.family, lookup.stage1.key[KEY_W-1-:SEG_BITS]};
  end else begin : g_v4
    assign lookup_addr = lookup.stage1.key[KEY_W-1-:SEG_BITS];
  end

  // Prefix RAM
  assign prefix_en = slot ? prefix_port.req : lookup_read;
  assign prefix_write = slot && prefix_port.write;
  assign prefix_addr = slot ? prefix_port.addr : lookup_addr;

  plm_ram #(
      .DEPTH  (DEPTH),
      .WIDTH  (SEG_PREFIX_W),
      .LATENCY(LAT_SEG)
  ) u_prefix_ram (
      .clk  (clk),
      .rst_n  (rst_n),
      .advance_next(pipe.output_ready),
      .en   (prefix_en),
      .write(prefix_write),
      .addr (prefix_addr),
      .wdata(prefix_port.wdata),
      .rdata(prefix_rdata)
  );

  // Root RAM
  assign root_en = slot ? root_port.req : lookup_read;
  assign root_write = slot && root_port.write;
  assign root_addr = slot ? root_port.addr : lookup_addr;

  plm_ram #(
      .DEPTH  (DEPTH),
      .WIDTH  (SEG_ROOT_W),
      .LATENCY(LAT_SEG)
  ) u_root_ram (
      .clk  (clk),
      .rst_n  (rst_n),
      .advance_next(pipe.output_ready),
      .en   (root_en),
      .write(root_write),
      .addr (root_addr),
      .wdata(root_port.wdata),
      .rdata(root_rdata)
  );

  // Slot read returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_pending_q <= '0;
      root_pending_q   <= '0;
    end else if (pipe.advance) begin
      prefix_pending_q[0] <= slot && prefix_port.req && !prefix_port.write;
      root_pending_q[0]   <= slot && root_port.req && !root_port.write;
      for (int i = 1; i < LAT_SEG; i++) begin
        prefix_pending_q[i] <= prefix_pending_q[i-1];
        root_pending_q[i]   <= root_pending_q[i-1];
      end
    end
  end

  assign prefix_port.slot   = slot;
  assign prefix_port.rvalid = prefix_pending_q[LAT_SEG-1] && pipe.advance;
  assign prefix_port.rdata  = prefix_rdata;

  assign root_port.slot     = slot;
  assign root_port.rvalid   = root_pending_q[LAT_SEG-1] && pipe.advance;
  assign root_port.rdata    = root_rdata;

  // Candidate and root pointer in the PL1 issue stage
  assign cand.cand.hit      = prefix_rdata.valid;
  assign cand.cand.len      = LEN_W'(prefix_rdata.len);
  assign cand.cand.nh       = prefix_rdata.nh;
  assign root.valid         = root_rdata.valid;
  assign root.root          = root_rdata;

endmodule
