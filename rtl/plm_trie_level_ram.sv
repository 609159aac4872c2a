// One trie level with its node RAM. The RAM serves the update engine through
// the slot port in the level's own slot phase and during the initial clear,
// and serves the lookup read in every other advancing cycle. The node goes
// from the RAM's output registers straight to plm_trie_level, which hands its
// match and child read to the next level LATENCY + LEVEL_EXTRA stages after
// the issue.
module plm_trie_level_ram
  import plm_pkg::*;
#(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned ISSUE = ST_PL1_ISSUE,
    parameter int unsigned BASE_LEN = SEG_BITS,
    parameter int unsigned LATENCY = LAT_PL1
) (
    input logic clk,
    input logic rst_n,
    plm_pipe_if.stage pipe,
    plm_mem_if.ram port,

    // Issue stage
    input logic                     read,
    // verilator lint_off UNUSEDSIGNAL
    // Pointers come at the widest level and each RAM takes its own low bits.
    input logic [  CHILD_PTR_W-1:0] read_addr,
    // verilator lint_on UNUSEDSIGNAL
    input logic [       STRIDE-1:0] nibble,
    input logic                     prior_hit,
    input logic [        LEN_W-1:0] prior_len,
    input logic [    RES_PTR_W-1:0] prior_addr,
    input logic [RESULT_LANE_W-1:0] prior_lane,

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

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                slot;
  logic                en;
  logic  [ ADDR_W-1:0] addr;
  node_t               node;
  logic  [LATENCY-1:0] slot_read;

  // Node RAM
  assign slot = pipe.advance && (pipe.init_busy || pipe.phase == slot_phase(ISSUE));
  assign en   = slot ? port.req : pipe.advance && read;
  assign addr = slot ? ADDR_W'(port.addr) : ADDR_W'(read_addr);

  plm_ram #(
      .DEPTH  (DEPTH),
      .WIDTH  (NODE_W),
      .LATENCY(LATENCY)
  ) u_ram (
      .clk  (clk),
      .rst_n  (rst_n),
      .advance_next(pipe.output_ready),
      .en   (en),
      .write(slot && port.write),
      .addr (addr),
      .wdata(port.wdata),
      .rdata(node)
  );

  // Slot reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) slot_read <= '0;
    else if (pipe.advance) begin
      slot_read[0] <= slot && port.req && !port.write;
      for (int i = 1; i < LATENCY; i++) slot_read[i] <= slot_read[i-1];
    end
  end

  assign port.slot   = slot;
  assign port.rvalid = pipe.advance && slot_read[LATENCY-1];
  assign port.rdata  = node;

  // Walk
  plm_trie_level #(
      .BASE_LEN(BASE_LEN),
      .LATENCY (LATENCY)
  ) u_level (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe      (pipe),
      .read      (read),
      .nibble    (nibble),
      .prior_hit (prior_hit),
      .prior_len (prior_len),
      .prior_addr(prior_addr),
      .prior_lane(prior_lane),
      .node      (node),
      .path_hash (path_hash),
      .child_read(child_read),
      .child_addr(child_addr),
      .match_hit (match_hit),
      .match_len (match_len),
      .match_addr(match_addr),
      .match_lane(match_lane)
  );

endmodule
