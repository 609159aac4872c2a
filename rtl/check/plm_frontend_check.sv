// Assertions for plm_frontend
module plm_frontend_check
  import plm_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             port_rst_n,
    input logic             req_valid,
    input logic             req_ready,
    input logic [KEY_W-1:0] req_key,
    input logic             req_family,
    input logic [TAG_W-1:0] req_tag,
    input logic             resp_valid,
    input logic             resp_ready,
    input logic             advance,
    input logic [      1:0] phase,
    input logic             init_busy,
    input logic [SEQ_W-1:0] accept_count,
    input logic             stage1_valid
);

  logic accepted;

  assign accepted = req_valid && req_ready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Request handshake. The source may drop a waiting request in the first
  // cycle of reset at the port, one cycle before the unit's own reset.
  a_req_hold :
  assert property (disable iff (!rst_n || !port_rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_key, req_family, req_tag}
  ));
  a_req_ready_advance :
  assert property (req_ready |-> advance);
  a_req_ready_slot :
  assert property (req_ready |-> phase != SLOT_ACCEPT_PHASE);
  a_req_ready_init :
  assert property (req_ready |-> !init_busy);
  a_req_ready_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !req_ready);

  // Pipeline control
  a_advance :
  assert property ($past(rst_n) |-> advance == $past(resp_ready || !resp_valid));
  a_freeze_refused :
  assert property ($past(rst_n) && !advance |-> $past(resp_valid && !resp_ready));
  a_phase_step :
  assert property ($past(rst_n) && $past(advance) |-> phase == $past(phase) + 2'd1);
  a_phase_hold :
  assert property ($past(rst_n) && !$past(advance) |-> $stable(phase));
  a_accept_count :
  assert property ($past(rst_n) |-> accept_count == $past(accept_count) + SEQ_W'($past(accepted)));
  a_stage1_load :
  assert property ($past(rst_n) && $past(advance) |-> stage1_valid == $past(accepted));
  a_stage1_hold :
  assert property ($past(rst_n) && !$past(advance) |-> $stable(stage1_valid));

endmodule

// The unit sees only its registered copy of the reset, so the port reset is
// reached by name in plm_core. The proof harness resets the front end from its
// own rst_n and defines PLM_FRONTEND_PORT_RST_N as rst_n.
`ifndef PLM_FRONTEND_PORT_RST_N
`define PLM_FRONTEND_PORT_RST_N plm_core.rst_n
`endif

bind plm_frontend plm_frontend_check u_plm_frontend_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .port_rst_n  (`PLM_FRONTEND_PORT_RST_N),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_key     (req_key),
    .req_family  (req_family),
    .req_tag     (req_tag),
    .resp_valid  (resp_valid),
    .resp_ready  (resp_ready),
    .advance     (pipe.advance),
    .phase       (pipe.phase),
    .init_busy   (pipe.init_busy),
    .accept_count(pipe.accept_count),
    .stage1_valid(lookup.stage1.valid)
);
