// Shares one RAM slot port between the update engine and the allocator
module plm_mem_mux (
    input logic          clk,
    input logic          rst_n,
    plm_mem_if.ram       primary,
    plm_mem_if.ram       secondary,
    plm_mem_if.master    ram
);

  logic use_primary;
  logic read_owner_primary_q;

  // Engine first
  assign use_primary = primary.req;

  assign ram.req = primary.req || secondary.req;
  assign ram.write = use_primary ? primary.write : secondary.write;
  assign ram.addr = use_primary ? primary.addr : secondary.addr;
  assign ram.wdata = use_primary ? primary.wdata : secondary.wdata;

  assign primary.slot = ram.slot;
  assign secondary.slot = ram.slot && !primary.req;

  // Read data goes back to whoever issued the last read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_owner_primary_q <= 1'b1;
    end else if (ram.slot && ram.req && !ram.write) begin
      read_owner_primary_q <= use_primary;
    end
  end

  assign primary.rvalid = ram.rvalid && read_owner_primary_q;
  assign secondary.rvalid = ram.rvalid && !read_owner_primary_q;
  assign primary.rdata = ram.rdata;
  assign secondary.rdata = ram.rdata;

endmodule
