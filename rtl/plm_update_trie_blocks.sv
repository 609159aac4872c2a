// Allocation and release steps of a copy-on-write change in plm_update_trie.
// A change needs up to one new bucket, one edited child array, one one-node
// array per level below it and a PL1 node. plm_update_trie walks the steps
// through its pending mask, and this unit picks the lowest pending step that
// the current phase needs, forms its allocator request and keeps the
// addresses of the new blocks.
module plm_update_trie_blocks
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    localparam int unsigned LEVELS = DUAL_STACK ? PART_LEVELS : 2,
    localparam int unsigned LEVEL_W = $clog2(LEVELS),
    localparam int unsigned STEPS = LEVELS + 2,
    localparam int unsigned ENTRY_W = BUCKET_ENTRY_W,
    localparam int unsigned CHILD_W = $clog2(EXT_BM_W + 1)
) (
    input  logic                    clk,
    input  logic                    advance,
    input  logic                    alloc_phase,
    input  logic                    chain_phase,
    input  logic                    free_phase,
    input  logic                    rollback_phase,
    input  logic  [      STEPS-1:0] pending,
    input  logic  [      STEPS-1:0] allocated,
    input  logic                    insert,
    input  logic                    part2,
    input  logic                    structural,
    input  logic  [    LEVEL_W-1:0] top_level,
    input  logic  [    LEVEL_W-1:0] target_level,
    input  logic  [ RAM_CODE_W-1:0] level_rams     [LEVELS],
    input  logic                    bucket_new,
    input  logic  [    ENTRY_W-1:0] new_words,
    input  logic                    bucket_old,
    input  logic  [    ENTRY_W-1:0] old_words,
    input  logic  [  RES_PTR_W-1:0] old_bucket_ptr,
    input  logic                    array_edit,
    input  logic  [    CHILD_W-1:0] array_count,
    input  logic  [    CHILD_W-1:0] old_array_count,
    input  node_t                   node           [LEVELS],
    input  logic  [CHILD_PTR_W-1:0] old_pl1_addr,
    output logic  [      STEPS-1:0] active_step,
    output logic                    steps_left,
    output logic  [    LEVEL_W-1:0] active_level,
    output logic                    link_bucket,
    output logic                    link_child,
    output logic  [    LEVEL_W-1:0] link_parent,
    output logic  [  RES_PTR_W-1:0] bucket_ptr,
    output logic  [CHILD_PTR_W-1:0] array_ptr,
    output logic  [CHILD_PTR_W-1:0] chain_ptr      [LEVELS],
    output logic  [  PL1_PTR_W-1:0] pl1_addr,
    output logic                    alloc_want,
    output logic  [ RAM_CODE_W-1:0] alloc_ram,
    output logic  [    CLASS_W-1:0] alloc_class,
    output logic                    alloc_reserve,
    input  logic                    alloc_finish,
    input  logic                    alloc_ok,
    input  logic  [  RES_PTR_W-1:0] alloc_addr,
    output logic                    free_want,
    output logic                    free_immediate,
    output logic  [ RAM_CODE_W-1:0] free_ram,
    output logic  [    CLASS_W-1:0] free_class,
    output logic  [  RES_PTR_W-1:0] free_addr
);

  // Steps: bucket, edited array, one-node arrays of levels 1 and deeper, PL1
  // node
  localparam int unsigned STEP_BUCKET = 0;
  localparam int unsigned STEP_ARRAY = 1;
  localparam int unsigned STEP_PL1 = LEVELS + 1;

  // Smallest power-of-two class that holds n words or nodes
  function automatic logic [CLASS_W-1:0] block_class(logic [ENTRY_W-1:0] size);
    if (size <= 1) return CLASS_W'(0);
    else if (size <= 2) return CLASS_W'(1);
    else if (size <= 4) return CLASS_W'(2);
    else if (size <= 8) return CLASS_W'(3);
    else if (size <= 16) return CLASS_W'(4);
    else return CLASS_W'(5);
  endfunction

  logic                   insert_chain;
  logic                   remove_chain;
  logic [      STEPS-1:0] alloc_need;
  logic [      STEPS-1:0] free_need;
  logic [      STEPS-1:0] chain_need;
  logic [      STEPS-1:0] active;
  logic [    LEVEL_W-1:0] step_level;
  logic [  RES_PTR_W-1:0] bucket_ptr_q;
  logic [CHILD_PTR_W-1:0] array_ptr_q;
  logic [CHILD_PTR_W-1:0] chain_ptr_q  [LEVELS];
  logic [  PL1_PTR_W-1:0] pl1_addr_q;

  assign insert_chain = insert && structural;
  assign remove_chain = !insert && structural;

  // Steps needed by each phase. A step that is not needed costs no cycle.
  always_comb begin
    alloc_need = '0;
    free_need = '0;
    chain_need = '0;
    alloc_need[STEP_BUCKET] = bucket_new;
    alloc_need[STEP_ARRAY] = array_edit && array_count != '0;
    alloc_need[STEP_PL1] = insert_chain && top_level == '0 && !part2;
    free_need[STEP_BUCKET] = bucket_old;
    free_need[STEP_ARRAY] = array_edit && old_array_count != '0;
    free_need[STEP_PL1] = remove_chain && top_level == '0 && !part2;
    chain_need[0] = alloc_need[STEP_PL1];
    for (int j = 1; j < LEVELS; j++) begin
      alloc_need[j+1] = insert_chain && LEVEL_W'(j) > top_level && LEVEL_W'(j) <= target_level;
      free_need[j+1]  = remove_chain && LEVEL_W'(j) > top_level && LEVEL_W'(j) <= target_level;
      chain_need[j]   = alloc_need[j+1];
    end

    if (alloc_phase) active = pending & alloc_need;
    else if (chain_phase) active = pending & chain_need;
    else if (free_phase) active = pending & free_need;
    else if (rollback_phase) active = pending & allocated;
    else active = '0;

    // Chain writes take bit j for level j, allocations and releases take
    // bit j + 1 for the one-node array of level j
    active_step  = '0;
    active_level = '0;
    step_level   = '0;
    for (int j = STEPS - 1; j >= 0; j--) begin
      if (active[j]) begin
        active_step = STEPS'(1) << j;
        if (j < LEVELS) active_level = LEVEL_W'(j);
        if (j > 0 && j <= LEVELS) step_level = LEVEL_W'(j - 1);
      end
    end
  end

  assign steps_left = active != '0;

  // Node that takes the new block: the target for a bucket, otherwise the
  // parent of the array. A PL1 node hangs off the segment root instead.
  assign link_bucket = active_step[STEP_BUCKET];
  assign link_child = !active_step[STEP_BUCKET] && !active_step[STEP_PL1];
  assign link_parent = active_step[STEP_ARRAY] ? top_level - LEVEL_W'(1) : step_level - LEVEL_W'(1);

  // New blocks
  always_ff @(posedge clk) begin
    if (advance && alloc_phase && alloc_finish && alloc_ok) begin
      if (active_step[STEP_BUCKET]) bucket_ptr_q <= alloc_addr;
      else if (active_step[STEP_ARRAY]) array_ptr_q <= CHILD_PTR_W'(alloc_addr);
      else if (active_step[STEP_PL1]) pl1_addr_q <= PL1_PTR_W'(alloc_addr);
      else chain_ptr_q[step_level] <= CHILD_PTR_W'(alloc_addr);
    end
  end

  assign bucket_ptr = bucket_ptr_q;
  assign array_ptr  = array_ptr_q;
  assign chain_ptr  = chain_ptr_q;
  assign pl1_addr   = pl1_addr_q;

  // Allocations, one per step
  always_comb begin
    alloc_want    = steps_left && alloc_phase;
    alloc_ram     = RAM_RESULT;
    alloc_class   = '0;
    alloc_reserve = !insert;
    if (active_step[STEP_BUCKET]) begin
      alloc_class = block_class(new_words);
    end else if (active_step[STEP_ARRAY]) begin
      alloc_ram   = level_rams[top_level];
      alloc_class = block_class(ENTRY_W'(array_count));
    end else if (active_step[STEP_PL1]) begin
      alloc_ram = RAM_PL1;
    end else begin
      alloc_ram = level_rams[step_level];
    end
  end

  // Releases, one per step: old blocks after the publish, or the new ones
  // after a failure
  always_comb begin
    free_want      = steps_left && (free_phase || rollback_phase);
    free_immediate = rollback_phase;
    free_ram       = RAM_RESULT;
    free_class     = '0;
    free_addr      = '0;
    if (rollback_phase) begin
      if (active_step[STEP_BUCKET]) begin
        free_class = block_class(new_words);
        free_addr  = bucket_ptr_q;
      end else if (active_step[STEP_ARRAY]) begin
        free_ram   = level_rams[top_level];
        free_class = block_class(ENTRY_W'(array_count));
        free_addr  = RES_PTR_W'(array_ptr_q);
      end else if (active_step[STEP_PL1]) begin
        free_ram  = RAM_PL1;
        free_addr = RES_PTR_W'(pl1_addr_q);
      end else begin
        free_ram  = level_rams[step_level];
        free_addr = RES_PTR_W'(chain_ptr_q[step_level]);
      end
    end else begin
      if (active_step[STEP_BUCKET]) begin
        free_class = block_class(old_words);
        free_addr  = old_bucket_ptr;
      end else if (active_step[STEP_ARRAY]) begin
        free_ram   = level_rams[top_level];
        free_class = block_class(ENTRY_W'(old_array_count));
        free_addr  = RES_PTR_W'(node[top_level-LEVEL_W'(1)].child_ptr);
      end else if (active_step[STEP_PL1]) begin
        free_ram  = RAM_PL1;
        free_addr = RES_PTR_W'(old_pl1_addr);
      end else begin
        free_ram  = level_rams[step_level];
        free_addr = RES_PTR_W'(node[step_level-LEVEL_W'(1)].child_ptr);
      end
    end
  end

endmodule
