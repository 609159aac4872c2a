// Assertions for plm_segment
module plm_segment_check
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    localparam int unsigned ADDR_W = SEG_BITS + int'(DUAL_STACK)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       advance,
    input logic                       lookup_valid,
    input logic                       lookup_family,
    input logic        [SEG_BITS-1:0] lookup_segment,
    input logic                       prefix_en,
    input logic                       root_en,
    input logic                       prefix_slot,
    input logic                       prefix_req,
    input logic                       prefix_write,
    input logic        [  ADDR_W-1:0] prefix_addr,
    input seg_prefix_t                prefix_wdata,
    input logic                       prefix_rvalid,
    input seg_prefix_t                prefix_rdata,
    input logic                       root_slot,
    input logic                       root_req,
    input logic                       root_write,
    input logic        [  ADDR_W-1:0] root_addr,
    input seg_root_t                  root_wdata,
    input logic                       root_rvalid,
    input seg_root_t                  root_rdata,
    input cand_t                      cand,
    input logic                       root_valid,
    input seg_root_t                  root
);

  // Recent writes are kept in a small direct-mapped table, and a read of an
  // address found there must return what was written
  localparam int unsigned RECENT = 1024;
  localparam int unsigned RECENT_W = $clog2(RECENT);
  localparam int unsigned LAST = LAT_SEG - 1;

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
    seg_prefix_t       data;
  } recent_prefix_t;

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
    seg_root_t         data;
  } recent_root_t;

  recent_prefix_t              recent_prefix_q[RECENT];
  recent_root_t                recent_root_q  [RECENT];

  logic           [ADDR_W-1:0] lookup_addr;
  logic                        lookup_read;
  logic                        prefix_read;
  logic                        root_read;

  assign lookup_addr = ADDR_W'({lookup_family, lookup_segment});
  assign lookup_read = advance && lookup_valid;
  assign prefix_read = prefix_slot && prefix_req && !prefix_write;
  assign root_read   = root_slot && root_req && !root_write;

  function automatic logic prefix_known(input logic [ADDR_W-1:0] addr);
    return recent_prefix_q[addr[RECENT_W-1:0]].valid
        && recent_prefix_q[addr[RECENT_W-1:0]].addr == addr;
  endfunction

  function automatic logic root_known(input logic [ADDR_W-1:0] addr);
    return recent_root_q[addr[RECENT_W-1:0]].valid && recent_root_q[addr[RECENT_W-1:0]].addr == addr;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RECENT; i++) begin
        recent_prefix_q[i].valid <= 1'b0;
        recent_root_q[i].valid   <= 1'b0;
      end
    end else begin
      if (prefix_slot && prefix_req && prefix_write) begin
        recent_prefix_q[prefix_addr[RECENT_W-1:0]] <= '{1'b1, prefix_addr, prefix_wdata};
      end
      if (root_slot && root_req && root_write) begin
        recent_root_q[root_addr[RECENT_W-1:0]] <= '{1'b1, root_addr, root_wdata};
      end
    end
  end

  // Expected values of the slot reads and the lookups in flight, index 0 the
  // stage after the issue
  logic        [LAT_SEG-1:0] prefix_read_q;
  logic        [LAT_SEG-1:0] prefix_read_known_q;
  seg_prefix_t [LAT_SEG-1:0] prefix_read_data_q;
  logic        [LAT_SEG-1:0] root_read_q;
  logic        [LAT_SEG-1:0] root_read_known_q;
  seg_root_t   [LAT_SEG-1:0] root_read_data_q;

  logic        [LAT_SEG-1:0] lookup_known_q;
  seg_prefix_t [LAT_SEG-1:0] lookup_prefix_q;
  logic        [LAT_SEG-1:0] lookup_root_known_q;
  seg_root_t   [LAT_SEG-1:0] lookup_root_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_read_q       <= '0;
      root_read_q         <= '0;
      lookup_known_q      <= '0;
      lookup_root_known_q <= '0;
    end else if (advance) begin
      prefix_read_q[0]       <= prefix_read;
      prefix_read_known_q[0] <= prefix_known(prefix_addr);
      prefix_read_data_q[0]  <= recent_prefix_q[prefix_addr[RECENT_W-1:0]].data;
      root_read_q[0]         <= root_read;
      root_read_known_q[0]   <= root_known(root_addr);
      root_read_data_q[0]    <= recent_root_q[root_addr[RECENT_W-1:0]].data;

      lookup_known_q[0]      <= lookup_read && prefix_known(lookup_addr);
      lookup_prefix_q[0]     <= recent_prefix_q[lookup_addr[RECENT_W-1:0]].data;
      lookup_root_known_q[0] <= lookup_read && root_known(lookup_addr);
      lookup_root_q[0]       <= recent_root_q[lookup_addr[RECENT_W-1:0]].data;

      for (int i = 1; i < LAT_SEG; i++) begin
        prefix_read_q[i]       <= prefix_read_q[i-1];
        prefix_read_known_q[i] <= prefix_read_known_q[i-1];
        prefix_read_data_q[i]  <= prefix_read_data_q[i-1];
        root_read_q[i]         <= root_read_q[i-1];
        root_read_known_q[i]   <= root_read_known_q[i-1];
        root_read_data_q[i]    <= root_read_data_q[i-1];
        lookup_known_q[i]      <= lookup_known_q[i-1];
        lookup_prefix_q[i]     <= lookup_prefix_q[i-1];
        lookup_root_known_q[i] <= lookup_root_known_q[i-1];
        lookup_root_q[i]       <= lookup_root_q[i-1];
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Slot never meets a lookup
  a_slot_empty :
  assert property (prefix_slot |-> !lookup_valid);
  a_slot_advance :
  assert property (prefix_slot || root_slot |-> advance);

  // RAMs touched only in advancing cycles
  a_prefix_advance :
  assert property (prefix_en |-> advance);
  a_root_advance :
  assert property (root_en |-> advance);

  // Read data exactly LAT_SEG advances after a slot read
  a_prefix_rvalid_exact :
  assert property (prefix_rvalid == (advance && prefix_read_q[LAST]));
  a_root_rvalid_exact :
  assert property (root_rvalid == (advance && root_read_q[LAST]));

  // A slot read returns the last write to its address
  a_prefix_read_data :
  assert property (prefix_rvalid && prefix_read_known_q[LAST] |->
      prefix_rdata == prefix_read_data_q[LAST]);
  a_root_read_data :
  assert property (root_rvalid && root_read_known_q[LAST] |-> root_rdata == root_read_data_q[LAST]);

  // A lookup finds the entries at its segment in the PL1 issue stage
  a_cand_data :
  assert property (lookup_known_q[LAST] |-> cand.hit == lookup_prefix_q[LAST].valid
      && (!cand.hit || (cand.len == LEN_W'(lookup_prefix_q[LAST].len)
      && cand.nh == lookup_prefix_q[LAST].nh)));
  a_root_data :
  assert property (lookup_root_known_q[LAST] |-> root_valid == lookup_root_q[LAST].valid
      && (!root_valid || root == lookup_root_q[LAST]));

endmodule

bind plm_segment plm_segment_check #(
    .DUAL_STACK(DUAL_STACK)
) u_plm_segment_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .advance       (pipe.advance),
    .lookup_valid  (lookup.stage1.valid),
    .lookup_family (lookup.stage1.family),
    .lookup_segment(lookup.stage1.key[KEY_W-1-:SEG_BITS]),
    .prefix_en     (prefix_en),
    .root_en       (root_en),
    .prefix_slot   (prefix_port.slot),
    .prefix_req    (prefix_port.req),
    .prefix_write  (prefix_port.write),
    .prefix_addr   (prefix_port.addr),
    .prefix_wdata  (prefix_port.wdata),
    .prefix_rvalid (prefix_port.rvalid),
    .prefix_rdata  (prefix_port.rdata),
    .root_slot     (root_port.slot),
    .root_req      (root_port.req),
    .root_write    (root_port.write),
    .root_addr     (root_port.addr),
    .root_wdata    (root_port.wdata),
    .root_rvalid   (root_port.rvalid),
    .root_rdata    (root_port.rdata),
    .cand          (cand.cand),
    .root_valid    (root.valid),
    .root          (root.root)
);
