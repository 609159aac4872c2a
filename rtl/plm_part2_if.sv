// Root entry of an IPv6 lookup for the part-two walk, valid in DS_ST_QL1_ISSUE.
// Both fields must come straight from flops, because QL1 reads at latency 2 and
// takes its address from here.
interface plm_part2_if;
  import plm_pkg::*;

  logic                   hit;
  logic [CHILD_PTR_W-1:0] ql1_ptr;

  modport source(output hit, output ql1_ptr);
  modport sink(input hit, input ql1_ptr);
endinterface
