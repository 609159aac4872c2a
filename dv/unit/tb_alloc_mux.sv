// Unit testbench for plm_alloc_mux in front of the nine-pool allocator
module tb_alloc_mux;
  import plm_pkg::*;

  localparam int unsigned SIDES = 2;
  localparam int unsigned UNITS = 256;
  localparam int unsigned MAX_LIVE = 512;
  localparam int unsigned TIMEOUT = 100000;
  localparam int DEPTHS[DS_POOLS] = '{32, 128, 256, 64, 64, 32, 96, 64, 128};
  localparam int TOP_CLASS[DS_POOLS] = '{
      0,
      MAX_ARRAY_CLASS,
      MAX_BUCKET_CLASS,
      MAX_ARRAY_CLASS,
      MAX_ARRAY_CLASS,
      0,
      MAX_ARRAY_CLASS,
      MAX_ARRAY_CLASS,
      MAX_ARRAY_CLASS
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  plm_pipe_if pipe ();
  plm_alloc_if side[SIDES] ();
  plm_alloc_if alloc ();
  plm_mem_if #(
      .ADDR_W(RES_PTR_W),
      .DATA_W(NODE_W)
  ) ram_port[DS_POOLS] ();

  logic [DS_POOLS-1:0][RES_PTR_W:0] high_water;
  logic [DS_POOLS-1:0][RES_PTR_W:0] words_used;

  plm_alloc_mux u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .primary  (side[0]),
      .secondary(side[1]),
      .allocator(alloc)
  );

  plm_allocator #(
      .DUAL_STACK    (1'b1),
      .PL1_DEPTH     (DEPTHS[0]),
      .PL2_DEPTH     (DEPTHS[1]),
      .RESULT_DEPTH  (DEPTHS[2]),
      .PL3_DEPTH     (DEPTHS[3]),
      .PL4_DEPTH     (DEPTHS[4]),
      .QL1_DEPTH     (DEPTHS[5]),
      .QL2_DEPTH     (DEPTHS[6]),
      .QL3_DEPTH     (DEPTHS[7]),
      .QL4_DEPTH     (DEPTHS[8]),
      .HOLDBACK_DEPTH(4)
  ) u_allocator (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe       (pipe),
      .alloc      (alloc),
      .pl1_port   (ram_port[RAM_PL1]),
      .pl2_port   (ram_port[RAM_PL2]),
      .result_port(ram_port[RAM_RESULT]),
      .pl3_port   (ram_port[RAM_PL3]),
      .pl4_port   (ram_port[RAM_PL4]),
      .ql1_port   (ram_port[RAM_QL1]),
      .ql2_port   (ram_port[RAM_QL2]),
      .ql3_port   (ram_port[RAM_QL3]),
      .ql4_port   (ram_port[RAM_QL4]),
      .high_water (high_water),
      .words_used (words_used)
  );

  // Knobs
  int seed = 1;
  int ops_target = 6000;
  int ready_pct = 80;
  int ask_pct[SIDES] = '{40, 40};
  int lookup_pct = 60;

  // Pipeline, lookups retire 16 advances after acceptance
  logic [15:0] inflight;

  assign pipe.init_busy = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe.advance <= 1'b0;
      pipe.phase <= '0;
      pipe.accept_count <= '0;
      pipe.retire_count <= '0;
      inflight <= '0;
    end else begin
      pipe.advance <= $urandom_range(99) < ready_pct;
      if (pipe.advance) begin
        logic accepted;
        accepted = pipe.phase != 2'd3 && $urandom_range(99) < lookup_pct;
        pipe.phase <= pipe.phase + 2'd1;
        inflight <= {inflight[14:0], accepted};
        pipe.accept_count <= pipe.accept_count + SEQ_W'(accepted);
        pipe.retire_count <= pipe.retire_count + SEQ_W'(inflight[15]);
      end
    end
  end

  // RAMs, each with a slot in half of the advances
  for (genvar k = 0; k < DS_POOLS; k++) begin : g_ram
    localparam int unsigned ADDR_W = $clog2(DEPTHS[k]);

    localparam int unsigned LATENCY = ram_code_latency(RAM_CODE_W'(k));

    // A slot read returns LATENCY advances after the slot, and the word waits
    // in the RAM's hold register until then
    logic               slot;
    logic [LATENCY-1:0] read_age;
    logic [ NODE_W-1:0] rdata;

    assign slot = pipe.advance && ($urandom_range(1) == 0);
    assign ram_port[k].slot = slot;
    assign ram_port[k].rvalid = read_age[LATENCY-1] && pipe.advance;
    assign ram_port[k].rdata = rdata;

    always_ff @(posedge clk) begin
      if (!rst_n) read_age <= '0;
      else if (pipe.advance)
        read_age <= (read_age << 1) | LATENCY'(slot && ram_port[k].req && !ram_port[k].write);
    end

    plm_ram #(
        .DEPTH(DEPTHS[k]),
        .WIDTH(NODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (slot && ram_port[k].req),
        .write(ram_port[k].write),
        .addr (ADDR_W'(ram_port[k].addr)),
        .wdata(ram_port[k].wdata),
        .rdata(rdata)
    );
  end

  // Requests of each side, answered on advance like the update engine
  typedef struct {
    int ram;
    int addr;
    int block_class;
  } block_t;

  bit     owned      [DS_POOLS][UNITS];
  block_t live       [SIDES][$];
  bit     alloc_open [SIDES];
  bit     free_open  [SIDES];
  block_t alloc_asked[SIDES];
  block_t free_asked [SIDES];
  int     alloc_wait [SIDES];
  int     free_wait  [SIDES];

  logic [SIDES-1:0] alloc_req = '0;
  logic [SIDES-1:0][RAM_CODE_W-1:0] alloc_ram;
  logic [SIDES-1:0][CLASS_W-1:0] alloc_class;
  logic [SIDES-1:0] alloc_reserve;
  logic [SIDES-1:0] alloc_done;
  logic [SIDES-1:0] alloc_ok;
  logic [SIDES-1:0][RES_PTR_W-1:0] alloc_addr;
  logic [SIDES-1:0] free_req = '0;
  logic [SIDES-1:0] free_immediate;
  logic [SIDES-1:0][RAM_CODE_W-1:0] free_ram;
  logic [SIDES-1:0][CLASS_W-1:0] free_class;
  logic [SIDES-1:0][RES_PTR_W-1:0] free_addr;
  logic [SIDES-1:0] free_ack;
  logic [SIDES-1:0] holdback_empty;

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    assign side[s].alloc_req = alloc_req[s];
    assign side[s].alloc_ram = alloc_ram[s];
    assign side[s].alloc_class = alloc_class[s];
    assign side[s].alloc_reserve = alloc_reserve[s];
    assign side[s].free_req = free_req[s];
    assign side[s].free_immediate = free_immediate[s];
    assign side[s].free_ram = free_ram[s];
    assign side[s].free_class = free_class[s];
    assign side[s].free_addr = free_addr[s];
    assign alloc_done[s] = side[s].alloc_done;
    assign alloc_ok[s] = side[s].alloc_ok;
    assign alloc_addr[s] = side[s].alloc_addr;
    assign free_ack[s] = side[s].free_ack;
    assign holdback_empty[s] = side[s].holdback_empty;
  end

  // Results
  int  errors = 0;
  int  ops = 0;
  int  allocated[SIDES];
  int  no_space[SIDES];
  int  freed[SIDES];
  int  alloc_clashes = 0;
  int  free_clashes = 0;
  int  back_to_back = 0;
  longint cycles = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycles, message);
  endtask

  function automatic int random_class(int ram);
    return (TOP_CLASS[ram] == 0) ? 0 : $urandom_range(TOP_CLASS[ram]);
  endfunction

  // Side s answered: the block must be free, aligned and inside its pool
  task automatic take_alloc(int s);
    block_t block;
    block = alloc_asked[s];
    if (!alloc_ok[s]) begin
      no_space[s]++;
      return;
    end
    block.addr = int'(alloc_addr[s]);
    if (block.addr % (1 << block.block_class) != 0 ||
        block.addr + (1 << block.block_class) > DEPTHS[block.ram]) begin
      fail($sformatf("side %0d: pool %0d block %0h class %0d misplaced", s, block.ram, block.addr,
                     block.block_class));
      return;
    end
    for (int u = block.addr; u < block.addr + (1 << block.block_class); u++) begin
      if (owned[block.ram][u]) fail($sformatf("side %0d: pool %0d unit %0h handed out twice", s,
                                              block.ram, u));
      owned[block.ram][u] = 1'b1;
    end
    live[s].push_back(block);
    allocated[s]++;
  endtask

  task automatic drive_alloc(int s, bit request, block_t block);
    alloc_req[s] <= request;
    alloc_ram[s] <= RAM_CODE_W'(block.ram);
    alloc_class[s] <= CLASS_W'(block.block_class);
    alloc_reserve[s] <= $urandom_range(9) == 0;
  endtask

  task automatic drive_free(int s, bit request, block_t block);
    free_req[s] <= request;
    free_immediate[s] <= $urandom_range(3) == 0;
    free_ram[s] <= RAM_CODE_W'(block.ram);
    free_class[s] <= CLASS_W'(block.block_class);
    free_addr[s] <= RES_PTR_W'(block.addr);
  endtask

  function automatic block_t new_request();
    block_t block;
    block.ram = $urandom_range(DS_POOLS - 1);
    block.block_class = random_class(block.ram);
    block.addr = 0;
    return block;
  endfunction

  always @(posedge clk) begin
    if (rst_n) cycles++;
    if (rst_n && pipe.advance) begin
      if (alloc_open[0] && alloc_open[1]) alloc_clashes++;
      if (free_open[0] && free_open[1]) free_clashes++;

      for (int s = 0; s < SIDES; s++) begin
        // An answer without an open request is a duplicate or someone else's
        if (alloc_done[s] && !alloc_open[s]) begin
          fail($sformatf("side %0d: allocation answer unasked", s));
        end
        if (free_ack[s] && !free_open[s]) fail($sformatf("side %0d: free answer unasked", s));

        // Allocation channel, sometimes with the next request straight after
        if (alloc_open[s]) begin
          alloc_wait[s]++;
          if (alloc_done[s]) begin
            take_alloc(s);
            ops++;
            alloc_open[s] = 1'b0;
            if ($urandom_range(3) == 0 && ops < ops_target) begin
              alloc_asked[s] = new_request();
              alloc_open[s] = 1'b1;
              alloc_wait[s] = 0;
              back_to_back++;
            end
            drive_alloc(s, alloc_open[s], alloc_asked[s]);
          end else if (alloc_wait[s] > TIMEOUT) begin
            fail($sformatf("side %0d: allocation never answered", s));
            $fatal(1, "deadlock");
          end
        end else if (ops < ops_target && $urandom_range(99) < ask_pct[s]) begin
          alloc_asked[s] = new_request();
          alloc_open[s] = 1'b1;
          alloc_wait[s] = 0;
          drive_alloc(s, 1'b1, alloc_asked[s]);
        end

        // Free channel, one of the side's own blocks
        if (free_open[s]) begin
          free_wait[s]++;
          if (free_ack[s]) begin
            for (int u = free_asked[s].addr;
                 u < free_asked[s].addr + (1 << free_asked[s].block_class); u++) begin
              owned[free_asked[s].ram][u] = 1'b0;
            end
            freed[s]++;
            ops++;
            free_open[s] = 1'b0;
            drive_free(s, 1'b0, free_asked[s]);
          end else if (free_wait[s] > TIMEOUT) begin
            fail($sformatf("side %0d: free never acknowledged", s));
            $fatal(1, "deadlock");
          end
        end else if (live[s].size() > 0 && (ops >= ops_target || $urandom_range(99) < ask_pct[s]))
        begin
          int pick;
          pick = $urandom_range(live[s].size() - 1);
          free_asked[s] = live[s][pick];
          live[s].delete(pick);
          free_open[s] = 1'b1;
          free_wait[s] = 0;
          drive_free(s, 1'b1, free_asked[s]);
        end
      end

      // New traffic mix now and then
      if (cycles % 2000 == 0) begin
        ready_pct = ($urandom_range(1) == 0) ? 100 : 50 + $urandom_range(40);
        for (int s = 0; s < SIDES; s++) ask_pct[s] = 5 + $urandom_range(90);
      end
    end
  end

  initial begin
    for (int s = 0; s < SIDES; s++) begin
      allocated[s] = 0;
      no_space[s] = 0;
      freed[s] = 0;
      alloc_open[s] = 1'b0;
      free_open[s] = 1'b0;
    end
    for (int k = 0; k < DS_POOLS; k++) for (int u = 0; u < UNITS; u++) owned[k][u] = 1'b0;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    if ($value$plusargs("ops=%d", ops_target)) $display("ops %0d", ops_target);
    void'($urandom(seed));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Run until every block is back and both channels are idle
    wait (ops >= ops_target);
    while (alloc_open[0] || alloc_open[1] || free_open[0] || free_open[1] ||
           live[0].size() != 0 || live[1].size() != 0) begin
      @(posedge clk);
      if (cycles > 50 * TIMEOUT) $fatal(1, "FAIL: drain never finished");
    end
    repeat (2000) @(posedge clk);
    if (!holdback_empty[0] || !holdback_empty[1]) fail("hold-back never emptied");
    for (int k = 0; k < DS_POOLS; k++) begin
      for (int u = 0; u < UNITS; u++) begin
        if (owned[k][u]) fail($sformatf("pool %0d unit %0h lost", k, u));
      end
    end

    for (int s = 0; s < SIDES; s++) begin
      $display("side %0d: %0d allocated, %0d no space, %0d freed", s, allocated[s], no_space[s],
               freed[s]);
    end
    $display("%0d advances with both sides asking to allocate, %0d to free, %0d back-to-back",
             alloc_clashes, free_clashes, back_to_back);
    if (alloc_clashes == 0 || free_clashes == 0) fail("the sides never asked at once");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d operations in %0d cycles", ops, cycles);
    $finish;
  end

endmodule
