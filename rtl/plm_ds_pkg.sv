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

  // Buckets per sub-table
  localparam int unsigned DS_BANK_BUCKETS = 512;
  localparam int unsigned DS_V6_BANK_BUCKETS = 256;
  localparam int unsigned DS_ROOT_BUCKETS = 4096;
  localparam int unsigned DS_LINK_BUCKETS = 256;

  localparam int unsigned DS_HOLDBACK_DEPTH = 16;

endpackage
