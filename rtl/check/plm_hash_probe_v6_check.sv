// Assertions for plm_hash_probe_v6
module plm_hash_probe_v6_check
  import plm_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               advance,
    input logic                               root_valid,
    input logic                               root_hit,
    input logic  [ LINK_SLOTS-1:0][LEN_W-1:0] root_link_len,
    input logic                               part2_hit,
    input logic  [CHILD_PTR_W-1:0]            part2_ql1_ptr,
    input logic  [ LINK_SLOTS-1:0]            link_hit,
    input logic  [ LINK_SLOTS-1:0][LEN_W-1:0] link_len,
    input logic  [ LINK_SLOTS-1:0][ NH_W-1:0] link_nh,
    input logic  [   V6_BANKS-1:0]            bank_hit,
    input logic  [   V6_BANKS-1:0][ NH_W-1:0] bank_nh,
    input cand_t                              cand
);

  localparam int unsigned LINK_READY = DS_ST_LINK_ISSUE + BANK_STAGES;
  localparam int unsigned RESOLVE = DS_ST_RESOLVE;

  typedef struct packed {
    logic [LINK_SLOTS-1:0]            link_hit;
    logic [LINK_SLOTS-1:0][LEN_W-1:0] link_len;
    logic [LINK_SLOTS-1:0][NH_W-1:0]  link_nh;
    logic [V6_BANKS-1:0]              bank_hit;
    logic [V6_BANKS-1:0][NH_W-1:0]    bank_nh;
  } hits_t;

  hits_t hits_q[LINK_READY+1:RESOLVE];
  hits_t hits_in[LINK_READY:RESOLVE];
  cand_t expected;
  logic lengths_legal;
  logic lengths_distinct;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every bank hit of a lookup, collected stage by stage
  always_comb begin
    for (int stage = LINK_READY; stage <= RESOLVE; stage++) begin
      if (stage == LINK_READY) begin
        hits_in[stage] = '0;
        hits_in[stage].link_hit = link_hit;
        hits_in[stage].link_len = link_len;
        hits_in[stage].link_nh = link_nh;
      end else begin
        hits_in[stage] = hits_q[stage];
      end
      for (int b = 0; b < V6_BANKS; b++) begin
        if (stage == ds_v6_bank_issue(b) + BANK_STAGES) begin
          hits_in[stage].bank_hit[b] = bank_hit[b];
          hits_in[stage].bank_nh[b]  = bank_nh[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = LINK_READY + 1; stage <= RESOLVE; stage++) hits_q[stage] <= '0;
    end else if (advance) begin
      for (int stage = LINK_READY + 1; stage <= RESOLVE; stage++) begin
        hits_q[stage] <= hits_in[stage-1];
      end
    end
  end

  // Longest of them, searched directly
  always_comb begin
    expected = '0;
    for (int b = 0; b < V6_BANKS; b++) begin
      if (hits_in[RESOLVE].bank_hit[b]) begin
        expected = '{
            hit: 1'b1,
            len: LEN_W'(V6_BANK_FIRST_LEN + b),
            nh: hits_in[RESOLVE].bank_nh[b]
        };
      end
    end
    for (int slot = 0; slot < LINK_SLOTS; slot++) begin
      if (hits_in[RESOLVE].link_hit[slot]
          && (!expected.hit || hits_in[RESOLVE].link_len[slot] > expected.len)) begin
        expected = '{
            hit: 1'b1,
            len: hits_in[RESOLVE].link_len[slot],
            nh: hits_in[RESOLVE].link_nh[slot]
        };
      end
    end
  end

  // Link lengths of a root entry
  always_comb begin
    lengths_legal = 1'b1;
    lengths_distinct = 1'b1;
    for (int slot = 0; slot < LINK_SLOTS; slot++) begin
      if (root_link_len[slot] != '0 && root_link_len[slot] < LEN_W'(LINK_FIRST_LEN)) begin
        lengths_legal = 1'b0;
      end
      if ({1'b0, root_link_len[slot]} > (LEN_W + 1)'(KEY_W)) lengths_legal = 1'b0;
      for (int other = slot + 1; other < LINK_SLOTS; other++) begin
        if (root_link_len[slot] != '0 && root_link_len[slot] == root_link_len[other]) begin
          lengths_distinct = 1'b0;
        end
      end
    end
  end

  // Part two
  a_part2_v6_only :
  assert property (part2_hit |-> root_valid)
  else $error("root hash hit for a lookup that is not IPv6");

  a_part2_miss_zero :
  assert property (!part2_hit |-> part2_ql1_ptr == '0)
  else $error("QL1 pointer %0h without a root hit", part2_ql1_ptr);

  a_link_lengths_legal :
  assert property (root_hit |-> lengths_legal)
  else $error("root entry with link length outside /65 to /128: %h", root_link_len);

  a_link_lengths_distinct :
  assert property (root_hit |-> lengths_distinct)
  else $error("root entry with one link length in two slots: %h", root_link_len);

  // Candidate
  a_cand_longest :
  assert property (advance |-> cand == expected)
  else
    $error(
        "candidate %0d /%0d %0h, longest hit %0d /%0d %0h",
        cand.hit,
        cand.len,
        cand.nh,
        expected.hit,
        expected.len,
        expected.nh
    );

endmodule

bind plm_hash_probe_v6 plm_hash_probe_v6_check u_plm_hash_probe_v6_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (pipe.advance),
    .root_valid   (v6_valid_q[ROOT_READY]),
    .root_hit     (root_hit),
    .root_link_len(root_data.link_len),
    .part2_hit    (part2.hit),
    .part2_ql1_ptr(part2.ql1_ptr),
    .link_hit     (link_hit),
    .link_len     (link_len_q[LINK_READY]),
    .link_nh      (link_nh),
    .bank_hit     (bank_hit),
    .bank_nh      (bank_nh),
    .cand         (cand.cand)
);
