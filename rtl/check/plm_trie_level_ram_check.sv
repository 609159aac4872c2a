// Assertions for a trie level's node RAM and slot port
module plm_trie_level_ram_check #(
    parameter int unsigned LATENCY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic slot,
    input logic lookup_read,
    input logic en,
    input logic write,
    input logic rvalid,
    input logic port_read
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Lookup reads stay out of the slot
  a_read_no_slot :
  assert property (lookup_read |-> !slot);

  // Port accesses only in the slot
  a_port_in_slot :
  assert property (en && !lookup_read |-> slot);
  a_write_in_slot :
  assert property (write |-> slot);

  // Read data exactly LATENCY advances after a slot read
  logic [LATENCY-1:0] port_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) port_read_q <= '0;
    else if (advance) port_read_q <= LATENCY'({port_read_q, port_read});
  end

  a_rvalid_exact :
  assert property (rvalid == (advance && port_read_q[LATENCY-1]));

endmodule

bind plm_trie_level_ram plm_trie_level_ram_check #(
    .LATENCY(LATENCY)
) u_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .advance    (pipe.advance),
    .slot       (slot),
    .lookup_read(pipe.advance && read),
    .en         (u_ram.en),
    .write      (u_ram.en && u_ram.write),
    .rvalid     (port.rvalid),
    .port_read  (slot && port.req && !port.write)
);
