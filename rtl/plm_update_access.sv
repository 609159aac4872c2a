// Slot accesses of the update engine, one at a time, and the root RAM sweep
module plm_update_access
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    parameter int unsigned PL1_DEPTH = 30720,
    parameter int unsigned PL2_DEPTH = 157696,
    parameter int unsigned RESULT_DEPTH = 288768,
    parameter int unsigned PL3_DEPTH = 16384,
    parameter int unsigned PL4_DEPTH = 32768,
    parameter int unsigned QL1_DEPTH = 32768,
    parameter int unsigned QL2_DEPTH = 49152,
    parameter int unsigned QL3_DEPTH = 65536,
    parameter int unsigned QL4_DEPTH = 98304,
    localparam int unsigned ACCESS_RAMS = DS_POOLS + 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               advance,
    input  logic                               fence_reached,
    input  logic                               want_valid,
    input  logic             [ACCESS_RAMS-1:0] want_ram,
    input  logic                               want_write,
    input  logic             [  RES_PTR_W-1:0] want_addr,
    input  logic             [     NODE_W-1:0] want_wdata,
    output logic                               done,
    output logic             [     NODE_W-1:0] rdata,
    output logic                               sweep_busy,
           plm_mem_if.master                   root_port,
           plm_mem_if.master                   pl1_port,
           plm_mem_if.master                   pl2_port,
           plm_mem_if.master                   result_port,
           plm_mem_if.master                   pl3_port,
           plm_mem_if.master                   pl4_port,
           plm_mem_if.master                   ql1_port,
           plm_mem_if.master                   ql2_port,
           plm_mem_if.master                   ql3_port,
           plm_mem_if.master                   ql4_port
);

  localparam int unsigned ROOT_ADDR_W = SEG_BITS + int'(DUAL_STACK);
  localparam int unsigned ROOT_DEPTH = 1 << ROOT_ADDR_W;
  localparam int unsigned ROOT = DS_POOLS;

  // RAMs of latency 3, whose slot port registers the request itself
  function automatic logic [ACCESS_RAMS-1:0] registered_rams();
    logic [ACCESS_RAMS-1:0] rams;
    rams = '0;
    for (int code = 0; code < int'(DUAL_STACK ? DS_POOLS : V4_POOLS); code++) begin
      rams[code] = ram_code_latency(RAM_CODE_W'(code)) == 3;
    end
    return rams;
  endfunction

  localparam logic [ACCESS_RAMS-1:0] REGISTERED_RAMS = registered_rams();

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_ISSUED,
    ACC_READ
  } access_e;

  access_e                   access_q;
  logic    [ACCESS_RAMS-1:0] ram_q;
  logic    [ACCESS_RAMS-1:0] req_q;
  logic                      write_q;
  logic    [  RES_PTR_W-1:0] addr_q;
  logic    [     NODE_W-1:0] wdata_q;
  logic                      sweep_busy_q;
  logic    [ACCESS_RAMS-1:0] slot;
  logic    [ACCESS_RAMS-1:0] rvalid;
  logic                      taken;
  logic                      returned;

  // Access taken straight from the requester
  logic                      want_ok;
  logic    [ACCESS_RAMS-1:0] direct_req;
  logic                      direct;
  logic    [ACCESS_RAMS-1:0] port_req;
  logic                      port_write;
  // verilator lint_off UNUSEDSIGNAL
  // Pointers come at the widest RAM and each port takes its own low bits.
  logic    [  RES_PTR_W-1:0] port_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic    [     NODE_W-1:0] port_wdata;

  // RAM ports. A RAM of latency 3 registers the slot request itself, so an
  // idle access unit hands the requester's access straight to it. Its read
  // returns three advances after the slot, and without this the next access
  // of a read-then-write sequence would miss the RAM's following slot.
  assign want_ok = !sweep_busy_q && access_q == ACC_IDLE && want_valid && (!want_write || fence_reached);
  assign direct_req = want_ok ? want_ram & REGISTERED_RAMS : '0;
  assign direct = |direct_req;
  assign port_req = req_q | direct_req;
  assign port_write = direct ? want_write : write_q;
  assign port_addr = direct ? want_addr : addr_q;
  assign port_wdata = direct ? want_wdata : wdata_q;

  assign root_port.req = port_req[ROOT];
  assign root_port.write = port_write;
  assign root_port.addr = port_addr[ROOT_ADDR_W-1:0];
  assign root_port.wdata = port_wdata[SEG_ROOT_W-1:0];
  assign pl1_port.req = port_req[RAM_PL1];
  assign pl1_port.write = port_write;
  assign pl1_port.addr = port_addr[$clog2(PL1_DEPTH)-1:0];
  assign pl1_port.wdata = port_wdata;
  assign pl2_port.req = port_req[RAM_PL2];
  assign pl2_port.write = port_write;
  assign pl2_port.addr = port_addr[$clog2(PL2_DEPTH)-1:0];
  assign pl2_port.wdata = port_wdata;
  assign result_port.req = port_req[RAM_RESULT];
  assign result_port.write = port_write;
  assign result_port.addr = port_addr[$clog2(RESULT_DEPTH)-1:0];
  assign result_port.wdata = port_wdata[RESULT_W-1:0];

  // IPv6 node RAMs, never selected in plm_v4
  assign pl3_port.req = DUAL_STACK && port_req[RAM_PL3];
  assign pl3_port.write = port_write;
  assign pl3_port.addr = port_addr[$clog2(PL3_DEPTH)-1:0];
  assign pl3_port.wdata = port_wdata;
  assign pl4_port.req = DUAL_STACK && port_req[RAM_PL4];
  assign pl4_port.write = port_write;
  assign pl4_port.addr = port_addr[$clog2(PL4_DEPTH)-1:0];
  assign pl4_port.wdata = port_wdata;
  assign ql1_port.req = DUAL_STACK && port_req[RAM_QL1];
  assign ql1_port.write = port_write;
  assign ql1_port.addr = port_addr[$clog2(QL1_DEPTH)-1:0];
  assign ql1_port.wdata = port_wdata;
  assign ql2_port.req = DUAL_STACK && port_req[RAM_QL2];
  assign ql2_port.write = port_write;
  assign ql2_port.addr = port_addr[$clog2(QL2_DEPTH)-1:0];
  assign ql2_port.wdata = port_wdata;
  assign ql3_port.req = DUAL_STACK && port_req[RAM_QL3];
  assign ql3_port.write = port_write;
  assign ql3_port.addr = port_addr[$clog2(QL3_DEPTH)-1:0];
  assign ql3_port.wdata = port_wdata;
  assign ql4_port.req = DUAL_STACK && port_req[RAM_QL4];
  assign ql4_port.write = port_write;
  assign ql4_port.addr = port_addr[$clog2(QL4_DEPTH)-1:0];
  assign ql4_port.wdata = port_wdata;

  always_comb begin
    slot = '0;
    rvalid = '0;
    slot[ROOT] = root_port.slot;
    slot[RAM_PL1] = pl1_port.slot;
    slot[RAM_PL2] = pl2_port.slot;
    slot[RAM_RESULT] = result_port.slot;
    rvalid[ROOT] = root_port.rvalid;
    rvalid[RAM_PL1] = pl1_port.rvalid;
    rvalid[RAM_PL2] = pl2_port.rvalid;
    rvalid[RAM_RESULT] = result_port.rvalid;
    if (DUAL_STACK) begin
      slot[RAM_PL3]   = pl3_port.slot;
      slot[RAM_PL4]   = pl4_port.slot;
      slot[RAM_QL1]   = ql1_port.slot;
      slot[RAM_QL2]   = ql2_port.slot;
      slot[RAM_QL3]   = ql3_port.slot;
      slot[RAM_QL4]   = ql4_port.slot;
      rvalid[RAM_PL3] = pl3_port.rvalid;
      rvalid[RAM_PL4] = pl4_port.rvalid;
      rvalid[RAM_QL1] = ql1_port.rvalid;
      rvalid[RAM_QL2] = ql2_port.rvalid;
      rvalid[RAM_QL3] = ql3_port.rvalid;
      rvalid[RAM_QL4] = ql4_port.rvalid;
    end
  end

  assign taken = advance && |(slot & port_req);
  assign returned = advance && |(rvalid & ram_q);

  always_comb begin
    rdata = NODE_W'(root_port.rdata);
    if (ram_q[RAM_PL1]) rdata = pl1_port.rdata;
    else if (ram_q[RAM_PL2]) rdata = pl2_port.rdata;
    else if (ram_q[RAM_RESULT]) rdata = NODE_W'(result_port.rdata);
    else if (DUAL_STACK) begin
      if (ram_q[RAM_PL3]) rdata = pl3_port.rdata;
      else if (ram_q[RAM_PL4]) rdata = pl4_port.rdata;
      else if (ram_q[RAM_QL1]) rdata = ql1_port.rdata;
      else if (ram_q[RAM_QL2]) rdata = ql2_port.rdata;
      else if (ram_q[RAM_QL3]) rdata = ql3_port.rdata;
      else if (ram_q[RAM_QL4]) rdata = ql4_port.rdata;
    end
  end

  assign done = (access_q == ACC_ISSUED && taken && write_q) || (access_q == ACC_READ && returned) ||
      (direct && taken && want_write);
  assign sweep_busy = sweep_busy_q;

  // The sweep owns the root port from reset, writing every entry invalid
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q     <= ACC_IDLE;
      ram_q        <= ACCESS_RAMS'(1) << ROOT;
      req_q        <= ACCESS_RAMS'(1) << ROOT;
      write_q      <= 1'b1;
      addr_q       <= '0;
      wdata_q      <= '0;
      sweep_busy_q <= 1'b1;
    end else if (advance) begin
      if (sweep_busy_q) begin
        if (taken) begin
          addr_q <= addr_q + RES_PTR_W'(1);
          if (addr_q == RES_PTR_W'(ROOT_DEPTH - 1)) begin
            req_q        <= '0;
            sweep_busy_q <= 1'b0;
          end
        end
      end else begin
        unique case (access_q)
          ACC_IDLE: begin
            // Writes wait for the command fence
            if (want_ok) begin
              if (direct && taken) begin
                access_q <= want_write ? ACC_IDLE : ACC_READ;
                req_q    <= '0;
              end else begin
                access_q <= ACC_ISSUED;
                req_q    <= want_ram;
              end
              ram_q   <= want_ram;
              write_q <= want_write;
              addr_q  <= want_addr;
              wdata_q <= want_wdata;
            end
          end
          ACC_ISSUED: begin
            if (taken) begin
              access_q <= write_q ? ACC_IDLE : ACC_READ;
              req_q    <= '0;
            end
          end
          default: begin
            if (returned) access_q <= ACC_IDLE;
          end
        endcase
      end
    end
  end

endmodule
