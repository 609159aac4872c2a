// Register kept apart from its identical copies in synthesis. Yosys merges
// flops with the same inputs, which would undo the copies that exist to cut
// fanout (the advance and phase copies, and a RAM's request and held address
// per row group), so each copy sits in a module whose hierarchy is kept.
(* keep_hierarchy *)
module plm_keep_reg #(
    parameter int unsigned WIDTH = 1,
    parameter bit RESET = 1'b0,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  always_ff @(posedge clk) begin
    if (RESET && !rst_n) q <= RESET_VALUE;
    else if (en) q <= d;
  end

endmodule
