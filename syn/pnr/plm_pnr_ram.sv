// One full-size plm_ds RAM between its issue stage and its consumer, for place
// and route of a single large RAM. The advance register loads from the ready
// input, as a unit's own advance copy does, and every stage steps with it. A
// result word goes through the walker's lane select into a candidate
// register, and a node word into a register of its own width.
module plm_pnr_ram
  import plm_pkg::*;
  import plm_ds_pkg::*;
#(
    parameter  logic        [RAM_CODE_W-1:0] RAM     = RAM_RESULT,
    parameter  int unsigned                  MACROS  = 410,
    localparam bit                           NODE    = RAM == RAM_PL2,
    localparam int unsigned                  DEPTH   = NODE ? DS_PL2_DEPTH : DS_RESULT_DEPTH,
    localparam int unsigned                  WIDTH   = NODE ? NODE_W : RESULT_W,
    localparam int unsigned                  LATENCY = NODE ? LAT_PL2 : LAT_RESULT,
    localparam int unsigned                  ADDR_W  = $clog2(DEPTH),
    localparam int unsigned                  OUT_W   = NODE ? NODE_W : NH_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ready,
    input  logic                     en,
    input  logic                     write,
    input  logic [       ADDR_W-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic [RESULT_LANE_W-1:0] lane,
    output logic [        OUT_W-1:0] word
);

  localparam int unsigned COLS = (WIDTH + RAM_MACRO_WIDTH - 1) / RAM_MACRO_WIDTH;

  if (RAM != RAM_RESULT && RAM != RAM_PL2) begin : g_ram_error
    $error("plm_pnr_ram: RAM %0d is neither the result RAM nor PL2", RAM);
  end

  // The flow configuration sizes the floorplan for MACROS
  if (ram_rows(DEPTH) * COLS != MACROS) begin : g_macros_error
    $error(
        "plm_pnr_ram: %0d macros in the floorplan, %0d in the RAM", MACROS, ram_rows(DEPTH) * COLS
    );
  end

  logic                                 reset_n;
  logic                                 advance;
  logic                                 issue_en;
  logic                                 issue_write;
  logic [ADDR_W-1:0]                    issue_addr;
  logic [ WIDTH-1:0]                    issue_wdata;
  logic [ LATENCY:0]                    stage_read;
  logic [ LATENCY:0][RESULT_LANE_W-1:0] stage_lane;
  logic [ WIDTH-1:0]                    rdata;
  logic [ OUT_W-1:0]                    word_q;

  // Local reset and advance copies, as a unit of the core holds them. The
  // reset input is registered first so that the input delay of the port does
  // not reach into the array.
  always_ff @(posedge clk) reset_n <= rst_n;

  // Local advance copy
  always_ff @(posedge clk) begin
    if (!reset_n) advance <= 1'b0;
    else advance <= ready;
  end

  // Issue stage
  always_ff @(posedge clk) begin
    if (!reset_n) issue_en <= 1'b0;
    else if (advance) issue_en <= en;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      issue_write <= write;
      issue_addr  <= addr;
      issue_wdata <= wdata;
    end
  end

  plm_ram #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .LATENCY(LATENCY)
  ) u_ram (
      .clk         (clk),
      .rst_n       (reset_n),
      .advance_next(ready),
      .en          (advance && issue_en),
      .write       (issue_write),
      .addr        (issue_addr),
      .wdata       (issue_wdata),
      .rdata       (rdata)
  );

  // Read and lane of every stage up to the word
  always_ff @(posedge clk) begin
    if (!reset_n) stage_read <= '0;
    else if (advance) stage_read <= {stage_read[LATENCY-1:0], en && !write};
  end

  always_ff @(posedge clk) begin
    if (advance) stage_lane <= {stage_lane[LATENCY-1:0], lane};
  end

  // Consumer
  always_ff @(posedge clk) begin
    if (!reset_n) word_q <= '0;
    else if (advance) begin
      if (!stage_read[LATENCY]) word_q <= '0;
      else if (NODE) word_q <= OUT_W'(rdata);
      else word_q <= OUT_W'(result_lane(RESULT_W'(rdata), stage_lane[LATENCY]));
    end
  end

  assign word = word_q;

endmodule
