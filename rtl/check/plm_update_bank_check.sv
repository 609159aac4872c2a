// Assertions for plm_update_bank
module plm_update_bank_check
  import plm_pkg::*;
#(
    parameter  int unsigned GROUP        = GROUP_V4,
    parameter  int unsigned BANKS        = V4_BANKS,
    parameter  int unsigned KEY_BITS     = V4_KEY_W,
    parameter  int unsigned DATA_BITS    = NH_W,
    parameter  int unsigned INDEX_W      = 10,
    parameter  int unsigned BANK_BUCKETS = 512,
    parameter  int unsigned BANK_COUNT_W = 14,
    localparam int unsigned BANK_W       = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned WORD_W       = BUCKET_WAYS * (1 + KEY_BITS + DATA_BITS)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   advance,
    input logic                                   op_req,
    input logic [          1:0]                   op_op,
    input logic [   BANK_W-1:0]                   op_bank,
    input logic [ KEY_BITS-1:0]                   op_key,
    input logic [DATA_BITS-1:0]                   op_data,
    input logic                                   op_done,
    input logic                                   op_found,
    input logic [DATA_BITS-1:0]                   op_found_data,
    input logic                                   op_full,
    input logic [  2*BANKS-1:0]                   port_slot,
    input logic [  2*BANKS-1:0]                   port_req,
    input logic [          1:0]                   sub_write,
    input logic [          1:0][     INDEX_W-1:0] sub_addr,
    input logic [          1:0][      WORD_W-1:0] sub_wdata,
    input logic                                   stash_write,
    input logic [STASH_IDX_W-1:0]                 stash_index,
    input logic [       WORD_W/BUCKET_WAYS-1:0]   stash_entry,
    input logic [          1:0]                   read_pending,
    input logic [          1:0]                   sub_rvalid,
    input logic [          1:0][      WORD_W-1:0] sub_rdata,
    input logic                                   sweep_busy,
    input logic [          3:0]                   state,
    input logic                                   executing,
    input logic                                   move_old_valid,
    input logic [ KEY_BITS-1:0]                   move_old_key,
    input logic [ KEY_BITS-1:0]                   move_key,
    input logic [    BANKS-1:0][BANK_COUNT_W-1:0] bank_entries
);

  localparam logic [1:0] BANK_FIND = 2'd0;
  localparam logic [1:0] BANK_PLACE = 2'd1;
  localparam logic [1:0] BANK_REMOVE = 2'd2;
  localparam int unsigned BANK_PLACES = 2 * BUCKET_WAYS * BANK_BUCKETS;

  typedef struct packed {
    logic                 valid;
    logic [KEY_BITS-1:0]  key;
    logic [DATA_BITS-1:0] data;
  } entry_t;

  typedef entry_t [BUCKET_WAYS-1:0] bucket_t;

  bucket_t [1:0] written;
  assign written = sub_wdata;

  // Key bits of the first len positions
  function automatic logic [KEY_BITS-1:0] top_mask(int unsigned len);
    logic [KEY_BITS-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < KEY_BITS; i++) begin
      if (i < len) mask[KEY_BITS-1-i] = 1'b1;
    end
    return mask;
  endfunction

  logic done_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) done_seen_q <= 1'b0;
    else if (!op_req) done_seen_q <= 1'b0;
    else if (op_done && advance) done_seen_q <= 1'b1;
  end

  // Op handshake
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_req && !(op_done && advance) |=> op_req
        && $stable(
      op_op
  ) && $stable(
      op_bank
  ) && $stable(
      op_key
  ) && $stable(
      op_data
  ));

  a_done_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> op_req);

  a_done_one_advance :
  assert property (@(posedge clk) disable iff (!rst_n) op_done && advance |=> !op_done);

  a_one_done_per_req :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> !done_seen_q);

  a_full_only_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_done && op_full |-> op_op == BANK_PLACE && !op_found);

  a_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) op_req |-> 32'(op_bank) < BANKS);

  a_found_data_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_done && !op_found |-> op_found_data == '0);

  // Keys arrive masked to the length of their bank. A link key carries its
  // length in the low byte and may hold any length past /64.
  if (GROUP == GROUP_V4 || GROUP == GROUP_V6) begin : g_bank_mask
    localparam int unsigned FIRST_LEN = (GROUP == GROUP_V4) ? V4_BANK_FIRST_LEN : V6_BANK_FIRST_LEN;

    a_key_masked :
    assert property (@(posedge clk) disable iff (!rst_n) op_req |-> (op_key & ~top_mask(
        FIRST_LEN + 32'(op_bank)
    )) == '0);
  end else if (GROUP == GROUP_LINK) begin : g_link_mask
    logic [KEY_W-1:0] address;
    logic [LEN_W-1:0] len;
    assign address = op_key[KEY_BITS-1-:KEY_W];
    assign len = op_key[LEN_W-1:0];

    a_key_masked :
    assert property (@(posedge clk) disable iff (!rst_n) op_req |-> address == key_mask(
        address, 32'(len)
    ));

    a_link_len :
    assert property (@(posedge clk) disable iff (!rst_n)
      op_req |-> 32'(len) >= LINK_FIRST_LEN && 32'(len) <= KEY_W);
  end

  // Sweep, once after reset
  a_sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_busy |=> !sweep_busy);

  a_no_done_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> !op_done);

  a_sweep_writes_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_busy |-> sub_write == 2'b11 && sub_wdata == '0 && !stash_write);

  // The sweep clears every bucket of both sub-tables once, in index order
  logic [INDEX_W:0] swept_q;

  always_ff @(posedge clk) begin
    if (!rst_n) swept_q <= '0;
    else if (advance && sweep_busy && port_req != '0 && (port_req & ~port_slot) == '0) begin
      swept_q <= swept_q + 1'b1;
    end
  end

  a_sweep_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_busy && port_req != '0 |-> sub_addr[0] == swept_q[INDEX_W-1:0]
        && sub_addr[1] == swept_q[INDEX_W-1:0] && !swept_q[INDEX_W]);

  a_sweep_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sweep_busy |-> swept_q == (INDEX_W + 1)'(BANK_BUCKETS));

  // A find writes nothing
  a_find_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_req && op_op == BANK_FIND && !sweep_busy |-> !stash_write
        && (port_req & {BANKS{sub_write}}) == '0);

  // Stash writes only inside an op
  a_stash_in_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_write && advance |-> op_req && !sweep_busy);

  // Ports
  for (genvar p = 0; p < 2 * BANKS; p++) begin : g_port
    a_write_in_op_or_sweep :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_req[p] && sub_write[p%2] |-> sweep_busy || op_req);

    a_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_req[p] && !sweep_busy |-> 32'(op_bank) == p / 2);

    a_port_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_req[p] && !port_slot[p] |=> port_req[p]
          && $stable(
        sub_write[p%2]
    ) && $stable(
        sub_addr[p%2]
    ) && $stable(
        sub_wdata[p%2]
    ));
  end

  // Read data comes LAT_BANK advances after the slot
  for (genvar s = 0; s < 2; s++) begin : g_read
    logic                read_issued;
    logic [LAT_BANK-1:0] read_age_q;

    always_comb begin
      read_issued = 1'b0;
      for (int p = s; p < 2 * BANKS; p += 2) begin
        if (advance && port_slot[p] && port_req[p] && !sub_write[s]) read_issued = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_age_q <= '0;
      end else if (advance) begin
        read_age_q[0] <= read_issued;
        for (int age = 1; age < LAT_BANK; age++) read_age_q[age] <= read_age_q[age-1];
      end
    end

    a_read_data :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_pending[s] && advance && read_age_q[LAT_BANK-1] |-> sub_rvalid[s]);

    a_read_timing :
    assert property (@(posedge clk) disable iff (!rst_n)
      sub_rvalid[s] |-> read_pending[s] && read_age_q[LAT_BANK-1]);
  end

  // A bucket word never holds one key twice
  for (genvar s = 0; s < 2; s++) begin : g_word
    logic duplicate;
    always_comb begin
      duplicate = 1'b0;
      for (int i = 0; i < BUCKET_WAYS; i++) begin
        for (int j = i + 1; j < BUCKET_WAYS; j++) begin
          if (written[s][i].valid && written[s][j].valid
              && written[s][i].key == written[s][j].key) begin
            duplicate = 1'b1;
          end
        end
      end
    end

    a_no_duplicate :
    assert property (@(posedge clk) disable iff (!rst_n)
      (port_req != '0) && sub_write[s] |-> !duplicate);
  end

  // Bucket entry counts. A remove from an empty bank would wrap above the bound.
  // The step checks compare registered copies in one clocked block, so the
  // count and the op that moved it are seen at the same edge.
  for (genvar b = 0; b < BANKS; b++) begin : g_entries
    logic                    own_op;
    logic                    own_op_q;
    logic [             1:0] op_q;
    logic [BANK_COUNT_W-1:0] entries_q;
    logic                    history_q;

    assign own_op = advance && op_req && !sweep_busy && 32'(op_bank) == b;

    a_entries_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_entries[b] <= BANK_COUNT_W'(BANK_PLACES));

    always_ff @(posedge clk) begin
      own_op_q  <= own_op;
      op_q      <= op_op;
      entries_q <= bank_entries[b];
      history_q <= rst_n;
      if (rst_n && history_q) begin
        a_entries_only_in_op :
        assert (own_op_q || bank_entries[b] == entries_q)
        else $error("bank %0d: entry count changed outside an op", b);
        a_entries_place :
        assert (!own_op_q || op_q != BANK_PLACE || bank_entries[b] == entries_q ||
                bank_entries[b] == entries_q + 1'b1)
        else $error("bank %0d: place moved the entry count by more than one", b);
        a_entries_remove :
        assert (!own_op_q || op_q != BANK_REMOVE || bank_entries[b] == entries_q ||
                bank_entries[b] == entries_q - 1'b1)
        else $error("bank %0d: remove moved the entry count by more than one", b);
        a_entries_other :
        assert (!own_op_q || op_q == BANK_PLACE || op_q == BANK_REMOVE ||
                bank_entries[b] == entries_q)
        else $error("bank %0d: find or modify changed the entry count", b);
      end
    end
  end

  // Valid bits of every bucket as written through the ports, so each bank
  // count can be compared with the entries it stands for. This keeps one bit
  // per entry, not the entries.
  localparam int unsigned SHADOW_WORDS = 2 * BANKS * BANK_BUCKETS;

  logic [BUCKET_WAYS-1:0]                   shadow_valid_q [SHADOW_WORDS];
  logic [      BANKS-1:0][BANK_COUNT_W-1:0] shadow_count_q;

  function automatic int unsigned shadow_word(int unsigned port, logic [INDEX_W-1:0] index);
    return port * BANK_BUCKETS + 32'(index);
  endfunction

  logic        [2*BANKS-1:0]                   shadow_write;
  int unsigned                                 shadow_index [2*BANKS];
  logic        [        1:0][ BUCKET_WAYS-1:0] shadow_valid;
  logic        [  BANKS-1:0][BANK_COUNT_W-1:0] shadow_count;

  always_comb begin
    shadow_count = shadow_count_q;
    for (int s = 0; s < 2; s++) begin
      for (int way = 0; way < BUCKET_WAYS; way++) shadow_valid[s][way] = written[s][way].valid;
    end
    for (int p = 0; p < 2 * BANKS; p++) begin
      shadow_write[p] = advance && port_slot[p] && port_req[p] && sub_write[p%2];
      shadow_index[p] = shadow_word(p, sub_addr[p%2]);
      if (shadow_write[p]) begin
        shadow_count[p/2] = shadow_count[p/2] + BANK_COUNT_W'($countones(shadow_valid[p%2])) -
            BANK_COUNT_W'($countones(shadow_valid_q[shadow_index[p]]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < SHADOW_WORDS; w++) shadow_valid_q[w] <= '0;
      shadow_count_q <= '0;
    end else begin
      for (int p = 0; p < 2 * BANKS; p++) begin
        if (shadow_write[p]) shadow_valid_q[shadow_index[p]] <= shadow_valid[p%2];
      end
      shadow_count_q <= shadow_count;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_occupancy
    a_entries_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      !op_req && !sweep_busy |-> bank_entries[b] == shadow_count_q[b])
    else
      $error("bank %0d: entry count %0d, %0d entries valid", b, bank_entries[b], shadow_count_q[b]);
  end

  // Cuckoo move order. A move write that overwrites an entry is issued only
  // after the previous write, which carried that entry to its new bucket, has
  // been taken by its slot. The order is judged from the ports, so it does
  // not rely on how the unit sequences its writes.
  logic [ 2*BANKS-1:0] write_req;
  logic [ 2*BANKS-1:0] write_left_q;
  logic                execute_q;
  logic                move_old_valid_q;
  logic [KEY_BITS-1:0] move_old_key_q;
  logic [KEY_BITS-1:0] move_key_q;
  logic                carried_q;
  logic [KEY_BITS-1:0] carried_key_q;
  logic                move_issued;

  assign write_req   = port_req & {BANKS{sub_write}};
  assign move_issued = execute_q && (write_req & ~write_left_q) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_left_q <= '0;
      execute_q <= 1'b0;
      move_old_valid_q <= 1'b0;
      move_old_key_q <= '0;
      move_key_q <= '0;
      carried_q <= 1'b0;
      carried_key_q <= '0;
    end else if (advance) begin
      if (move_issued && move_old_valid_q) begin
        a_move_after_carry :
        assert (carried_q && carried_key_q == move_old_key_q && write_left_q == '0)
        else $error("move write overwrote key %h before its new place was written", move_old_key_q);
      end
      if (move_issued) begin
        carried_q <= 1'b1;
        carried_key_q <= move_key_q;
      end
      if (!executing) carried_q <= 1'b0;
      write_left_q <= write_req & ~port_slot;
      execute_q <= executing;
      move_old_valid_q <= move_old_valid;
      move_old_key_q <= move_old_key;
      move_key_q <= move_key;
    end
  end

  // Op results against the home buckets and the stash. The first read of
  // each sub-table after an op starts is its home bucket, and the stash is
  // modelled from our own writes to it. Both are taken before the op writes,
  // so a find, remove or modify must report exactly what they hold, and a
  // place must come with a key that neither holds.
  entry_t [BANKS-1:0][STASH_DEPTH-1:0] stash_model_q;
  entry_t stash_written;

  assign stash_written = stash_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int entry = 0; entry < STASH_DEPTH; entry++) stash_model_q[b][entry].valid <= 1'b0;
      end
    end else if (advance && stash_write) begin
      stash_model_q[op_bank][stash_index] <= stash_written;
    end
  end

  logic                 op_seen_q;
  logic [          1:0] home_wait_q;
  bucket_t [1:0]        home_word_q;
  logic                 stash_found_q;
  logic [DATA_BITS-1:0] stash_found_data_q;
  logic                 stash_found;
  logic [DATA_BITS-1:0] stash_found_data;
  bucket_t [1:0]        read_word;

  assign read_word = sub_rdata;

  always_comb begin
    stash_found = 1'b0;
    stash_found_data = '0;
    for (int entry = 0; entry < STASH_DEPTH; entry++) begin
      if (stash_model_q[op_bank][entry].valid && stash_model_q[op_bank][entry].key == op_key) begin
        stash_found = 1'b1;
        stash_found_data = stash_model_q[op_bank][entry].data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_seen_q   <= 1'b0;
      home_wait_q <= '0;
    end else begin
      op_seen_q <= op_req && !sweep_busy;
      if (op_req && !sweep_busy && !op_seen_q) begin
        home_wait_q        <= 2'b11;
        stash_found_q      <= stash_found;
        stash_found_data_q <= stash_found_data;
      end else if (advance) begin
        for (int s = 0; s < 2; s++) begin
          if (home_wait_q[s] && sub_rvalid[s]) begin
            home_wait_q[s] <= 1'b0;
            home_word_q[s] <= read_word[s];
          end
        end
      end
    end
  end

  logic                 home_found;
  logic [DATA_BITS-1:0] home_found_data;

  always_comb begin
    home_found = 1'b0;
    home_found_data = '0;
    for (int s = 1; s >= 0; s--) begin
      for (int way = BUCKET_WAYS - 1; way >= 0; way--) begin
        if (home_word_q[s][way].valid && home_word_q[s][way].key == op_key) begin
          home_found = 1'b1;
          home_found_data = home_word_q[s][way].data;
        end
      end
    end
  end

  a_home_read :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> home_wait_q == '0)
  else $error("op done before both home buckets were read");

  a_op_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_done && op_op != BANK_PLACE |-> op_found == (home_found || stash_found_q)
        && (!op_found || op_found_data == (home_found ? home_found_data : stash_found_data_q)))
  else
    $error(
        "key %h: found %0b data %h, home buckets %0b, stash %0b",
        op_key,
        op_found,
        op_found_data,
        home_found,
        stash_found_q
    );

  a_place_new :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_done && op_op == BANK_PLACE |-> !home_found && !stash_found_q)
  else $error("place of key %h, which the bank already holds", op_key);

  // Frozen cycles
  a_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(
      state
  ) && $stable(
      port_req
  ) && $stable(
      op_done
  ));

endmodule

bind plm_update_bank plm_update_bank_check #(
    .GROUP       (GROUP),
    .BANKS       (BANKS),
    .KEY_BITS    (KEY_BITS),
    .DATA_BITS   (DATA_BITS),
    .INDEX_W     (INDEX_W),
    .BANK_BUCKETS(BANK_BUCKETS),
    .BANK_COUNT_W(BANK_COUNT_W)
) u_update_bank_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .advance       (pipe.advance),
    .op_req        (op.req),
    .op_op         (op.op),
    .op_bank       (op.bank),
    .op_key        (op.key),
    .op_data       (op.data),
    .op_done       (op.done),
    .op_found      (op.found),
    .op_found_data (op.found_data),
    .op_full       (op.full),
    .port_slot     (port_slot),
    .port_req      (port_req_q),
    .sub_write     (sub_write_q),
    .sub_addr      (sub_addr_q),
    .sub_wdata     (sub_wdata_q),
    .stash_write   (stash_write_q),
    .stash_index   (stash_index_q),
    .stash_entry   (stash_entry_q),
    .read_pending  (read_pending_q),
    .sub_rvalid    (sub_rvalid),
    .sub_rdata     (sub_rdata),
    .sweep_busy    (sweep_busy),
    .state         (state_q),
    .executing     (state_q == S_EXECUTE),
    .move_old_valid(path_word_q[pick_q][level_q][path_way_q[pick_q][level_q]].valid),
    .move_old_key  (path_word_q[pick_q][level_q][path_way_q[pick_q][level_q]].key),
    .move_key      (incoming.key),
    .bank_entries  (bank_entries_q)
);
