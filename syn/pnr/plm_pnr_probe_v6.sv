// plm_hash_probe_v6 with flat ports, for place and route of the IPv6 probe
// stages. The run builds it with the bank stand-in, so the bank slot ports
// and stashes lead nowhere and are tied off here.
module plm_pnr_probe_v6
  import plm_pkg::*;
#(
    parameter  int unsigned V6_BANK_BUCKETS = 256,
    parameter  int unsigned ROOT_BUCKETS    = 4096,
    parameter  int unsigned LINK_BUCKETS    = 64,
    localparam int unsigned V6_ADDR_W       = $clog2(V6_BANK_BUCKETS),
    localparam int unsigned ROOT_ADDR_W     = $clog2(ROOT_BUCKETS),
    localparam int unsigned LINK_ADDR_W     = $clog2(LINK_BUCKETS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         advance,
    input  logic       [            1:0] phase,
    input  logic                         init_busy,
    input  lookup_t                      stage1,
    input  v4_hashes_t                   hashes2,
    input  logic       [   V6_BANKS-1:0] gate_enable,
    output logic                         part2_hit,
    output logic       [CHILD_PTR_W-1:0] part2_ql1_ptr,
    output cand_t                        cand
);

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_gate_if #(.BANKS(V6_BANKS)) gate ();
  plm_part2_if part2 ();
  plm_mem_if #(
      .ADDR_W(V6_ADDR_W),
      .DATA_W(BUCKET_WAYS * V6_ENTRY_W)
  ) v6_bank_port[2*V6_BANKS] ();
  plm_stash_if #(
      .KEY_BITS (V6_BANK_KEY_W),
      .DATA_BITS(NH_W)
  ) v6_stash[V6_BANKS] ();
  plm_mem_if #(
      .ADDR_W(ROOT_ADDR_W),
      .DATA_W(BUCKET_WAYS * ROOT_ENTRY_W)
  ) root_port[2] ();
  plm_stash_if #(
      .KEY_BITS (ROOT_KEY_W),
      .DATA_BITS(ROOT_DATA_W)
  ) root_stash[1] ();
  plm_mem_if #(
      .ADDR_W(LINK_ADDR_W),
      .DATA_W(BUCKET_WAYS * LINK_ENTRY_W)
  ) link_port[2*LINK_SLOTS] ();
  plm_stash_if #(
      .KEY_BITS (LINK_KEY_W),
      .DATA_BITS(NH_W)
  ) link_stash[LINK_SLOTS] ();
  plm_cand_if cand_port ();

  // Only the banks read the output-ready term
  assign pipe.output_ready = 1'b0;
  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;
  assign lookup.stage1 = stage1;
  assign lookup.hashes2 = hashes2;
  assign gate.enable = gate_enable;
  assign part2_hit = part2.hit;
  assign part2_ql1_ptr = part2.ql1_ptr;
  assign cand = cand_port.cand;

  // Bank tie-offs
  for (genvar p = 0; p < 2 * V6_BANKS; p++) begin : g_v6_port
    assign v6_bank_port[p].req   = 1'b0;
    assign v6_bank_port[p].write = 1'b0;
    assign v6_bank_port[p].addr  = '0;
    assign v6_bank_port[p].wdata = '0;
  end

  for (genvar b = 0; b < V6_BANKS; b++) begin : g_v6_stash
    assign v6_stash[b].query_key   = '0;
    assign v6_stash[b].write       = 1'b0;
    assign v6_stash[b].write_index = '0;
    assign v6_stash[b].write_valid = 1'b0;
    assign v6_stash[b].write_key   = '0;
    assign v6_stash[b].write_data  = '0;
  end

  for (genvar p = 0; p < 2; p++) begin : g_root_port
    assign root_port[p].req   = 1'b0;
    assign root_port[p].write = 1'b0;
    assign root_port[p].addr  = '0;
    assign root_port[p].wdata = '0;
  end

  assign root_stash[0].query_key   = '0;
  assign root_stash[0].write       = 1'b0;
  assign root_stash[0].write_index = '0;
  assign root_stash[0].write_valid = 1'b0;
  assign root_stash[0].write_key   = '0;
  assign root_stash[0].write_data  = '0;

  for (genvar p = 0; p < 2 * LINK_SLOTS; p++) begin : g_link_port
    assign link_port[p].req   = 1'b0;
    assign link_port[p].write = 1'b0;
    assign link_port[p].addr  = '0;
    assign link_port[p].wdata = '0;
  end

  for (genvar j = 0; j < LINK_SLOTS; j++) begin : g_link_stash
    assign link_stash[j].query_key   = '0;
    assign link_stash[j].write       = 1'b0;
    assign link_stash[j].write_index = '0;
    assign link_stash[j].write_valid = 1'b0;
    assign link_stash[j].write_key   = '0;
    assign link_stash[j].write_data  = '0;
  end

  plm_hash_probe_v6 #(
      .V6_BANK_BUCKETS(V6_BANK_BUCKETS),
      .ROOT_BUCKETS   (ROOT_BUCKETS),
      .LINK_BUCKETS   (LINK_BUCKETS)
  ) u_hash_probe_v6 (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .lookup      (lookup),
      .gate        (gate),
      .part2       (part2),
      .v6_bank_port(v6_bank_port),
      .v6_stash    (v6_stash),
      .root_port   (root_port),
      .root_stash  (root_stash),
      .link_port   (link_port),
      .link_stash  (link_stash),
      .cand        (cand_port)
  );

endmodule
