// Deepest internal match of the part-two walk, from the QL4 level's registers
// in DS_ST_RESULT_ISSUE
interface plm_match_if;
  import plm_pkg::*;

  logic                     hit;
  logic [LEN_W-1:0]         len;
  logic [RES_PTR_W-1:0]     addr;
  logic [RESULT_LANE_W-1:0] lane;

  modport source(output hit, output len, output addr, output lane);
  modport sink(input hit, input len, input addr, input lane);
endinterface
