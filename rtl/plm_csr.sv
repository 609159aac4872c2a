// AXI4-Lite register block of plm_v4 and plm_ds. Software stages a command and
// pushes it into the command FIFO, and pops completions one read at a time. We
// hold one write and one read in flops and execute each in the next cycle. The
// register an access targets is decoded into one-hot selects as its address is
// accepted, so the write enables and the AND-OR read mux start from flops. The
// plm_ds build adds the occupancy of its extra pools and banks at offsets that
// plm_v4 leaves unused, and a plm_v4 offset selects the same register there.
module plm_csr
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    localparam int unsigned ADDR_W = 12,
    localparam int unsigned DATA_W = 32,
    localparam int unsigned BANKS = DUAL_STACK ? DS_BANK_COUNT : V4_BANKS,
    localparam int unsigned POOLS = DUAL_STACK ? DS_POOLS : V4_POOLS
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // AXI4-Lite slave
    input  logic                                    s_axi_awvalid,
    output logic                                    s_axi_awready,
    input  logic [  ADDR_W-1:0]                     s_axi_awaddr,
    input  logic                                    s_axi_wvalid,
    output logic                                    s_axi_wready,
    input  logic [  DATA_W-1:0]                     s_axi_wdata,
    input  logic [DATA_W/8-1:0]                     s_axi_wstrb,
    output logic                                    s_axi_bvalid,
    input  logic                                    s_axi_bready,
    output logic [         1:0]                     s_axi_bresp,
    input  logic                                    s_axi_arvalid,
    output logic                                    s_axi_arready,
    input  logic [  ADDR_W-1:0]                     s_axi_araddr,
    output logic                                    s_axi_rvalid,
    input  logic                                    s_axi_rready,
    output logic [  DATA_W-1:0]                     s_axi_rdata,
    output logic [         1:0]                     s_axi_rresp,
    output logic                                    irq,
    // Core side
    output logic                                    cmd_valid,
    input  logic                                    cmd_ready,
    output cmd_t                                    cmd,
    input  logic                                    cpl_valid,
    output logic                                    cpl_ready,
    input  cpl_t                                    cpl,
    input  logic                                    init_busy,
    input  logic [   BANKS-1:0][     STASH_IDX_W:0] stash_used,
    input  logic [   POOLS-1:0][       RES_PTR_W:0] pool_high_water,
    input  logic [   POOLS-1:0][       RES_PTR_W:0] pool_words_used,
    input  logic [   BANKS-1:0][BANK_ENTRIES_W-1:0] bank_entries
);

  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ERR_CODES = 6;
  localparam int unsigned ERROR_W = ERR_CODES + 1;
  localparam int unsigned IRQ_W = 3;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // STATUS and CPL_POP fields, named as in the C register header
  localparam int unsigned STATUS_INIT_BUSY = 0;
  localparam int unsigned STATUS_CMD_FULL = 1;
  localparam int unsigned STATUS_CMD_EMPTY = 2;
  localparam int unsigned STATUS_CMD_LEVEL_SHIFT = 8;
  localparam int unsigned STATUS_CPL_LEVEL_SHIFT = 16;
  localparam int unsigned CPL_VALID = 31;
  localparam int unsigned CPL_STATUS_SHIFT = 16;
  localparam int unsigned CPL_TAG_SHIFT = 0;

  // "PLM4" for plm_v4, "PLMD" for plm_ds
  localparam logic [DATA_W-1:0] ID_VALUE = DUAL_STACK ? 32'h504C_4D44 : 32'h504C_4D34;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Byte offsets
  localparam logic [ADDR_W-1:0] ID = 12'h000;
  localparam logic [ADDR_W-1:0] VERSION = 12'h004;
  localparam logic [ADDR_W-1:0] STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] ERROR = 12'h00C;
  localparam logic [ADDR_W-1:0] IRQ_STATUS = 12'h010;
  localparam logic [ADDR_W-1:0] IRQ_ENABLE = 12'h014;
  localparam logic [ADDR_W-1:0] CMD_PREFIX0 = 12'h020;
  localparam logic [ADDR_W-1:0] CMD_PREFIX3 = 12'h02C;
  localparam logic [ADDR_W-1:0] CMD_LEN = 12'h030;
  localparam logic [ADDR_W-1:0] CMD_FAMILY = 12'h034;
  localparam logic [ADDR_W-1:0] CMD_NH = 12'h038;
  localparam logic [ADDR_W-1:0] CMD_OPCODE = 12'h03C;
  localparam logic [ADDR_W-1:0] CMD_TAG = 12'h040;
  localparam logic [ADDR_W-1:0] CMD_PUSH = 12'h044;
  localparam logic [ADDR_W-1:0] CPL_POP = 12'h048;
  localparam logic [ADDR_W-1:0] ERR_FIRST = 12'h060;
  localparam logic [ADDR_W-1:0] ERR_LAST = 12'h074;
  localparam logic [ADDR_W-1:0] HIGH_WATER_FIRST = 12'h080;
  localparam logic [ADDR_W-1:0] HIGH_WATER_LAST = 12'h088;
  localparam logic [ADDR_W-1:0] WORDS_USED_FIRST = 12'h090;
  localparam logic [ADDR_W-1:0] WORDS_USED_LAST = 12'h098;
  localparam logic [ADDR_W-1:0] BANK_ENTRIES_FIRST = 12'h0A0;
  localparam logic [ADDR_W-1:0] BANK_ENTRIES_LAST = 12'h0BC;
  localparam logic [ADDR_W-1:0] STASH_USED_FIRST = 12'h0C0;
  localparam logic [ADDR_W-1:0] STASH_USED_LAST = 12'h0DC;

  // plm_ds only, one register per pool and per bank in plm_pkg order
  localparam logic [ADDR_W-1:0] DS_HIGH_WATER_FIRST = 12'h100;
  localparam logic [ADDR_W-1:0] DS_HIGH_WATER_LAST = DS_HIGH_WATER_FIRST + ADDR_W'(4 * (POOLS - 1));
  localparam logic [ADDR_W-1:0] DS_WORDS_USED_FIRST = 12'h140;
  localparam logic [ADDR_W-1:0] DS_WORDS_USED_LAST = DS_WORDS_USED_FIRST + ADDR_W'(4 * (POOLS - 1));
  localparam logic [ADDR_W-1:0] DS_BANK_ENTRIES_FIRST = 12'h200;
  localparam logic [ADDR_W-1:0] DS_BANK_ENTRIES_LAST =
      DS_BANK_ENTRIES_FIRST + ADDR_W'(4 * (BANKS - 1));
  localparam logic [ADDR_W-1:0] DS_STASH_USED_FIRST = 12'h280;
  localparam logic [ADDR_W-1:0] DS_STASH_USED_LAST = DS_STASH_USED_FIRST + ADDR_W'(4 * (BANKS - 1));

  function automatic logic in_map(input logic [ADDR_W-1:0] addr);
    unique case (addr) inside
      ID, VERSION, STATUS, ERROR, IRQ_STATUS, IRQ_ENABLE, CMD_LEN, CMD_FAMILY, CMD_NH,
          CMD_OPCODE, CMD_TAG, CMD_PUSH, CPL_POP,
          [CMD_PREFIX0 : CMD_PREFIX3], [ERR_FIRST : ERR_LAST],
          [HIGH_WATER_FIRST : HIGH_WATER_LAST], [WORDS_USED_FIRST : WORDS_USED_LAST],
          [BANK_ENTRIES_FIRST : BANK_ENTRIES_LAST], [STASH_USED_FIRST : STASH_USED_LAST]:
      in_map = 1'b1;
      [DS_HIGH_WATER_FIRST : DS_HIGH_WATER_LAST],
          [DS_WORDS_USED_FIRST : DS_WORDS_USED_LAST],
          [DS_BANK_ENTRIES_FIRST : DS_BANK_ENTRIES_LAST],
          [DS_STASH_USED_FIRST : DS_STASH_USED_LAST]:
      in_map = DUAL_STACK;
      default: in_map = 1'b0;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] old_value,
                                              input logic [DATA_W-1:0] data,
                                              input logic [DATA_W/8-1:0] strobe);
    for (int i = 0; i < DATA_W / 8; i++) begin
      merge[8*i+:8] = strobe[i] ? data[8*i+:8] : old_value[8*i+:8];
    end
  endfunction

  typedef struct packed {
    logic [3:0] prefix;
    logic len;
    logic family;
    logic nh;
    logic opcode;
    logic tag;
    logic push;
    logic error;
    logic irq_status;
    logic irq_enable;
  } write_select_t;

  typedef struct packed {
    logic id;
    logic version;
    logic status;
    logic error;
    logic irq_status;
    logic irq_enable;
    logic [3:0] prefix;
    logic len;
    logic family;
    logic nh;
    logic opcode;
    logic tag;
    logic pop;
    logic [ERR_CODES-1:0] err_count;
    logic [POOLS-1:0] high_water;
    logic [POOLS-1:0] words_used;
    logic [BANKS-1:0] bank_entries;
    logic [BANKS-1:0] stash_used;
  } read_select_t;

  function automatic write_select_t write_decode(input logic [ADDR_W-1:0] addr);
    write_decode = '0;
    for (int i = 0; i < 4; i++) write_decode.prefix[i] = addr == CMD_PREFIX0 + ADDR_W'(4 * i);
    write_decode.len = addr == CMD_LEN;
    write_decode.family = addr == CMD_FAMILY;
    write_decode.nh = addr == CMD_NH;
    write_decode.opcode = addr == CMD_OPCODE;
    write_decode.tag = addr == CMD_TAG;
    write_decode.push = addr == CMD_PUSH;
    write_decode.error = addr == ERROR;
    write_decode.irq_status = addr == IRQ_STATUS;
    write_decode.irq_enable = addr == IRQ_ENABLE;
  endfunction

  function automatic read_select_t read_decode(input logic [ADDR_W-1:0] addr);
    read_decode = '0;
    read_decode.id = addr == ID;
    read_decode.version = addr == VERSION;
    read_decode.status = addr == STATUS;
    read_decode.error = addr == ERROR;
    read_decode.irq_status = addr == IRQ_STATUS;
    read_decode.irq_enable = addr == IRQ_ENABLE;
    for (int i = 0; i < 4; i++) read_decode.prefix[i] = addr == CMD_PREFIX0 + ADDR_W'(4 * i);
    read_decode.len = addr == CMD_LEN;
    read_decode.family = addr == CMD_FAMILY;
    read_decode.nh = addr == CMD_NH;
    read_decode.opcode = addr == CMD_OPCODE;
    read_decode.tag = addr == CMD_TAG;
    read_decode.pop = addr == CPL_POP;
    for (int s = 0; s < ERR_CODES; s++) begin
      read_decode.err_count[s] = addr == ERR_FIRST + ADDR_W'(4 * s);
    end

    // Both offsets of a pool or bank select one register in plm_ds
    for (int p = 0; p < POOLS; p++) begin
      read_decode.high_water[p] = (p < V4_POOLS && addr == HIGH_WATER_FIRST + ADDR_W'(4 * p)) ||
          (DUAL_STACK && addr == DS_HIGH_WATER_FIRST + ADDR_W'(4 * p));
      read_decode.words_used[p] = (p < V4_POOLS && addr == WORDS_USED_FIRST + ADDR_W'(4 * p)) ||
          (DUAL_STACK && addr == DS_WORDS_USED_FIRST + ADDR_W'(4 * p));
    end
    for (int b = 0; b < BANKS; b++) begin
      read_decode.bank_entries[b] =
          (b < V4_BANKS && addr == BANK_ENTRIES_FIRST + ADDR_W'(4 * b)) ||
          (DUAL_STACK && addr == DS_BANK_ENTRIES_FIRST + ADDR_W'(4 * b));
      read_decode.stash_used[b] = (b < V4_BANKS && addr == STASH_USED_FIRST + ADDR_W'(4 * b)) ||
          (DUAL_STACK && addr == DS_STASH_USED_FIRST + ADDR_W'(4 * b));
    end
  endfunction

  // Write channel state
  logic                                              aw_held_q;
  logic          [   ADDR_W-1:0]                     aw_addr_q;
  logic                                              w_held_q;
  logic          [   DATA_W-1:0]                     w_data_q;
  logic          [ DATA_W/8-1:0]                     w_strb_q;
  logic                                              b_pending_q;
  logic          [          1:0]                     bresp_q;
  logic                                              write_fire;
  logic          [  ERROR_W-1:0]                     write_clear;

  // Read channel state
  logic                                              ar_held_q;
  logic          [   ADDR_W-1:0]                     ar_addr_q;
  logic                                              r_pending_q;
  logic          [   DATA_W-1:0]                     rdata_q;
  logic          [          1:0]                     rresp_q;
  logic                                              read_fire;
  logic          [   DATA_W-1:0]                     read_value;

  // Registers
  logic          [          3:0][        DATA_W-1:0] prefix_q;
  logic          [    LEN_W-1:0]                     len_q;
  logic                                              family_q;
  logic          [     NH_W-1:0]                     nh_q;
  logic          [          2:0]                     opcode_q;
  logic          [CMD_TAG_W-1:0]                     tag_q;
  logic          [  ERROR_W-1:0]                     error_q;
  logic          [    IRQ_W-1:0]                     irq_status_q;
  logic          [    IRQ_W-1:0]                     irq_enable_q;
  logic          [ERR_CODES-1:0][        DATA_W-1:0] err_count_q;
  logic                                              init_busy_q;
  logic                                              irq_q;

  // Occupancy copies
  logic          [    BANKS-1:0][     STASH_IDX_W:0] stash_used_q;
  logic          [    POOLS-1:0][       RES_PTR_W:0] pool_high_water_q;
  logic          [    POOLS-1:0][       RES_PTR_W:0] pool_words_used_q;
  logic          [    BANKS-1:0][BANK_ENTRIES_W-1:0] bank_entries_q;

  // FIFOs
  logic                                              push;
  logic                                              push_ready;
  logic                                              push_error;
  cmd_t                                              staged;
  logic                                              pop;
  logic                                              pop_valid;
  cpl_t                                              pop_data;
  logic          [  LEVEL_W-1:0]                     cpl_level;
  logic                                              cpl_fire;
  logic          [  ERR_CODES:1]                     status_seen;
  logic                                              sweep_done;
  logic          [  LEVEL_W-1:0]                     cmd_count;

  // Registered decodes
  write_select_t                                     write_select_q;
  read_select_t                                      read_select_q;

  // AXI handshakes
  // Reset is part of every ready and valid because the held flags still show
  // their old values in the first reset cycle.
  assign s_axi_awready = rst_n && !aw_held_q && !b_pending_q;
  assign s_axi_wready = rst_n && !w_held_q && !b_pending_q;
  assign s_axi_bvalid = rst_n && b_pending_q;
  assign s_axi_bresp = bresp_q;
  assign s_axi_arready = rst_n && !ar_held_q && !r_pending_q;
  assign s_axi_rvalid = rst_n && r_pending_q;
  assign s_axi_rdata = rdata_q;
  assign s_axi_rresp = rresp_q;

  assign write_fire = aw_held_q && w_held_q;

  // verilator lint_off UNUSEDSIGNAL
  // Registers are word aligned, so the byte address bits are dropped.
  logic unused_byte_bits;
  assign unused_byte_bits = ^{s_axi_awaddr[1:0], s_axi_araddr[1:0]};
  // verilator lint_on UNUSEDSIGNAL
  assign read_fire = ar_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held_q   <= 1'b0;
      w_held_q    <= 1'b0;
      b_pending_q <= 1'b0;
      ar_held_q   <= 1'b0;
      r_pending_q <= 1'b0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) aw_held_q <= 1'b1;
      else if (write_fire) aw_held_q <= 1'b0;

      if (s_axi_wvalid && s_axi_wready) w_held_q <= 1'b1;
      else if (write_fire) w_held_q <= 1'b0;

      if (write_fire) b_pending_q <= 1'b1;
      else if (s_axi_bready) b_pending_q <= 1'b0;

      if (s_axi_arvalid && s_axi_arready) ar_held_q <= 1'b1;
      else if (read_fire) ar_held_q <= 1'b0;

      if (read_fire) r_pending_q <= 1'b1;
      else if (s_axi_rready) r_pending_q <= 1'b0;
    end
  end

  // Request and response payloads
  always_ff @(posedge clk) begin
    if (s_axi_awvalid && s_axi_awready) begin
      aw_addr_q <= {s_axi_awaddr[ADDR_W-1:2], 2'b00};
      write_select_q <= write_decode({s_axi_awaddr[ADDR_W-1:2], 2'b00});
    end
    if (s_axi_wvalid && s_axi_wready) begin
      w_data_q <= s_axi_wdata;
      w_strb_q <= s_axi_wstrb;
    end
    if (s_axi_arvalid && s_axi_arready) begin
      ar_addr_q <= {s_axi_araddr[ADDR_W-1:2], 2'b00};
      read_select_q <= read_decode({s_axi_araddr[ADDR_W-1:2], 2'b00});
    end
    if (write_fire) bresp_q <= (in_map(aw_addr_q) && !push_error) ? RESP_OKAY : RESP_SLVERR;
    if (read_fire) begin
      rdata_q <= read_value;
      rresp_q <= in_map(ar_addr_q) ? RESP_OKAY : RESP_SLVERR;
    end
  end

  // Command staging
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_q <= '0;
      len_q    <= '0;
      family_q <= 1'b0;
      nh_q     <= '0;
      opcode_q <= '0;
      tag_q    <= '0;
    end else if (write_fire) begin
      for (int i = 0; i < 4; i++) begin
        if (write_select_q.prefix[i]) prefix_q[i] <= merge(prefix_q[i], w_data_q, w_strb_q);
      end
      if (write_select_q.len) len_q <= LEN_W'(merge(DATA_W'(len_q), w_data_q, w_strb_q));
      if (write_select_q.family && w_strb_q[0]) family_q <= w_data_q[0];
      if (write_select_q.nh) nh_q <= NH_W'(merge(DATA_W'(nh_q), w_data_q, w_strb_q));
      if (write_select_q.opcode && w_strb_q[0]) opcode_q <= w_data_q[2:0];
      if (write_select_q.tag) tag_q <= CMD_TAG_W'(merge(DATA_W'(tag_q), w_data_q, w_strb_q));
    end
  end

  assign staged = '{
          opcode: opcode_q,
          family: family_q,
          len: len_q,
          prefix: {prefix_q[0], prefix_q[1], prefix_q[2], prefix_q[3]},
          nh: nh_q,
          tag: tag_q
      };

  // Command FIFO
  assign push = write_fire && write_select_q.push;
  assign push_error = push && !push_ready;

  plm_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(push_ready),
      .push_data (staged),
      .pop_valid (cmd_valid),
      .pop_ready (cmd_ready),
      .pop_data  (cmd),
      .count     (cmd_count)
  );

  // Completion FIFO
  assign pop = read_fire && read_select_q.pop;
  assign cpl_fire = cpl_valid && cpl_ready;

  plm_fifo #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_cpl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cpl_valid),
      .push_ready(cpl_ready),
      .push_data (cpl),
      .pop_valid (pop_valid),
      .pop_ready (pop),
      .pop_data  (pop_data),
      .count     (cpl_level)
  );

  // Error counts
  for (genvar s = 1; s <= ERR_CODES; s++) begin : g_status
    assign status_seen[s] = cpl_fire && cpl.status == status_e'(s);

    always_ff @(posedge clk) begin
      if (!rst_n) err_count_q[s-1] <= '0;
      else if (status_seen[s] && err_count_q[s-1] != '1)
        err_count_q[s-1] <= err_count_q[s-1] + 1'b1;
    end
  end

  // Sticky bits and interrupt
  assign write_clear = ERROR_W'(merge('0, w_data_q, w_strb_q));
  assign sweep_done  = init_busy_q && !init_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q      <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      init_busy_q  <= 1'b1;
      irq_q        <= 1'b0;
    end else begin
      init_busy_q <= init_busy;
      irq_q <= |(irq_status_q & irq_enable_q);

      // Sets win over a clear in the same cycle
      error_q <= error_q & ~((write_fire && write_select_q.error) ? write_clear : '0)
          | {status_seen, push_error};
      irq_status_q <= irq_status_q &
          ~((write_fire && write_select_q.irq_status) ? write_clear[IRQ_W-1:0] : '0)
          | {sweep_done, push_error, pop_valid};

      if (write_fire && write_select_q.irq_enable) begin
        irq_enable_q <= IRQ_W'(merge(DATA_W'(irq_enable_q), w_data_q, w_strb_q));
      end
    end
  end

  assign irq = irq_q;

  // Occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_used_q      <= '0;
      pool_high_water_q <= '0;
      pool_words_used_q <= '0;
      bank_entries_q    <= '0;
    end else begin
      stash_used_q      <= stash_used;
      pool_high_water_q <= pool_high_water;
      pool_words_used_q <= pool_words_used;
      bank_entries_q    <= bank_entries;
    end
  end

  // Read mux
  always_comb begin
    logic [DATA_W-1:0] status_value;
    logic [DATA_W-1:0] pop_value;

    status_value = '0;
    status_value[STATUS_INIT_BUSY] = init_busy_q;
    status_value[STATUS_CMD_FULL] = !push_ready;
    status_value[STATUS_CMD_EMPTY] = !cmd_valid;
    status_value[STATUS_CMD_LEVEL_SHIFT+:LEVEL_W] = cmd_count;
    status_value[STATUS_CPL_LEVEL_SHIFT+:LEVEL_W] = cpl_level;

    pop_value = '0;
    pop_value[CPL_VALID] = pop_valid;
    pop_value[CPL_STATUS_SHIFT+:$bits(status_e)] = pop_data.status;
    pop_value[CPL_TAG_SHIFT+:CMD_TAG_W] = pop_data.tag;

    read_value = '0;
    read_value |= {DATA_W{read_select_q.id}} & ID_VALUE;
    read_value |= {DATA_W{read_select_q.version}} & VERSION_VALUE;
    read_value |= {DATA_W{read_select_q.status}} & status_value;
    read_value |= {DATA_W{read_select_q.error}} & DATA_W'(error_q);
    read_value |= {DATA_W{read_select_q.irq_status}} & DATA_W'(irq_status_q);
    read_value |= {DATA_W{read_select_q.irq_enable}} & DATA_W'(irq_enable_q);
    read_value |= {DATA_W{read_select_q.len}} & DATA_W'(len_q);
    read_value |= {DATA_W{read_select_q.family}} & DATA_W'(family_q);
    read_value |= {DATA_W{read_select_q.nh}} & DATA_W'(nh_q);
    read_value |= {DATA_W{read_select_q.opcode}} & DATA_W'(opcode_q);
    read_value |= {DATA_W{read_select_q.tag}} & DATA_W'(tag_q);
    read_value |= {DATA_W{read_select_q.pop && pop_valid}} & pop_value;
    for (int i = 0; i < 4; i++) read_value |= {DATA_W{read_select_q.prefix[i]}} & prefix_q[i];
    for (int s = 0; s < ERR_CODES; s++) begin
      read_value |= {DATA_W{read_select_q.err_count[s]}} & err_count_q[s];
    end
    for (int p = 0; p < POOLS; p++) begin
      read_value |= {DATA_W{read_select_q.high_water[p]}} & DATA_W'(pool_high_water_q[p]);
      read_value |= {DATA_W{read_select_q.words_used[p]}} & DATA_W'(pool_words_used_q[p]);
    end
    for (int b = 0; b < BANKS; b++) begin
      read_value |= {DATA_W{read_select_q.bank_entries[b]}} & DATA_W'(bank_entries_q[b]);
      read_value |= {DATA_W{read_select_q.stash_used[b]}} & DATA_W'(stash_used_q[b]);
    end
  end

endmodule
