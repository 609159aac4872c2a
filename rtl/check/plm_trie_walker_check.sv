// Assertions for the trie walker
module plm_trie_walker_check
  import plm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic stage1_valid,
    input logic pl1_slot,
    input logic pl1_lookup_read,
    input logic pl1_en,
    input logic pl1_write,
    input logic pl1_rvalid,
    input logic pl1_port_read,
    input logic pl2_slot,
    input logic pl2_lookup_read,
    input logic pl2_en,
    input logic pl2_write,
    input logic pl2_rvalid,
    input logic pl2_port_read,
    input logic result_slot,
    input logic result_lookup_read,
    input logic result_en,
    input logic result_write,
    input logic result_rvalid,
    input logic result_port_read,
    input logic pl2_child_read,
    input logic [V4_BANKS-1:0] gate_enable,
    input cand_t cand
);

  localparam int unsigned PL1_LEN = SEG_BITS;
  localparam int unsigned PL2_LEN = SEG_BITS + STRIDE;
  localparam int unsigned TRIE_MIN_LEN = PL1_LEN + 1;
  localparam int unsigned TRIE_MAX_LEN = PL2_LEN + STRIDE;
  localparam int unsigned PL1_BANKS = V4_BANKS / 2;

  // Valid lookups by stage
  logic [ST_RESOLVE:1] present;

  assign present[1] = stage1_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) present[ST_RESOLVE:2] <= '0;
    else if (advance) present[ST_RESOLVE:2] <= present[ST_RESOLVE-1:1];
  end

  // No lookup in a slot
  a_pl1_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pl1_slot |-> !present[ST_PL1_ISSUE]);
  a_pl2_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pl2_slot |-> !present[ST_PL2_ISSUE]);
  a_result_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) result_slot |-> !present[ST_RESULT_ISSUE]);

  // Lookup reads stay out of slots
  a_pl1_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl1_lookup_read |-> !pl1_slot && present[ST_PL1_ISSUE]);
  a_pl2_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl2_lookup_read |-> !pl2_slot && present[ST_PL2_ISSUE]);
  a_result_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_lookup_read |-> !result_slot && present[ST_RESULT_ISSUE]);

  // Port accesses only in slots
  a_pl1_port :
  assert property (@(posedge clk) disable iff (!rst_n) pl1_en && !pl1_lookup_read |-> pl1_slot);
  a_pl2_port :
  assert property (@(posedge clk) disable iff (!rst_n) pl2_en && !pl2_lookup_read |-> pl2_slot);
  a_result_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_en && !result_lookup_read |-> result_slot);
  a_pl1_write :
  assert property (@(posedge clk) disable iff (!rst_n) pl1_write |-> pl1_slot);
  a_pl2_write :
  assert property (@(posedge clk) disable iff (!rst_n) pl2_write |-> pl2_slot);
  a_result_write :
  assert property (@(posedge clk) disable iff (!rst_n) result_write |-> result_slot);

  // Read data only in advancing cycles
  a_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl1_rvalid || pl2_rvalid || result_rvalid |-> advance);

  // Read data exactly one advance after a slot read
  logic [2:0] port_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) port_read_q <= '0;
    else if (advance) port_read_q <= {result_port_read, pl2_port_read, pl1_port_read};
  end

  a_pl1_rvalid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) pl1_rvalid == (advance && port_read_q[0]));
  a_pl2_rvalid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) pl2_rvalid == (advance && port_read_q[1]));
  a_result_rvalid_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_rvalid == (advance && port_read_q[2]));

  // IPv4 PL2 nodes have no children
  a_pl2_no_child :
  assert property (@(posedge clk) disable iff (!rst_n) !pl2_child_read);

  // Gates only for valid lookups
  a_gate_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_enable[V4_BANKS-1:PL1_BANKS] != '0 |-> present[ST_BANK_HI_ISSUE]);
  a_gate_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_enable[PL1_BANKS-1:0] != '0 |-> present[ST_BANK_LO_ISSUE]);

  // Candidate lengths
  a_cand_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand.hit |-> cand.len >= LEN_W'(TRIE_MIN_LEN) && cand.len <= LEN_W'(TRIE_MAX_LEN));
  a_cand_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cand.hit |-> cand.len == '0 && cand.nh == '0);
  a_cand_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cand.hit |-> present[ST_RESOLVE]);

endmodule

bind plm_trie_walker plm_trie_walker_check u_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .advance           (pipe.advance),
    .stage1_valid      (lookup.stage1.valid),
    .pl1_slot          (pl1_slot),
    .pl1_lookup_read   (pipe.advance && pl1_read),
    .pl1_en            (u_pl1_ram.en),
    .pl1_write         (u_pl1_ram.en && u_pl1_ram.write),
    .pl1_rvalid        (pl1_port.rvalid),
    .pl1_port_read     (pl1_slot && pl1_port.req && !pl1_port.write),
    .pl2_slot          (pl2_slot),
    .pl2_lookup_read   (pipe.advance && pl1_child_read),
    .pl2_en            (u_pl2_ram.en),
    .pl2_write         (u_pl2_ram.en && u_pl2_ram.write),
    .pl2_rvalid        (pl2_port.rvalid),
    .pl2_port_read     (pl2_slot && pl2_port.req && !pl2_port.write),
    .result_slot       (result_slot),
    .result_lookup_read(pipe.advance && match_hit),
    .result_en         (u_result_ram.en),
    .result_write      (u_result_ram.en && u_result_ram.write),
    .result_rvalid     (result_port.rvalid),
    .result_port_read  (result_slot && result_port.req && !result_port.write),
    .pl2_child_read    (pl2_child[CHILD_PTR_W]),
    .gate_enable       (gate.enable),
    .cand              (cand.cand)
);
