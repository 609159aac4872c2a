// Result resolver and output buffer.
// We carry the lookup record to the push stage (ST_PUSH, or DS_ST_PUSH in
// plm_ds) and the segment candidate to the resolve stage before it, where the longest of the
// segment, trie and bank candidates is registered as the response. Every
// advance pushes the push stage into a two-entry buffer, bubbles included, and
// every cycle with the output ready pops one (a bubble at the head leaves even
// with resp_ready low), so the latency in such cycles is fixed.
module plm_resolver
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0
) (
    input logic clk,
    input logic rst_n,
    plm_pipe_if.resolver pipe,
    plm_lookup_if.sink lookup,
    plm_cand_if.sink seg_cand,
    plm_cand_if.sink trie_cand,
    plm_cand_if.sink hash_cand,
    plm_cand_if.sink v6_cand,
    output logic resp_valid,
    input logic resp_ready,
    output logic [TAG_W-1:0] resp_tag,
    output logic resp_hit,
    output logic [NH_W-1:0] resp_nh,
    output logic [LEN_W-1:0] resp_len
);

  localparam int unsigned RESOLVE = st_resolve(DUAL_STACK);
  localparam int unsigned FIRST_CARRY = 2;
  localparam int unsigned SEG_CAND_STAGE = ST_SEG_ISSUE + LAT_SEG;
  localparam int unsigned FIRST_SEG_CARRY = SEG_CAND_STAGE + 1;

  typedef struct packed {
    logic             family;
    logic [SEQ_W-1:0] seq;
    logic [TAG_W-1:0] tag;
  } record_t;

  typedef struct packed {
    logic      valid;
    response_t response;
  } buffer_entry_t;

  logic [RESOLVE:FIRST_CARRY] stage_valid_q;
  record_t [RESOLVE:FIRST_CARRY] record_q;
  cand_t [RESOLVE:FIRST_SEG_CARRY] seg_q;

  record_t resolve_record;
  cand_t best;

  logic push_valid_q;
  logic [SEQ_W-1:0] push_seq_q;
  response_t push_response_q;

  logic [SEQ_W-1:0] retire_count_q;

  buffer_entry_t push_entry;
  buffer_entry_t head_q;
  buffer_entry_t tail_q;
  logic [1:0] occupancy_q;
  logic output_ready;
  logic push;
  logic pop;
  logic push_to_head;

  if (st_push(DUAL_STACK) != RESOLVE + 1) begin : g_schedule_error
    $error("the push stage must follow the resolve stage");
  end

  // Lookup record, stages 2 to the resolve stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (pipe.advance) begin
      stage_valid_q <= {stage_valid_q[RESOLVE-1:FIRST_CARRY], lookup.stage1.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      record_q[FIRST_CARRY] <= '{
          family: lookup.stage1.family,
          seq: lookup.stage1.seq,
          tag: lookup.stage1.tag
      };
      record_q[RESOLVE:FIRST_CARRY+1] <= record_q[RESOLVE-1:FIRST_CARRY];
    end
  end

  // Segment candidate, carried to the resolve stage
  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      seg_q <= {seg_q[RESOLVE-1:FIRST_SEG_CARRY], seg_cand.cand};
    end
  end

  // Longest candidate
  // The length ranges of one family do not overlap, so a fixed priority picks
  // the longest. IPv6 banks and link banks (/49 and longer) come in as one
  // candidate, and an IPv6 lookup never hits an IPv4 bank.
  assign resolve_record = record_q[RESOLVE];

  always_comb begin
    best = '0;
    if (resolve_record.family == 1'(FAMILY_V4)) begin
      if (hash_cand.cand.hit) best = hash_cand.cand;
      else if (trie_cand.cand.hit) best = trie_cand.cand;
      else if (seg_q[RESOLVE].hit) best = seg_q[RESOLVE];
    end else if (DUAL_STACK) begin
      if (v6_cand.cand.hit) best = v6_cand.cand;
      else if (trie_cand.cand.hit) best = trie_cand.cand;
      else if (seg_q[RESOLVE].hit) best = seg_q[RESOLVE];
    end
  end

  // Push stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
    end else if (pipe.advance) begin
      push_valid_q <= stage_valid_q[RESOLVE];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      push_seq_q <= resolve_record.seq;
      push_response_q <= '{tag: resolve_record.tag, hit: best.hit, nh: best.nh, len: best.len};
    end
  end

  // Retirement
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_count_q <= '0;
    end else if (pipe.advance && push_valid_q) begin
      retire_count_q <= retire_count_q + 1'b1;
    end
  end

  assign pipe.retire_count = retire_count_q;

  // Output buffer
  // It resets holding two bubbles. The front end registers the same output
  // ready as the advance, so the occupancy is always two minus the advance. A
  // push never finds it full, and the head always holds a response or a bubble.
  assign output_ready = resp_ready || !resp_valid;
  assign push = pipe.advance;
  assign pop = output_ready;
  assign push_entry = '{valid: push_valid_q, response: push_response_q};
  assign push_to_head = occupancy_q == 2'd0 || (occupancy_q == 2'd1 && pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      occupancy_q <= 2'd2;
    end else begin
      if (push && push_to_head) head_q <= push_entry;
      else if (pop) head_q <= tail_q;

      if (push && !push_to_head) tail_q <= push_entry;

      occupancy_q <= occupancy_q + 2'(push) - 2'(pop);
    end
  end

  // Reset is part of the gate because head_q still holds its old value in the
  // first reset cycle.
  assign resp_valid = rst_n && head_q.valid;
  assign resp_tag = head_q.response.tag;
  assign resp_hit = head_q.response.hit;
  assign resp_nh = head_q.response.nh;
  assign resp_len = head_q.response.len;

endmodule
