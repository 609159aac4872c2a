// Assertions for the part-two walker
module plm_trie_part2_check
  import plm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic stage1_valid,
    input logic stage1_family,
    input logic root_hit,
    input logic [PART_LEVELS:0] level_read,
    input logic [PART_LEVELS-1:0] port_slot,
    input logic [PART_LEVELS-1:0] port_rvalid,
    input logic [V6_BANKS-1:0] gate_enable,
    input logic match_hit,
    input logic [LEN_W-1:0] match_len
);

  localparam int unsigned LAST = DS_ST_RESULT_ISSUE;
  localparam int unsigned MIN_LEN = PART2_BASE_LEN + 1;
  localparam int unsigned MAX_LEN = PART2_BASE_LEN + PART_LEVELS * STRIDE;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Valid and IPv6 lookups by stage, and IPv6 lookups whose root entry hit
  logic [LAST:1] present;
  logic [LAST:1] v6;
  logic [LAST:DS_ST_QL1_ISSUE] rooted;

  assign present[1] = stage1_valid;
  assign v6[1] = stage1_valid && stage1_family == 1'(FAMILY_V6);
  assign rooted[DS_ST_QL1_ISSUE] = root_hit && v6[DS_ST_QL1_ISSUE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present[LAST:2] <= '0;
      v6[LAST:2] <= '0;
      rooted[LAST:DS_ST_QL1_ISSUE+1] <= '0;
    end else if (advance) begin
      present[LAST:2] <= present[LAST-1:1];
      v6[LAST:2] <= v6[LAST-1:1];
      rooted[LAST:DS_ST_QL1_ISSUE+1] <= rooted[LAST-1:DS_ST_QL1_ISSUE];
    end
  end

  // IPv4 lookups never hit the root hash
  a_root_v4_miss :
  assert property (root_hit && present[DS_ST_QL1_ISSUE] |-> v6[DS_ST_QL1_ISSUE]);

  // QL4 nodes have no children
  a_ql4_no_child :
  assert property (!level_read[PART_LEVELS]);

  // Match of a rooted IPv6 lookup, in the part-two range
  a_match_rooted :
  assert property (match_hit |-> rooted[LAST]);
  a_match_len :
  assert property (match_hit |-> match_len >= LEN_W'(MIN_LEN) && match_len <= LEN_W'(MAX_LEN));

  // Read data only in advancing cycles
  a_rvalid :
  assert property (port_rvalid != '0 |-> advance);

  for (genvar i = 0; i < PART_LEVELS; i++) begin : g_level
    localparam int unsigned ISSUE = ds_ql_issue(i);
    localparam int unsigned HASH = ISSUE + ds_ql_latency(i) + 1;

    // Level reads by stage, up to the path hash
    logic [HASH:ISSUE+1] was_read;

    always_ff @(posedge clk) begin
      if (!rst_n) was_read <= '0;
      else if (advance) was_read <= {was_read[HASH-1:ISSUE+1], level_read[i]};
    end

    // A read only when the lookup's root entry hit, and no lookup in a slot.
    // Reads outside the slot and the slot port are checked at each level.
    a_read_rooted :
    assert property (level_read[i] |-> rooted[ISSUE]);
    a_slot_empty :
    assert property (port_slot[i] |-> !present[ISSUE]);
  end

  for (genvar b = 0; b < V6_BANKS; b++) begin : g_gate
    localparam int unsigned LEVEL = (v6_hang_len(b) - PART2_BASE_LEN - 1) / STRIDE;
    localparam int unsigned ISSUE = ds_v6_bank_issue(b);

    // A gate only when its level was read for the lookup in the bank's stage
    a_gate_read :
    assert property (gate_enable[b] |-> g_level[LEVEL].was_read[ISSUE] && v6[ISSUE]);
  end

endmodule

bind plm_trie_part2 plm_trie_part2_check u_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (pipe.advance),
    .stage1_valid (lookup.stage1.valid),
    .stage1_family(lookup.stage1.family),
    .root_hit     (root.hit),
    .level_read   (level_read),
    .port_slot    ({ql4_port.slot, ql3_port.slot, ql2_port.slot, ql1_port.slot}),
    .port_rvalid  ({ql4_port.rvalid, ql3_port.rvalid, ql2_port.rvalid, ql1_port.rvalid}),
    .gate_enable  (gate.enable),
    .match_hit    (match.hit),
    .match_len    (match.len)
);
