// RAM depths of plm_ds, read by the top, its testbench and the synthesis flow
package plm_ds_pkg;

  // Node and result RAMs, in words
  localparam int unsigned DS_PL1_DEPTH = 30720;
  localparam int unsigned DS_PL2_DEPTH = 159744;
  localparam int unsigned DS_PL3_DEPTH = 14336;
  localparam int unsigned DS_PL4_DEPTH = 16384;
  localparam int unsigned DS_QL1_DEPTH = 20480;
  localparam int unsigned DS_QL2_DEPTH = 36864;
  localparam int unsigned DS_QL3_DEPTH = 34816;
  localparam int unsigned DS_QL4_DEPTH = 63488;
  localparam int unsigned DS_RESULT_DEPTH = 387072;

  // Buckets per sub-table, at the index widths of the H3 rows
  localparam int unsigned DS_BANK_BUCKETS = 1 << plm_pkg::H3_V4_INDEX_W;
  localparam int unsigned DS_V6_BANK_BUCKETS = 1 << plm_pkg::H3_V6_INDEX_W;
  localparam int unsigned DS_ROOT_BUCKETS = 1 << plm_pkg::H3_ROOT_INDEX_W;
  localparam int unsigned DS_LINK_BUCKETS = 1 << plm_pkg::H3_LINK_INDEX_W;

  localparam int unsigned DS_HOLDBACK_DEPTH = 16;

endpackage
