// plm_hash_bank with flat ports, for place and route of one long bank
module plm_pnr_hash_bank
  import plm_pkg::*;
#(
    parameter  int unsigned KEY_BITS    = V6_BANK_KEY_W,
    parameter  int unsigned DATA_BITS   = NH_W,
    parameter  int unsigned BUCKETS     = 256,
    parameter  int unsigned ISSUE_STAGE = 9,
    localparam int unsigned ADDR_W      = $clog2(BUCKETS),
    localparam int unsigned BUCKET_W    = BUCKET_WAYS * (1 + KEY_BITS + DATA_BITS)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 output_ready,
    input  logic                                 advance,
    input  logic [            1:0]               phase,
    input  logic                                 init_busy,
    input  logic                                 issue_valid,
    input  logic                                 issue_enable,
    input  logic [            1:0][  ADDR_W-1:0] issue_index,
    input  logic [   KEY_BITS-1:0]               compare_key,
    output logic [            1:0]               sub_slot,
    input  logic [            1:0]               sub_req,
    input  logic [            1:0]               sub_write,
    input  logic [            1:0][  ADDR_W-1:0] sub_addr,
    input  logic [            1:0][BUCKET_W-1:0] sub_wdata,
    output logic [            1:0]               sub_rvalid,
    output logic [            1:0][BUCKET_W-1:0] sub_rdata,
    input  logic [   KEY_BITS-1:0]               stash_query_key,
    output logic                                 stash_query_valid,
    output logic                                 stash_query_hit,
    output logic [STASH_IDX_W-1:0]               stash_query_index,
    output logic [  DATA_BITS-1:0]               stash_query_data,
    output logic                                 stash_free_found,
    output logic [STASH_IDX_W-1:0]               stash_free_index,
    output logic [  STASH_IDX_W:0]               stash_used,
    input  logic                                 stash_write,
    input  logic [STASH_IDX_W-1:0]               stash_write_index,
    input  logic                                 stash_write_valid,
    input  logic [   KEY_BITS-1:0]               stash_write_key,
    input  logic [  DATA_BITS-1:0]               stash_write_data,
    output logic                                 hit,
    output logic [  DATA_BITS-1:0]               data
);

  plm_pipe_if pipe ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(BUCKET_W)
  ) sub_port[2] ();
  plm_stash_if #(
      .KEY_BITS (KEY_BITS),
      .DATA_BITS(DATA_BITS)
  ) stash ();

  assign pipe.output_ready = output_ready;
  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;

  for (genvar s = 0; s < 2; s++) begin : g_sub
    assign sub_slot[s] = sub_port[s].slot;
    assign sub_port[s].req = sub_req[s];
    assign sub_port[s].write = sub_write[s];
    assign sub_port[s].addr = sub_addr[s];
    assign sub_port[s].wdata = sub_wdata[s];
    assign sub_rvalid[s] = sub_port[s].rvalid;
    assign sub_rdata[s] = sub_port[s].rdata;
  end

  assign stash.query_key = stash_query_key;
  assign stash_query_valid = stash.query_valid;
  assign stash_query_hit = stash.query_hit;
  assign stash_query_index = stash.query_index;
  assign stash_query_data = stash.query_data;
  assign stash_free_found = stash.free_found;
  assign stash_free_index = stash.free_index;
  assign stash_used = stash.used;
  assign stash.write = stash_write;
  assign stash.write_index = stash_write_index;
  assign stash.write_valid = stash_write_valid;
  assign stash.write_key = stash_write_key;
  assign stash.write_data = stash_write_data;

  plm_hash_bank #(
      .KEY_BITS   (KEY_BITS),
      .DATA_BITS  (DATA_BITS),
      .BUCKETS    (BUCKETS),
      .ISSUE_STAGE(ISSUE_STAGE)
  ) u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .issue_valid (issue_valid),
      .issue_enable(issue_enable),
      .issue_index (issue_index),
      .compare_key (compare_key),
      .sub0_port   (sub_port[0]),
      .sub1_port   (sub_port[1]),
      .stash       (stash),
      .hit         (hit),
      .data        (data)
  );

endmodule
