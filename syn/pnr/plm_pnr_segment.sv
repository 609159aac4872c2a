// plm_segment in its plm_ds form with flat ports, for place and route
module plm_pnr_segment
  import plm_pkg::*;
#(
    localparam int unsigned ADDR_W = SEG_BITS + 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          output_ready,
    input  logic                          advance,
    input  logic       [             1:0] phase,
    input  logic                          init_busy,
    input  lookup_t                       stage1,
    input  v4_hashes_t                    hashes2,
    output logic                          prefix_slot,
    input  logic                          prefix_req,
    input  logic                          prefix_write,
    input  logic       [      ADDR_W-1:0] prefix_addr,
    input  logic       [SEG_PREFIX_W-1:0] prefix_wdata,
    output logic                          prefix_rvalid,
    output logic       [SEG_PREFIX_W-1:0] prefix_rdata,
    output logic                          root_slot,
    input  logic                          root_req,
    input  logic                          root_write,
    input  logic       [      ADDR_W-1:0] root_addr,
    input  logic       [  SEG_ROOT_W-1:0] root_wdata,
    output logic                          root_rvalid,
    output logic       [  SEG_ROOT_W-1:0] root_rdata,
    output cand_t                         cand,
    output logic                          root_valid,
    output seg_root_t                     root
);

  plm_pipe_if pipe ();
  plm_lookup_if lookup ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(SEG_PREFIX_W)
  ) prefix_port ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(SEG_ROOT_W)
  ) root_port ();
  plm_cand_if cand_port ();
  plm_root_if root_out ();

  assign pipe.output_ready = output_ready;
  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;
  assign lookup.stage1 = stage1;
  assign lookup.hashes2 = hashes2;

  assign prefix_slot = prefix_port.slot;
  assign prefix_port.req = prefix_req;
  assign prefix_port.write = prefix_write;
  assign prefix_port.addr = prefix_addr;
  assign prefix_port.wdata = prefix_wdata;
  assign prefix_rvalid = prefix_port.rvalid;
  assign prefix_rdata = prefix_port.rdata;

  assign root_slot = root_port.slot;
  assign root_port.req = root_req;
  assign root_port.write = root_write;
  assign root_port.addr = root_addr;
  assign root_port.wdata = root_wdata;
  assign root_rvalid = root_port.rvalid;
  assign root_rdata = root_port.rdata;

  assign cand = cand_port.cand;
  assign root_valid = root_out.valid;
  assign root = root_out.root;

  plm_segment #(
      .DUAL_STACK(1'b1)
  ) u_segment (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe       (pipe),
      .lookup     (lookup),
      .prefix_port(prefix_port),
      .root_port  (root_port),
      .cand       (cand_port),
      .root       (root_out)
  );

endmodule
