// Stand-in for plm_hash_bank in the probe runs, which take the probe's own
// stages and leave the banks to the hash_bank runs. The lookup inputs end in
// registers and hit and data start at registers, so the bank's RAMs, compare
// and select are left out. The slot ports and the stash are not served.
module plm_hash_bank
  import plm_pkg::*;
#(
    parameter  int unsigned KEY_BITS    = V4_KEY_W,
    parameter  int unsigned DATA_BITS   = NH_W,
    parameter  int unsigned BUCKETS     = 512,
    parameter  int unsigned ISSUE_STAGE = 6,
    parameter  int unsigned PREFIX_LEN  = KEY_BITS,
    localparam int unsigned ADDR_W      = $clog2(BUCKETS)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
           plm_pipe_if.stage                             pipe,
    input  logic                                         issue_valid,
    input  logic                                         issue_enable,
    input  logic             [          1:0][ADDR_W-1:0] issue_index,
    input  logic             [ KEY_BITS-1:0]             compare_key,
           plm_mem_if.ram                                sub0_port,
           plm_mem_if.ram                                sub1_port,
           plm_stash_if.bank                             stash,
    output logic                                         hit,
    output logic             [DATA_BITS-1:0]             data
);

  logic                             read_q;
  logic [          1:0][ADDR_W-1:0] index_q;
  logic [ KEY_BITS-1:0]             key_q;
  logic                             hit_q;
  logic [DATA_BITS-1:0]             data_q;

  // Every key bit lands in some data bit, so that no register of the probe
  // that feeds the bank is removed as unloaded
  function automatic logic [DATA_BITS-1:0] fold(input logic [KEY_BITS-1:0] key);
    logic [DATA_BITS-1:0] folded;
    folded = '0;
    for (int i = 0; i < KEY_BITS; i++) folded[i%DATA_BITS] ^= key[i];
    return folded;
  endfunction

  // Issue and compare inputs
  always_ff @(posedge clk) begin
    if (!rst_n) read_q <= 1'b0;
    else if (pipe.advance) read_q <= issue_valid && issue_enable;
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      index_q <= issue_index;
      key_q   <= compare_key;
    end
  end

  // Answer
  always_ff @(posedge clk) begin
    if (!rst_n) hit_q <= 1'b0;
    else if (pipe.advance) hit_q <= read_q && ^index_q;
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) data_q <= fold(key_q);
  end

  assign hit               = hit_q;
  assign data              = data_q;

  // Slot ports and stash
  assign sub0_port.slot    = 1'b0;
  assign sub0_port.rvalid  = 1'b0;
  assign sub0_port.rdata   = '0;
  assign sub1_port.slot    = 1'b0;
  assign sub1_port.rvalid  = 1'b0;
  assign sub1_port.rdata   = '0;
  assign stash.query_valid = 1'b0;
  assign stash.query_hit   = 1'b0;
  assign stash.query_index = '0;
  assign stash.query_data  = '0;
  assign stash.free_found  = 1'b0;
  assign stash.free_index  = '0;
  assign stash.used        = '0;

endmodule
