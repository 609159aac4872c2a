// Probe stages of the IPv6 tables in plm_ds: the root hash, the four link banks
// and the sixteen IPv6 long banks. We hash the key in stage 1 and probe the
// root hash in DS_ST_ROOT_ISSUE, whose hit gives part two its QL1 pointer and
// the link banks their lengths. The link hashes are finished there, the link
// banks issue in the next stage, and each IPv6 bank group issues when its gate
// is ready. The longest hit so far is carried down as one candidate and merged
// with each bank group as it is ready, up to the resolve stage.
module plm_hash_probe_v6
  import plm_pkg::*;
#(
    parameter int unsigned V6_BANK_BUCKETS = 256,
    parameter int unsigned ROOT_BUCKETS = 4096,
    parameter int unsigned LINK_BUCKETS = 256
) (
    input logic clk,
    input logic rst_n,
    plm_pipe_if.stage pipe,
    plm_lookup_if.sink lookup,
    plm_gate_if.probe gate,
    plm_part2_if.source part2,
    plm_mem_if.ram v6_bank_port[2*V6_BANKS],
    plm_stash_if.bank v6_stash[V6_BANKS],
    plm_mem_if.ram root_port[2],
    plm_stash_if.bank root_stash[1],
    plm_mem_if.ram link_port[2*LINK_SLOTS],
    plm_stash_if.bank link_stash[LINK_SLOTS],
    plm_cand_if.source cand
);

  localparam int unsigned V6_ADDR_W = $clog2(V6_BANK_BUCKETS);
  localparam int unsigned ROOT_ADDR_W = $clog2(ROOT_BUCKETS);
  localparam int unsigned LINK_ADDR_W = $clog2(LINK_BUCKETS);
  localparam int unsigned HALF_W = KEY_W / 2;
  localparam int unsigned LINK_TAIL_W = HALF_W + LEN_W;

  localparam int unsigned FIRST_STAGE = 2;
  localparam int unsigned ROOT_READY = DS_ST_ROOT_ISSUE + BANK_STAGES;
  localparam int unsigned LINK_READY = DS_ST_LINK_ISSUE + BANK_STAGES;
  localparam int unsigned LINK_COMPARE = DS_ST_LINK_ISSUE + LAT_BANK;
  localparam int unsigned CARRY_FIRST = LINK_READY + 2;
  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned GROUPS = V6_BANKS / GROUP_SIZE;
  localparam int unsigned LAST_ISSUE = ds_v6_bank_issue(0);
  localparam int unsigned KEY_LAST_STAGE = LAST_ISSUE + LAT_BANK;
  localparam int unsigned RESOLVE = DS_ST_RESOLVE;

  // Stage in which the hits of bank group g (banks 4g to 4g + 3) are ready
  function automatic int unsigned group_ready(int unsigned group);
    return ds_v6_bank_issue(group * GROUP_SIZE) + BANK_STAGES;
  endfunction

  if (ROOT_READY != DS_ST_QL1_ISSUE) begin : g_root_schedule_error
    $error("root hash result must be ready in DS_ST_QL1_ISSUE");
  end

  if (ROOT_READY + 1 != DS_ST_LINK_ISSUE) begin : g_link_schedule_error
    $error("link banks must issue one stage after the root hash result");
  end

  if (CARRY_FIRST > group_ready(GROUPS - 1)) begin : g_carry_schedule_error
    $error("link candidate must be reduced before the first IPv6 bank group is ready");
  end

  // The carried hit keeps its place only if the longer groups are ready first
  for (genvar group = 1; group < GROUPS; group++) begin : g_group_schedule
    if (group_ready(group - 1) <= group_ready(group)) begin : g_error
      $error("IPv6 bank group %0d must be ready before the group of shorter lengths", group);
    end
  end

  if (LINK_SLOTS != 4) begin : g_link_slots_error
    $error("the link reduction pairs exactly four slots");
  end

  if (group_ready(0) > RESOLVE) begin : g_resolve_schedule_error
    $error("last IPv6 bank group must be ready by DS_ST_RESOLVE");
  end

  // Key bits that feed every hash output bit. Each tree equals bank_hash of
  // the masked key, so the update side finds the same buckets.
  typedef logic [V6_BANKS-1:0][1:0][V6_ADDR_W-1:0][V6_BANK_KEY_W-1:0] v6_taps_t;
  typedef logic [1:0][ROOT_ADDR_W-1:0][ROOT_KEY_W-1:0] root_taps_t;
  typedef logic [LINK_SLOTS-1:0][1:0][LINK_ADDR_W-1:0][HALF_W-1:0] link_head_taps_t;
  typedef logic [LINK_SLOTS-1:0][1:0][LINK_ADDR_W-1:0][LINK_TAIL_W-1:0] link_tail_taps_t;

  function automatic v6_taps_t v6_taps();
    v6_taps_t taps;
    for (int unsigned bank = 0; bank < V6_BANKS; bank++) begin
      for (int unsigned sub = 0; sub < 2; sub++) begin
        for (int unsigned hash_bit = 0; hash_bit < V6_ADDR_W; hash_bit++) begin
          for (int unsigned i = 0; i < V6_BANK_KEY_W; i++) begin
            taps[bank][sub][hash_bit][i] = H3_TABLE[h3_row(GROUP_V6, bank, sub, i)][hash_bit] &&
                (i >= V6_BANK_KEY_W - (V6_BANK_FIRST_LEN + bank));
          end
        end
      end
    end
    return taps;
  endfunction

  function automatic root_taps_t root_taps();
    root_taps_t taps;
    for (int unsigned sub = 0; sub < 2; sub++) begin
      for (int unsigned hash_bit = 0; hash_bit < ROOT_ADDR_W; hash_bit++) begin
        for (int unsigned i = 0; i < ROOT_KEY_W; i++) begin
          taps[sub][hash_bit][i] = H3_TABLE[h3_row(GROUP_ROOT, 0, sub, i)][hash_bit];
        end
      end
    end
    return taps;
  endfunction

  // A link key is {address, length}, so address bit i is link key bit
  // LEN_W + i. The head covers address bits 127 to 64, the tail the rest and
  // the length.
  function automatic link_head_taps_t link_head_taps();
    link_head_taps_t taps;
    for (int unsigned slot = 0; slot < LINK_SLOTS; slot++) begin
      for (int unsigned sub = 0; sub < 2; sub++) begin
        for (int unsigned hash_bit = 0; hash_bit < LINK_ADDR_W; hash_bit++) begin
          for (int unsigned i = 0; i < HALF_W; i++) begin
            taps[slot][sub][hash_bit][i] =
                H3_TABLE[h3_row(GROUP_LINK, slot, sub, LINK_TAIL_W+i)][hash_bit];
          end
        end
      end
    end
    return taps;
  endfunction

  function automatic link_tail_taps_t link_tail_taps();
    link_tail_taps_t taps;
    for (int unsigned slot = 0; slot < LINK_SLOTS; slot++) begin
      for (int unsigned sub = 0; sub < 2; sub++) begin
        for (int unsigned hash_bit = 0; hash_bit < LINK_ADDR_W; hash_bit++) begin
          for (int unsigned i = 0; i < LINK_TAIL_W; i++) begin
            taps[slot][sub][hash_bit][i] = H3_TABLE[h3_row(GROUP_LINK, slot, sub, i)][hash_bit];
          end
        end
      end
    end
    return taps;
  endfunction

  localparam v6_taps_t V6_TAPS = v6_taps();
  localparam root_taps_t ROOT_TAPS = root_taps();
  localparam link_head_taps_t LINK_HEAD_TAPS = link_head_taps();
  localparam link_tail_taps_t LINK_TAIL_TAPS = link_tail_taps();

  // Address bit i of the low half is kept when 127 - i is below the length
  function automatic logic [HALF_W-1:0] link_low(logic [HALF_W-1:0] low, logic [LEN_W-1:0] len);
    logic [HALF_W-1:0] kept;
    for (int i = 0; i < HALF_W; i++) kept[i] = low[i] && len > LEN_W'(KEY_W - 1 - i);
    return kept;
  endfunction

  // The longer of two candidates, the second when neither hits
  function automatic cand_t longer(cand_t first, cand_t second);
    return (first.hit && (!second.hit || first.len > second.len)) ? first : second;
  endfunction

  // Stage 1 hashes
  logic [HALF_W-1:0] key1_high;
  logic [V6_BANKS-1:0][1:0][V6_ADDR_W-1:0] v6_hash_next;
  logic [1:0][ROOT_ADDR_W-1:0] root_hash_next;
  logic [LINK_SLOTS-1:0][1:0][LINK_ADDR_W-1:0] link_head_next;

  // Lookup carried down
  logic v6_valid_q[FIRST_STAGE:LAST_ISSUE];
  logic [HALF_W-1:0] key_high_q[FIRST_STAGE:KEY_LAST_STAGE];
  logic [HALF_W-1:0] key_low_q[FIRST_STAGE:LINK_COMPARE];
  logic [V6_BANKS-1:0][1:0][V6_ADDR_W-1:0] v6_hash_q;
  logic [1:0][ROOT_ADDR_W-1:0] root_hash_q;
  logic [LINK_SLOTS-1:0][1:0][LINK_ADDR_W-1:0] link_head_q[FIRST_STAGE:ROOT_READY];

  // Root hash result
  logic root_hit;
  root_data_t root_data;

  // Link keys and hashes
  logic [LINK_SLOTS-1:0] link_on;
  logic [LINK_SLOTS-1:0][HALF_W-1:0] link_low_next;
  logic [LINK_SLOTS-1:0][1:0][LINK_ADDR_W-1:0] link_index_next;
  logic [LINK_SLOTS-1:0] link_on_q;
  logic [LINK_SLOTS-1:0][1:0][LINK_ADDR_W-1:0] link_index_q;
  logic [LINK_SLOTS-1:0][LEN_W-1:0] link_len_q[DS_ST_LINK_ISSUE:LINK_READY];

  // Candidates
  logic [LINK_SLOTS-1:0] link_hit;
  logic [LINK_SLOTS-1:0][NH_W-1:0] link_nh;
  cand_t [LINK_SLOTS-1:0] link_cand;
  cand_t [1:0] link_pair_q;
  cand_t link_longest;
  logic [V6_BANKS-1:0] bank_hit;
  logic [V6_BANKS-1:0][NH_W-1:0] bank_nh;
  cand_t [GROUPS-1:0] group_longest;
  cand_t carry_q[CARRY_FIRST:RESOLVE];
  cand_t carry_merged[CARRY_FIRST:RESOLVE];

  // Stage 1 hashes as constant XOR trees
  assign key1_high = lookup.stage1.key[KEY_W-1-:HALF_W];

  for (genvar sub = 0; sub < 2; sub++) begin : g_hash_sub
    for (genvar bank = 0; bank < V6_BANKS; bank++) begin : g_v6_hash
      for (genvar hash_bit = 0; hash_bit < V6_ADDR_W; hash_bit++) begin : g_bit
        assign v6_hash_next[bank][sub][hash_bit] = ^(key1_high & V6_TAPS[bank][sub][hash_bit]);
      end
    end

    for (genvar hash_bit = 0; hash_bit < ROOT_ADDR_W; hash_bit++) begin : g_root_hash
      assign root_hash_next[sub][hash_bit] =
          ^(key1_high[HALF_W-1-:ROOT_KEY_W] & ROOT_TAPS[sub][hash_bit]);
    end

    for (genvar slot = 0; slot < LINK_SLOTS; slot++) begin : g_link_head
      for (genvar hash_bit = 0; hash_bit < LINK_ADDR_W; hash_bit++) begin : g_bit
        assign link_head_next[slot][sub][hash_bit] =
            ^(key1_high & LINK_HEAD_TAPS[slot][sub][hash_bit]);
      end
    end
  end

  // IPv6 lookups only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = FIRST_STAGE; stage <= LAST_ISSUE; stage++) begin
        v6_valid_q[stage] <= 1'b0;
      end
    end else if (pipe.advance) begin
      v6_valid_q[FIRST_STAGE] <= lookup.stage1.valid && lookup.stage1.family == 1'(FAMILY_V6);
      for (int stage = FIRST_STAGE + 1; stage <= LAST_ISSUE; stage++) begin
        v6_valid_q[stage] <= v6_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      key_high_q[FIRST_STAGE] <= key1_high;
      for (int stage = FIRST_STAGE + 1; stage <= KEY_LAST_STAGE; stage++) begin
        key_high_q[stage] <= key_high_q[stage-1];
      end

      key_low_q[FIRST_STAGE] <= lookup.stage1.key[HALF_W-1:0];
      for (int stage = FIRST_STAGE + 1; stage <= LINK_COMPARE; stage++) begin
        key_low_q[stage] <= key_low_q[stage-1];
      end

      link_head_q[FIRST_STAGE] <= link_head_next;
      for (int stage = FIRST_STAGE + 1; stage <= ROOT_READY; stage++) begin
        link_head_q[stage] <= link_head_q[stage-1];
      end

      v6_hash_q   <= v6_hash_next;
      root_hash_q <= root_hash_next;
    end
  end

  // Root hash
  plm_hash_bank #(
      .KEY_BITS   (ROOT_KEY_W),
      .DATA_BITS  (ROOT_DATA_W),
      .BUCKETS    (ROOT_BUCKETS),
      .ISSUE_STAGE(DS_ST_ROOT_ISSUE)
  ) u_root (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .issue_valid (v6_valid_q[DS_ST_ROOT_ISSUE]),
      .issue_enable(1'b1),
      .issue_index (root_hash_q),
      .compare_key (key_high_q[DS_ST_ROOT_ISSUE+LAT_BANK][HALF_W-1-:ROOT_KEY_W]),
      .sub0_port   (root_port[0]),
      .sub1_port   (root_port[1]),
      .stash       (root_stash[0]),
      .hit         (root_hit),
      .data        (root_data)
  );

  // A miss leaves the data zero, so part two sees no pointer
  assign part2.hit = root_hit;
  assign part2.ql1_ptr = root_data.ql1_ptr;

  // Link keys and hashes
  always_comb begin
    for (int slot = 0; slot < LINK_SLOTS; slot++) begin
      link_on[slot] = root_hit && root_data.link_len[slot] != '0;
      link_low_next[slot] = link_low(key_low_q[ROOT_READY], root_data.link_len[slot]);

      for (int sub = 0; sub < 2; sub++) begin
        for (int hash_bit = 0; hash_bit < LINK_ADDR_W; hash_bit++) begin
          link_index_next[slot][sub][hash_bit] = link_head_q[ROOT_READY][slot][sub][hash_bit]
              ^ (^({link_low_next[slot], root_data.link_len[slot]}
                   & LINK_TAIL_TAPS[slot][sub][hash_bit]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_on_q <= '0;
    end else if (pipe.advance) begin
      link_on_q <= link_on;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      link_index_q <= link_index_next;

      link_len_q[DS_ST_LINK_ISSUE] <= root_data.link_len;
      for (int stage = DS_ST_LINK_ISSUE + 1; stage <= LINK_READY; stage++) begin
        link_len_q[stage] <= link_len_q[stage-1];
      end
    end
  end

  // Link banks. The compare key is masked again from the one low half carried
  // down, which costs fewer flops than a masked copy per slot.
  for (genvar slot = 0; slot < LINK_SLOTS; slot++) begin : g_link
    plm_hash_bank #(
        .KEY_BITS   (LINK_KEY_W),
        .DATA_BITS  (NH_W),
        .BUCKETS    (LINK_BUCKETS),
        .ISSUE_STAGE(DS_ST_LINK_ISSUE)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .pipe(pipe),
        .issue_valid(v6_valid_q[DS_ST_LINK_ISSUE]),
        .issue_enable(link_on_q[slot]),
        .issue_index(link_index_q[slot]),
        .compare_key({
          key_high_q[LINK_COMPARE],
          link_low(key_low_q[LINK_COMPARE], link_len_q[LINK_COMPARE][slot]),
          link_len_q[LINK_COMPARE][slot]
        }),
        .sub0_port(link_port[2*slot]),
        .sub1_port(link_port[2*slot+1]),
        .stash(link_stash[slot]),
        .hit(link_hit[slot]),
        .data(link_nh[slot])
    );

    assign link_cand[slot] = '{
            hit: link_hit[slot],
            len: link_hit[slot] ? link_len_q[LINK_READY][slot] : '0,
            nh: link_nh[slot]
        };
  end

  // Longest link hit over two stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_pair_q <= '0;
    end else if (pipe.advance) begin
      link_pair_q[0] <= longer(link_cand[0], link_cand[1]);
      link_pair_q[1] <= longer(link_cand[2], link_cand[3]);
    end
  end

  assign link_longest = longer(link_pair_q[0], link_pair_q[1]);

  // IPv6 banks
  for (genvar b = 0; b < V6_BANKS; b++) begin : g_bank
    localparam int unsigned ISSUE = ds_v6_bank_issue(b);
    localparam int unsigned INDEX_STAGES = ISSUE - FIRST_STAGE;
    localparam int unsigned LEN = V6_BANK_FIRST_LEN + b;
    localparam logic [KEY_W-1:0] LEN_MASK = key_mask('1, LEN);

    // Bucket indices from stage 3 to the issue stage
    logic [INDEX_STAGES-1:0][1:0][V6_ADDR_W-1:0] index_q;
    logic [V6_BANK_KEY_W-1:0] compare_key;

    always_ff @(posedge clk) begin
      if (pipe.advance) begin
        index_q[0] <= v6_hash_q[b];
        for (int stage = 1; stage < INDEX_STAGES; stage++) begin
          index_q[stage] <= index_q[stage-1];
        end
      end
    end

    assign compare_key = key_high_q[ISSUE+LAT_BANK] & LEN_MASK[KEY_W-1-:V6_BANK_KEY_W];

    plm_hash_bank #(
        .KEY_BITS   (V6_BANK_KEY_W),
        .DATA_BITS  (NH_W),
        .BUCKETS    (V6_BANK_BUCKETS),
        .ISSUE_STAGE(ISSUE),
        .PREFIX_LEN (LEN)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .pipe        (pipe),
        .issue_valid (v6_valid_q[ISSUE]),
        .issue_enable(gate.enable[b]),
        .issue_index (index_q[INDEX_STAGES-1]),
        .compare_key (compare_key),
        .sub0_port   (v6_bank_port[2*b]),
        .sub1_port   (v6_bank_port[2*b+1]),
        .stash       (v6_stash[b]),
        .hit         (bank_hit[b]),
        .data        (bank_nh[b])
    );
  end

  // Longest hit of each group, from the banks' own registers
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_longest[group] = '0;
      for (int b = group * GROUP_SIZE; b < (group + 1) * GROUP_SIZE; b++) begin
        if (bank_hit[b]) begin
          group_longest[group] = '{
              hit: 1'b1,
              len: LEN_W'(V6_BANK_FIRST_LEN + b),
              nh: bank_nh[b]
          };
        end
      end
    end
  end

  // One candidate carried to the resolve stage. Every hit already carried is
  // longer than the group that becomes ready, so it keeps its place.
  always_comb begin
    for (int stage = CARRY_FIRST; stage <= RESOLVE; stage++) begin
      carry_merged[stage] = carry_q[stage];
      for (int group = 0; group < GROUPS; group++) begin
        if (stage == group_ready(group) && !carry_q[stage].hit) begin
          carry_merged[stage] = group_longest[group];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = CARRY_FIRST; stage <= RESOLVE; stage++) begin
        carry_q[stage] <= '0;
      end
    end else if (pipe.advance) begin
      carry_q[CARRY_FIRST] <= link_longest;
      for (int stage = CARRY_FIRST + 1; stage <= RESOLVE; stage++) begin
        carry_q[stage] <= carry_merged[stage-1];
      end
    end
  end

  assign cand.cand = carry_merged[RESOLVE];

endmodule
