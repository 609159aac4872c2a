// Trie path of one route command. We walk from the segment root (or the QL1
// node in part two) down to the target node, then either change one result
// word in place or plan a copy-on-write change: the new bucket, the edited
// child array and any chain of new one-node arrays are filled off to the
// side, made visible by one publish write, and the old blocks are freed.
// The bitmap counts and the plan are worked out in plm_update_trie_plan, and
// plm_update_trie_blocks allocates and releases the blocks.
module plm_update_trie
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    localparam int unsigned ACCESS_RAMS = DS_POOLS + 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 advance,
    input  logic                                 start,
    input  logic             [              2:0] start_opcode,
    input  logic                                 start_family,
    input  logic             [        LEN_W-1:0] start_len,
    input  logic             [        KEY_W-1:0] start_key,
    input  logic             [         NH_W-1:0] start_nh,
    input  logic             [  CHILD_PTR_W-1:0] start_ql1_ptr,
    output logic                                 finish,
    output status_e                              finish_status,
    output logic                                 finish_ql1_empty,
    output logic                                 want_valid,
    output logic             [  ACCESS_RAMS-1:0] want_ram,
    output logic                                 want_write,
    output logic             [    RES_PTR_W-1:0] want_addr,
    output logic             [       NODE_W-1:0] want_wdata,
    input  logic                                 access_done,
    input  logic             [       NODE_W-1:0] mem_rdata,
    output logic                                 alloc_want,
    output logic             [   RAM_CODE_W-1:0] alloc_ram,
    output logic             [      CLASS_W-1:0] alloc_class,
    output logic                                 alloc_reserve,
    input  logic                                 alloc_finish,
    input  logic                                 alloc_ok,
    input  logic             [    RES_PTR_W-1:0] alloc_addr,
    output logic                                 free_want,
    output logic                                 free_immediate,
    output logic             [   RAM_CODE_W-1:0] free_ram,
    output logic             [      CLASS_W-1:0] free_class,
    output logic             [    RES_PTR_W-1:0] free_addr,
    input  logic                                 free_finish,
    output logic                                 bank_want,
    output logic             [              1:0] bank_opcode,
    input  logic                                 bank_finish,
    input  logic                                 bank_found,
    input  logic                                 bank_full
);

  localparam int unsigned LEVELS = DUAL_STACK ? PART_LEVELS : 2;
  localparam int unsigned LEVEL_W = $clog2(LEVELS);
  localparam int unsigned ENTRY_W = BUCKET_ENTRY_W;
  localparam int unsigned STEP_W = BUCKET_WORD_W;
  localparam int unsigned POS_W = $clog2(INT_BM_W);
  localparam int unsigned CHILD_W = $clog2(EXT_BM_W + 1);
  localparam int unsigned ROOT_SEL = DS_POOLS;

  // Bucket, edited array, one-node arrays of levels 1 and deeper, PL1 node
  localparam int unsigned STEPS = LEVELS + 2;

  localparam logic [1:0] BANK_FIND = 2'd0;
  localparam logic [1:0] BANK_PLACE = 2'd1;
  localparam logic [1:0] BANK_REMOVE = 2'd2;

  typedef enum logic [4:0] {
    T_IDLE,
    T_ROOT_READ,
    T_NODE_READ,
    T_NODE_STEP,
    T_NODE_COUNT,
    T_NODE_EVAL,
    T_FIND,
    T_WORD_ADDR,
    T_WORD_READ,
    T_WORD_UPDATE,
    T_WORD_WRITE,
    T_PLAN,
    T_ALLOC,
    T_BUCKET_READ,
    T_BUCKET_WRITE,
    T_ARRAY_COPY,
    T_CHAIN_WRITE,
    T_PLACE,
    T_PUBLISH,
    T_REMOVE,
    T_FREE,
    T_ROLLBACK,
    T_DONE
  } state_e;

  // Node RAM of a level in part one (PL1 to PL4) or part two (QL1 to QL4)
  function automatic logic [RAM_CODE_W-1:0] level_ram(logic part2, logic [LEVEL_W-1:0] level);
    if (part2) return RAM_QL1 + RAM_CODE_W'(level);
    unique case (2'(level))
      2'd0:    return RAM_PL1;
      2'd1:    return RAM_PL2;
      2'd2:    return RAM_PL3;
      default: return RAM_PL4;
    endcase
  endfunction

  function automatic logic [ACCESS_RAMS-1:0] ram_select(logic [RAM_CODE_W-1:0] code);
    return ACCESS_RAMS'(1) << code;
  endfunction

  // Command
  logic     [            2:0] opcode_q;
  logic                       family_q;
  logic                       part2_q;
  logic                       long_q;
  logic     [   SEG_BITS-1:0] segment_q;
  logic     [       NH_W-1:0] nh_q;
  logic     [    LEVEL_W-1:0] target_q;
  logic     [      POS_W-1:0] pos_q;
  logic     [     STRIDE-1:0] nibble_q       [LEVELS];
  status_e                    status_q;
  state_e                     state_q;

  // Decode
  logic                       decode_v6;
  logic                       decode_part2;
  logic                       decode_long;
  logic     [    LEVEL_W-1:0] decode_level;
  logic     [      POS_W-1:0] decode_pos;
  logic     [     STRIDE-1:0] decode_nibble  [LEVELS];

  // Path, one entry per level
  logic     [    LEVEL_W-1:0] walk_q;
  node_t                      node_q         [LEVELS];
  logic     [     LEVELS-1:0] present_q;
  logic     [CHILD_PTR_W-1:0] addr_q         [LEVELS];
  logic     [     STRIDE-1:0] rank_q         [LEVELS];
  logic     [    CHILD_W-1:0] count_q        [LEVELS];
  logic     [CHILD_PTR_W-1:0] read_addr;
  node_t                      target;
  logic                       target_present;

  logic     [    ENTRY_W-1:0] int_count_q;
  logic     [    ENTRY_W-1:0] hash_count_q;
  logic     [    ENTRY_W-1:0] int_rank_q;
  logic     [    ENTRY_W-1:0] hash_rank_q;
  logic                       bit_set_q;
  logic     [    ENTRY_W-1:0] entry_q;
  logic     [    ENTRY_W-1:0] old_entries_q;
  logic     [  RES_PTR_W-1:0] word_addr_q;
  logic     [   RESULT_W-1:0] word_q;
  logic     [   RESULT_W-1:0] word_updated;
  logic     [       NH_W-1:0] word_entry;

  // Plan
  logic                       plan_q;
  logic     [    ENTRY_W-1:0] new_entries_q;
  logic                       bucket_new_q;
  logic                       structural_q;
  logic     [    LEVEL_W-1:0] top_q;
  logic                       array_edit_q;
  logic     [    CHILD_W-1:0] array_count_q;
  logic                       publish_root_q;
  logic     [    LEVEL_W-1:0] publish_level_q;
  node_t                      new_node_q     [LEVELS];
  logic     [      STEPS-1:0] allocated_q;
  logic     [      STEPS-1:0] pending_q;
  logic     [     STEP_W-1:0] step_q;
  logic                       copy_loaded_q;
  node_t                      copy_node_q;
  logic                       place_done_q;
  logic                       place_full_q;

  logic                       plan_insert;
  logic     [     STRIDE-1:0] walk_rank;
  logic     [    CHILD_W-1:0] walk_children;
  logic     [    ENTRY_W-1:0] int_count;
  logic     [    ENTRY_W-1:0] hash_count;
  logic     [    ENTRY_W-1:0] int_rank;
  logic     [    ENTRY_W-1:0] hash_rank;
  logic     [    ENTRY_W-1:0] plan_new_entries;
  logic                       plan_bucket_new;
  logic                       plan_structural;
  logic     [    LEVEL_W-1:0] plan_top;
  logic                       plan_array_edit;
  logic     [    CHILD_W-1:0] plan_array_count;
  logic                       plan_publish_root;
  logic     [    LEVEL_W-1:0] plan_publish_level;
  node_t                      plan_node      [LEVELS];

  // Blocks
  logic     [ RAM_CODE_W-1:0] level_rams     [LEVELS];
  logic     [    ENTRY_W-1:0] new_words;
  logic     [    ENTRY_W-1:0] old_words;
  logic     [      STEPS-1:0] active_step;
  logic                       steps_left;
  logic     [    LEVEL_W-1:0] active_level;
  logic                       link_bucket;
  logic                       link_child;
  logic     [    LEVEL_W-1:0] link_parent;
  logic     [  RES_PTR_W-1:0] bucket_ptr;
  logic     [CHILD_PTR_W-1:0] array_ptr;
  logic     [CHILD_PTR_W-1:0] chain_ptr      [LEVELS];
  logic     [  PL1_PTR_W-1:0] pl1_addr;

  // Bucket copy buffer
  logic     [   RESULT_W-1:0] bucket_word;
  logic     [     STEP_W-1:0] bucket_word_index;
  logic                       bucket_writes_left;
  logic     [    CHILD_W-1:0] copy_source;

  // Decode of a trie prefix, or of the hang point of a long one (49 - L for
  // IPv4, 97 - L for IPv6), into its level, bitmap position and nibbles
  always_comb begin
    logic [LEN_W-1:0] depth;
    logic [LEN_W-1:0] below_base;
    logic [      2:0] bits;
    decode_v6 = DUAL_STACK && start_family == 1'(FAMILY_V6);
    decode_part2 = decode_v6 && start_len > LEN_W'(PART2_BASE_LEN);
    decode_long = decode_v6 ? start_len >= LEN_W'(V6_BANK_FIRST_LEN)
        : start_len >= LEN_W'(V4_BANK_FIRST_LEN);
    if (!decode_long) depth = start_len;
    else if (decode_v6) depth = LEN_W'(v6_hang_len(0) + V6_BANK_FIRST_LEN) - start_len;
    else depth = LEN_W'(v4_hang_len(0) + V4_BANK_FIRST_LEN) - start_len;
    below_base = depth - LEN_W'(decode_part2 ? PART2_BASE_LEN : SEG_BITS) - LEN_W'(1);
    decode_level = LEVEL_W'(below_base >> 2);
    bits = 3'(below_base[1:0]) + 3'd1;
    for (int i = 0; i < LEVELS; i++) begin
      decode_nibble[i] = decode_part2 ? start_key[KEY_W-1-PART2_BASE_LEN-STRIDE*i-:STRIDE]
          : start_key[KEY_W-1-SEG_BITS-STRIDE*i-:STRIDE];
    end
    decode_pos = POS_W'((5'd1 << bits) - 5'd2 + 5'(decode_nibble[decode_level] >> (3'd4 - bits)));
  end

  // Outputs
  assign finish = state_q == T_DONE;
  assign finish_status = status_q;

  // The QL1 node was published with no bit left, so the root entry may go
  assign finish_ql1_empty = part2_q && plan_q && !publish_root_q && publish_level_q == '0
      && new_node_q[0].int_bm == '0 && new_node_q[0].hash_bm == '0 && new_node_q[0].ext_bm == '0;

  // Target node, all zero when missing
  assign target_present = present_q[target_q];
  assign target = target_present ? node_q[target_q] : '0;

  // Child read address of the walk
  assign read_addr = walk_q == '0 ? addr_q[0]
      : node_q[walk_q-LEVEL_W'(1)].child_ptr + CHILD_PTR_W'(rank_q[walk_q]);

  // In-place result word
  assign word_entry = result_lane(word_q, ENTRY_LANE[entry_q]);

  always_comb begin
    logic [NH_W-1:0] value;
    if (opcode_q == OP_MODIFY) value = nh_q;
    else if (opcode_q == OP_INSERT) value = word_entry + NH_W'(1);
    else value = word_entry - NH_W'(1);
    word_updated = word_q;
    for (int lane = 0; lane < RESULT_LANES; lane++) begin
      if (ENTRY_LANE[entry_q] == RESULT_LANE_W'(lane)) word_updated[lane*NH_W+:NH_W] = value;
    end
  end

  // Child array copy source, one behind or ahead of the edited child
  always_comb begin
    if (step_q < STEP_W'(rank_q[top_q])) copy_source = CHILD_W'(step_q);
    else if (plan_insert) copy_source = CHILD_W'(step_q - STEP_W'(1));
    else copy_source = CHILD_W'(step_q + STEP_W'(1));
  end

  // Counts and plan
  assign plan_insert = opcode_q == OP_INSERT;

  plm_update_trie_plan #(
      .DUAL_STACK(DUAL_STACK)
  ) u_plan (
      .insert        (plan_insert),
      .long_prefix   (long_q),
      .part2         (part2_q),
      .walk_level    (walk_q),
      .target_level  (target_q),
      .pos           (pos_q),
      .nibble        (nibble_q),
      .node          (node_q),
      .present       (present_q),
      .children      (count_q),
      .target        (target),
      .target_present(target_present),
      .old_entries   (old_entries_q),
      .walk_rank     (walk_rank),
      .walk_children (walk_children),
      .int_count     (int_count),
      .hash_count    (hash_count),
      .int_rank      (int_rank),
      .hash_rank     (hash_rank),
      .new_entries   (plan_new_entries),
      .bucket_new    (plan_bucket_new),
      .structural    (plan_structural),
      .top_level     (plan_top),
      .array_edit    (plan_array_edit),
      .array_count   (plan_array_count),
      .publish_root  (plan_publish_root),
      .publish_level (plan_publish_level),
      .new_node      (plan_node)
  );

  // Allocation and release steps
  always_comb begin
    for (int j = 0; j < LEVELS; j++) level_rams[j] = level_ram(part2_q, LEVEL_W'(j));
  end

  assign new_words = ENTRY_W'(BUCKET_WORDS[new_entries_q]);
  assign old_words = ENTRY_W'(BUCKET_WORDS[old_entries_q]);

  plm_update_trie_blocks #(
      .DUAL_STACK(DUAL_STACK)
  ) u_blocks (
      .clk            (clk),
      .advance        (advance),
      .alloc_phase    (state_q == T_ALLOC),
      .chain_phase    (state_q == T_CHAIN_WRITE),
      .free_phase     (state_q == T_FREE),
      .rollback_phase (state_q == T_ROLLBACK),
      .pending        (pending_q),
      .allocated      (allocated_q),
      .insert         (plan_insert),
      .part2          (part2_q),
      .structural     (structural_q),
      .top_level      (top_q),
      .target_level   (target_q),
      .level_rams     (level_rams),
      .bucket_new     (bucket_new_q),
      .new_words      (new_words),
      .bucket_old     (target_present && old_entries_q != '0),
      .old_words      (old_words),
      .old_bucket_ptr (target.result_ptr),
      .array_edit     (array_edit_q),
      .array_count    (array_count_q),
      .old_array_count(count_q[top_q]),
      .node           (node_q),
      .old_pl1_addr   (addr_q[0]),
      .active_step    (active_step),
      .steps_left     (steps_left),
      .active_level   (active_level),
      .link_bucket    (link_bucket),
      .link_child     (link_child),
      .link_parent    (link_parent),
      .bucket_ptr     (bucket_ptr),
      .array_ptr      (array_ptr),
      .chain_ptr      (chain_ptr),
      .pl1_addr       (pl1_addr),
      .alloc_want     (alloc_want),
      .alloc_ram      (alloc_ram),
      .alloc_class    (alloc_class),
      .alloc_reserve  (alloc_reserve),
      .alloc_finish   (alloc_finish),
      .alloc_ok       (alloc_ok),
      .alloc_addr     (alloc_addr),
      .free_want      (free_want),
      .free_immediate (free_immediate),
      .free_ram       (free_ram),
      .free_class     (free_class),
      .free_addr      (free_addr)
  );

  assign bucket_writes_left = bucket_new_q && ENTRY_W'(step_q) < new_words;

  // Memory access wanted by the current state
  always_comb begin
    want_valid = 1'b0;
    want_ram   = ram_select(RAM_CODE_W'(ROOT_SEL));
    want_write = 1'b0;
    want_addr  = '0;
    want_wdata = '0;
    unique case (state_q)
      T_ROOT_READ: begin
        want_valid = 1'b1;
        want_addr  = RES_PTR_W'({family_q && DUAL_STACK, segment_q});
      end
      T_NODE_READ: begin
        want_valid = 1'b1;
        want_ram   = ram_select(level_rams[walk_q]);
        want_addr  = RES_PTR_W'(read_addr);
      end
      T_WORD_READ: begin
        want_valid = 1'b1;
        want_ram   = ram_select(RAM_RESULT);
        want_addr  = word_addr_q;
      end
      T_WORD_WRITE: begin
        want_valid = 1'b1;
        want_ram   = ram_select(RAM_RESULT);
        want_write = 1'b1;
        want_addr  = word_addr_q;
        want_wdata = NODE_W'(word_q);
      end
      T_BUCKET_READ: begin
        want_valid = bucket_new_q && ENTRY_W'(step_q) < old_words;
        want_ram   = ram_select(RAM_RESULT);
        want_addr  = target.result_ptr + RES_PTR_W'(step_q);
      end
      T_BUCKET_WRITE: begin
        want_valid = bucket_writes_left && bucket_word_index == step_q;
        want_ram   = ram_select(RAM_RESULT);
        want_write = 1'b1;
        want_addr  = bucket_ptr + RES_PTR_W'(step_q);
        want_wdata = NODE_W'(bucket_word);
      end
      T_ARRAY_COPY: begin
        want_valid = array_edit_q && step_q < STEP_W'(array_count_q);
        want_ram   = ram_select(level_rams[top_q]);
        if (plan_insert && STRIDE'(step_q) == rank_q[top_q]) begin
          want_write = 1'b1;
          want_addr  = RES_PTR_W'(array_ptr + CHILD_PTR_W'(step_q));
          want_wdata = new_node_q[top_q];
        end else if (!copy_loaded_q) begin
          want_addr = RES_PTR_W'(node_q[top_q-LEVEL_W'(1)].child_ptr + CHILD_PTR_W'(copy_source));
        end else begin
          want_write = 1'b1;
          want_addr  = RES_PTR_W'(array_ptr + CHILD_PTR_W'(step_q));
          want_wdata = copy_node_q;
        end
      end
      T_CHAIN_WRITE: begin
        want_valid = steps_left;
        want_write = 1'b1;
        want_wdata = new_node_q[active_level];
        if (active_level == '0) begin
          want_ram  = ram_select(RAM_PL1);
          want_addr = RES_PTR_W'(pl1_addr);
        end else begin
          want_ram  = ram_select(level_rams[active_level]);
          want_addr = RES_PTR_W'(chain_ptr[active_level]);
        end
      end
      T_PUBLISH: begin
        want_valid = 1'b1;
        want_write = 1'b1;
        if (publish_root_q) begin
          want_addr = RES_PTR_W'({family_q && DUAL_STACK, segment_q});
          want_wdata = NODE_W'(seg_root_t'{
              valid: plan_insert,
              ptr: plan_insert ? pl1_addr : '0
          });
        end else begin
          want_ram   = ram_select(level_rams[publish_level_q]);
          want_addr  = RES_PTR_W'(addr_q[publish_level_q]);
          want_wdata = new_node_q[publish_level_q];
        end
      end
      default: ;
    endcase
  end

  // Bank requests. The PLACE of a long insert with a clear hash bit runs
  // beside the bucket and array copies, since nothing can reach the new entry
  // before the publish write.
  always_comb begin
    bank_want   = 1'b0;
    bank_opcode = BANK_FIND;
    unique case (state_q)
      T_FIND: bank_want = 1'b1;
      T_REMOVE: begin
        bank_want   = 1'b1;
        bank_opcode = BANK_REMOVE;
      end
      T_BUCKET_READ, T_BUCKET_WRITE, T_ARRAY_COPY, T_CHAIN_WRITE, T_PLACE: begin
        bank_want   = (state_q == T_PLACE || (plan_q && long_q && plan_insert)) && !place_done_q;
        bank_opcode = BANK_PLACE;
      end
      default: ;
    endcase
  end

  plm_update_bucket u_bucket (
      .clk         (clk),
      .fill        (advance && state_q == T_BUCKET_READ && access_done),
      .fill_index  (step_q),
      .fill_word   (mem_rdata[RESULT_W-1:0]),
      .insert      (plan_insert),
      .edit_entry  (entry_q),
      .edit_value  (long_q ? NH_W'(1) : nh_q),
      .new_entries (new_entries_q),
      .word_index  (step_q),
      .word        (bucket_word),
      .word_index_q(bucket_word_index)
  );

  // Command and path registers
  always_ff @(posedge clk) begin
    if (advance) begin
      unique case (state_q)
        T_IDLE: begin
          opcode_q  <= start_opcode;
          family_q  <= start_family;
          part2_q   <= decode_part2;
          long_q    <= decode_long;
          segment_q <= start_key[KEY_W-1-:SEG_BITS];
          nh_q      <= start_nh;
          target_q  <= decode_level;
          pos_q     <= decode_pos;
          nibble_q  <= decode_nibble;
          addr_q[0] <= start_ql1_ptr;
        end

        T_ROOT_READ: begin
          if (access_done) addr_q[0] <= CHILD_PTR_W'(mem_rdata[PL1_PTR_W-1:0]);
        end

        T_NODE_READ: begin
          if (access_done) begin
            node_q[walk_q] <= node_t'(mem_rdata);
            addr_q[walk_q] <= read_addr;
          end
        end

        T_NODE_STEP: begin
          rank_q[walk_q+LEVEL_W'(1)]  <= walk_rank;
          count_q[walk_q+LEVEL_W'(1)] <= walk_children;
        end

        T_NODE_COUNT: begin
          int_count_q  <= int_count;
          hash_count_q <= hash_count;
          int_rank_q   <= int_rank;
          hash_rank_q  <= hash_rank;
          bit_set_q    <= target_present && (long_q ? target.hash_bm[pos_q] : target.int_bm[pos_q]);
        end

        T_NODE_EVAL: begin
          entry_q <= long_q ? int_count_q + hash_rank_q : int_rank_q;
          old_entries_q <= target_present ? int_count_q + hash_count_q : '0;
        end

        T_WORD_ADDR: word_addr_q <= target.result_ptr + RES_PTR_W'(ENTRY_WORD[entry_q]);

        T_WORD_READ: begin
          if (access_done) word_q <= mem_rdata[RESULT_W-1:0];
        end

        T_WORD_UPDATE: word_q <= word_updated;

        T_PLAN: begin
          new_entries_q   <= plan_new_entries;
          bucket_new_q    <= plan_bucket_new;
          structural_q    <= plan_structural;
          top_q           <= plan_top;
          array_edit_q    <= plan_array_edit;
          array_count_q   <= plan_array_count;
          publish_root_q  <= plan_publish_root;
          publish_level_q <= plan_publish_level;
          new_node_q      <= plan_node;
        end

        T_ALLOC: begin
          if (alloc_finish && alloc_ok) begin
            if (link_bucket) new_node_q[target_q].result_ptr <= alloc_addr;
            else if (link_child) new_node_q[link_parent].child_ptr <= CHILD_PTR_W'(alloc_addr);
          end
        end

        T_ARRAY_COPY: begin
          if (access_done && !want_write) copy_node_q <= node_t'(mem_rdata);
        end

        default: ;
      endcase
    end
  end

  // Command state machine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= T_IDLE;
      status_q      <= ST_OK;
      step_q        <= '0;
      walk_q        <= '0;
      copy_loaded_q <= 1'b0;
      plan_q        <= 1'b0;
      present_q     <= '0;
      allocated_q   <= '0;
      pending_q     <= '0;
      place_done_q  <= 1'b0;
      place_full_q  <= 1'b0;
    end else if (advance) begin
      if (bank_finish && bank_opcode == BANK_PLACE) begin
        place_done_q <= 1'b1;
        place_full_q <= bank_full;
      end

      unique case (state_q)
        T_IDLE: begin
          status_q     <= ST_OK;
          plan_q       <= 1'b0;
          present_q    <= '0;
          allocated_q  <= '0;
          place_done_q <= 1'b0;
          walk_q       <= '0;
          if (start) state_q <= decode_part2 ? T_NODE_READ : T_ROOT_READ;
        end

        // Path walk
        T_ROOT_READ: begin
          if (access_done) state_q <= mem_rdata[SEG_ROOT_W-1] ? T_NODE_READ : T_NODE_COUNT;
        end

        T_NODE_READ: begin
          if (access_done) begin
            present_q[walk_q] <= 1'b1;
            state_q <= walk_q == target_q ? T_NODE_COUNT : T_NODE_STEP;
          end
        end

        T_NODE_STEP: begin
          if (node_q[walk_q].ext_bm[nibble_q[walk_q]]) begin
            walk_q  <= walk_q + LEVEL_W'(1);
            state_q <= T_NODE_READ;
          end else begin
            state_q <= T_NODE_COUNT;
          end
        end

        T_NODE_COUNT: state_q <= T_NODE_EVAL;

        T_NODE_EVAL: begin
          unique case (opcode_q)
            OP_INSERT: begin
              if (!bit_set_q) begin
                state_q <= T_PLAN;
              end else if (long_q) begin
                state_q <= T_FIND;
              end else begin
                status_q <= ST_EXISTS;
                state_q  <= T_DONE;
              end
            end
            OP_DELETE: begin
              if (!bit_set_q) begin
                status_q <= ST_NOT_FOUND;
                state_q  <= T_DONE;
              end else begin
                state_q <= long_q ? T_FIND : T_PLAN;
              end
            end
            default: begin
              if (!bit_set_q) begin
                status_q <= ST_NOT_FOUND;
                state_q  <= T_DONE;
              end else begin
                state_q <= T_WORD_ADDR;
              end
            end
          endcase
        end

        T_FIND: begin
          if (bank_finish) begin
            if (bank_found == plan_insert) begin
              status_q <= plan_insert ? ST_EXISTS : ST_NOT_FOUND;
              state_q  <= T_DONE;
            end else begin
              state_q <= T_WORD_ADDR;
            end
          end
        end

        // Single result word changed in place
        T_WORD_ADDR: state_q <= T_WORD_READ;

        T_WORD_READ: begin
          if (access_done) begin
            if (opcode_q == OP_MODIFY) begin
              state_q <= T_WORD_UPDATE;
            end else if (opcode_q == OP_INSERT) begin
              state_q <= T_PLACE;
            end else if (result_lane(mem_rdata[RESULT_W-1:0], ENTRY_LANE[entry_q]) > NH_W'(1)) begin
              state_q <= T_REMOVE;
            end else begin
              state_q <= T_PLAN;
            end
          end
        end

        T_WORD_UPDATE: state_q <= T_WORD_WRITE;

        T_WORD_WRITE: begin
          if (access_done) state_q <= T_DONE;
        end

        // Copy-on-write
        T_PLAN: begin
          plan_q    <= 1'b1;
          pending_q <= '1;
          state_q   <= T_ALLOC;
        end

        // One block per step, the front waits for hold-back to drain first
        T_ALLOC: begin
          if (!steps_left) begin
            step_q  <= '0;
            state_q <= T_BUCKET_READ;
          end else if (alloc_finish) begin
            allocated_q <= allocated_q | (alloc_ok ? active_step : '0);
            pending_q   <= pending_q & ~active_step;
            if (!alloc_ok) begin
              status_q  <= ST_NO_SPACE;
              pending_q <= '1;
              state_q   <= T_ROLLBACK;
            end
          end
        end

        T_BUCKET_READ: begin
          if (!want_valid) begin
            step_q  <= '0;
            state_q <= T_BUCKET_WRITE;
          end else if (access_done) begin
            step_q <= step_q + STEP_W'(1);
          end
        end

        T_BUCKET_WRITE: begin
          if (!bucket_writes_left) begin
            step_q        <= '0;
            copy_loaded_q <= 1'b0;
            state_q       <= T_ARRAY_COPY;
          end else if (access_done) begin
            step_q <= step_q + STEP_W'(1);
          end
        end

        T_ARRAY_COPY: begin
          if (!want_valid) begin
            pending_q <= '1;
            state_q   <= T_CHAIN_WRITE;
          end else if (access_done) begin
            if (want_write) begin
              copy_loaded_q <= 1'b0;
              step_q        <= step_q + STEP_W'(1);
            end else begin
              copy_loaded_q <= 1'b1;
            end
          end
        end

        // New PL1 node and new one-node arrays below it
        T_CHAIN_WRITE: begin
          if (!steps_left) state_q <= long_q && plan_insert ? T_PLACE : T_PUBLISH;
          else if (access_done) pending_q <= pending_q & ~active_step;
        end

        // Bank entry goes in before the hash bit or count that leads to it
        T_PLACE: begin
          if (place_done_q) begin
            if (place_full_q) begin
              status_q  <= ST_BANK_FULL;
              pending_q <= '1;
              state_q   <= plan_q ? T_ROLLBACK : T_DONE;
            end else begin
              state_q <= plan_q ? T_PUBLISH : T_WORD_UPDATE;
            end
          end
        end

        T_PUBLISH: begin
          if (access_done) begin
            pending_q <= '1;
            state_q   <= long_q && !plan_insert ? T_REMOVE : T_FREE;
          end
        end

        // Bank entry goes out after the hash bit or count that led to it
        T_REMOVE: begin
          if (bank_finish) state_q <= plan_q ? T_FREE : T_WORD_UPDATE;
        end

        // Old blocks go through hold-back, rolled-back ones are released at once
        T_FREE, T_ROLLBACK: begin
          if (!steps_left) state_q <= T_DONE;
          else if (free_finish) pending_q <= pending_q & ~active_step;
        end

        T_DONE: state_q <= T_IDLE;

        default: state_q <= T_IDLE;
      endcase
    end
  end

endmodule
