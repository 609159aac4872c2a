// Single-port RAM with a read latency of one, two or three advances. Arrays
// above 4,096 bits are tiled from fakeram7_2048x39 macros when PLM_MACROS is
// defined; the rows are split into groups of at most RAM_GROUP_ROWS, each with
// its own output register, and at latency 3 with its own request register.
// At latency 2 and 3 the word of a read sits in the output registers for the
// whole stage LATENCY advances after the issue. Each group keeps its own copy
// of the advance, loaded from the output-ready term (advance_next) like every
// unit's copy, so no advance register drives more than one group. In a cycle
// without advance the macros read the held address again, so the output
// registers load only at an advance and no second copy of the word is needed. Latency 1 keeps the
// word in a hold register from the cycle after the read until the next read.
module plm_ram
  import plm_pkg::*;
#(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LATENCY = 1,
    parameter int unsigned GROUP_ROWS = RAM_GROUP_ROWS,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              advance_next,
    input  logic              en,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned MACRO_ADDR_W = $clog2(RAM_MACRO_DEPTH);
  localparam int unsigned ROWS = ram_rows(DEPTH);
  localparam int unsigned COLS = (WIDTH + RAM_MACRO_WIDTH - 1) / RAM_MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

`ifdef PLM_MACROS
  localparam bit TILED = ram_tiled(DEPTH, WIDTH);
`else
  localparam bit TILED = 1'b0;
`endif

  // Row groups of the tiled form, the last one possibly shorter
  localparam int unsigned GROUPS = TILED ? (ROWS + GROUP_ROWS - 1) / GROUP_ROWS : 1;
  localparam int unsigned LOCAL_W = (TILED && GROUP_ROWS > 1) ? $clog2(GROUP_ROWS) : 1;
  localparam int unsigned WORD_ADDR_W = TILED ? MACRO_ADDR_W : ADDR_W;

  if (LATENCY < 1 || LATENCY > 3 || LATENCY < ram_min_latency(DEPTH, WIDTH)) begin : g_latency_error
    $error("plm_ram: latency %0d is not allowed for %0d x %0d bits", LATENCY, DEPTH, WIDTH);
  end

  if (LATENCY == 1) begin : g_direct
    // A latency-1 RAM neither freezes nor resets
    logic unused_control;
    assign unused_control = ^{rst_n, advance_next};

    if (TILED) begin : g_macros
      logic [                ROWS-1:0][COLS*RAM_MACRO_WIDTH-1:0] macro_out;
      logic [COLS*RAM_MACRO_WIDTH-1:0]                           macro_in;
      logic [                ROWS-1:0]                           hit_q;
      logic [               WIDTH-1:0]                           word;
      logic                                                      read_q;
      logic [               WIDTH-1:0]                           hold_q;
      logic [               ROW_W-1:0]                           row;
      logic [        MACRO_ADDR_W-1:0]                           macro_addr;

      assign macro_in = (COLS * RAM_MACRO_WIDTH)'(wdata);
      assign row = (ROWS > 1) ? ROW_W'(addr >> MACRO_ADDR_W) : '0;
      assign macro_addr = MACRO_ADDR_W'(addr);

      for (genvar r = 0; r < ROWS; r++) begin : g_row
        for (genvar c = 0; c < COLS; c++) begin : g_col
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (en && row == ROW_W'(r)),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (macro_in[c*RAM_MACRO_WIDTH+:RAM_MACRO_WIDTH]),
              .rd_out (macro_out[r][c*RAM_MACRO_WIDTH+:RAM_MACRO_WIDTH])
          );
        end
      end

      always_ff @(posedge clk) begin
        read_q <= en && !write;
        for (int r = 0; r < ROWS; r++) if (en && !write) hit_q[r] <= row == ROW_W'(r);
        if (read_q) hold_q <= word;
      end

      always_comb begin
        word = '0;
        for (int r = 0; r < ROWS; r++) word = word | (macro_out[r][WIDTH-1:0] & {WIDTH{hit_q[r]}});
      end

      assign rdata = read_q ? word : hold_q;
    end else begin : g_flops
      logic [WIDTH-1:0] mem[DEPTH];
      logic [WIDTH-1:0] rdata_q;

      always_ff @(posedge clk) begin
        if (en && write) mem[addr] <= wdata;
        if (en && !write) rdata_q <= mem[addr];
      end

      assign rdata = rdata_q;
    end

  end else begin : g_pipelined
    logic [ROW_W-1:0] issue_row;
    logic [GROUPS-1:0][WIDTH-1:0] group_out_q;
    logic [GROUPS-1:0] group_hit_q;
    logic [GROUPS-1:0] group_advance;

    assign issue_row = (ROWS > 1) ? ROW_W'(addr >> MACRO_ADDR_W) : '0;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      // Access of this group in the current cycle
      logic                   access_en;
      logic                   access_write;
      logic [    LOCAL_W-1:0] access_row;
      logic [WORD_ADDR_W-1:0] access_addr;
      logic [      WIDTH-1:0] access_wdata;

      // Read waiting for the output register, read again while frozen
      logic                   held_q;
      logic [    LOCAL_W-1:0] held_row_q;
      logic [WORD_ADDR_W-1:0] held_addr_q;

      // Macro port
      logic                   port_en;
      logic                   port_write;
      logic [    LOCAL_W-1:0] port_row;
      logic [WORD_ADDR_W-1:0] port_addr;
      logic [      WIDTH-1:0] word;

      // Advance copy of this group
      logic                   advance;

      plm_keep_reg #(
          .WIDTH(1),
          .RESET(1'b1)
      ) u_advance (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (1'b1),
          .d    (advance_next),
          .q    (group_advance[g])
      );

      assign advance = group_advance[g];

      // Issue-side view of this group
      logic               issue_en;
      logic [LOCAL_W-1:0] issue_local;

      assign issue_local = LOCAL_W'(issue_row);

      if (GROUPS > 1) begin : g_split
        assign issue_en = en && (issue_row >> LOCAL_W) == ROW_W'(g);
      end else begin : g_single
        assign issue_en = en;
      end

      if (LATENCY == 3) begin : g_request
        localparam int unsigned REQUEST_W = 1 + LOCAL_W + WORD_ADDR_W + WIDTH;

        logic                   request_en_q;
        logic                   request_write_q;
        logic [    LOCAL_W-1:0] request_row_q;
        logic [WORD_ADDR_W-1:0] request_addr_q;
        logic [      WIDTH-1:0] request_wdata_q;

        // Request register of the group, placed with its macros. Only the
        // enable bit takes the group decode, and the word loads at every
        // advance. A decoded load enable would have to fan out across the
        // group in the same cycle as the wire from the issue stage. A word
        // meant for another group is harmless because the macro enables and
        // the held registers are gated by the enable bit.
        plm_keep_reg #(
            .WIDTH(1),
            .RESET(1'b1)
        ) u_request_en (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (advance),
            .d    (issue_en),
            .q    (request_en_q)
        );

        plm_keep_reg #(
            .WIDTH(REQUEST_W)
        ) u_request (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (advance),
            .d    ({write, issue_local, WORD_ADDR_W'(addr), wdata}),
            .q    ({request_write_q, request_row_q, request_addr_q, request_wdata_q})
        );

        assign access_en = advance && request_en_q;
        assign access_write = request_write_q;
        assign access_row = request_row_q;
        assign access_addr = request_addr_q;
        assign access_wdata = request_wdata_q;
      end else begin : g_issue
        assign access_en = advance && issue_en;
        assign access_write = write;
        assign access_row = issue_local;
        assign access_addr = WORD_ADDR_W'(addr);
        assign access_wdata = wdata;
      end

      always_ff @(posedge clk) begin
        if (!rst_n) held_q <= 1'b0;
        else if (advance) held_q <= access_en && !access_write;
      end

      plm_keep_reg #(
          .WIDTH(LOCAL_W + WORD_ADDR_W)
      ) u_held (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (access_en),
          .d    ({access_row, access_addr}),
          .q    ({held_row_q, held_addr_q})
      );

      // Writes happen only at an advance and are never repeated
      assign port_en = advance ? access_en : held_q;
      assign port_write = advance && access_write;
      assign port_row = advance ? access_row : held_row_q;
      assign port_addr = advance ? access_addr : held_addr_q;

      if (TILED) begin : g_macros
        localparam int unsigned FIRST_ROW = g * GROUP_ROWS;
        localparam int unsigned OWN_ROWS = (ROWS - FIRST_ROW < GROUP_ROWS) ? ROWS - FIRST_ROW : GROUP_ROWS;

        logic [            OWN_ROWS-1:0][COLS*RAM_MACRO_WIDTH-1:0] macro_out;
        logic [COLS*RAM_MACRO_WIDTH-1:0]                           macro_in;
        logic [            OWN_ROWS-1:0]                           row_hit_q;

        assign macro_in = (COLS * RAM_MACRO_WIDTH)'(access_wdata);

        for (genvar r = 0; r < OWN_ROWS; r++) begin : g_row
          for (genvar c = 0; c < COLS; c++) begin : g_col
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (port_en && port_row == LOCAL_W'(r)),
                .we_in  (port_write),
                .addr_in(port_addr),
                .wd_in  (macro_in[c*RAM_MACRO_WIDTH+:RAM_MACRO_WIDTH]),
                .rd_out (macro_out[r][c*RAM_MACRO_WIDTH+:RAM_MACRO_WIDTH])
            );
          end
        end

        // One-hot row select, one hit flop per row next to its macros
        always_ff @(posedge clk) begin
          for (int r = 0; r < OWN_ROWS; r++)
          row_hit_q[r] <= port_en && !port_write && port_row == LOCAL_W'(r);
        end

        always_comb begin
          word = '0;
          for (int r = 0; r < OWN_ROWS; r++)
          word = word | (macro_out[r][WIDTH-1:0] & {WIDTH{row_hit_q[r]}});
        end
      end else begin : g_flops
        logic [WIDTH-1:0] mem[DEPTH];
        logic [WIDTH-1:0] word_q;

        // The word holds between reads here, unlike a macro output, so the
        // unit testbench runs the tiled form to catch a use of a stale word
        always_ff @(posedge clk) begin
          if (port_en && port_write) mem[port_addr] <= access_wdata;
          if (port_en && !port_write) word_q <= mem[port_addr];
        end

        assign word = word_q;

        // A flat array needs no row select
        logic unused_rows;
        assign unused_rows = ^{port_row, issue_row};
      end

      // Output register of the group
      always_ff @(posedge clk) begin
        if (!rst_n) group_hit_q[g] <= 1'b0;
        else if (advance) group_hit_q[g] <= held_q;
      end

      always_ff @(posedge clk) begin
        if (advance && held_q) group_out_q[g] <= word;
      end
    end

    // Final select
    always_comb begin
      rdata = '0;
      for (int g = 0; g < GROUPS; g++) rdata = rdata | (group_out_q[g] & {WIDTH{group_hit_q[g]}});
    end
  end

endmodule
