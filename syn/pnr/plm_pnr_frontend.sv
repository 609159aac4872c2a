// plm_frontend and plm_resolver with flat ports, for place and route of the
// two ends of the lookup pipeline. The resolver steps with its own
// plm_pipe_copy, as in the core.
module plm_pnr_frontend
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   req_valid,
    output logic                   req_ready,
    input  logic       [KEY_W-1:0] req_key,
    input  logic                   req_family,
    input  logic       [TAG_W-1:0] req_tag,
    output logic                   resp_valid,
    input  logic                   resp_ready,
    output logic       [TAG_W-1:0] resp_tag,
    output logic                   resp_hit,
    output logic       [ NH_W-1:0] resp_nh,
    output logic       [LEN_W-1:0] resp_len,
    output logic                   output_ready,
    output logic       [      1:0] next_phase,
    output logic                   advance,
    output logic       [      1:0] phase,
    input  logic                   init_busy,
    input  logic                   init_next,
    output logic       [SEQ_W-1:0] accept_count,
    output logic       [SEQ_W-1:0] retire_count,
    output lookup_t                stage1,
    output v4_hashes_t             hashes2,
    input  cand_t                  seg_cand,
    input  cand_t                  trie_cand,
    input  cand_t                  hash_cand,
    input  cand_t                  v6_cand
);

  plm_pipe_if pipe ();
  plm_pipe_if resolver_pipe ();
  plm_lookup_if lookup ();
  plm_cand_if seg_cand_port ();
  plm_cand_if trie_cand_port ();
  plm_cand_if hash_cand_port ();
  plm_cand_if v6_cand_port ();

  assign output_ready = pipe.output_ready;
  assign next_phase = pipe.next_phase;
  assign advance = pipe.advance;
  assign phase = pipe.phase;
  assign pipe.init_busy = init_busy;
  assign accept_count = pipe.accept_count;
  assign retire_count = resolver_pipe.retire_count;
  assign stage1 = lookup.stage1;
  assign hashes2 = lookup.hashes2;
  assign seg_cand_port.cand = seg_cand;
  assign trie_cand_port.cand = trie_cand;
  assign hash_cand_port.cand = hash_cand;
  assign v6_cand_port.cand = v6_cand;

  plm_frontend u_frontend (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_key   (req_key),
      .req_family(req_family),
      .req_tag   (req_tag),
      .resp_valid(resp_valid),
      .resp_ready(resp_ready),
      .pipe      (pipe),
      .lookup    (lookup)
  );

  plm_pipe_copy u_pipe_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .output_ready(pipe.output_ready),
      .next_phase  (pipe.next_phase),
      .init_next   (init_next),
      .pipe        (resolver_pipe)
  );

  plm_resolver #(
      .DUAL_STACK(DUAL_STACK)
  ) u_resolver (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe      (resolver_pipe),
      .lookup    (lookup),
      .seg_cand  (seg_cand_port),
      .trie_cand (trie_cand_port),
      .hash_cand (hash_cand_port),
      .v6_cand   (v6_cand_port),
      .resp_valid(resp_valid),
      .resp_ready(resp_ready),
      .resp_tag  (resp_tag),
      .resp_hit  (resp_hit),
      .resp_nh   (resp_nh),
      .resp_len  (resp_len)
  );

endmodule
