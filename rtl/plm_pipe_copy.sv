// Advance and slot phase registers of one unit. Every copy loads the same
// output-ready term and resets like the front end's, so all of them agree in
// every cycle while each drives the enables of its own unit only.
module plm_pipe_copy (
    input logic            clk,
    input logic            rst_n,
    input logic            output_ready,
          plm_pipe_if.copy pipe
);

  logic       advance_q;
  logic [1:0] phase_q;

  // Yosys merges identical flops, which would give the whole die one advance
  // register again, so the block is marked to keep every copy as it is.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
      phase_q   <= '0;
    end else begin
      advance_q <= output_ready;
      if (advance_q) phase_q <= phase_q + 1'b1;
    end
  end

  assign pipe.advance = advance_q;
  assign pipe.phase   = phase_q;

endmodule
