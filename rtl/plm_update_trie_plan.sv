// Bitmap counts of the path walk and the plan of a copy-on-write change for
// plm_update_trie. Everything here is combinational, and plm_update_trie
// registers the results in its count and plan states.
module plm_update_trie_plan
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    localparam int unsigned LEVELS = DUAL_STACK ? PART_LEVELS : 2,
    localparam int unsigned LEVEL_W = $clog2(LEVELS),
    localparam int unsigned ENTRY_W = BUCKET_ENTRY_W,
    localparam int unsigned POS_W = $clog2(INT_BM_W),
    localparam int unsigned CHILD_W = $clog2(EXT_BM_W + 1)
) (
    input  logic                insert,
    input  logic                long_prefix,
    input  logic                part2,
    input  logic  [LEVEL_W-1:0] walk_level,
    input  logic  [LEVEL_W-1:0] target_level,
    input  logic  [  POS_W-1:0] pos,
    input  logic  [ STRIDE-1:0] nibble        [LEVELS],
    input  node_t               node          [LEVELS],
    input  logic  [ LEVELS-1:0] present,
    input  logic  [CHILD_W-1:0] children      [LEVELS],
    input  node_t               target,
    input  logic                target_present,
    input  logic  [ENTRY_W-1:0] old_entries,
    output logic  [ STRIDE-1:0] walk_rank,
    output logic  [CHILD_W-1:0] walk_children,
    output logic  [ENTRY_W-1:0] int_count,
    output logic  [ENTRY_W-1:0] hash_count,
    output logic  [ENTRY_W-1:0] int_rank,
    output logic  [ENTRY_W-1:0] hash_rank,
    output logic  [ENTRY_W-1:0] new_entries,
    output logic                bucket_new,
    output logic                structural,
    output logic  [LEVEL_W-1:0] top_level,
    output logic                array_edit,
    output logic  [CHILD_W-1:0] array_count,
    output logic                publish_root,
    output logic  [LEVEL_W-1:0] publish_level,
    output node_t               new_node      [LEVELS]
);

  // Adder tree, kept balanced for the one-cycle count states
  function automatic logic [ENTRY_W-1:0] count_ones(logic [31:0] bits);
    logic [15:0][1:0] pairs;
    logic [ 7:0][2:0] quads;
    logic [ 3:0][3:0] octets;
    logic [ 1:0][4:0] halves;
    for (int i = 0; i < 16; i++) pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    for (int i = 0; i < 8; i++) quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    for (int i = 0; i < 4; i++) octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    for (int i = 0; i < 2; i++) halves[i] = 5'(octets[2*i]) + 5'(octets[2*i+1]);
    return ENTRY_W'(halves[0]) + ENTRY_W'(halves[1]);
  endfunction

  node_t              edited;
  logic  [LEVELS-1:0] removed;

  // Child rank and child count of the node just read
  assign walk_rank = STRIDE'(count_ones(
      32'(node[walk_level].ext_bm) & ((32'd1 << nibble[walk_level]) - 32'd1)
  ));
  assign walk_children = CHILD_W'(count_ones(32'(node[walk_level].ext_bm)));

  // Bucket counts and ranks of the target node
  assign int_count = count_ones(32'(target.int_bm));
  assign hash_count = count_ones(32'(target.hash_bm));
  assign int_rank = count_ones(32'(target.int_bm) & ((32'd1 << pos) - 32'd1));
  assign hash_rank = count_ones(32'(target.hash_bm) & ((32'd1 << pos) - 32'd1));

  // An insert below the deepest existing node creates every node from
  // top_level down to target_level. A delete that empties the target removes
  // it and every parent that it leaves empty, except QL1.
  always_comb begin
    new_entries = insert ? old_entries + ENTRY_W'(1) : old_entries - ENTRY_W'(1);

    edited = target;
    if (long_prefix) edited.hash_bm[pos] = insert;
    else edited.int_bm[pos] = insert;
    edited.result_ptr = '0;

    removed = '0;
    for (int j = 0; j < LEVELS; j++) begin
      if (LEVEL_W'(j) == target_level) begin
        removed[j] = edited.int_bm == '0 && edited.hash_bm == '0 && edited.ext_bm == '0;
      end
    end
    for (int j = LEVELS - 2; j >= 0; j--) begin
      if (LEVEL_W'(j) < target_level) begin
        removed[j] = removed[j+1] && node[j].int_bm == '0 && node[j].hash_bm == '0
            && children[j+1] == CHILD_W'(1);
      end
    end
    if (part2) removed[0] = 1'b0;

    structural = insert ? !target_present : removed[target_level];
    top_level  = target_level;
    for (int j = LEVELS - 1; j >= 0; j--) begin
      if (insert ? !present[j] : removed[j]) top_level = LEVEL_W'(j);
    end

    for (int j = 0; j < LEVELS; j++) begin
      new_node[j] = present[j] ? node[j] : '0;
      if (LEVEL_W'(j) == target_level) begin
        new_node[j] = edited;
      end else if (insert && structural && LEVEL_W'(j) >= top_level
                   && LEVEL_W'(j) < target_level) begin
        new_node[j] = '0;
        new_node[j].ext_bm[nibble[j]] = 1'b1;
      end else if (structural && j + 1 == int'(top_level)) begin
        new_node[j].ext_bm[nibble[j]] = insert;
        new_node[j].child_ptr = '0;
      end
    end
  end

  // Blocks and publish write of the plan
  assign bucket_new = new_entries != '0;
  assign array_edit = structural && top_level != '0;
  assign array_count = insert ? children[top_level] + CHILD_W'(1)
      : children[top_level] - CHILD_W'(1);
  assign publish_root = structural && top_level == '0;
  assign publish_level = structural ? top_level - LEVEL_W'(1) : target_level;

endmodule
