// Proof wrapper: block ownership and hold-back in plm_allocator
module plm_holdback_formal
  import plm_pkg::*;
  import plm_formal_pkg::*;
#(
    parameter bit DUAL_STACK = 1'b0,
    parameter int unsigned PL1_DEPTH = 4,
    parameter int unsigned PL2_DEPTH = 32,
    parameter int unsigned RESULT_DEPTH = 64,
    parameter int unsigned PL3_DEPTH = 16,
    parameter int unsigned PL4_DEPTH = 16,
    parameter int unsigned QL1_DEPTH = 4,
    parameter int unsigned QL2_DEPTH = 16,
    parameter int unsigned QL3_DEPTH = 16,
    parameter int unsigned QL4_DEPTH = 16,
    parameter int unsigned HOLDBACK_DEPTH = 2,
    parameter int unsigned LIVE = 3,
    parameter int unsigned ROOT_LIVE = 2,
    parameter bit STEADY = 1'b0,
    parameter bit OWNERSHIP = 1'b1,
    parameter bit HELPERS = 1'b1,
    parameter bit ONE_RESET = 1'b0,
    parameter int unsigned LOOKUP_STEP = 1,
    localparam int unsigned POOLS = DUAL_STACK ? DS_POOLS : V4_POOLS,
    localparam int unsigned BURST_W = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  advance,
    input logic                  accept,
    input logic                  retire,
    input logic [   BURST_W-1:0] accept_burst,
    input logic [   BURST_W-1:0] retire_burst,
    input logic [  DS_POOLS-1:0] slot,
    input logic [  DS_POOLS-1:0] engine_write,
    input logic [    NODE_W-1:0] scribble,
    input logic                  alloc_start,
    input logic [RAM_CODE_W-1:0] alloc_ram,
    input logic [   CLASS_W-1:0] alloc_class,
    input logic                  alloc_reserve,
    input logic                  free_start,
    input logic [           1:0] free_pick,
    input logic                  free_immediate,
    input logic                  root_alloc_start,
    input logic                  root_free_start,
    input logic [           1:0] root_free_pick,
    input logic                  root_free_immediate,
    input logic                  watch,
    input logic                  watch_root
);

  localparam int unsigned REQUESTERS = DUAL_STACK ? 2 : 1;
  // Lookup depth in counted cycles, the interface figure
  localparam int unsigned MAX_IN_FLIGHT = DUAL_STACK ? 32 : 20;
  localparam int unsigned DEPTHS[DS_POOLS] = '{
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

  // Reset in the first cycle
  // verilator lint_off PROCASSINIT
  // The solver starts every flop free, this one alone starts known
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) first_cycle <= 1'b0;

  // A run from reset also covers every later reset, because the RAMs and the
  // flops without reset start free. The bounded and cover tasks therefore take
  // reset from the first cycle alone, which the solvers see as a constant.
  logic reset_n;

  assign reset_n = ONE_RESET ? !first_cycle : rst_n;

  plm_pipe_if pipe ();
  plm_alloc_if alloc ();
  plm_alloc_if engine_alloc ();
  plm_alloc_if root_alloc ();
  plm_mem_if #(
      .ADDR_W(RES_PTR_W),
      .DATA_W(NODE_W)
  ) ports[DS_POOLS] ();

  // verilator lint_off UNUSEDSIGNAL
  // Occupancy outputs are checked by plm_allocator_check
  logic [POOLS-1:0][RES_PTR_W:0] high_water;
  logic [POOLS-1:0][RES_PTR_W:0] words_used;
  // verilator lint_on UNUSEDSIGNAL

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
      .rst_n      (reset_n),
      .pipe       (pipe),
      .alloc      (alloc),
      .pl1_port   (ports[RAM_PL1]),
      .pl2_port   (ports[RAM_PL2]),
      .result_port(ports[RAM_RESULT]),
      .pl3_port   (ports[RAM_PL3]),
      .pl4_port   (ports[RAM_PL4]),
      .ql1_port   (ports[RAM_QL1]),
      .ql2_port   (ports[RAM_QL2]),
      .ql3_port   (ports[RAM_QL3]),
      .ql4_port   (ports[RAM_QL4]),
      .high_water (high_water),
      .words_used (words_used)
  );

  // Requesters, the root unit behind plm_alloc_mux in plm_ds
  block_t [REQUESTERS-1:0][LIVE-1:0] live;
  block_t [REQUESTERS-1:0]           pending_alloc;
  block_t [REQUESTERS-1:0]           pending_free;
  logic   [REQUESTERS-1:0]           pending_immediate;
  block_t [REQUESTERS-1:0]           picked;
  logic   [REQUESTERS-1:0]           free_starting;
  logic   [REQUESTERS-1:0]           free_granted;
  logic   [REQUESTERS-1:0]           free_acked;

  plm_holdback_requester #(
      .LIVE (LIVE),
      .POOLS(POOLS)
  ) u_engine (
      .clk              (clk),
      .rst_n            (reset_n),
      .advance          (advance),
      .alloc_start      (alloc_start),
      .alloc_ram        (alloc_ram),
      .alloc_class      (alloc_class),
      .alloc_reserve    (alloc_reserve),
      .free_start       (free_start),
      .free_pick        (free_pick),
      .free_immediate   (free_immediate),
      .alloc            (engine_alloc),
      .live             (live[0]),
      .pending_alloc    (pending_alloc[0]),
      .pending_free     (pending_free[0]),
      .pending_immediate(pending_immediate[0]),
      .picked           (picked[0]),
      .free_starting    (free_starting[0])
  );

  if (DUAL_STACK) begin : g_root
    block_t [LIVE-1:0] root_live;

    plm_holdback_requester #(
        .LIVE    (ROOT_LIVE),
        .POOLS   (POOLS),
        .QL1_ONLY(1'b1)
    ) u_root (
        .clk              (clk),
        .rst_n            (reset_n),
        .advance          (advance),
        .alloc_start      (root_alloc_start),
        .alloc_ram        (RAM_QL1),
        .alloc_class      ('0),
        .alloc_reserve    (1'b0),
        .free_start       (root_free_start),
        .free_pick        (root_free_pick),
        .free_immediate   (root_free_immediate),
        .alloc            (root_alloc),
        .live             (root_live[ROOT_LIVE-1:0]),
        .pending_alloc    (pending_alloc[1]),
        .pending_free     (pending_free[1]),
        .pending_immediate(pending_immediate[1]),
        .picked           (picked[1]),
        .free_starting    (free_starting[1])
    );

    for (genvar i = ROOT_LIVE; i < LIVE; i++) begin : g_unused
      assign root_live[i] = '0;
    end
    assign live[1] = root_live;

    plm_alloc_mux u_mux (
        .clk      (clk),
        .rst_n    (reset_n),
        .primary  (engine_alloc),
        .secondary(root_alloc),
        .allocator(alloc)
    );

    assign free_granted = {u_mux.free_secondary, !u_mux.free_secondary};
    assign free_acked   = {root_alloc.free_ack, engine_alloc.free_ack};
  end else begin : g_engine_only
    assign alloc.alloc_req = engine_alloc.alloc_req;
    assign alloc.alloc_ram = engine_alloc.alloc_ram;
    assign alloc.alloc_class = engine_alloc.alloc_class;
    assign alloc.alloc_reserve = engine_alloc.alloc_reserve;
    assign alloc.free_req = engine_alloc.free_req;
    assign alloc.free_immediate = engine_alloc.free_immediate;
    assign alloc.free_ram = engine_alloc.free_ram;
    assign alloc.free_class = engine_alloc.free_class;
    assign alloc.free_addr = engine_alloc.free_addr;
    assign engine_alloc.alloc_done = alloc.alloc_done;
    assign engine_alloc.alloc_ok = alloc.alloc_ok;
    assign engine_alloc.alloc_addr = alloc.alloc_addr;
    assign engine_alloc.free_ack = alloc.free_ack;
    assign engine_alloc.holdback_empty = alloc.holdback_empty;
    assign free_granted = 1'b1;
    assign free_acked = engine_alloc.free_ack;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
    if (STEADY) assume (advance);
  end

  // Lookups in flight
  logic [SEQ_W-1:0] accept_count_q;
  logic [SEQ_W-1:0] retire_count_q;
  logic [SEQ_W-1:0] in_flight;

  assign in_flight = accept_count_q - retire_count_q;

  // With LOOKUP_STEP above one the counts may move by up to that many lookups
  // in one advance. The allocator only compares the counts, so a short run
  // then reaches every number of lookups in flight up to the lookup depth.
  logic [SEQ_W-1:0] accept_step;
  logic [SEQ_W-1:0] retire_step;
  logic [SEQ_W-1:0] room;

  assign room = SEQ_W'(MAX_IN_FLIGHT) - in_flight;

  always_comb begin
    accept_step = SEQ_W'(accept);
    retire_step = SEQ_W'(retire);
    if (LOOKUP_STEP > 1) begin
      accept_step = accept ? SEQ_W'(accept_burst) : '0;
      retire_step = retire ? SEQ_W'(retire_burst) : '0;
      if (accept_step > SEQ_W'(LOOKUP_STEP)) accept_step = SEQ_W'(LOOKUP_STEP);
      if (retire_step > SEQ_W'(LOOKUP_STEP)) retire_step = SEQ_W'(LOOKUP_STEP);
    end
    if (accept_step > room) accept_step = room;
    if (retire_step > in_flight) retire_step = in_flight;
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      accept_count_q <= '0;
      retire_count_q <= '0;
    end else if (advance) begin
      accept_count_q <= accept_count_q + accept_step;
      retire_count_q <= retire_count_q + retire_step;
    end
  end

  assign pipe.advance = advance;
  assign pipe.phase = '0;
  assign pipe.init_busy = 1'b0;
  assign pipe.accept_count = accept_count_q;
  assign pipe.retire_count = retire_count_q;

  // RAMs
  // A requester writes through the slot of the RAM that holds its picked block.
  for (genvar p = 0; p < DS_POOLS; p++) begin : g_ram
    if (p < POOLS) begin : g_used
      logic                 write;
      logic [RES_PTR_W-1:0] write_addr;

      always_comb begin
        write = 1'b0;
        write_addr = '0;
        for (int r = 0; r < REQUESTERS; r++) begin
          if (picked[r].valid && picked[r].ram == RAM_CODE_W'(p) && !write) begin
            write = engine_write[p];
            write_addr = picked[r].addr;
          end
        end
      end

      plm_holdback_ram #(
          .DEPTH  (DEPTHS[p]),
          .LATENCY(ram_code_latency(RAM_CODE_W'(p)))
      ) u_ram (
          .clk         (clk),
          .rst_n       (reset_n),
          .advance     (advance),
          .slot        (slot[p]),
          .engine_write(write),
          .engine_addr (write_addr),
          .scribble    (scribble),
          .port        (ports[p])
      );
    end else begin : g_idle
      assign ports[p].slot   = 1'b0;
      assign ports[p].rvalid = 1'b0;
      assign ports[p].rdata  = '0;
    end
  end

  // Watched free
  // One free, picked at random, is followed from its request to its pool.
  localparam int unsigned HELD_IDX_W = (HOLDBACK_DEPTH > 1) ? $clog2(HOLDBACK_DEPTH) : 1;

  block_t                  watch_q;
  logic                    watch_side_q;
  logic                    watch_immediate_q;
  logic                    guard_q;
  logic   [     SEQ_W-1:0] guard_count_q;
  logic   [     SEQ_W-1:0] guard_behind;
  logic                    guarding;
  logic   [     SEQ_W-1:0] guard_depth_q;
  logic                    queued_q;
  logic   [HELD_IDX_W-1:0] entry_q;
  logic                    watch_side;
  logic                    watch_index;
  logic                    watch_start;
  logic                    watch_immediate;
  logic                    watch_pending;
  logic                    released;
  block_t                  handed;

  // Lookups counted at the free stay in flight until the retire count reaches
  // the count taken there, and the counts may pass it in one step
  assign guard_behind = retire_count_q - guard_count_q;
  assign guarding = guard_q && guard_behind[SEQ_W-1];
  assign watch_side = DUAL_STACK && watch_root;
  assign watch_start = !watch_q.valid && watch && free_starting[watch_side];
  assign watch_immediate = watch_side ? root_free_immediate : free_immediate;

  // The requester's open free is the watched one. The index is held at zero
  // in plm_v4, where an induction state could otherwise set it past the one
  // requester.
  assign watch_index = DUAL_STACK && watch_side_q;
  assign watch_pending = watch_q.valid && pending_free[watch_index] == watch_q &&
      pending_immediate[watch_index] == watch_immediate_q;
  assign released = queued_q && advance && (|u_dut.pool_transfer) && u_dut.held_head == entry_q;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      watch_q  <= '0;
      guard_q  <= 1'b0;
      queued_q <= 1'b0;
    end else begin
      if (watch_start) begin
        watch_q <= picked[watch_side];
        watch_side_q <= watch_side;
        watch_immediate_q <= watch_immediate;
        guard_q <= !watch_immediate;
        guard_count_q <= accept_count_q;
        guard_depth_q <= in_flight;
      end else if (guard_q && !guard_behind[SEQ_W-1]) begin
        guard_q <= 1'b0;
      end

      if (!queued_q && watch_pending && free_granted[watch_index] && advance &&
          u_dut.free_accept) begin
        queued_q <= 1'b1;
        entry_q  <= u_dut.held_tail;
      end else if (released) begin
        queued_q <= 1'b0;
        watch_q.valid <= 1'b0;
      end
    end
  end

  // Properties
  block_t           reused_q;
  logic [SEQ_W-1:0] reused_depth_q;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      reused_q <= '0;
    end else if (released) begin
      reused_q <= watch_q;
      reused_depth_q <= guard_depth_q;
    end
  end

  assign handed = '{
          valid: alloc.alloc_req && alloc.alloc_done && alloc.alloc_ok,
          ram: alloc.alloc_ram,
          block_class: alloc.alloc_class,
          addr: alloc.alloc_addr
      };

  // Block ownership rests on the free lists, which k-induction cannot reach,
  // so the induction tasks leave these assertions out.
  if (OWNERSHIP) begin : g_ownership
    always_comb begin
      if (reset_n && handed.valid) begin
        a_in_range :
        assert ((RES_PTR_W + 1)'(handed.addr) + ((RES_PTR_W + 1)'(1) << handed.block_class) <=
            (RES_PTR_W + 1)'(DEPTHS[handed.ram]));
        a_not_watched :
        assert (!overlaps(handed, watch_q) || (!guarding && !queued_q && !watch_pending));
      end
    end

    for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
      always_comb begin
        if (reset_n && handed.valid) begin
          a_not_pending_free : assert (!overlaps(handed, pending_free[r]));
        end
      end

      for (genvar i = 0; i < LIVE; i++) begin : g_live
        always_comb begin
          if (reset_n && handed.valid) a_not_live : assert (!overlaps(handed, live[r][i]));
        end
      end
    end
  end

  always_comb begin
    if (reset_n && watch_q.valid && queued_q) begin
      a_queued :
      assert (u_dut.held[entry_q].valid && u_dut.held[entry_q].ram == watch_q.ram &&
          u_dut.held[entry_q].block_class == watch_q.block_class &&
          u_dut.held[entry_q].addr == watch_q.addr);
      a_release_late : assert (!released || !guarding);
    end
  end

  // Induction helpers
  // The guard count and the watched entry's tag lie between the retire and
  // accept counts, the tag no earlier than the guard count.
  logic [SEQ_W-1:0] guard_distance;
  logic [SEQ_W-1:0] entry_distance;

  assign guard_distance = accept_count_q - guard_count_q;
  assign entry_distance = accept_count_q - u_dut.held[entry_q].tag;

  always_comb begin
    if (HELPERS && reset_n) begin
      h_in_flight : assert (in_flight <= SEQ_W'(MAX_IN_FLIGHT));
      h_watch : assert (!(guard_q || queued_q) || watch_q.valid);
      h_watch_fits : assert (!watch_q.valid || class_fits(watch_q.ram, watch_q.block_class, POOLS));
      h_guard : assert (!guarding || (!watch_immediate_q && guard_distance <= in_flight));
      h_entry :
      assert (!(guarding && queued_q) ||
          (!u_dut.held[entry_q].reached && entry_distance <= guard_distance));
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_fits
    always_comb begin
      if (HELPERS && reset_n) begin
        h_alloc_fits :
        assert (!pending_alloc[r].valid || class_fits(
            pending_alloc[r].ram, pending_alloc[r].block_class, POOLS
        ));
        h_free_fits :
        assert (!pending_free[r].valid || class_fits(
            pending_free[r].ram, pending_free[r].block_class, POOLS
        ));
      end
    end

    for (genvar i = 0; i < LIVE; i++) begin : g_live
      always_comb begin
        if (HELPERS && reset_n) begin
          h_live_fits :
          assert (!live[r][i].valid || class_fits(live[r][i].ram, live[r][i].block_class, POOLS));
        end
      end
    end
  end

  always_comb begin
    if (reset_n) begin
      c_handed : cover (handed.valid);
      c_held : cover (released && !watch_immediate_q);
      c_reused : cover (handed.valid && overlaps(handed, reused_q) && !watch_immediate_q);
      c_reused_full :
      cover (LOOKUP_STEP == 1 || (handed.valid && overlaps(handed, reused_q) &&
          !watch_immediate_q && reused_depth_q == SEQ_W'(MAX_IN_FLIGHT)));
      c_root_held : cover (!DUAL_STACK || (released && !watch_immediate_q && watch_side_q));
    end
  end

endmodule
