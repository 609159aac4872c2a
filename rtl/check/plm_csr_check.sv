// Assertions for plm_csr
module plm_csr_check
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32,
    parameter int unsigned FIFO_DEPTH = 16,
    parameter int unsigned IRQ_W = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            port_rst_n,
    input logic                            s_axi_awvalid,
    input logic                            s_axi_awready,
    input logic [              ADDR_W-1:0] s_axi_awaddr,
    input logic                            s_axi_wvalid,
    input logic                            s_axi_wready,
    input logic [              DATA_W-1:0] s_axi_wdata,
    input logic [            DATA_W/8-1:0] s_axi_wstrb,
    input logic                            s_axi_bvalid,
    input logic                            s_axi_bready,
    input logic [                     1:0] s_axi_bresp,
    input logic                            s_axi_arvalid,
    input logic                            s_axi_arready,
    input logic [              ADDR_W-1:0] s_axi_araddr,
    input logic                            s_axi_rvalid,
    input logic                            s_axi_rready,
    input logic [              DATA_W-1:0] s_axi_rdata,
    input logic [                     1:0] s_axi_rresp,
    input logic                            irq,
    input logic                            cmd_valid,
    input logic                            cmd_ready,
    input cmd_t                            cmd,
    input logic                            cpl_valid,
    input logic                            cpl_ready,
    input cpl_t                            cpl,
    input logic                            init_busy,
    input logic                            read_selected,
    input logic                            read_select_onehot,
    input logic                            write_selected,
    input logic                            write_select_onehot
);

  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] FULL = LEVEL_W'(FIFO_DEPTH);
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned ERR_CODES = 6;
  localparam int unsigned ERROR_W = ERR_CODES + 1;
  localparam int unsigned CPL_AVAIL = 0;
  localparam int unsigned PUSH_ERROR = 1;
  localparam int unsigned SWEEP_DONE = 2;
  localparam int unsigned CPL_VALID = 31;

  localparam logic [DATA_W-1:0] ID_VALUE = DUAL_STACK ? 32'h504C_4D44 : 32'h504C_4D34;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [ADDR_W-1:0] ID = 12'h000;
  localparam logic [ADDR_W-1:0] VERSION = 12'h004;
  localparam logic [ADDR_W-1:0] STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] ERROR = 12'h00C;
  localparam logic [ADDR_W-1:0] IRQ_STATUS = 12'h010;
  localparam logic [ADDR_W-1:0] IRQ_ENABLE = 12'h014;
  localparam logic [ADDR_W-1:0] CMD_PREFIX0 = 12'h020;
  localparam logic [ADDR_W-1:0] CMD_LEN = 12'h030;
  localparam logic [ADDR_W-1:0] CMD_FAMILY = 12'h034;
  localparam logic [ADDR_W-1:0] CMD_NH = 12'h038;
  localparam logic [ADDR_W-1:0] CMD_OPCODE = 12'h03C;
  localparam logic [ADDR_W-1:0] CMD_TAG = 12'h040;
  localparam logic [ADDR_W-1:0] CMD_PUSH = 12'h044;
  localparam logic [ADDR_W-1:0] CPL_POP = 12'h048;
  localparam logic [ADDR_W-1:0] ERR_FIRST = 12'h060;

  // Register map as the interface document gives it
  function automatic logic in_map(input logic [ADDR_W-1:0] addr);
    int unsigned offset;
    offset = 32'(addr);
    if (offset <= 32'h014 || (offset >= 32'h020 && offset <= 32'h048)) return 1'b1;
    if (offset >= 32'h060 && offset <= 32'h074) return 1'b1;
    if (offset >= 32'h080 && offset <= 32'h088) return 1'b1;
    if (offset >= 32'h090 && offset <= 32'h098) return 1'b1;
    if (offset >= 32'h0A0 && offset <= 32'h0DC) return 1'b1;
    if (!DUAL_STACK) return 1'b0;
    if (offset >= 32'h100 && offset <= 32'h120) return 1'b1;
    if (offset >= 32'h140 && offset <= 32'h160) return 1'b1;
    if (offset >= 32'h200 && offset <= 32'h270) return 1'b1;
    return offset >= 32'h280 && offset <= 32'h2F0;
  endfunction

  // Offsets a write can change
  function automatic logic writable(input logic [ADDR_W-1:0] addr);
    int unsigned offset;
    offset = 32'(addr);
    return offset inside {32'h00C, 32'h010, 32'h014} || (offset >= 32'h020 && offset <= 32'h044);
  endfunction

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  logic [ADDR_W-1:0] write_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic bvalid_q;
  logic rvalid_q;
  logic b_new;
  logic r_new;
  logic read_has_value;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire  = s_axi_rvalid && s_axi_rready;

  // Responses not held over from the cycle before
  assign b_new   = s_axi_bvalid && !bvalid_q;
  assign r_new   = s_axi_rvalid && !rvalid_q;

  // Requests without a response yet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
      bvalid_q  <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_fire) - 2'(b_fire);
      w_open_q  <= w_open_q + 2'(w_fire) - 2'(b_fire);
      ar_open_q <= ar_open_q + 2'(ar_fire) - 2'(r_fire);
      bvalid_q  <= s_axi_bvalid && !s_axi_bready;
      rvalid_q  <= s_axi_rvalid && !s_axi_rready;
    end
  end

  // Accepted addresses, word aligned
  always_ff @(posedge clk) begin
    if (aw_fire) write_addr_q <= {s_axi_awaddr[ADDR_W-1:2], 2'b00};
    if (ar_fire) read_addr_q <= {s_axi_araddr[ADDR_W-1:2], 2'b00};
  end

  assign read_has_value = in_map(read_addr_q) && read_addr_q != CMD_PUSH;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Nothing accepted or answered in reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |->
      !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid);

  // Master side held until ready. A master may lower its valids in the first
  // cycle of reset at the port, one cycle before the block's own reset.
  a_aw_stable :
  assert property (disable iff (!rst_n || !port_rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ));
  a_w_stable :
  assert property (disable iff (!rst_n || !port_rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ));
  a_ar_stable :
  assert property (disable iff (!rst_n || !port_rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ));

  // Slave side held until ready
  a_b_stable :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(s_axi_bresp));
  a_r_stable :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));
  a_bresp_legal :
  assert property (s_axi_bvalid |-> s_axi_bresp inside {OKAY, SLVERR});
  a_rresp_legal :
  assert property (s_axi_rvalid |-> s_axi_rresp inside {OKAY, SLVERR});
  a_rdata_zero_on_error :
  assert property (s_axi_rvalid && s_axi_rresp == SLVERR |-> s_axi_rdata == '0);

  // One request at a time, ready low until its response has gone
  a_aw_closed :
  assert property (aw_open_q != 0 |-> !s_axi_awready);
  a_w_closed :
  assert property (w_open_q != 0 |-> !s_axi_wready);
  a_ar_closed :
  assert property (ar_open_q != 0 |-> !s_axi_arready);

  // One response per request, in a later cycle than the request
  a_one_write :
  assert property (aw_open_q <= 1 && w_open_q <= 1);
  a_one_read :
  assert property (ar_open_q <= 1);
  a_b_after_request :
  assert property (s_axi_bvalid |-> aw_open_q == 1 && w_open_q == 1);
  a_r_after_request :
  assert property (s_axi_rvalid |-> ar_open_q == 1);

  // Register model from the bus alone. A write or read is executed in the
  // cycle before its response appears, so every modelled register lags its
  // flop by one cycle: in a cycle with a new response the model holds the
  // value the access saw.
  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] old_value,
                                              input logic [DATA_W-1:0] data,
                                              input logic [DATA_W/8-1:0] strobe);
    for (int i = 0; i < DATA_W / 8; i++) begin
      merge[8*i+:8] = strobe[i] ? data[8*i+:8] : old_value[8*i+:8];
    end
  endfunction

  logic [DATA_W-1:0] write_data_q;
  logic [DATA_W/8-1:0] write_strobe_q;
  logic [ERROR_W-1:0] write_clear;
  logic live_q;
  logic busy_last_q;
  logic busy_before_q;

  always_ff @(posedge clk) begin
    if (w_fire) begin
      write_data_q   <= s_axi_wdata;
      write_strobe_q <= s_axi_wstrb;
    end
  end

  assign write_clear = ERROR_W'(merge('0, write_data_q, write_strobe_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q        <= 1'b0;
      busy_last_q   <= 1'b1;
      busy_before_q <= 1'b1;
    end else begin
      live_q        <= 1'b1;
      busy_last_q   <= init_busy;
      busy_before_q <= busy_last_q;
    end
  end

  // Accesses executed in the cycle before
  logic write_done;
  logic read_done;
  logic push_done;
  logic push_ok;
  logic push_full;
  logic pop_done;

  assign write_done = b_new && in_map(write_addr_q);
  assign read_done  = r_new;

  // Command FIFO as the bus fills it and the core drains it
  localparam int unsigned SLOT_W = $clog2(FIFO_DEPTH);

  cmd_t [FIFO_DEPTH-1:0] cmd_queue_q;
  logic [SLOT_W-1:0] cmd_head_q;
  logic [SLOT_W-1:0] cmd_tail_q;
  logic [LEVEL_W-1:0] cmd_held_q;
  logic [LEVEL_W-1:0] cmd_level;
  logic [LEVEL_W-1:0] cmd_level_last_q;
  logic cmd_fire;
  cmd_t cmd_expected;

  // Completion FIFO as the core fills it and the bus drains it
  cpl_t [FIFO_DEPTH-1:0] cpl_queue_q;
  logic [SLOT_W-1:0] cpl_head_q;
  logic [SLOT_W-1:0] cpl_tail_q;
  logic [LEVEL_W-1:0] cpl_held_q;
  logic [LEVEL_W-1:0] cpl_level;
  logic [LEVEL_W-1:0] cpl_level_last_q;
  logic cpl_fire;
  logic cpl_fire_q;
  status_e cpl_status_q;

  // Staging, sticky and enable registers
  logic [3:0][DATA_W-1:0] prefix_q;
  logic [LEN_W-1:0] len_q;
  logic family_q;
  logic [NH_W-1:0] nh_q;
  logic [2:0] opcode_q;
  logic [CMD_TAG_W-1:0] tag_q;
  logic [ERROR_W-1:0] error_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [ERR_CODES-1:0][DATA_W-1:0] err_count_q;
  cmd_t staged;

  assign staged = '{
          opcode: opcode_q,
          family: family_q,
          len: len_q,
          prefix: {prefix_q[0], prefix_q[1], prefix_q[2], prefix_q[3]},
          nh: nh_q,
          tag: tag_q
      };

  assign push_done = write_done && write_addr_q == CMD_PUSH;
  assign push_full = push_done && cmd_level_last_q == FULL;
  assign push_ok = push_done && !push_full;
  assign cmd_fire = cmd_valid && cmd_ready;
  assign cmd_level = cmd_held_q + LEVEL_W'(push_ok);
  assign cmd_expected = (cmd_held_q != 0) ? cmd_queue_q[cmd_head_q] : staged;

  assign pop_done = read_done && read_addr_q == CPL_POP && cpl_level_last_q != 0;
  assign cpl_fire = cpl_valid && cpl_ready;
  assign cpl_level = cpl_held_q - LEVEL_W'(pop_done);

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (32'(slot) == FIFO_DEPTH - 1) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_head_q       <= '0;
      cmd_tail_q       <= '0;
      cmd_held_q       <= '0;
      cmd_level_last_q <= '0;
      cpl_head_q       <= '0;
      cpl_tail_q       <= '0;
      cpl_held_q       <= '0;
      cpl_level_last_q <= '0;
      cpl_fire_q       <= 1'b0;
    end else begin
      if (push_ok) begin
        cmd_queue_q[cmd_tail_q] <= staged;
        cmd_tail_q <= next_slot(cmd_tail_q);
      end
      if (cmd_fire) cmd_head_q <= next_slot(cmd_head_q);
      cmd_held_q       <= cmd_level - LEVEL_W'(cmd_fire);
      cmd_level_last_q <= cmd_level;

      if (cpl_fire) begin
        cpl_queue_q[cpl_tail_q] <= cpl;
        cpl_tail_q <= next_slot(cpl_tail_q);
      end
      if (pop_done) cpl_head_q <= next_slot(cpl_head_q);
      cpl_held_q       <= cpl_level + LEVEL_W'(cpl_fire);
      cpl_level_last_q <= cpl_level;
      cpl_fire_q       <= cpl_fire;
      cpl_status_q     <= cpl.status;
    end
  end

  // Registers, one cycle behind their flops
  logic [IRQ_W-1:0] irq_set;
  logic [ERROR_W-1:0] error_set;

  always_comb begin
    irq_set = '0;
    irq_set[CPL_AVAIL] = cpl_level_last_q != 0;
    irq_set[PUSH_ERROR] = push_full;
    irq_set[SWEEP_DONE] = busy_before_q && !busy_last_q;
  end

  always_comb begin
    error_set = ERROR_W'(push_full);
    for (int s = 1; s <= ERR_CODES; s++) begin
      if (cpl_fire_q && cpl_status_q == status_e'(s)) error_set[s] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !live_q) begin
      prefix_q     <= '0;
      len_q        <= '0;
      family_q     <= 1'b0;
      nh_q         <= '0;
      opcode_q     <= '0;
      tag_q        <= '0;
      error_q      <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      err_count_q  <= '0;
    end else begin
      if (write_done) begin
        for (int i = 0; i < 4; i++) begin
          if (write_addr_q == CMD_PREFIX0 + ADDR_W'(4 * i)) begin
            prefix_q[i] <= merge(prefix_q[i], write_data_q, write_strobe_q);
          end
        end
        unique case (write_addr_q)
          CMD_LEN: len_q <= LEN_W'(merge(DATA_W'(len_q), write_data_q, write_strobe_q));
          CMD_FAMILY: if (write_strobe_q[0]) family_q <= write_data_q[0];
          CMD_NH: nh_q <= NH_W'(merge(DATA_W'(nh_q), write_data_q, write_strobe_q));
          CMD_OPCODE: if (write_strobe_q[0]) opcode_q <= write_data_q[2:0];
          CMD_TAG: tag_q <= CMD_TAG_W'(merge(DATA_W'(tag_q), write_data_q, write_strobe_q));
          IRQ_ENABLE: irq_enable_q <= IRQ_W'(merge(DATA_W'(irq_enable_q), write_data_q,
                                                   write_strobe_q));
          default: ;
        endcase
      end

      // Sets win over a clear of the same cycle
      error_q <= error_q & ~((write_done && write_addr_q == ERROR) ?
          write_clear : '0) | error_set;
      irq_status_q <= irq_status_q & ~((write_done && write_addr_q == IRQ_STATUS) ?
          IRQ_W'(write_clear) : '0) | irq_set;

      for (int s = 1; s <= ERR_CODES; s++) begin
        if (cpl_fire_q && cpl_status_q == status_e'(s) && err_count_q[s-1] != '1) begin
          err_count_q[s-1] <= err_count_q[s-1] + 1'b1;
        end
      end
    end
  end

  // Value a read executed in the cycle before must return
  logic [DATA_W-1:0] read_expected;
  logic read_modelled;

  always_comb begin
    read_expected = '0;
    read_modelled = 1'b1;
    if (!in_map(read_addr_q)) begin
      read_expected = '0;
    end else if (read_addr_q == ID) begin
      read_expected = ID_VALUE;
    end else if (read_addr_q == VERSION) begin
      read_expected = VERSION_VALUE;
    end else if (read_addr_q == STATUS) begin
      read_expected[0] = busy_before_q;
      read_expected[1] = cmd_level_last_q == FULL;
      read_expected[2] = cmd_level_last_q == 0;
      read_expected[8+:LEVEL_W] = cmd_level_last_q;
      read_expected[16+:LEVEL_W] = cpl_level_last_q;
    end else if (read_addr_q == ERROR) begin
      read_expected = DATA_W'(error_q);
    end else if (read_addr_q == IRQ_STATUS) begin
      read_expected = DATA_W'(irq_status_q);
    end else if (read_addr_q == IRQ_ENABLE) begin
      read_expected = DATA_W'(irq_enable_q);
    end else if (read_addr_q >= CMD_PREFIX0 && read_addr_q < CMD_LEN) begin
      read_expected = prefix_q[read_addr_q[3:2]];
    end else if (read_addr_q == CMD_LEN) begin
      read_expected = DATA_W'(len_q);
    end else if (read_addr_q == CMD_FAMILY) begin
      read_expected = DATA_W'(family_q);
    end else if (read_addr_q == CMD_NH) begin
      read_expected = DATA_W'(nh_q);
    end else if (read_addr_q == CMD_OPCODE) begin
      read_expected = DATA_W'(opcode_q);
    end else if (read_addr_q == CMD_TAG) begin
      read_expected = DATA_W'(tag_q);
    end else if (read_addr_q == CMD_PUSH) begin
      read_expected = '0;
    end else if (read_addr_q == CPL_POP) begin
      if (cpl_level_last_q != 0) begin
        read_expected[CPL_VALID] = 1'b1;
        read_expected[16+:$bits(status_e)] = cpl_queue_q[cpl_head_q].status;
        read_expected[CMD_TAG_W-1:0] = cpl_queue_q[cpl_head_q].tag;
      end
    end else if (read_addr_q >= ERR_FIRST && read_addr_q < ERR_FIRST + ADDR_W'(4 * ERR_CODES)) begin
      read_expected = err_count_q[32'(read_addr_q-ERR_FIRST)/4];
    end else begin
      // Occupancy copies are not modelled
      read_modelled = 1'b0;
    end
  end

  // Response codes
  a_bresp_code :
  assert property (b_new |-> s_axi_bresp == ((in_map(write_addr_q) && !push_full) ? OKAY : SLVERR));
  a_rresp_code :
  assert property (r_new |-> s_axi_rresp == (in_map(read_addr_q) ? OKAY : SLVERR));

  // Read data against the model
  a_read_value :
  assert property (r_new && read_modelled |-> s_axi_rdata == read_expected)
  else $error("%m: read of %h returned %h, want %h", read_addr_q, s_axi_rdata, read_expected);

  // Commands leave in push order with the staged fields, and completions enter
  // whenever there is room
  a_cmd_valid :
  assert property (cmd_valid == (cmd_level != 0));
  a_cmd_order :
  assert property (cmd_valid |-> cmd == cmd_expected)
  else $error("%m: command tag %h leaves, want tag %h", cmd.tag, cmd_expected.tag);
  a_cpl_ready :
  assert property (cpl_ready == (cpl_level != FULL));

  // Registered decodes one-hot and in agreement with the map. A read of
  // CMD_PUSH selects nothing because the register is write only.
  a_read_select_onehot :
  assert property (ar_open_q != 0 |-> read_select_onehot);
  a_read_select_map :
  assert property (ar_open_q != 0 |-> read_selected == read_has_value);
  a_write_select_onehot :
  assert property (aw_open_q != 0 |-> write_select_onehot);
  a_write_select_map :
  assert property (aw_open_q != 0 |-> write_selected == writable(write_addr_q));

  // Interrupt one cycle after a pending and enabled status bit
  a_irq :
  assert property (irq == |(irq_status_q & irq_enable_q))
  else $error("%m: irq %0b, status %b enable %b", irq, irq_status_q, irq_enable_q);

endmodule

// The block sees only its registered copy of the reset, so the port reset is
// reached by name at the input of that register in the top. The unit testbench
// resets the block from its own rst_n and defines PLM_CSR_PORT_RST_N as rst_n.
`ifndef PLM_CSR_PORT_RST_N
`define PLM_CSR_PORT_RST_N u_csr_reset.d
`endif

bind plm_csr plm_csr_check #(
    .DUAL_STACK(DUAL_STACK),
    .ADDR_W    (ADDR_W),
    .DATA_W    (DATA_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .IRQ_W     (IRQ_W)
) u_plm_csr_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .port_rst_n         (`PLM_CSR_PORT_RST_N),
    .s_axi_awvalid      (s_axi_awvalid),
    .s_axi_awready      (s_axi_awready),
    .s_axi_awaddr       (s_axi_awaddr),
    .s_axi_wvalid       (s_axi_wvalid),
    .s_axi_wready       (s_axi_wready),
    .s_axi_wdata        (s_axi_wdata),
    .s_axi_wstrb        (s_axi_wstrb),
    .s_axi_bvalid       (s_axi_bvalid),
    .s_axi_bready       (s_axi_bready),
    .s_axi_bresp        (s_axi_bresp),
    .s_axi_arvalid      (s_axi_arvalid),
    .s_axi_arready      (s_axi_arready),
    .s_axi_araddr       (s_axi_araddr),
    .s_axi_rvalid       (s_axi_rvalid),
    .s_axi_rready       (s_axi_rready),
    .s_axi_rdata        (s_axi_rdata),
    .s_axi_rresp        (s_axi_rresp),
    .irq                (irq),
    .cmd_valid          (cmd_valid),
    .cmd_ready          (cmd_ready),
    .cmd                (cmd),
    .cpl_valid          (cpl_valid),
    .cpl_ready          (cpl_ready),
    .cpl                (cpl),
    .init_busy          (init_busy),
    .read_selected      (|read_select_q),
    .read_select_onehot ($onehot0(read_select_q)),
    .write_selected     (|write_select_q),
    .write_select_onehot($onehot0(write_select_q))
);
