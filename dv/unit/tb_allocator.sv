// Unit testbench for plm_allocator
module tb_allocator
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 1'b0
);

  // Small pools, some of them not a power of two deep
  localparam int unsigned PL1_DEPTH = 64;
  localparam int unsigned PL2_DEPTH = 256;
  localparam int unsigned RESULT_DEPTH = 512;
  localparam int unsigned PL3_DEPTH = 128;
  localparam int unsigned PL4_DEPTH = 240;
  localparam int unsigned QL1_DEPTH = 48;
  localparam int unsigned QL2_DEPTH = 192;
  localparam int unsigned QL3_DEPTH = 256;
  localparam int unsigned QL4_DEPTH = 384;
  localparam int unsigned HOLDBACK_DEPTH = 4;
  localparam int unsigned POOLS = DUAL_STACK ? DS_POOLS : V4_POOLS;
  localparam int unsigned UNITS = 512;
  localparam int unsigned MAX_LIVE = 1024;
  localparam int unsigned CLASSES = MAX_BUCKET_CLASS + 1;
  localparam int DEPTHS[DS_POOLS] = '{
      PL1_DEPTH,
      PL2_DEPTH,
      RESULT_DEPTH,
      PL3_DEPTH,
      PL4_DEPTH,
      QL1_DEPTH,
      QL2_DEPTH,
      QL3_DEPTH,
      QL4_DEPTH
  };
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
  localparam int TIMEOUT = 200000;
  localparam int REPLAY_STEPS = 3000;
  localparam int QUIET_ADVANCES = 4;

  typedef enum int {
    PH_RANDOM,
    PH_DRAIN,
    PH_SETTLE,
    PH_RECLAIM,
    PH_DONE,
    PH_REPLAY,
    PH_QUIET
  } phase_e;

  typedef struct {
    bit is_alloc;
    int ram;
    int block_class;
    bit reserve;
    int pick;
    bit immediate;
  } step_t;

  typedef enum int {
    U_FREE,
    U_LIVE,
    U_HELD
  } unit_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  plm_pipe_if pipe ();
  plm_alloc_if alloc ();

  // One port per RAM code, all of the widest shape. The allocator drives the
  // low address and data bits, and the idle ports of plm_v4 stay unused.
  plm_mem_if #(
      .ADDR_W(RES_PTR_W),
      .DATA_W(NODE_W)
  ) ram_port[DS_POOLS] ();

  logic [POOLS-1:0][RES_PTR_W:0] high_water;
  logic [POOLS-1:0][RES_PTR_W:0] words_used;

  plm_allocator #(
      .DUAL_STACK    (DUAL_STACK),
      .PL1_DEPTH     (PL1_DEPTH),
      .PL2_DEPTH     (PL2_DEPTH),
      .RESULT_DEPTH  (RESULT_DEPTH),
      .PL3_DEPTH     (PL3_DEPTH),
      .PL4_DEPTH     (PL4_DEPTH),
      .QL1_DEPTH     (QL1_DEPTH),
      .QL2_DEPTH     (QL2_DEPTH),
      .QL3_DEPTH     (QL3_DEPTH),
      .QL4_DEPTH     (QL4_DEPTH),
      .HOLDBACK_DEPTH(HOLDBACK_DEPTH)
  ) u_dut (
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

  // Traffic knobs, changed every few thousand cycles
  int ready_pct = 100;
  int lookup_pct = 50;
  int engine_pct = 30;
  int alloc_pct = 60;
  int immediate_pct = 20;
  int replace_pct = 10;
  int seed = 1;
  int ops_target = 20000;

  // Pipeline model, lookups retire 16 advances after acceptance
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

  // Slots and engine writes into live blocks. Pool k gets its slot in phase
  // k mod 4, so in plm_ds several pools share a phase as they do in the core.
  logic [POOLS-1:0] engine_busy;
  logic [POOLS-1:0] engine_write;
  logic [POOLS-1:0] target_valid;
  int target_addr[POOLS];
  logic [POOLS-1:0] slot;
  logic [POOLS-1:0] port_req;
  logic [NODE_W-1:0] scribble;

  always_ff @(posedge clk) begin
    for (int k = 0; k < POOLS; k++) engine_busy[k] <= $urandom_range(99) < engine_pct;
    scribble <= {$urandom, $urandom, $urandom, $urandom};
  end

  always_comb begin
    for (int k = 0; k < POOLS; k++) begin
      slot[k] = pipe.advance && pipe.phase == 2'(k) && !engine_busy[k];
      engine_write[k] = pipe.advance && pipe.phase == 2'(k) && engine_busy[k] && target_valid[k];
    end
  end

  for (genvar k = 0; k < DS_POOLS; k++) begin : g_ram
    if (k < POOLS) begin : g_used
      localparam int unsigned ADDR_W = $clog2(DEPTHS[k]);
      localparam int unsigned DATA_W = (k == int'(RAM_RESULT)) ? RESULT_W : NODE_W;

      localparam int unsigned LATENCY = ram_code_latency(RAM_CODE_W'(k));

      // A slot read returns LATENCY advances after the slot, as from the
      // lookup RAMs, and the word waits in the RAM's hold register until then
      logic [DATA_W-1:0] rdata;
      logic [LATENCY-1:0] read_age;

      assign ram_port[k].slot = slot[k];
      assign ram_port[k].rvalid = read_age[LATENCY-1] && pipe.advance;
      assign ram_port[k].rdata = NODE_W'(rdata);
      assign port_req[k] = ram_port[k].req;

      always_ff @(posedge clk) begin
        if (!rst_n) read_age <= '0;
        else if (pipe.advance)
          read_age <= (read_age << 1) | LATENCY'(slot[k] && ram_port[k].req && !ram_port[k].write);
      end

      plm_ram #(
          .DEPTH(DEPTHS[k]),
          .WIDTH(DATA_W)
      ) u_ram (
          .clk  (clk),
          .en   ((slot[k] && ram_port[k].req) || engine_write[k]),
          .write(engine_write[k] || ram_port[k].write),
          .addr (engine_write[k] ? ADDR_W'(target_addr[k]) : ADDR_W'(ram_port[k].addr)),
          .wdata(engine_write[k] ? scribble[DATA_W-1:0] : ram_port[k].wdata[DATA_W-1:0]),
          .rdata(rdata)
      );
    end else begin : g_idle
      assign ram_port[k].slot = 1'b0;
      assign ram_port[k].rvalid = 1'b0;
      assign ram_port[k].rdata = '0;

      always @(posedge clk) begin
        if (rst_n && ram_port[k].req) $fatal(1, "idle RAM port %0d requested", k);
      end
    end
  end

  // Reserve blocks of every pool, copied out of the pools
  logic [POOLS-1:0][CLASSES-1:0] reserve_valid;
  logic [POOLS-1:0][CLASSES-1:0][RES_PTR_W-1:0] reserve_addr;

  for (genvar k = 0; k < POOLS; k++) begin : g_reserve
    for (genvar j = 0; j < CLASSES; j++) begin : g_class
      if (j <= TOP_CLASS[k]) begin : g_held
        assign reserve_valid[k][j] = u_dut.g_pool[k].g_used.u_pool.reserve_valid[j];
        assign reserve_addr[k][j]  = RES_PTR_W'(u_dut.g_pool[k].g_used.u_pool.reserve_addr[j]);
      end else begin : g_none
        assign reserve_valid[k][j] = 1'b0;
        assign reserve_addr[k][j]  = '0;
      end
    end
  end

  // Ownership model
  unit_e unit_state[POOLS][UNITS];
  logic [SEQ_W-1:0] unit_tag[POOLS][UNITS];
  logic unit_reached[POOLS][UNITS];
  int live_ram[MAX_LIVE];
  int live_addr[MAX_LIVE];
  int live_class[MAX_LIVE];
  int live_count = 0;

  // Engine side channels
  phase_e test_phase = PH_RANDOM;
  phase_e after_quiet = PH_RANDOM;
  int quiet = 0;
  int words_checks = 0;
  logic alloc_busy = 1'b0;
  logic free_busy = 1'b0;
  logic replace_busy = 1'b0;
  int replace_ram = 0;
  int replace_addr = 0;
  int replace_class = 0;
  int alloc_wait = 0;
  int free_wait = 0;
  int free_base = 0;
  int free_class_now = 0;
  int free_ram_now = 0;
  logic free_imm_now = 1'b0;
  logic [SEQ_W-1:0] free_tag = '0;
  logic free_reached = 1'b0;
  int reclaim_pool = 0;
  int reclaim_count = 0;
  int settle = 0;
  int knob_timer = 0;
  longint cycles = 0;

  // Results
  int errors = 0;
  int ops = 0;
  int alloc_ok_count[POOLS];
  int alloc_fail_count[POOLS];
  int release_count[POOLS];
  int access_count[POOLS];
  int latency_max[POOLS];
  longint latency_sum[POOLS];
  int replace_count = 0;

  function automatic int block_size(int block_class);
    return 1 << block_class;
  endfunction

  function automatic bit region_free(int ram, int base, int size);
    for (int u = base; u < base + size; u++) if (unit_state[ram][u] == U_LIVE) return 0;
    return 1;
  endfunction

  function automatic bit overlaps(int base, int size, int other, int other_size);
    return base < other + other_size && other < base + size;
  endfunction

  // The reserve blocks are the one piece of allocator state the model cannot
  // predict, so they are read from the pools to excuse the regions they sit in.
  function automatic bit reserved(int ram, int base, int size);
    for (int j = 0; j <= TOP_CLASS[ram]; j++) begin
      if (reserve_valid[ram][j] && overlaps(
              base, size, int'(reserve_addr[ram][j]), block_size(j)
          ))
        return 1;
    end
    return 0;
  endfunction

  function automatic int reclaim_expected(int ram);
    int chunk;
    int count;
    chunk = block_size(TOP_CLASS[ram]);
    count = 0;
    for (int b = 0; b < DEPTHS[ram]; b += chunk) if (!reserved(ram, b, chunk)) count++;
    return count;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycles, message);
  endtask

  function automatic int reserve_words(int ram);
    int words;
    words = 0;
    for (int j = 0; j <= TOP_CLASS[ram]; j++) begin
      if (reserve_valid[ram][j]) words += block_size(j);
    end
    return words;
  endfunction

  // Once every release has reached its pool, the allocated words are the
  // live blocks of the model plus the reserves
  task automatic check_words(string where, int live_words[POOLS]);
    string counts;
    counts = "";
    for (int k = 0; k < POOLS; k++) begin
      automatic int expected = live_words[k] + reserve_words(k);
      if (int'(words_used[k]) != expected) begin
        fail($sformatf(
             "pool %0d after %s: %0d words used, expected %0d", k, where, words_used[k], expected));
      end
      counts = {counts, $sformatf(" %0d/%0d", words_used[k], high_water[k])};
    end
    words_checks++;
    $display("words used/high water after %s:%s", where, counts);
  endtask

  task automatic check_model_words(string where);
    int live_words[POOLS];
    for (int k = 0; k < POOLS; k++) begin
      live_words[k] = 0;
      for (int u = 0; u < DEPTHS[k]; u++) if (unit_state[k][u] == U_LIVE) live_words[k]++;
    end
    check_words(where, live_words);
  endtask

  task automatic go_quiet(phase_e next);
    after_quiet = next;
    quiet = 0;
    test_phase = PH_QUIET;
  endtask

  task automatic check_alloc();
    int ram;
    int size;
    int base;
    ram  = int'(alloc.alloc_ram);
    size = block_size(int'(alloc.alloc_class));
    base = int'(alloc.alloc_addr);
    if (alloc_wait > latency_max[ram]) latency_max[ram] = alloc_wait;
    latency_sum[ram] += alloc_wait;
    if (alloc.alloc_ok) begin
      alloc_ok_count[ram]++;
      if (base % size != 0)
        fail($sformatf("pool %0d: block %0h not aligned to %0d", ram, base, size));
      if (base + size > DEPTHS[ram]) fail($sformatf("pool %0d: block %0h past the end", ram, base));
      for (int u = base; u < base + size && u < DEPTHS[ram]; u++) begin
        if (unit_state[ram][u] == U_LIVE)
          fail($sformatf("pool %0d: unit %0h handed out twice", ram, u));
        if (unit_state[ram][u] == U_HELD && !unit_reached[ram][u]) begin
          fail($sformatf("pool %0d: unit %0h reused before its lookups retired", ram, u));
        end
        unit_state[ram][u] = U_LIVE;
      end
      if (live_count < MAX_LIVE) begin
        live_ram[live_count]   = ram;
        live_addr[live_count]  = base;
        live_class[live_count] = int'(alloc.alloc_class);
        live_count++;
      end
    end else begin
      // With every release merged, no aligned free region of the class may remain
      alloc_fail_count[ram]++;
      if (alloc.alloc_reserve) fail($sformatf("pool %0d: delete answered no space", ram));
      for (int b = 0; b < DEPTHS[ram]; b += size) begin
        if (region_free(ram, b, size) && !reserved(ram, b, size)) begin
          fail($sformatf(
               "pool %0d: no space for class %0d but %0h is free", ram, alloc.alloc_class, b));
          break;
        end
      end
    end
  endtask

  task automatic start_alloc(int ram, int block_class, bit reserve);
    alloc.alloc_req <= 1'b1;
    alloc.alloc_reserve <= reserve;
    alloc.alloc_ram <= RAM_CODE_W'(ram);
    alloc.alloc_class <= CLASS_W'(block_class);
    alloc_busy = 1'b1;
    alloc_wait = 0;
  endtask

  task automatic take_live(int index);
    live_count--;
    live_ram[index]   = live_ram[live_count];
    live_addr[index]  = live_addr[live_count];
    live_class[index] = live_class[live_count];
  endtask

  task automatic start_free_block(int ram, int base, int block_class, bit immediate);
    free_ram_now = ram;
    free_base = base;
    free_class_now = block_class;
    free_imm_now = immediate;
    free_tag = pipe.accept_count;
    free_reached = pipe.retire_count == pipe.accept_count;
    alloc.free_req <= 1'b1;
    alloc.free_immediate <= immediate;
    alloc.free_ram <= RAM_CODE_W'(free_ram_now);
    alloc.free_class <= CLASS_W'(free_class_now);
    alloc.free_addr <= RES_PTR_W'(free_base);
    free_busy = 1'b1;
    free_wait = 0;
  endtask

  task automatic start_free(int index, bit immediate);
    int ram;
    int base;
    int block_class;
    ram = live_ram[index];
    base = live_addr[index];
    block_class = live_class[index];
    take_live(index);
    start_free_block(ram, base, block_class, immediate);
  endtask

  // A delete copies a block into one of the same or a smaller class, then
  // frees the old one through hold-back
  task automatic start_replace(int index);
    replace_ram   = live_ram[index];
    replace_addr  = live_addr[index];
    replace_class = live_class[index];
    take_live(index);
    start_alloc(replace_ram, $urandom_range(replace_class), 1'b1);
    replace_busy = 1'b1;
    replace_count++;
  endtask

  task automatic finish_free();
    for (int u = free_base; u < free_base + block_size(free_class_now); u++) begin
      if (free_imm_now) begin
        unit_state[free_ram_now][u] = U_FREE;
      end else begin
        unit_state[free_ram_now][u] = U_HELD;
        unit_tag[free_ram_now][u] = free_tag;
        unit_reached[free_ram_now][u] = free_reached;
      end
    end
    release_count[free_ram_now]++;
  endtask

  function automatic int random_class(int ram);
    int roll;
    if (TOP_CLASS[ram] == 0) return 0;
    roll = $urandom_range(99);
    if (roll < 35) return 0;
    if (roll < 55) return 1;
    return $urandom_range(TOP_CLASS[ram]);
  endfunction

  // Engine model, stepping on advance like the update engine
  always @(posedge clk) begin
    if (rst_n) cycles++;
    if (rst_n && pipe.advance) begin
      for (int k = 0; k < POOLS; k++) begin
        if (slot[k] && port_req[k]) access_count[k]++;
      end

      // A held block is safe once the retire count has met its tag
      for (int k = 0; k < POOLS; k++) begin
        for (int u = 0; u < DEPTHS[k]; u++) begin
          if (unit_state[k][u] == U_HELD && !unit_reached[k][u] && pipe.retire_count == unit_tag[k][u]) begin
            unit_reached[k][u] = 1'b1;
          end
        end
      end
      if (free_busy && pipe.retire_count == free_tag) free_reached = 1'b1;

      // Allocation channel
      if (alloc_busy) begin
        alloc_wait++;
        if (alloc.alloc_done) begin
          check_alloc();
          alloc.alloc_req <= 1'b0;
          alloc_busy = 1'b0;
          ops++;
          if (test_phase == PH_RECLAIM) begin
            if (alloc.alloc_ok) begin
              reclaim_count++;
            end else begin
              if (reclaim_count != reclaim_expected(reclaim_pool)) begin
                fail($sformatf(
                     "pool %0d: reclaimed %0d top-class blocks, expected %0d",
                     reclaim_pool,
                     reclaim_count,
                     reclaim_expected(
                         reclaim_pool
                     )
                     ));
              end
              reclaim_pool++;
              reclaim_count = 0;
            end
          end
        end else if (alloc_wait > TIMEOUT) begin
          fail("allocation never answered");
          $fatal(1, "deadlock");
        end
      end

      // Free channel
      if (free_busy) begin
        free_wait++;
        if (alloc.free_ack) begin
          finish_free();
          alloc.free_req <= 1'b0;
          free_busy = 1'b0;
          replace_busy = 1'b0;
          ops++;
        end else if (free_wait > TIMEOUT) begin
          fail("free never acknowledged");
          $fatal(1, "deadlock");
        end
      end

      // Next operations
      case (test_phase)
        PH_RANDOM: begin
          if (replace_busy) begin
            if (!alloc_busy && !free_busy) begin
              start_free_block(replace_ram, replace_addr, replace_class, 1'b0);
            end
          end else if (!alloc_busy && !free_busy && live_count > 0 && $urandom_range(
                  99
              ) < replace_pct) begin
            start_replace($urandom_range(live_count - 1));
          end else begin
            if (!alloc_busy && $urandom_range(99) < alloc_pct) begin
              automatic int ram = $urandom_range(POOLS - 1);
              start_alloc(ram, random_class(ram), 1'b0);
            end
            if (!free_busy && live_count > 0 && $urandom_range(99) >= alloc_pct) begin
              start_free($urandom_range(live_count - 1), $urandom_range(99) < immediate_pct);
            end
          end
          if (ops >= ops_target && !replace_busy) go_quiet(PH_DRAIN);
        end
        PH_DRAIN: begin
          if (!free_busy && live_count > 0) begin
            start_free($urandom_range(live_count - 1), $urandom_range(99) < immediate_pct);
          end
          if (!free_busy && !alloc_busy && live_count == 0) begin
            go_quiet(PH_SETTLE);
            settle = 0;
          end
        end
        PH_SETTLE: begin
          if (alloc.holdback_empty) settle++;
          if (settle > 2000) begin
            go_quiet(PH_RECLAIM);
            reclaim_pool  = 0;
            reclaim_count = 0;
          end
        end
        PH_RECLAIM: begin
          if (reclaim_pool == POOLS) go_quiet(PH_DONE);
          else if (!alloc_busy) start_alloc(reclaim_pool, TOP_CLASS[reclaim_pool], 1'b0);
        end
        PH_QUIET: begin
          if (!alloc_busy && !free_busy && alloc.holdback_empty) quiet++;
          else quiet = 0;
          if (quiet >= QUIET_ADVANCES) begin
            check_model_words(
                after_quiet == PH_DRAIN ? "random" : after_quiet == PH_SETTLE ?
                              "drain" : after_quiet == PH_RECLAIM ? "settle" : "reclaim");
            test_phase = after_quiet;
          end
        end
        default: ;
      endcase

      // Next engine write target, one live block's word
      target_valid <= '0;
      if (live_count > 0) begin
        automatic int pick = $urandom_range(live_count - 1);
        automatic int ram = live_ram[pick];
        target_valid[ram] <= 1'b1;
        target_addr[ram]  <= live_addr[pick] + $urandom_range(block_size(live_class[pick]) - 1);
      end

      // New traffic mix
      knob_timer++;
      if (knob_timer >= 3000 && test_phase != PH_REPLAY) begin
        knob_timer = 0;
        ready_pct = ($urandom_range(2) == 0) ? 60 : ($urandom_range(1) == 0) ? 90 : 100;
        lookup_pct = $urandom_range(3) * 33;
        engine_pct = ($urandom_range(3) == 0) ? 95 : $urandom_range(60);
        alloc_pct = ($urandom_range(1) == 0) ? 75 : 30 + $urandom_range(30);
        immediate_pct = $urandom_range(2) * 25;
        replace_pct = $urandom_range(3) * 10;
      end
    end
  end

  // Replay of one fixed alloc/free script, run once with retirement delayed
  // and once with it immediate. Every allocation waits for holdback_empty like
  // the update engine, so both runs must hand out the same addresses.
  step_t replay_script[$];
  int replay_result[2][$];

  // Slightly fewer frees than allocations, so the pools fill up and run out
  task automatic make_replay_script();
    step_t step;
    int frees;
    int roll;
    replay_script.delete();
    for (int i = 0; i < REPLAY_STEPS; i++) begin
      step.is_alloc = 1'b1;
      step.ram = $urandom_range(POOLS - 1);
      step.block_class = random_class(step.ram);
      step.reserve = $urandom_range(9) == 0;
      step.pick = 0;
      step.immediate = 1'b0;
      replay_script.push_back(step);
      roll  = $urandom_range(9);
      frees = (roll < 3) ? 0 : (roll < 8) ? 1 : 2;
      repeat (frees) begin
        step.is_alloc = 1'b0;
        step.pick = int'($urandom_range(32'h7fff_ffff));
        step.immediate = $urandom_range(4) == 0;
        replay_script.push_back(step);
      end
    end
  endtask

  task automatic wait_advance();
    @(posedge clk);
    while (!pipe.advance) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_replay(int run, bit delayed);
    int live_block_addr [$];
    int live_block_ram  [$];
    int live_block_class[$];
    int waited;
    lookup_pct = delayed ? 100 : 0;
    ready_pct  = delayed ? 90 : 100;
    replay_result[run].delete();
    reset_dut();

    foreach (replay_script[i]) begin
      step_t step;
      step   = replay_script[i];
      waited = 0;
      if (step.is_alloc) begin
        do begin
          wait_advance();
          waited++;
        end while (!alloc.holdback_empty && waited < TIMEOUT);
        alloc.alloc_req <= 1'b1;
        alloc.alloc_reserve <= step.reserve;
        alloc.alloc_ram <= RAM_CODE_W'(step.ram);
        alloc.alloc_class <= CLASS_W'(step.block_class);
        do begin
          wait_advance();
          waited++;
        end while (!alloc.alloc_done && waited < TIMEOUT);
        alloc.alloc_req <= 1'b0;
        if (waited >= TIMEOUT) $fatal(1, "replay allocation never answered");
        if (alloc.alloc_ok) begin
          replay_result[run].push_back(int'(alloc.alloc_addr));
          live_block_addr.push_back(int'(alloc.alloc_addr));
          live_block_ram.push_back(step.ram);
          live_block_class.push_back(step.block_class);
        end else begin
          replay_result[run].push_back(-1);
        end
        wait_advance();
      end else if (live_block_addr.size() > 0) begin
        int pick;
        pick = step.pick % live_block_addr.size();
        alloc.free_req <= 1'b1;
        alloc.free_immediate <= step.immediate;
        alloc.free_ram <= RAM_CODE_W'(live_block_ram[pick]);
        alloc.free_class <= CLASS_W'(live_block_class[pick]);
        alloc.free_addr <= RES_PTR_W'(live_block_addr[pick]);
        do begin
          wait_advance();
          waited++;
        end while (!alloc.free_ack && waited < TIMEOUT);
        alloc.free_req <= 1'b0;
        if (waited >= TIMEOUT) $fatal(1, "replay free never acknowledged");
        wait_advance();
        live_block_addr.delete(pick);
        live_block_ram.delete(pick);
        live_block_class.delete(pick);
      end
    end

    // Occupancy at the end of the script
    waited = 0;
    quiet  = 0;
    while (quiet < QUIET_ADVANCES && waited < TIMEOUT) begin
      wait_advance();
      waited++;
      quiet = alloc.holdback_empty ? quiet + 1 : 0;
    end
    begin
      int live_words[POOLS];
      for (int k = 0; k < POOLS; k++) live_words[k] = 0;
      foreach (live_block_addr[i]) live_words[live_block_ram[i]] += block_size(live_block_class[i]);
      check_words($sformatf("replay %0d", run), live_words);
    end
    wait_advance();
  endtask

  task automatic check_replay();
    int no_space;
    no_space = 0;
    if (replay_result[1].size() != replay_result[0].size()) begin
      fail("replay runs made different numbers of allocations");
    end
    foreach (replay_result[0][i]) if (replay_result[0][i] < 0) no_space++;
    foreach (replay_result[0][i]) begin
      if (i < replay_result[1].size() && replay_result[1][i] != replay_result[0][i]) begin
        fail($sformatf(
             "replay allocation %0d: %0d with lookups, %0d without",
             i,
             replay_result[0][i],
             replay_result[1][i]
             ));
        break;
      end
    end
    $display("replay: %0d allocations, %0d no space", replay_result[0].size(), no_space);
  endtask

  // Requests for a RAM code the build lacks, or a class its pool cannot hold,
  // must be refused without touching any pool. The engine never sends one, so
  // the checker's request assertions are switched off around this part alone.
  int refusals = 0;

  task automatic check_refusals();
    int used_before[POOLS];
    int waited;
    quiet = 0;
    waited = 0;
    while (quiet < QUIET_ADVANCES && waited < TIMEOUT) begin
      wait_advance();
      waited++;
      quiet = alloc.holdback_empty ? quiet + 1 : 0;
    end
    for (int k = 0; k < POOLS; k++) used_before[k] = int'(words_used[k]);
    $assertoff(0, u_dut.u_check);

    for (int ram = 0; ram < (1 << RAM_CODE_W); ram++) begin
      int block_class;
      if (ram < POOLS && TOP_CLASS[ram] == (1 << CLASS_W) - 1) continue;
      block_class = (ram < POOLS) ? TOP_CLASS[ram] + 1 : $urandom_range((1 << CLASS_W) - 1);

      alloc.alloc_req <= 1'b1;
      alloc.alloc_reserve <= 1'b1;
      alloc.alloc_ram <= RAM_CODE_W'(ram);
      alloc.alloc_class <= CLASS_W'(block_class);
      waited = 0;
      do begin
        wait_advance();
        waited++;
      end while (!alloc.alloc_done && waited < TIMEOUT);
      alloc.alloc_req <= 1'b0;
      if (!alloc.alloc_done || alloc.alloc_ok) begin
        fail($sformatf("RAM code %0d class %0d: allocation not refused", ram, block_class));
      end
      wait_advance();

      alloc.free_req <= 1'b1;
      alloc.free_immediate <= $urandom_range(1);
      alloc.free_ram <= RAM_CODE_W'(ram);
      alloc.free_class <= CLASS_W'(block_class);
      alloc.free_addr <= '0;
      waited = 0;
      do begin
        wait_advance();
        waited++;
      end while (!alloc.free_ack && waited < TIMEOUT);
      alloc.free_req <= 1'b0;
      if (!alloc.free_ack) begin
        fail($sformatf("RAM code %0d class %0d: free never acknowledged", ram, block_class));
      end
      wait_advance();
      if (!alloc.holdback_empty) begin
        fail($sformatf("RAM code %0d class %0d: refused free was queued", ram, block_class));
      end
      refusals++;
    end

    repeat (QUIET_ADVANCES) wait_advance();
    $asserton(0, u_dut.u_check);
    for (int k = 0; k < POOLS; k++) begin
      if (int'(words_used[k]) != used_before[k]) begin
        fail($sformatf("pool %0d: %0d words used after the refusals, %0d before", k, words_used[k],
                       used_before[k]));
      end
    end
    $display("refusals: %0d RAM codes", refusals);
  endtask

  initial begin
    for (int k = 0; k < POOLS; k++) begin
      alloc_ok_count[k] = 0;
      alloc_fail_count[k] = 0;
      release_count[k] = 0;
      access_count[k] = 0;
      latency_max[k] = 0;
      latency_sum[k] = 0;
      for (int u = 0; u < UNITS; u++) begin
        unit_state[k][u]   = U_FREE;
        unit_reached[k][u] = 1'b0;
      end
    end
    target_valid = '0;
    alloc.alloc_req = 1'b0;
    alloc.alloc_ram = '0;
    alloc.alloc_class = '0;
    alloc.alloc_reserve = 1'b0;
    alloc.free_req = 1'b0;
    alloc.free_immediate = 1'b0;
    alloc.free_ram = '0;
    alloc.free_class = '0;
    alloc.free_addr = '0;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    if ($value$plusargs("ops=%d", ops_target)) $display("ops %0d", ops_target);
    void'($urandom(seed));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (test_phase == PH_DONE);
    repeat (10) @(posedge clk);

    // Replay from reset, with the random test's blocks forgotten
    test_phase = PH_REPLAY;
    live_count = 0;
    make_replay_script();
    run_replay(0, 1'b1);
    run_replay(1, 1'b0);
    check_replay();
    check_refusals();

    for (int k = 0; k < POOLS; k++) begin
      $display(
          "pool %0d: %0d allocated, %0d no space, %0d freed, %0d slot accesses, latency max %0d mean %0.1f advances",
          k, alloc_ok_count[k], alloc_fail_count[k], release_count[k], access_count[k],
          latency_max[k], real'(latency_sum[k]) / real'(alloc_ok_count[k] + alloc_fail_count[k]));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    if (words_checks != 6) $fatal(1, "FAIL: %0d of 6 occupancy checks ran", words_checks);
    if (refusals == 0) $fatal(1, "FAIL: no refusal checked");
    $display("PASS: %0d operations (%0d deletes) in %0d cycles", ops, replace_count, cycles);
    $finish;
  end

endmodule
