// Assertions for the trie walker
module plm_trie_walker_check
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic stage1_valid,
    input logic stage1_family,
    input logic pl1_slot,
    input logic pl1_lookup_read,
    input logic pl1_rvalid,
    input logic pl2_slot,
    input logic pl2_lookup_read,
    input logic pl2_rvalid,
    input logic pl3_rvalid,
    input logic pl4_rvalid,
    input logic result_slot,
    input logic result_lookup_read,
    input logic result_en,
    input logic result_write,
    input logic result_rvalid,
    input logic result_port_read,
    input logic pl2_child_read,
    input logic match_hit,
    input logic [LEN_W-1:0] match_len,
    input logic [V4_BANKS-1:0] gate_enable,
    input cand_t cand,

    // verilator lint_off UNUSEDSIGNAL
    // Each build looks at only some of these. The PL3, PL4 and part-two
    // signals are checked in plm_ds, and the tied-off PL3 and PL4 ports in plm_v4.
    input logic pl3_port_read,
    input logic pl4_port_read,
    input logic pl3_slot,
    input logic pl3_lookup_read,
    input logic pl4_slot,
    input logic pl4_lookup_read,
    input logic pl4_child_read,
    input logic [STRIDE-1:0] pl3_path_hash,
    input logic [STRIDE-1:0] pl4_path_hash,
    input logic part2_hit,
    input logic [LEN_W-1:0] part2_len
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned PL1_LEN = SEG_BITS;
  localparam int unsigned PL2_LEN = SEG_BITS + STRIDE;
  localparam int unsigned TRIE_MIN_LEN = PL1_LEN + 1;
  localparam int unsigned V4_MAX_LEN = PL2_LEN + STRIDE;
  localparam int unsigned PART1_MAX_LEN = PART2_BASE_LEN;
  localparam int unsigned PART2_MAX_LEN = PART2_BASE_LEN + PART_LEVELS * STRIDE;
  localparam int unsigned TRIE_MAX_LEN = DUAL_STACK ? PART2_MAX_LEN : V4_MAX_LEN;
  localparam int unsigned PL1_BANKS = V4_BANKS / 2;
  localparam int unsigned RESULT_ISSUE = st_result_issue(DUAL_STACK);
  localparam int unsigned RESOLVE = st_resolve(DUAL_STACK);

  // Valid lookups and IPv6 lookups by stage
  logic [RESOLVE:1] present;
  logic [RESOLVE:1] v6;

  assign present[1] = stage1_valid;
  assign v6[1] = stage1_valid && stage1_family == 1'(FAMILY_V6);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present[RESOLVE:2] <= '0;
      v6[RESOLVE:2] <= '0;
    end else if (advance) begin
      present[RESOLVE:2] <= present[RESOLVE-1:1];
      v6[RESOLVE:2] <= v6[RESOLVE-1:1];
    end
  end

  // No lookup in a slot
  a_pl1_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pl1_slot |-> !present[ST_PL1_ISSUE]);
  a_pl2_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pl2_slot |-> !present[ST_PL2_ISSUE]);
  a_result_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) result_slot |-> !present[RESULT_ISSUE]);

  // Lookup reads stay out of slots
  a_pl1_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl1_lookup_read |-> !pl1_slot && present[ST_PL1_ISSUE]);
  a_pl2_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl2_lookup_read |-> !pl2_slot && present[ST_PL2_ISSUE]);
  a_result_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_lookup_read |-> !result_slot && present[RESULT_ISSUE]);

  // Port accesses only in slots. The trie levels check their own RAMs.
  a_result_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_en && !result_lookup_read |-> result_slot);
  a_result_write :
  assert property (@(posedge clk) disable iff (!rst_n) result_write |-> result_slot);

  // Read data only in advancing cycles
  a_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl1_rvalid || pl2_rvalid || pl3_rvalid || pl4_rvalid || result_rvalid |-> advance);

  // Read data exactly LAT_RESULT advances after a slot read
  logic [LAT_RESULT-1:0] result_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) result_read_q <= '0;
    else if (advance) result_read_q <= LAT_RESULT'({result_read_q, result_port_read});
  end

  a_result_rvalid_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_rvalid == (advance && result_read_q[LAT_RESULT-1]));

  // Gates only for valid lookups, and in plm_ds only for IPv4 ones. Without
  // DUAL_STACK a family-1 key walks the IPv4 table and the resolver drops it.
  a_gate_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_enable[V4_BANKS-1:PL1_BANKS] != '0 |->
      present[ST_BANK_HI_ISSUE] && !(DUAL_STACK && v6[ST_BANK_HI_ISSUE]));
  a_gate_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_enable[PL1_BANKS-1:0] != '0 |->
      present[ST_BANK_LO_ISSUE] && !(DUAL_STACK && v6[ST_BANK_LO_ISSUE]));

  // Result read only for a match, at a length its level can hold
  a_match_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_hit |-> match_len >= LEN_W'(TRIE_MIN_LEN) && match_len <= LEN_W'(TRIE_MAX_LEN));

  // Candidate lengths
  a_cand_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand.hit |-> cand.len >= LEN_W'(TRIE_MIN_LEN) && cand.len <= LEN_W'(TRIE_MAX_LEN));
  a_cand_v4_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand.hit && !v6[RESOLVE] |-> cand.len <= LEN_W'(V4_MAX_LEN));
  a_cand_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cand.hit |-> cand.len == '0 && cand.nh == '0);
  a_cand_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cand.hit |-> present[RESOLVE]);

  if (DUAL_STACK) begin : g_dual
    // PL3 and PL4 serve IPv6 lookups only, outside their slots
    a_pl3_slot_empty :
    assert property (@(posedge clk) disable iff (!rst_n) pl3_slot |-> !present[DS_ST_PL3_ISSUE]);
    a_pl4_slot_empty :
    assert property (@(posedge clk) disable iff (!rst_n) pl4_slot |-> !present[DS_ST_PL4_ISSUE]);
    a_pl3_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        pl3_lookup_read |-> !pl3_slot && v6[DS_ST_PL3_ISSUE]);
    a_pl4_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        pl4_lookup_read |-> !pl4_slot && v6[DS_ST_PL4_ISSUE]);

    // IPv4 PL2 nodes and all PL4 nodes have no children
    a_pl2_child_v6 :
    assert property (@(posedge clk) disable iff (!rst_n) pl2_child_read |-> v6[DS_ST_PL3_ISSUE]);
    a_pl4_no_child :
    assert property (@(posedge clk) disable iff (!rst_n) !pl4_child_read);

    // IPv6 part-one nodes carry no hash bits
    a_pl3_no_hash :
    assert property (@(posedge clk) disable iff (!rst_n) pl3_path_hash == '0);
    a_pl4_no_hash :
    assert property (@(posedge clk) disable iff (!rst_n) pl4_path_hash == '0);

    // Part-two matches belong to IPv6 lookups and are longer than /32
    a_part2_v6 :
    assert property (@(posedge clk) disable iff (!rst_n) part2_hit |-> v6[DS_ST_RESULT_ISSUE]);
    a_part2_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        part2_hit |-> part2_len > LEN_W'(PART1_MAX_LEN) && part2_len <= LEN_W'(PART2_MAX_LEN));
    a_match_v4_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        match_hit && !v6[DS_ST_RESULT_ISSUE] |-> match_len <= LEN_W'(V4_MAX_LEN));
    a_match_part1_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        match_hit && !part2_hit |-> match_len <= LEN_W'(PART1_MAX_LEN));
  end else begin : g_v4
    // IPv4 PL2 nodes have no children
    a_pl2_no_child :
    assert property (@(posedge clk) disable iff (!rst_n) !pl2_child_read);

    // Tied-off PL3 and PL4 ports
    logic [1:0] port_read_q;

    always_ff @(posedge clk) begin
      if (!rst_n) port_read_q <= '0;
      else if (advance) port_read_q <= {pl4_port_read, pl3_port_read};
    end

    a_pl3_rvalid_exact :
    assert property (@(posedge clk) disable iff (!rst_n) pl3_rvalid == (advance && port_read_q[0]));
    a_pl4_rvalid_exact :
    assert property (@(posedge clk) disable iff (!rst_n) pl4_rvalid == (advance && port_read_q[1]));
  end

endmodule

bind plm_trie_walker plm_trie_walker_check #(
    .DUAL_STACK(DUAL_STACK)
) u_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .advance           (pipe.advance),
    .stage1_valid      (lookup.stage1.valid),
    .stage1_family     (lookup.stage1.family),
    .pl1_slot          (pl1_port.slot),
    .pl1_lookup_read   (pipe.advance && pl1_read),
    .pl1_rvalid        (pl1_port.rvalid),
    .pl2_slot          (pl2_port.slot),
    .pl2_lookup_read   (pipe.advance && pl1_child_read),
    .pl2_rvalid        (pl2_port.rvalid),
    .pl3_slot          (pl3_port.slot),
    .pl3_lookup_read   (pipe.advance && pl3_read),
    .pl3_rvalid        (pl3_port.rvalid),
    .pl3_port_read     (pl3_port.slot && pl3_port.req && !pl3_port.write),
    .pl4_slot          (pl4_port.slot),
    .pl4_lookup_read   (pipe.advance && pl3_child_read),
    .pl4_rvalid        (pl4_port.rvalid),
    .pl4_port_read     (pl4_port.slot && pl4_port.req && !pl4_port.write),
    .result_slot       (result_slot),
    .result_lookup_read(pipe.advance && match_hit),
    .result_en         (u_result_ram.en),
    .result_write      (u_result_ram.en && u_result_ram.write),
    .result_rvalid     (result_port.rvalid),
    .result_port_read  (result_slot && result_port.req && !result_port.write),
    .pl2_child_read    (pl2_child[CHILD_PTR_W]),
    .pl4_child_read    (pl4_child[CHILD_PTR_W]),
    .pl3_path_hash     (pl3_path_hash),
    .pl4_path_hash     (pl4_path_hash),
    .part2_hit         (part2_match.hit),
    .part2_len         (part2_match.len),
    .match_hit         (pipe.advance && match_hit),
    .match_len         (match_len),
    .gate_enable       (gate.enable),
    .cand              (cand.cand)
);
