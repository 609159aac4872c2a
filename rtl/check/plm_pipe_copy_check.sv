// Assertions for the advance and slot phase copies of plm_core
module plm_pipe_copy_check #(
    parameter int unsigned COPIES = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   advance,
    input logic [       1:0]      phase,
    input logic [COPIES-1:0]      copy_advance,
    input logic [COPIES-1:0][1:0] copy_phase
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every copy against the front end
  for (genvar i = 0; i < COPIES; i++) begin : g_copy
    a_advance_equal :
    assert property (copy_advance[i] == advance);
    a_phase_equal :
    assert property (copy_phase[i] == phase);
  end

  // Out of reset frozen at phase 0, which the copies then follow
  logic reset_q;

  always_ff @(posedge clk) reset_q <= !rst_n;

  a_reset_value :
  assert property (@(posedge clk) disable iff (1'b0) reset_q && rst_n |-> !advance && phase == '0);

endmodule

bind plm_core plm_pipe_copy_check #(
    .COPIES(COPIES)
) u_plm_pipe_copy_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance     (frontend_pipe.advance),
    .phase       (frontend_pipe.phase),
    .copy_advance(copy_advance),
    .copy_phase  (copy_phase)
);
