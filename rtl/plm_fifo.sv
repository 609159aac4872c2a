// Synchronous FIFO in flops, head always in entry 0
module plm_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0] entry_valid;
  logic [WIDTH-1:0] entry_data[DEPTH];
  logic push_fire;
  logic pop_fire;
  logic [COUNT_W-1:0] write_index;

  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;
  assign write_index = count - COUNT_W'(pop_fire);

  assign push_ready = !entry_valid[DEPTH-1];
  assign pop_valid = entry_valid[0];
  assign pop_data = entry_data[0];

  // Occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      count <= '0;
    end else if (push_fire && !pop_fire) begin
      entry_valid <= DEPTH'({entry_valid, 1'b1});
      count <= count + 1'b1;
    end else if (pop_fire && !push_fire) begin
      entry_valid <= entry_valid >> 1;
      count <= count - 1'b1;
    end
  end

  // Storage shifts toward the head on a pop
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic [WIDTH-1:0] next_in_line;

    if (i + 1 < DEPTH) begin : g_shift
      assign next_in_line = entry_data[i+1];
    end else begin : g_last
      assign next_in_line = entry_data[i];
    end

    always_ff @(posedge clk) begin
      if (push_fire && write_index == COUNT_W'(i)) entry_data[i] <= push_data;
      else if (pop_fire) entry_data[i] <= next_in_line;
    end
  end

endmodule
