// One stride-4 level of the trie walk. The node sits in the RAM's output
// registers LATENCY stages after the read is issued, and the mask stage uses it
// there to find the deepest internal match, the child bit and the hash bits on
// the key's path and to count the bitmap bits below them in pieces. The add
// stage turns the pieces into the child pointer and the result word and lane.
// The level keeps the deeper of its own match and the one handed down from the
// level above, so the last level holds the deepest match of the whole walk.
module plm_trie_level
  import plm_pkg::*;
#(
    parameter int unsigned BASE_LEN = SEG_BITS,
    parameter int unsigned LATENCY  = 2
) (
    input logic clk,
    input logic rst_n,
    plm_pipe_if.stage pipe,

    // Issue stage
    input logic                     read,
    input logic [       STRIDE-1:0] nibble,
    input logic                     prior_hit,
    input logic [        LEN_W-1:0] prior_len,
    input logic [    RES_PTR_W-1:0] prior_addr,
    input logic [RESULT_LANE_W-1:0] prior_lane,

    // Mask stage, straight from the RAM
    // verilator lint_off UNUSEDSIGNAL
    // The pad bits of a node are always zero and are not looked at.
    input node_t node,
    // verilator lint_on UNUSEDSIGNAL

    // Add stage
    output logic [STRIDE-1:0] path_hash,

    // Issue stage of the next level
    output logic                     child_read,
    output logic [  CHILD_PTR_W-1:0] child_addr,
    output logic                     match_hit,
    output logic [        LEN_W-1:0] match_len,
    output logic [    RES_PTR_W-1:0] match_addr,
    output logic [RESULT_LANE_W-1:0] match_lane
);

  localparam int unsigned LEVEL_W = 1 << STRIDE;
  localparam int unsigned COUNT_W = $clog2(INT_BM_W + 1);
  localparam int unsigned DEPTH_W = $clog2(STRIDE + 1);
  localparam int unsigned HALF_BM_W = EXT_BM_W / 2;

  typedef struct packed {
    logic                     hit;
    logic [LEN_W-1:0]         len;
    logic [RES_PTR_W-1:0]     addr;
    logic [RESULT_LANE_W-1:0] lane;
  } match_t;

  // Bit count as an adder tree, so that no long chain of increments is built
  function automatic logic [COUNT_W-1:0] count_ones(logic [LEVEL_W-1:0] bits);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int unsigned i = 0; i < 8; i++) pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    for (int unsigned i = 0; i < 4; i++) quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    for (int unsigned i = 0; i < 2; i++) octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    return COUNT_W'(octets[0]) + COUNT_W'(octets[1]);
  endfunction

  if (LATENCY < 1) begin : g_latency_error
    $error("plm_trie_level: the node RAM latency must be at least one advance");
  end

  match_t                                prior;

  // Issue to mask stage
  logic   [      LATENCY:1]              wait_read;
  logic   [      LATENCY:1][ STRIDE-1:0] wait_nibble;
  match_t [      LATENCY:1]              wait_prior;

  // Mask stage
  logic                                  mask_read;
  logic   [     STRIDE-1:0]              mask_nibble;
  match_t                                mask_prior;

  logic   [     STRIDE-1:0]              int_hit;
  logic   [     STRIDE-1:0]              hash_hit;
  logic   [     STRIDE-1:0][COUNT_W-1:0] full_count;
  logic   [     STRIDE-1:0][COUNT_W-1:0] below_count;
  logic   [    DEPTH_W-1:0]              depth;
  logic   [     STRIDE-1:0][COUNT_W-1:0] rank_part;
  logic   [   EXT_BM_W-1:0]              ext_below;

  // Add stage
  logic                                  add_hit;
  logic   [    DEPTH_W-1:0]              add_depth;
  logic   [     STRIDE-1:0][COUNT_W-1:0] add_rank_part;
  logic                                  add_child;
  logic   [    COUNT_W-1:0]              add_child_low;
  logic   [    COUNT_W-1:0]              add_child_high;
  logic   [CHILD_PTR_W-1:0]              add_child_ptr;
  logic   [  RES_PTR_W-1:0]              add_result_ptr;
  match_t                                add_prior;

  logic   [ RANK_LOW_W-1:0]              rank_low;
  logic   [RANK_HIGH_W-1:0]              rank_high;
  match_t                                own;
  match_t                                match;

  assign prior = '{hit: prior_hit, len: prior_len, addr: prior_addr, lane: prior_lane};

  assign mask_read = wait_read[LATENCY];
  assign mask_nibble = wait_nibble[LATENCY];
  assign mask_prior = wait_prior[LATENCY];

  // Control flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_read <= '0;
      add_hit <= 1'b0;
      add_child <= 1'b0;
      path_hash <= '0;
      child_read <= 1'b0;
      wait_prior <= '0;
      add_prior <= '0;
      match <= '0;
    end else if (pipe.advance) begin
      wait_read[1] <= read;
      for (int s = 2; s <= LATENCY; s++) wait_read[s] <= wait_read[s-1];
      add_hit <= mask_read && |int_hit;
      add_child <= mask_read && node.ext_bm[mask_nibble];
      path_hash <= mask_read ? hash_hit : '0;
      child_read <= add_child;
      wait_prior[1] <= prior;
      for (int s = 2; s <= LATENCY; s++) wait_prior[s] <= wait_prior[s-1];
      add_prior <= mask_prior;
      match <= add_hit ? own : add_prior;
    end
  end

  // Nibble and counts
  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      wait_nibble[1] <= nibble;
      for (int s = 2; s <= LATENCY; s++) wait_nibble[s] <= wait_nibble[s-1];

      add_depth <= depth;
      add_rank_part <= rank_part;
      add_child_low <= count_ones(LEVEL_W'(ext_below[HALF_BM_W-1:0]));
      add_child_high <= count_ones(LEVEL_W'(ext_below[EXT_BM_W-1:HALF_BM_W]));
      add_child_ptr <= node.child_ptr;
      add_result_ptr <= node.result_ptr;

      child_addr <= add_child_ptr + CHILD_PTR_W'(add_child_low + add_child_high);
    end
  end

  // Path positions, one per prefix length below the node
  for (genvar k = 1; k <= STRIDE; k++) begin : g_length
    localparam int unsigned FIRST = bitmap_pos(k, 0);
    localparam int unsigned WIDTH = 1 << k;

    logic [ STRIDE-1:0] value;
    logic [LEVEL_W-1:0] int_bits;
    logic [LEVEL_W-1:0] hash_bits;
    logic [LEVEL_W-1:0] below;

    assign value = mask_nibble >> (STRIDE - k);

    always_comb begin
      int_bits = '0;
      hash_bits = '0;
      int_bits[WIDTH-1:0] = node.int_bm[FIRST+:WIDTH];
      hash_bits[WIDTH-1:0] = node.hash_bm[FIRST+:WIDTH];
      for (int unsigned i = 0; i < LEVEL_W; i++) below[i] = i < value;
    end

    assign int_hit[k-1] = int_bits[value];
    assign hash_hit[k-1] = hash_bits[value];
    assign full_count[k-1] = count_ones(int_bits);
    assign below_count[k-1] = count_ones(int_bits & below);
  end

  // Deepest internal match
  always_comb begin
    depth = '0;
    for (int unsigned k = 1; k <= STRIDE; k++) begin
      if (int_hit[k-1]) depth = DEPTH_W'(k);
    end
  end

  // Rank pieces, whole lengths above the match and the part below it
  always_comb begin
    for (int unsigned k = 1; k <= STRIDE; k++) begin
      if (DEPTH_W'(k) < depth) rank_part[k-1] = full_count[k-1];
      else if (DEPTH_W'(k) == depth) rank_part[k-1] = below_count[k-1];
      else rank_part[k-1] = '0;
    end
  end

  // Children below the key's nibble
  always_comb begin
    for (int unsigned i = 0; i < EXT_BM_W; i++) ext_below[i] = node.ext_bm[i] && i < mask_nibble;
  end

  // Result entry of the own match
  assign rank_low = RANK_LOW_W'(add_rank_part[0] + add_rank_part[1]);
  assign rank_high = RANK_HIGH_W'(add_rank_part[2] + add_rank_part[3]);

  assign own.hit = add_hit;
  assign own.len = LEN_W'(BASE_LEN) + LEN_W'(add_depth);
  assign own.addr = add_result_ptr + RES_PTR_W'(RANK_WORD[rank_low][rank_high]);
  assign own.lane = RANK_LANE[rank_low][rank_high];

  assign match_hit = match.hit;
  assign match_len = match.len;
  assign match_addr = match.addr;
  assign match_lane = match.lane;

endmodule
