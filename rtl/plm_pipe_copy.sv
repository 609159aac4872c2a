// Advance, slot phase and initialization registers of one unit. Every copy
// loads the same three terms and resets like the front end's registers, so all
// copies agree in every cycle while each drives the enables of its own unit
// only.
module plm_pipe_copy (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  output_ready,
    input logic            [1:0] next_phase,
    input logic                  init_next,
          plm_pipe_if.copy       pipe
);

  // RAMs keep their own advance copies per row group, loaded from the term
  assign pipe.output_ready = output_ready;

  plm_keep_reg #(
      .WIDTH(1),
      .RESET(1'b1)
  ) u_advance (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (output_ready),
      .q    (pipe.advance)
  );

  plm_keep_reg #(
      .WIDTH(2),
      .RESET(1'b1)
  ) u_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (next_phase),
      .q    (pipe.phase)
  );

  // Busy from reset until the sweeps are done
  plm_keep_reg #(
      .WIDTH      (1),
      .RESET      (1'b1),
      .RESET_VALUE(1'b1)
  ) u_init (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (init_next),
      .q    (pipe.init_busy)
  );

endmodule
