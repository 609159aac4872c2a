// Assertions for plm_fifo
module plm_fifo_check #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic [          DEPTH-1:0] entry_valid
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Bounds
  a_count_bound :
  assert property (count <= FULL);
  a_count_matches_valid :
  assert property (count == $countones(entry_valid));
  a_valid_packed :
  assert property ((entry_valid & (entry_valid + 1'b1)) == '0);
  a_pop_valid :
  assert property (pop_valid == (count != 0));
  a_push_ready :
  assert property (push_ready == (count != FULL));

  // No overflow or underflow
  a_no_overflow :
  assert property (push_fire && !pop_fire |-> count < FULL);
  a_no_underflow :
  assert property (pop_fire |-> count > 0);
  a_count_step :
  assert property ($past(rst_n) |-> count == $past(count) + $past(push_fire) - $past(pop_fire));

  // Head held until popped
  a_head_stable :
  assert property (pop_valid && !pop_ready |=> pop_valid && $stable(pop_data));

endmodule

bind plm_fifo plm_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_plm_fifo_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (push_valid),
    .push_ready (push_ready),
    .pop_valid  (pop_valid),
    .pop_ready  (pop_ready),
    .pop_data   (pop_data),
    .count      (count),
    .entry_valid(entry_valid)
);
