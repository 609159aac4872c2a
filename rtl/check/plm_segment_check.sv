// Assertions for plm_segment
module plm_segment_check (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic slot,
    input logic stage1_valid,
    input logic prefix_en,
    input logic root_en,
    input logic prefix_rvalid,
    input logic root_rvalid,
    input logic prefix_port_read,
    input logic root_port_read
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Slot never meets a lookup
  a_slot_empty :
  assert property (slot |-> !stage1_valid);

  // RAMs touched only in advancing cycles
  a_prefix_advance :
  assert property (prefix_en |-> advance);
  a_root_advance :
  assert property (root_en |-> advance);
  a_prefix_rvalid :
  assert property (prefix_rvalid |-> advance);
  a_root_rvalid :
  assert property (root_rvalid |-> advance);

  // Read data exactly one advance after a slot read
  logic prefix_read_q;
  logic root_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_read_q <= 1'b0;
      root_read_q   <= 1'b0;
    end else if (advance) begin
      prefix_read_q <= prefix_port_read;
      root_read_q   <= root_port_read;
    end
  end

  a_prefix_rvalid_exact :
  assert property (prefix_rvalid == (advance && prefix_read_q));
  a_root_rvalid_exact :
  assert property (root_rvalid == (advance && root_read_q));

endmodule

bind plm_segment plm_segment_check u_plm_segment_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .advance         (pipe.advance),
    .slot            (slot),
    .stage1_valid    (lookup.stage1.valid),
    .prefix_en       (prefix_en),
    .root_en         (root_en),
    .prefix_rvalid   (prefix_port.rvalid),
    .root_rvalid     (root_port.rvalid),
    .prefix_port_read(slot && prefix_port.req && !prefix_port.write),
    .root_port_read  (slot && root_port.req && !root_port.write)
);
