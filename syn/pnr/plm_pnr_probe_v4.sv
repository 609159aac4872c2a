// plm_hash_probe in its plm_ds form with flat ports, for place and route of
// the probe stages. The run builds it with the bank stand-in, so the bank
// slot ports and stashes lead nowhere and are tied off here.
module plm_pnr_probe_v4
  import plm_pkg::*;
#(
    parameter  int unsigned BANK_BUCKETS = 512,
    localparam int unsigned ADDR_W       = $clog2(BANK_BUCKETS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      advance,
    input  logic       [         1:0] phase,
    input  logic                      init_busy,
    input  lookup_t                   stage1,
    input  v4_hashes_t                hashes2,
    input  logic       [V4_BANKS-1:0] gate_enable,
    output cand_t                     cand
);

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_gate_if gate ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(V4_BUCKET_W)
  ) bank_port[2*V4_BANKS] ();
  plm_stash_if stash[V4_BANKS] ();
  plm_cand_if cand_port ();

  // Only the banks read the output-ready term
  assign pipe.output_ready = 1'b0;
  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;
  assign lookup.stage1 = stage1;
  assign lookup.hashes2 = hashes2;
  assign gate.enable = gate_enable;
  assign cand = cand_port.cand;

  // Bank tie-offs
  for (genvar p = 0; p < 2 * V4_BANKS; p++) begin : g_port
    assign bank_port[p].req   = 1'b0;
    assign bank_port[p].write = 1'b0;
    assign bank_port[p].addr  = '0;
    assign bank_port[p].wdata = '0;
  end

  for (genvar b = 0; b < V4_BANKS; b++) begin : g_stash
    assign stash[b].query_key   = '0;
    assign stash[b].write       = 1'b0;
    assign stash[b].write_index = '0;
    assign stash[b].write_valid = 1'b0;
    assign stash[b].write_key   = '0;
    assign stash[b].write_data  = '0;
  end

  plm_hash_probe #(
      .DUAL_STACK  (1'b1),
      .BANK_BUCKETS(BANK_BUCKETS)
  ) u_hash_probe (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe),
      .lookup   (lookup),
      .gate     (gate),
      .bank_port(bank_port),
      .stash    (stash),
      .cand     (cand_port)
  );

endmodule
