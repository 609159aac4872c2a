// Proof wrapper: response order and latency through plm_frontend and plm_resolver
module plm_response_formal
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 1'b0,
    parameter bit HELPERS = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req_valid,
    input logic  [KEY_W-1:0] req_key,
    input logic              req_family,
    input logic  [TAG_W-1:0] req_tag,
    input logic              resp_ready,
    input logic              init_busy,
    input cand_t             seg_cand,
    input cand_t             trie_cand,
    input cand_t             hash_cand,
    input cand_t             v6_cand,
    input logic  [TAG_W-1:0] watch_tag
);

  // Counted cycles of the interface specification, not taken from the schedule
  localparam int unsigned LATENCY = DUAL_STACK ? 32 : 20;
  localparam int unsigned PUSH = st_push(DUAL_STACK);
  localparam int unsigned RESOLVE = st_resolve(DUAL_STACK);
  localparam int unsigned MAX_IN_FLIGHT = LATENCY;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned PUSH_POS = PUSH - 1;

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_cand_if seg_if ();
  plm_cand_if trie_if ();
  plm_cand_if hash_if ();
  plm_cand_if v6_if ();

  logic             req_ready;
  logic             resp_valid;
  logic [TAG_W-1:0] resp_tag;
  logic             resp_hit;
  // verilator lint_off UNUSEDSIGNAL
  // The response value is the testbench's job, only its hit bit is checked here
  logic [ NH_W-1:0] resp_nh;
  logic [LEN_W-1:0] resp_len;
  // verilator lint_on UNUSEDSIGNAL

  assign pipe.init_busy = init_busy;
  assign seg_if.cand = seg_cand;
  assign trie_if.cand = trie_cand;
  assign hash_if.cand = hash_cand;
  assign v6_if.cand = DUAL_STACK ? v6_cand : '0;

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

  plm_resolver #(
      .DUAL_STACK(DUAL_STACK)
  ) u_resolver (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe      (pipe),
      .lookup    (lookup),
      .seg_cand  (seg_if),
      .trie_cand (trie_if),
      .hash_cand (hash_if),
      .v6_cand   (v6_if),
      .resp_valid(resp_valid),
      .resp_ready(resp_ready),
      .resp_tag  (resp_tag),
      .resp_hit  (resp_hit),
      .resp_nh   (resp_nh),
      .resp_len  (resp_len)
  );

  // Environment
  // The design never looks at tag values, so we may require that at most one
  // accepted request carries the watched tag. That request is the one we follow.
  // verilator lint_off PROCASSINIT
  // The solver starts every flop free, this one alone starts known
  logic             first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT
  logic [TAG_W-1:0] watch_tag_q;
  logic             accepted;
  logic             delivered;
  logic             output_ready;
  logic             watch_in;
  logic             watch_out;

  assign accepted  = req_valid && req_ready;
  assign delivered = resp_valid && resp_ready;
  assign output_ready = resp_ready || !resp_valid;
  assign watch_in  = accepted && req_tag == watch_tag;
  assign watch_out = delivered && resp_tag == watch_tag;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    watch_tag_q <= watch_tag;
  end

  // Watched request
  logic               seen_q;
  logic               live_q;
  logic               family_q;
  logic [  SEQ_W-1:0] seq_q;
  logic [COUNT_W-1:0] ready_cycles_q;
  logic [COUNT_W-1:0] advances_q;
  logic [COUNT_W-1:0] ready_cycles;
  logic [  SEQ_W-1:0] retired_distance;
  logic               retired;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      live_q <= 1'b0;
    end else begin
      if (watch_in) seen_q <= 1'b1;
      if (watch_in) live_q <= 1'b1;
      else if (watch_out) live_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_in) begin
      family_q <= req_family;
      seq_q <= pipe.accept_count;
      ready_cycles_q <= COUNT_W'(output_ready);
      advances_q <= '0;
    end else if (live_q) begin
      ready_cycles_q <= ready_cycles;
      if (pipe.advance && advances_q != '1) advances_q <= advances_q + 1'b1;
    end
  end

  assign ready_cycles = ready_cycles_q + COUNT_W'(output_ready);
  assign retired_distance = pipe.retire_count - seq_q;
  assign retired = retired_distance != '0 && !retired_distance[SEQ_W-1];

  // Freezes and sink behaviour
  logic rst_n_q;
  logic refused_q;
  logic ready_early_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    refused_q <= resp_valid && !resp_ready;
    if (!rst_n) ready_early_q <= 1'b0;
    else if (resp_ready && !resp_valid) ready_early_q <= 1'b1;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
    if (!first_cycle) assume (watch_tag == watch_tag_q);
    if (rst_n && seen_q) assume (!watch_in);
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      a_in_flight : assert (SEQ_W'(pipe.accept_count - pipe.retire_count) <= SEQ_W'(MAX_IN_FLIGHT));
      a_exactly_once : assert (!watch_out || live_q);
      a_freeze_refused : assert (!rst_n_q || pipe.advance || refused_q);
    end
    if (rst_n && live_q) begin
      a_latency_bound : assert (ready_cycles <= COUNT_W'(LATENCY));
      a_on_time : assert (ready_cycles != COUNT_W'(LATENCY) || watch_out);
      a_not_early : assert (!watch_out || ready_cycles == COUNT_W'(LATENCY));
      a_family_miss : assert (DUAL_STACK || !watch_out || !family_q || !resp_hit);
      a_retire_point : assert (retired == (advances_q >= COUNT_W'(PUSH)));
    end
  end

  always_comb begin
    if (rst_n) begin
      c_delivered : cover (watch_out);
      c_stalled : cover (watch_out && advances_q == COUNT_W'(PUSH));
      c_busy : cover (SEQ_W'(pipe.accept_count - pipe.retire_count) == SEQ_W'(12));
      c_sink_waits : cover (watch_out && !ready_early_q);
    end
  end

  // Induction helpers
  localparam int unsigned SLOTS = PUSH;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0][TAG_W-1:0] slot_tag;
  logic [SLOTS-1:0][SEQ_W-1:0] slot_seq;
  logic [SLOTS-1:0] slot_miss;

  always_comb begin
    slot_valid[0] = lookup.stage1.valid;
    slot_tag[0]   = lookup.stage1.tag;
    slot_seq[0]   = lookup.stage1.seq;
    slot_miss[0]  = lookup.stage1.family;
    for (int s = 2; s <= RESOLVE; s++) begin
      slot_valid[s-1] = u_resolver.stage_valid_q[s];
      slot_tag[s-1]   = u_resolver.record_q[s].tag;
      slot_seq[s-1]   = u_resolver.record_q[s].seq;
      slot_miss[s-1]  = u_resolver.record_q[s].family;
    end
    slot_valid[PUSH_POS] = u_resolver.push_valid_q;
    slot_tag[PUSH_POS]   = u_resolver.push_response_q.tag;
    slot_seq[PUSH_POS]   = u_resolver.push_seq_q;
    slot_miss[PUSH_POS]  = !u_resolver.push_response_q.hit;
  end

  // Valid stages behind each stage, towards the output
  logic [SLOTS:0][SEQ_W-1:0] valid_after;

  always_comb begin
    valid_after[SLOTS] = '0;
    for (int s = SLOTS - 1; s >= 0; s--) valid_after[s] = valid_after[s+1] + SEQ_W'(slot_valid[s]);
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_comb begin
      if (HELPERS && rst_n) begin
        h_seq :
        assert (!slot_valid[s] || SEQ_W'(slot_seq[s] - pipe.retire_count) == valid_after[s+1]);
        h_slot :
        assert ((slot_valid[s] && slot_tag[s] == watch_tag) ==
            (live_q && advances_q == COUNT_W'(s)));
      end
    end
  end

  always_comb begin
    if (HELPERS && rst_n) begin
      h_occupancy : assert (u_resolver.occupancy_q == 2'd2 - 2'(pipe.advance));
      h_counts :
      assert (SEQ_W'(pipe.accept_count - pipe.retire_count) == valid_after[0]);
      h_head :
      assert ((u_resolver.head_q.valid && u_resolver.head_q.response.tag == watch_tag) ==
          (live_q && ready_cycles_q == COUNT_W'(LATENCY - 1)));
      h_tail :
      assert (u_resolver.occupancy_q != 2'd2 ||
          (u_resolver.tail_q.valid && u_resolver.tail_q.response.tag == watch_tag) ==
          (live_q && ready_cycles_q == COUNT_W'(LATENCY - 2) && advances_q == COUNT_W'(PUSH)));
    end
    if (HELPERS && rst_n && live_q) begin
      h_seen : assert (seen_q);
      h_waiting : assert (ready_cycles_q < COUNT_W'(LATENCY));
      h_ready_cycles : assert (ready_cycles_q == advances_q + COUNT_W'(pipe.advance));
      h_family :
      assert (DUAL_STACK || !family_q || advances_q >= COUNT_W'(SLOTS) || slot_miss[SLOT_W'(advances_q)]);
      h_family_head :
      assert (DUAL_STACK || !family_q || ready_cycles_q != COUNT_W'(LATENCY - 1) ||
          !u_resolver.head_q.response.hit);
      h_family_tail :
      assert (DUAL_STACK || !family_q || u_resolver.occupancy_q != 2'd2 ||
          ready_cycles_q != COUNT_W'(LATENCY - 2) || !u_resolver.tail_q.response.hit);
      h_retired : assert (advances_q != COUNT_W'(SLOTS) || retired_distance == SEQ_W'(1));
      h_retired_late :
      assert (advances_q <= COUNT_W'(SLOTS) ||
          retired_distance == SEQ_W'(1) || retired_distance == SEQ_W'(2));
      h_seq_watch :
      assert (advances_q >= COUNT_W'(SLOTS) || slot_seq[SLOT_W'(advances_q)] == seq_q);
    end
  end

endmodule
