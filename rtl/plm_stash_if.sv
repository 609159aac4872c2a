// Update access to the stash of one long bank
interface plm_stash_if;
  import plm_pkg::*;

  logic [V4_KEY_W-1:0]    query_key;
  logic                   query_hit;
  logic [STASH_IDX_W-1:0] query_index;
  logic                   free_found;
  logic [STASH_IDX_W-1:0] free_index;
  logic [STASH_IDX_W:0]   used;

  logic                   write;
  logic [STASH_IDX_W-1:0] write_index;
  v4_entry_t              write_entry;

  modport master(
      output query_key,
      input query_hit,
      input query_index,
      input free_found,
      input free_index,
      input used,
      output write,
      output write_index,
      output write_entry
  );

  modport bank(
      input query_key,
      output query_hit,
      output query_index,
      output free_found,
      output free_index,
      output used,
      input write,
      input write_index,
      input write_entry
  );
endinterface
