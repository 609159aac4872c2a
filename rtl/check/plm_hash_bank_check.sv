// Assertions for plm_hash_bank
module plm_hash_bank_check
  import plm_pkg::*;
#(
    parameter int unsigned KEY_BITS   = V4_KEY_W,
    parameter int unsigned DATA_BITS  = NH_W,
    parameter int unsigned PREFIX_LEN = KEY_BITS
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic                                                          advance,
    input logic                                                          slot,
    input logic                                                          issue_valid,
    input logic [            1:0]                                        ram_en,
    input logic                                                          probe_compare_q,
    input logic [            1:0][BUCKET_WAYS-1:0][KEY_BITS+DATA_BITS:0] ram_rdata,
    input logic [   KEY_BITS-1:0]                                        compare_key,
    input logic [STASH_DEPTH-1:0]                                        stash_valid_q,
    input logic [STASH_DEPTH-1:0][   KEY_BITS-1:0]                       stash_key_q,
    input logic [STASH_DEPTH-1:0][  DATA_BITS-1:0]                       stash_data_entry_q,
    input logic                                                          stash_write,
    input logic [STASH_IDX_W-1:0]                                        stash_write_index,
    input logic                                                          stash_write_valid,
    input logic [   KEY_BITS-1:0]                                        stash_write_key,
    input logic [  DATA_BITS-1:0]                                        stash_write_data,
    input logic [            1:0]                                        port_req,
    input logic [            1:0]                                        port_write,
    input logic [            1:0][BUCKET_WAYS-1:0][KEY_BITS+DATA_BITS:0] port_wdata,
    input logic [            1:0]                                        port_rvalid,
    input logic [   KEY_BITS-1:0]                                        query_key,
    input logic                                                          query_valid,
    input logic                                                          query_hit,
    input logic [STASH_IDX_W-1:0]                                        query_index,
    input logic [  DATA_BITS-1:0]                                        query_data,
    input logic [  STASH_IDX_W:0]                                        stash_used,
    input logic                                                          stash_free_found,
    input logic [STASH_IDX_W-1:0]                                        stash_free_index,
    input logic                                                          hit,
    input logic [  DATA_BITS-1:0]                                        data
);

  typedef struct packed {
    logic                 valid;
    logic [KEY_BITS-1:0]  key;
    logic [DATA_BITS-1:0] data;
  } entry_t;

  function automatic logic [KEY_BITS-1:0] prefix_mask();
    logic [KEY_BITS-1:0] mask;
    for (int unsigned i = 0; i < KEY_BITS; i++) mask[i] = i + PREFIX_LEN >= KEY_BITS;
    return mask;
  endfunction

  localparam logic [KEY_BITS-1:0] PREFIX_MASK = prefix_mask();

  entry_t [1:0][BUCKET_WAYS-1:0] bucket;

  assign bucket = ram_rdata;

  function automatic logic same_key(input logic [KEY_BITS-1:0] left,
                                    input logic [KEY_BITS-1:0] right);
    return ((left ^ right) & PREFIX_MASK) == '0;
  endfunction

  // Stash as written through its update port
  logic [STASH_DEPTH-1:0]                model_valid_q;
  logic [STASH_DEPTH-1:0][ KEY_BITS-1:0] model_key_q;
  logic [STASH_DEPTH-1:0][DATA_BITS-1:0] model_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid_q <= '0;
    end else if (advance && stash_write) begin
      model_valid_q[stash_write_index] <= stash_write_valid;
      model_key_q[stash_write_index]   <= stash_write_key & PREFIX_MASK;
      model_data_q[stash_write_index]  <= stash_write_data;
    end
  end

  logic                 stash_duplicate;
  logic [STASH_IDX_W:0] valid_count;
  logic                 storage_differs;
  logic                 stash_in_bucket;

  // Stash contents
  always_comb begin
    stash_duplicate = 1'b0;
    storage_differs = 1'b0;
    valid_count = '0;
    for (int entry = 0; entry < STASH_DEPTH; entry++) begin
      if (stash_valid_q[entry] != model_valid_q[entry]) storage_differs = 1'b1;
      if (model_valid_q[entry]) begin
        valid_count = valid_count + 1'b1;
        if (!same_key(
                stash_key_q[entry], model_key_q[entry]
            ) || stash_data_entry_q[entry] != model_data_q[entry]) begin
          storage_differs = 1'b1;
        end
        for (int other = entry + 1; other < STASH_DEPTH; other++) begin
          if (model_valid_q[other] && model_key_q[other] == model_key_q[entry]) begin
            stash_duplicate = 1'b1;
          end
        end
      end
    end
  end

  // A probe reads both buckets of its key, so any key in them must not also
  // sit in the stash
  always_comb begin
    stash_in_bucket = 1'b0;
    for (int sub = 0; sub < 2; sub++) begin
      for (int way = 0; way < BUCKET_WAYS; way++) begin
        for (int entry = 0; entry < STASH_DEPTH; entry++) begin
          if (bucket[sub][way].valid && model_valid_q[entry] && same_key(
                  bucket[sub][way].key, model_key_q[entry]
              )) begin
            stash_in_bucket = 1'b1;
          end
        end
      end
    end
  end

  // The same rule for every bucket word that the update side reads or writes
  // through the slot ports. A write is judged against the stash as it stands
  // after a stash write of the same advance.
  entry_t [1:0][BUCKET_WAYS-1:0] port_word;
  logic   [1:0]                  read_in_stash;
  logic   [1:0]                  write_in_stash;

  assign port_word = port_wdata;

  function automatic logic stash_holds(input logic [KEY_BITS-1:0] key, input logic after_write);
    for (int entry = 0; entry < STASH_DEPTH; entry++) begin
      if (after_write && advance && stash_write && STASH_IDX_W'(entry) == stash_write_index) begin
        if (stash_write_valid && same_key(stash_write_key, key)) return 1'b1;
      end else if (model_valid_q[entry] && same_key(model_key_q[entry], key)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_comb begin
    read_in_stash  = '0;
    write_in_stash = '0;
    for (int sub = 0; sub < 2; sub++) begin
      for (int way = 0; way < BUCKET_WAYS; way++) begin
        if (port_rvalid[sub] && bucket[sub][way].valid && stash_holds(bucket[sub][way].key, 1'b0)) begin
          read_in_stash[sub] = 1'b1;
        end
        if (slot && port_req[sub] && port_write[sub] && port_word[sub][way].valid
            && stash_holds(port_word[sub][way].key, 1'b1)) begin
          write_in_stash[sub] = 1'b1;
        end
      end
    end
  end

  // Hits of one probe
  logic                 hit_seen;
  logic                 data_conflict;
  logic [DATA_BITS-1:0] first_data;

  always_comb begin
    hit_seen = 1'b0;
    data_conflict = 1'b0;
    first_data = '0;
    for (int sub = 0; sub < 2; sub++) begin
      for (int way = 0; way < BUCKET_WAYS; way++) begin
        if (bucket[sub][way].valid && same_key(bucket[sub][way].key, compare_key)) begin
          if (hit_seen && bucket[sub][way].data != first_data) data_conflict = 1'b1;
          if (!hit_seen) first_data = bucket[sub][way].data;
          hit_seen = 1'b1;
        end
      end
    end
    for (int entry = 0; entry < STASH_DEPTH; entry++) begin
      if (model_valid_q[entry] && same_key(model_key_q[entry], compare_key)) begin
        if (hit_seen && model_data_q[entry] != first_data) data_conflict = 1'b1;
        if (!hit_seen) first_data = model_data_q[entry];
        hit_seen = 1'b1;
      end
    end
  end

  // Stash answer to the update query, searched in the model
  logic                   query_model_hit;
  logic [STASH_IDX_W-1:0] query_model_index;
  logic [  DATA_BITS-1:0] query_model_data;
  logic                   query_last_hit_q;
  logic [STASH_IDX_W-1:0] query_last_index_q;
  logic [  DATA_BITS-1:0] query_last_data_q;

  always_comb begin
    query_model_hit   = 1'b0;
    query_model_index = '0;
    query_model_data  = '0;
    for (int entry = 0; entry < STASH_DEPTH; entry++) begin
      if (model_valid_q[entry] && same_key(model_key_q[entry], query_key)) begin
        query_model_hit   = 1'b1;
        query_model_index = STASH_IDX_W'(entry);
        query_model_data  = model_data_q[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      query_last_hit_q   <= query_model_hit;
      query_last_index_q <= query_model_index;
      query_last_data_q  <= query_model_data;
    end
  end

  // The answer of a probe leaves the bank two advances after its compare
  logic                 select_valid_q;
  logic                 select_hit_q;
  logic [DATA_BITS-1:0] select_data_q;
  logic                 answer_valid_q;
  logic                 answer_hit_q;
  logic [DATA_BITS-1:0] answer_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      answer_valid_q <= 1'b0;
    end else if (advance) begin
      select_valid_q <= probe_compare_q;
      select_hit_q   <= hit_seen;
      select_data_q  <= first_data;
      answer_valid_q <= select_valid_q;
      answer_hit_q   <= select_hit_q;
      answer_data_q  <= select_data_q;
    end
  end

  // Update slot
  a_slot_no_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) slot |-> !issue_valid)
  else $error("%m: valid lookup in the issue stage of a slot cycle");

  a_ram_only_advancing :
  assert property (@(posedge clk) disable iff (!rst_n) |ram_en |-> advance)
  else $error("%m: RAM access in a frozen cycle");

  // Hits agree
  a_hits_agree :
  assert property (@(posedge clk) disable iff (!rst_n) advance && probe_compare_q |-> !data_conflict)
  else $error("%m: hits of key %h carry different data", compare_key);

  // The caller masks the key, and the stash select needs an exact compare
  a_compare_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance && probe_compare_q |-> (compare_key & ~PREFIX_MASK) == '0)
  else $error("%m: compare key %h has bits set past the length", compare_key);

  // Lookup answer
  a_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_valid_q |-> hit == answer_hit_q && (!answer_hit_q || data == answer_data_q))
  else
    $error(
        "%m: lookup answered hit %0b data %h, want hit %0b data %h",
        hit,
        data,
        answer_hit_q,
        answer_data_q
    );

  // Update query, answered live in a free compare stage and held for the
  // advance after it
  a_query_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    !probe_compare_q |-> query_valid && query_hit == query_model_hit
        && (!query_hit || query_index == query_model_index && query_data == query_model_data))
  else
    $error(
        "%m: stash query of key %h answered hit %0b entry %0d", query_key, query_hit, query_index
    );

  a_query_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    probe_compare_q && query_valid |-> query_hit == query_last_hit_q
        && (!query_hit || query_index == query_last_index_q && query_data == query_last_data_q))
  else
    $error(
        "%m: held stash answer hit %0b entry %0d differs from the last query",
        query_hit,
        query_index
    );

  a_query_held_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance && probe_compare_q |=> !(probe_compare_q && query_valid))
  else $error("%m: stash answer held past one advance");

  // Stash
  a_stash_storage :
  assert property (@(posedge clk) disable iff (!rst_n) !storage_differs)
  else $error("%m: stash flops differ from the writes of the update port");

  a_stash_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) stash_used == valid_count)
  else $error("%m: stash used count %0d, %0d entries valid", stash_used, valid_count);

  a_stash_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_free_found == !(&model_valid_q)
        && (!stash_free_found || !model_valid_q[stash_free_index]))
  else $error("%m: free entry %0d reported, valid entries %b", stash_free_index, model_valid_q);

  a_stash_write_advancing :
  assert property (@(posedge clk) disable iff (!rst_n) stash_write |-> advance)
  else $error("%m: stash write in a frozen cycle");

  // A place takes a free entry, a modify rewrites its own key, a remove clears
  // a valid entry
  a_stash_write_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_write && stash_write_valid |-> !model_valid_q[stash_write_index]
        || same_key(
      model_key_q[stash_write_index], stash_write_key
  ))
  else $error("%m: stash write over another key in entry %0d", stash_write_index);

  a_stash_remove_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_write && !stash_write_valid |-> model_valid_q[stash_write_index])
  else $error("%m: stash remove of empty entry %0d", stash_write_index);

  // The stash select relies on unique keys
  a_stash_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !stash_duplicate)
  else $error("%m: one key in two stash entries");

  a_stash_not_in_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) advance && probe_compare_q |-> !stash_in_bucket)
  else $error("%m: a key of the stash also sits in one of its buckets");

  a_stash_not_in_slot_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_in_stash == '0)
  else $error("%m: a bucket read by the update side holds a key of the stash");

  a_stash_not_in_slot_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_in_stash == '0)
  else $error("%m: a bucket write puts a key of the stash into a bucket");

  a_stash_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_write && stash_write_valid |-> (stash_write_key & ~PREFIX_MASK) == '0)
  else $error("%m: stash key with bits set past the length");

endmodule

bind plm_hash_bank plm_hash_bank_check #(
    .KEY_BITS  (KEY_BITS),
    .DATA_BITS (DATA_BITS),
    .PREFIX_LEN(PREFIX_LEN)
) u_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .advance           (pipe.advance),
    .slot              (slot),
    .issue_valid       (issue_valid),
    .ram_en            (ram_en),
    .probe_compare_q   (probe_compare_q),
    .ram_rdata         (ram_rdata),
    .compare_key       (compare_key),
    .stash_valid_q     (stash_valid_q),
    .stash_key_q       (stash_key_q),
    .stash_data_entry_q(stash_data_entry_q),
    .stash_write       (stash.write),
    .stash_write_index (stash.write_index),
    .stash_write_valid (stash.write_valid),
    .stash_write_key   (stash.write_key),
    .stash_write_data  (stash.write_data),
    .port_req          (port_req),
    .port_write        (port_write),
    .port_wdata        (port_wdata),
    .port_rvalid       ({sub1_port.rvalid, sub0_port.rvalid}),
    .query_key         (stash.query_key),
    .query_valid       (stash.query_valid),
    .query_hit         (stash.query_hit),
    .query_index       (stash.query_index),
    .query_data        (stash.query_data),
    .stash_used        (stash.used),
    .stash_free_found  (stash.free_found),
    .stash_free_index  (stash.free_index),
    .hit               (hit),
    .data              (data)
);
