// Update access to the stash of one long bank
interface plm_stash_if #(
    parameter int unsigned KEY_BITS = plm_pkg::V4_KEY_W,
    parameter int unsigned DATA_BITS = plm_pkg::NH_W
);
  import plm_pkg::*;

  logic [ KEY_BITS-1:0]   query_key;
  // Valid while the bank's compare stage holds no lookup, and for one advance
  // after such a stage with the answer held from it. The held answer belongs to
  // the key of that stage, so the master must not change its key in between.
  logic                   query_valid;
  logic                   query_hit;
  logic [STASH_IDX_W-1:0] query_index;
  // Only the root group reads the data of a found entry
  // verilator lint_off UNUSEDSIGNAL
  logic [DATA_BITS-1:0]   query_data;
  // verilator lint_on UNUSEDSIGNAL
  logic                   free_found;
  logic [STASH_IDX_W-1:0] free_index;
  logic [STASH_IDX_W:0]   used;

  logic                   write;
  logic [STASH_IDX_W-1:0] write_index;
  logic                   write_valid;
  logic [ KEY_BITS-1:0]   write_key;
  logic [DATA_BITS-1:0]   write_data;

  modport master(
      output query_key,
      input query_valid,
      input query_hit,
      input query_index,
      input query_data,
      input free_found,
      input free_index,
      input used,
      output write,
      output write_index,
      output write_valid,
      output write_key,
      output write_data
  );

  modport bank(
      input query_key,
      output query_valid,
      output query_hit,
      output query_index,
      output query_data,
      output free_found,
      output free_index,
      output used,
      input write,
      input write_index,
      input write_valid,
      input write_key,
      input write_data
  );
endinterface
