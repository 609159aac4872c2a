// Assertions for plm_update_expand
module plm_update_expand_check
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 1'b0,
    localparam int unsigned PORT_ADDR_W = SEG_BITS + int'(DUAL_STACK)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          advance,
    input logic                          op_req,
    input cmd_t                          op_cmd,
    input logic                          op_done,
    input status_e                       op_status,
    input logic                          port_slot,
    input logic                          port_req,
    input logic                          port_write,
    input logic        [PORT_ADDR_W-1:0] port_addr,
    input seg_prefix_t                   port_wdata,
    input logic                          sweep_busy
);

  logic                   done_seen_q;
  logic [  SEG_LEN_W-1:0] cmd_len;
  logic [PORT_ADDR_W-1:0] cmd_segment;
  logic [PORT_ADDR_W-1:0] range_mask;

  // In plm_ds the family bit heads the address, so it is part of every range
  assign cmd_len = SEG_LEN_W'(op_cmd.len);
  assign cmd_segment = PORT_ADDR_W'({op_cmd.family, op_cmd.prefix[KEY_W-1-:SEG_BITS]});
  assign range_mask = PORT_ADDR_W'({1'b1, SEG_BITS'(32'hffff << (SEG_BITS - 32'(cmd_len)))});

  always_ff @(posedge clk) begin
    if (!rst_n) done_seen_q <= 1'b0;
    else if (!op_req) done_seen_q <= 1'b0;
    else if (op_done && advance) done_seen_q <= 1'b1;
  end

  // Op handshake
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_req && !(op_done && advance) |=> op_req && $stable(
      op_cmd
  ));

  a_done_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> op_req);

  a_done_one_advance :
  assert property (@(posedge clk) disable iff (!rst_n) op_done && advance |=> !op_done);

  a_one_done_per_req :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> !done_seen_q);

  // The engine answers bad opcodes itself, so the status decode never sees one
  a_opcode_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_req |-> op_cmd.opcode inside {OP_INSERT, OP_DELETE, OP_MODIFY});

  a_short_len :
  assert property (@(posedge clk) disable iff (!rst_n) op_req |-> op_cmd.len <= LEN_W'(SEG_BITS));

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_done |-> (op_status == ST_OK)
             || (op_status == ST_EXISTS && op_cmd.opcode == OP_INSERT)
             || (op_status == ST_NOT_FOUND && op_cmd.opcode inside {OP_DELETE, OP_MODIFY}));

  // A failed command leaves the table as it was
  logic written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) written_q <= 1'b0;
    else if (!op_req || sweep_busy || (op_done && advance)) written_q <= 1'b0;
    else if (advance && port_req && port_slot) written_q <= 1'b1;
  end

  a_failed_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_done && op_status != ST_OK |-> !written_q && !port_req);

  // Every write is taken before the completion
  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> !port_req || port_slot);

  // Sweep, once after reset
  a_sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_busy |=> !sweep_busy);

  a_no_done_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> !op_done);

  a_sweep_writes_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req && sweep_busy |-> port_write && port_wdata == '0);

  // The sweep clears every entry of both halves once, in address order
  logic [PORT_ADDR_W:0] swept_q;

  always_ff @(posedge clk) begin
    if (!rst_n) swept_q <= '0;
    else if (advance && sweep_busy && port_req && port_slot) swept_q <= swept_q + 1'b1;
  end

  a_sweep_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_busy && port_req |-> port_addr == swept_q[PORT_ADDR_W-1:0] && !swept_q[PORT_ADDR_W]);

  a_sweep_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sweep_busy |-> swept_q == (PORT_ADDR_W + 1)'(1 << PORT_ADDR_W));

  // Port
  a_port_in_op :
  assert property (@(posedge clk) disable iff (!rst_n) port_req |-> sweep_busy || op_req);

  a_port_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) port_req |-> port_write);

  a_port_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req && !port_slot |=> port_req && $stable(
      port_addr
  ) && $stable(
      port_wdata
  ));

  a_run_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req && !sweep_busy |-> ((port_addr ^ cmd_segment) & range_mask) == '0);

  a_run_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req && !sweep_busy |->
      ((op_cmd.opcode == OP_DELETE)
        ? (port_wdata.valid ? port_wdata.len < cmd_len : port_wdata == '0)
        : (port_wdata.valid && port_wdata.len == cmd_len && port_wdata.nh == op_cmd.nh)));

  // A run visits its range once, in address order, so every write of one
  // command lands above the one before it
  logic                   run_wrote_q;
  logic [PORT_ADDR_W-1:0] run_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !op_req || sweep_busy) begin
      run_wrote_q <= 1'b0;
    end else if (advance && port_req && port_slot) begin
      run_wrote_q <= 1'b1;
      run_last_q  <= port_addr;
    end
  end

  a_run_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req && port_slot && !sweep_busy && run_wrote_q |-> port_addr > run_last_q)
  else $error("%m: write to %h after %h in one command", port_addr, run_last_q);

  // Frozen cycles
  a_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(
      port_req
  ) && $stable(
      port_addr
  ) && $stable(
      port_wdata
  ) && $stable(
      op_done
  ) && $stable(
      sweep_busy
  ));

endmodule

bind plm_update_expand plm_update_expand_check #(
    .DUAL_STACK(DUAL_STACK)
) u_update_expand_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .advance   (pipe.advance),
    .op_req    (op.req),
    .op_cmd    (op.cmd),
    .op_done   (op.done),
    .op_status (op.status),
    .port_slot (prefix_port.slot),
    .port_req  (prefix_port.req),
    .port_write(prefix_port.write),
    .port_addr (prefix_port.addr),
    .port_wdata(prefix_port.wdata),
    .sweep_busy(sweep_busy)
);
