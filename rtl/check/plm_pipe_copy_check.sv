// Assertions for the reset, advance, slot phase and initialization copies of plm_core
module plm_pipe_copy_check #(
    parameter int unsigned COPIES = 8,
    parameter int unsigned RESETS = 12
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RESETS-1:0]      copy_reset,
    input logic                   frontend_rst_n,
    input logic                   advance,
    input logic [       1:0]      phase,
    input logic                   init_busy,
    input logic                   status_init_busy,
    input logic [COPIES-1:0]      copy_advance,
    input logic [COPIES-1:0][1:0] copy_phase,
    input logic [COPIES-1:0]      copy_init
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every reset copy is rst_n one cycle late, in reset as well
  for (genvar i = 0; i < RESETS; i++) begin : g_reset
    a_reset_copy :
    assert property (disable iff (1'b0) ##1 copy_reset[i] == $past(rst_n));
  end

  // Every copy against the front end
  for (genvar i = 0; i < COPIES; i++) begin : g_copy
    a_advance_equal :
    assert property (copy_advance[i] == advance);
    a_phase_equal :
    assert property (copy_phase[i] == phase);
    a_init_equal :
    assert property (copy_init[i] == init_busy);
  end

  a_status_init_equal :
  assert property (status_init_busy == init_busy);

  // Out of reset frozen at phase 0 and busy, which the copies then follow.
  // The front end leaves reset with its own copy, one cycle after rst_n.
  logic reset_q;

  always_ff @(posedge clk) reset_q <= !frontend_rst_n;

  a_reset_value :
  assert property (@(posedge clk) disable iff (1'b0)
      reset_q && frontend_rst_n |-> !advance && phase == '0 && init_busy);

endmodule

bind plm_core plm_pipe_copy_check #(
    .COPIES(COPIES),
    .RESETS(RESETS)
) u_plm_pipe_copy_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .copy_reset      (unit_rst_n),
    .frontend_rst_n  (unit_rst_n[RESET_FRONTEND]),
    .advance         (frontend_pipe.advance),
    .phase           (frontend_pipe.phase),
    .init_busy       (frontend_pipe.init_busy),
    .status_init_busy(init_busy),
    .copy_advance    (copy_advance),
    .copy_phase      (copy_phase),
    .copy_init       (copy_init)
);
