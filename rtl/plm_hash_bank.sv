// One long bank with two sub-table RAMs of four-entry buckets and a 16-entry
// stash in flops. A lookup issues both bucket reads in ISSUE_STAGE, compares
// the eight entries straight from the RAM output registers and the stash
// against the key (masked by the caller) LAT_BANK stages later, and selects
// the data in the stage after, so hit and data are valid BANK_STAGES after the
// issue. The update side reaches both RAMs in the slot cycle of the issue
// stage, and its stash query borrows the comparators whenever the compare
// stage holds no lookup.
module plm_hash_bank
  import plm_pkg::*;
#(
    parameter int unsigned KEY_BITS = V4_KEY_W,
    parameter int unsigned DATA_BITS = NH_W,
    parameter int unsigned BUCKETS = 512,
    parameter int unsigned ISSUE_STAGE = 6,
    // Key bits, from the top, that an entry may have set
    parameter int unsigned PREFIX_LEN = KEY_BITS,
    localparam int unsigned ADDR_W = $clog2(BUCKETS)
) (
    input logic clk,
    input logic rst_n,
    plm_pipe_if.stage pipe,
    input logic issue_valid,
    input logic issue_enable,
    input logic [1:0][ADDR_W-1:0] issue_index,
    input logic [KEY_BITS-1:0] compare_key,
    plm_mem_if.ram sub0_port,
    plm_mem_if.ram sub1_port,
    plm_stash_if.bank stash,
    output logic hit,
    output logic [DATA_BITS-1:0] data
);

  localparam int unsigned SUBS = 2;
  localparam int unsigned WAYS = SUBS * BUCKET_WAYS;

  typedef struct packed {
    logic                 valid;
    logic [KEY_BITS-1:0]  key;
    logic [DATA_BITS-1:0] data;
  } entry_t;

  typedef entry_t [BUCKET_WAYS-1:0] bucket_t;

  localparam int unsigned BUCKET_W = $bits(bucket_t);

  function automatic logic [KEY_BITS-1:0] prefix_mask();
    logic [KEY_BITS-1:0] mask;
    for (int unsigned i = 0; i < KEY_BITS; i++) mask[i] = i + PREFIX_LEN >= KEY_BITS;
    return mask;
  endfunction

  // Entries and keys are cleared past the prefix, so those bits are neither
  // compared nor kept in the stash
  localparam logic [KEY_BITS-1:0] PREFIX_MASK = prefix_mask();

  // Slot ports
  logic                                     slot;
  logic    [       SUBS-1:0]                port_req;
  logic    [       SUBS-1:0]                port_write;
  logic    [       SUBS-1:0][   ADDR_W-1:0] port_addr;
  bucket_t [       SUBS-1:0]                port_wdata;
  logic    [   LAT_BANK-1:0][     SUBS-1:0] slot_read_q;

  // RAM side
  logic    [       SUBS-1:0]                ram_en;
  logic    [       SUBS-1:0]                ram_write;
  logic    [       SUBS-1:0][   ADDR_W-1:0] ram_addr;
  bucket_t [       SUBS-1:0]                ram_rdata;

  // Probe pipeline
  logic                                     probe_read;
  logic    [   LAT_BANK-1:0]                probe_stage_q;
  logic                                     probe_compare_q;
  logic    [       WAYS-1:0]                way_match;
  logic    [       WAYS-1:0]                way_match_q;
  logic    [       WAYS-1:0][DATA_BITS-1:0] way_data_q;
  logic    [   KEY_BITS-1:0]                stash_compare_key;
  logic    [STASH_DEPTH-1:0]                stash_equal;
  logic    [STASH_IDX_W-1:0]                stash_index;
  logic                                     stash_hit_q;
  logic    [  DATA_BITS-1:0]                stash_data;
  logic    [  DATA_BITS-1:0]                stash_data_q;
  logic                                     select_hit;
  logic    [  DATA_BITS-1:0]                select_data;
  logic                                     cand_hit_q;
  logic    [  DATA_BITS-1:0]                hit_data_q;

  // Update query answer held for one advance
  logic                                     query_held_q;
  logic                                     query_hit_q;
  logic    [STASH_IDX_W-1:0]                query_index_q;
  logic    [  DATA_BITS-1:0]                query_data_q;

  // Stash
  logic    [STASH_DEPTH-1:0]                stash_valid_q;
  logic    [STASH_DEPTH-1:0][ KEY_BITS-1:0] stash_key_q;
  logic    [STASH_DEPTH-1:0][DATA_BITS-1:0] stash_data_entry_q;

  assign slot = pipe.advance && (pipe.init_busy || pipe.phase == slot_phase(ISSUE_STAGE));

  assign sub0_port.slot = slot;
  assign sub1_port.slot = slot;
  assign port_req = {sub1_port.req, sub0_port.req};
  assign port_write = {sub1_port.write, sub0_port.write};
  assign port_addr = {sub1_port.addr, sub0_port.addr};
  assign port_wdata = {sub1_port.wdata, sub0_port.wdata};

  // RAM access mux
  assign probe_read = pipe.advance && issue_valid && issue_enable;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      ram_en[sub] = slot ? port_req[sub] : probe_read;
      ram_write[sub] = slot && port_write[sub];
      ram_addr[sub] = slot ? port_addr[sub] : issue_index[sub];
    end
  end

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
    plm_ram #(
        .DEPTH  (BUCKETS),
        .WIDTH  (BUCKET_W),
        .LATENCY(LAT_BANK)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .advance_next(pipe.output_ready),
        .en     (ram_en[sub]),
        .write  (ram_write[sub]),
        .addr   (ram_addr[sub]),
        .wdata  (port_wdata[sub]),
        .rdata  (ram_rdata[sub])
    );
  end

  // Slot read return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_read_q <= '0;
    end else if (pipe.advance) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        slot_read_q[0][sub] <= slot && port_req[sub] && !port_write[sub];
      end
      for (int stage = 1; stage < LAT_BANK; stage++) slot_read_q[stage] <= slot_read_q[stage-1];
    end
  end

  assign sub0_port.rvalid = slot_read_q[LAT_BANK-1][0] && pipe.advance;
  assign sub1_port.rvalid = slot_read_q[LAT_BANK-1][1] && pipe.advance;
  assign sub0_port.rdata  = ram_rdata[0];
  assign sub1_port.rdata  = ram_rdata[1];

  // Lookup valid up to the compare stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_stage_q <= '0;
    end else if (pipe.advance) begin
      probe_stage_q[0] <= issue_valid && issue_enable;
      for (int stage = 1; stage < LAT_BANK; stage++) probe_stage_q[stage] <= probe_stage_q[stage-1];
    end
  end

  assign probe_compare_q = probe_stage_q[LAT_BANK-1];

  // Compare stage
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      for (int way = 0; way < BUCKET_WAYS; way++) begin
        way_match[sub*BUCKET_WAYS+way] = probe_compare_q && ram_rdata[sub][way].valid
            && ((ram_rdata[sub][way].key ^ compare_key) & PREFIX_MASK) == '0;
      end
    end
  end

  // The update query takes the stash comparators whenever the compare stage
  // has no lookup. Stash keys are unique, so at most one entry matches and
  // AND-OR trees give its data and index.
  assign stash_compare_key = probe_compare_q ? compare_key : stash.query_key;

  always_comb begin
    stash_data  = '0;
    stash_index = '0;
    for (int entry = 0; entry < STASH_DEPTH; entry++) begin
      stash_equal[entry] = stash_valid_q[entry]
          && ((stash_key_q[entry] ^ stash_compare_key) & PREFIX_MASK) == '0;
      stash_data = stash_data | (stash_equal[entry] ? stash_data_entry_q[entry] : '0);
      stash_index = stash_index | (stash_equal[entry] ? STASH_IDX_W'(entry) : '0);
    end
  end

  // The answer of a free compare stage is also held for the advance after it,
  // because plm_update_bank takes its bucket words at the advance that ends
  // the slot bubble's compare stage and looks at the stash one advance later,
  // when a lookup may already sit there. A stash write at that advance voids
  // the held answer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_held_q <= 1'b0;
    end else if (pipe.advance) begin
      query_held_q <= !probe_compare_q && !stash.write;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance && !probe_compare_q) begin
      query_hit_q   <= |stash_equal;
      query_index_q <= stash_index;
      query_data_q  <= stash_data;
    end
  end

  assign stash.query_valid = !probe_compare_q || query_held_q;
  assign stash.query_hit   = probe_compare_q ? query_hit_q : |stash_equal;
  assign stash.query_index = probe_compare_q ? query_index_q : stash_index;
  assign stash.query_data  = probe_compare_q ? query_data_q : stash_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_match_q <= '0;
      stash_hit_q <= 1'b0;
    end else if (pipe.advance) begin
      way_match_q <= way_match;
      stash_hit_q <= probe_compare_q && stash_equal != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        for (int way = 0; way < BUCKET_WAYS; way++) begin
          way_data_q[sub*BUCKET_WAYS+way] <= ram_rdata[sub][way].data;
        end
      end
      stash_data_q <= stash_data;
    end
  end

  // Select stage
  always_comb begin
    select_hit  = stash_hit_q;
    select_data = stash_hit_q ? stash_data_q : '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (way_match_q[way]) begin
        select_hit  = 1'b1;
        select_data = way_data_q[way];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_hit_q <= 1'b0;
      hit_data_q <= '0;
    end else if (pipe.advance) begin
      cand_hit_q <= select_hit;
      hit_data_q <= select_data;
    end
  end

  assign hit  = cand_hit_q;
  assign data = hit_data_q;

  // Stash storage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_valid_q <= '0;
    end else if (pipe.advance && stash.write) begin
      stash_valid_q[stash.write_index] <= stash.write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance && stash.write) begin
      stash_key_q[stash.write_index] <= stash.write_key & PREFIX_MASK;
      stash_data_entry_q[stash.write_index] <= stash.write_data;
    end
  end

  // Free entry and count
  always_comb begin
    stash.free_found = 1'b0;
    stash.free_index = '0;
    stash.used = '0;
    for (int entry = STASH_DEPTH - 1; entry >= 0; entry--) begin
      if (!stash_valid_q[entry]) begin
        stash.free_found = 1'b1;
        stash.free_index = STASH_IDX_W'(entry);
      end
      stash.used = stash.used + (STASH_IDX_W + 1)'(stash_valid_q[entry]);
    end
  end

endmodule
