// plm_update_bank with flat ports, for place and route of one bank group
module plm_pnr_update_bank
  import plm_pkg::*;
#(
    parameter  int unsigned GROUP        = GROUP_V6,
    parameter  int unsigned BANKS        = V6_BANKS,
    parameter  int unsigned KEY_BITS     = V6_BANK_KEY_W,
    parameter  int unsigned DATA_BITS    = NH_W,
    parameter  int unsigned BANK_BUCKETS = 256,
    localparam int unsigned PORTS        = 2 * BANKS,
    localparam int unsigned BANK_W       = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned INDEX_W      = $clog2(BANK_BUCKETS),
    localparam int unsigned BUCKET_W     = BUCKET_WAYS * (1 + KEY_BITS + DATA_BITS),
    localparam int unsigned COUNT_W      = $clog2(2 * BUCKET_WAYS * BANK_BUCKETS + 1)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    advance,
    input  logic [            1:0]                  phase,
    input  logic                                    init_busy,
    input  logic                                    op_req,
    input  logic [            1:0]                  op_code,
    input  logic [     BANK_W-1:0]                  op_bank,
    input  logic [   KEY_BITS-1:0]                  op_key,
    input  logic [  DATA_BITS-1:0]                  op_data,
    output logic                                    op_done,
    output logic                                    op_found,
    output logic [  DATA_BITS-1:0]                  op_found_data,
    output logic                                    op_full,
    output logic [      PORTS-1:0]                  port_req,
    output logic [            1:0]                  sub_write,
    output logic [            1:0][    INDEX_W-1:0] sub_addr,
    output logic [            1:0][   BUCKET_W-1:0] sub_wdata,
    input  logic [      PORTS-1:0]                  port_slot,
    input  logic [      PORTS-1:0]                  port_rvalid,
    input  logic [            1:0][   BUCKET_W-1:0] sub_rdata,
    output logic [   KEY_BITS-1:0]                  stash_query_key,
    input  logic [      BANKS-1:0]                  stash_query_valid,
    input  logic [      BANKS-1:0]                  stash_query_hit,
    input  logic [      BANKS-1:0][STASH_IDX_W-1:0] stash_query_index,
    input  logic [      BANKS-1:0][  DATA_BITS-1:0] stash_query_data,
    input  logic [      BANKS-1:0]                  stash_free_found,
    input  logic [      BANKS-1:0][STASH_IDX_W-1:0] stash_free_index,
    output logic [      BANKS-1:0]                  stash_write,
    output logic [STASH_IDX_W-1:0]                  stash_write_index,
    output logic                                    stash_write_valid,
    output logic [   KEY_BITS-1:0]                  stash_write_key,
    output logic [  DATA_BITS-1:0]                  stash_write_data,
    output logic                                    sweep_busy,
    output logic [      BANKS-1:0][    COUNT_W-1:0] bank_entries
);

  plm_pipe_if pipe ();
  plm_bank_op_if #(
      .BANKS    (BANKS),
      .KEY_BITS (KEY_BITS),
      .DATA_BITS(DATA_BITS)
  ) op ();
  plm_mem_if #(
      .ADDR_W(INDEX_W),
      .DATA_W(BUCKET_W)
  ) bank_port[PORTS] ();
  plm_stash_if #(
      .KEY_BITS (KEY_BITS),
      .DATA_BITS(DATA_BITS)
  ) stash[BANKS] ();

  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;

  assign op.req = op_req;
  assign op.op = op_code;
  assign op.bank = op_bank;
  assign op.key = op_key;
  assign op.data = op_data;
  assign op_done = op.done;
  assign op_found = op.found;
  assign op_found_data = op.found_data;
  assign op_full = op.full;

  // Bank ports
  // The ports of one sub-table share their write, address and data registers,
  // so ports 0 and 1 stand for all. Every bank returns the word of its
  // sub-table rotated by its own number, so the unit's bank select stays a
  // full multiplexer with only two read buses at the pins.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign port_req[p] = bank_port[p].req;
    assign bank_port[p].slot = port_slot[p];
    assign bank_port[p].rvalid = port_rvalid[p];
    assign bank_port[p].rdata = BUCKET_W'({sub_rdata[p%2], sub_rdata[p%2]} >> (p / 2));
  end

  for (genvar s = 0; s < 2; s++) begin : g_sub
    assign sub_write[s] = bank_port[s].write;
    assign sub_addr[s]  = bank_port[s].addr;
    assign sub_wdata[s] = bank_port[s].wdata;
  end

  // Stash ports
  // Every stash gets the same query key and write entry, so bank 0 stands for all
  for (genvar b = 0; b < BANKS; b++) begin : g_stash
    assign stash[b].query_valid = stash_query_valid[b];
    assign stash[b].query_hit = stash_query_hit[b];
    assign stash[b].query_index = stash_query_index[b];
    assign stash[b].query_data = stash_query_data[b];
    assign stash[b].free_found = stash_free_found[b];
    assign stash[b].free_index = stash_free_index[b];
    assign stash[b].used = '0;
    assign stash_write[b] = stash[b].write;
  end

  assign stash_query_key   = stash[0].query_key;
  assign stash_write_index = stash[0].write_index;
  assign stash_write_valid = stash[0].write_valid;
  assign stash_write_key   = stash[0].write_key;
  assign stash_write_data  = stash[0].write_data;

  plm_update_bank #(
      .GROUP       (GROUP),
      .BANKS       (BANKS),
      .KEY_BITS    (KEY_BITS),
      .DATA_BITS   (DATA_BITS),
      .BANK_BUCKETS(BANK_BUCKETS)
  ) u_update_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .op          (op),
      .bank_port   (bank_port),
      .stash       (stash),
      .sweep_busy  (sweep_busy),
      .bank_entries(bank_entries)
  );

endmodule
