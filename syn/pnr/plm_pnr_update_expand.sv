// plm_update_expand in its plm_ds form with flat ports, for place and route
// with its own RAMs
module plm_pnr_update_expand
  import plm_pkg::*;
#(
    localparam int unsigned ADDR_W = SEG_BITS + 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       output_ready,
    input  logic                       advance,
    input  logic    [             1:0] phase,
    input  logic                       init_busy,
    input  logic                       op_req,
    input  cmd_t                       op_cmd,
    output logic                       op_done,
    output status_e                    op_status,
    input  logic                       prefix_slot,
    output logic                       prefix_req,
    output logic                       prefix_write,
    output logic    [      ADDR_W-1:0] prefix_addr,
    output logic    [SEG_PREFIX_W-1:0] prefix_wdata,
    input  logic                       prefix_rvalid,
    input  logic    [SEG_PREFIX_W-1:0] prefix_rdata,
    output logic                       sweep_busy
);

  plm_pipe_if pipe ();
  plm_short_op_if op ();
  plm_mem_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(SEG_PREFIX_W)
  ) prefix_port ();

  assign pipe.output_ready = output_ready;
  assign pipe.advance = advance;
  assign pipe.phase = phase;
  assign pipe.init_busy = init_busy;

  assign op.req = op_req;
  assign op.cmd = op_cmd;
  assign op_done = op.done;
  assign op_status = op.status;

  assign prefix_port.slot = prefix_slot;
  assign prefix_req = prefix_port.req;
  assign prefix_write = prefix_port.write;
  assign prefix_addr = prefix_port.addr;
  assign prefix_wdata = prefix_port.wdata;
  assign prefix_port.rvalid = prefix_rvalid;
  assign prefix_port.rdata = prefix_rdata;

  plm_update_expand #(
      .DUAL_STACK(1'b1)
  ) u_update_expand (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe       (pipe),
      .op         (op),
      .prefix_port(prefix_port),
      .sweep_busy (sweep_busy)
  );

endmodule
