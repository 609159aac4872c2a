// Assertions for plm_allocator
module plm_allocator_check
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 1'b0,
    parameter int unsigned PL1_DEPTH = 65536,
    parameter int unsigned PL2_DEPTH = 180224,
    parameter int unsigned RESULT_DEPTH = 458752,
    parameter int unsigned PL3_DEPTH = 16384,
    parameter int unsigned PL4_DEPTH = 32768,
    parameter int unsigned QL1_DEPTH = 32768,
    parameter int unsigned QL2_DEPTH = 49152,
    parameter int unsigned QL3_DEPTH = 65536,
    parameter int unsigned QL4_DEPTH = 98304,
    parameter int unsigned HOLDBACK_DEPTH = 16,
    parameter int unsigned OWNER_LIMIT = 4096,
    localparam int unsigned POOLS = DUAL_STACK ? DS_POOLS : V4_POOLS
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic [SEQ_W-1:0] accept_count,
    input logic [SEQ_W-1:0] retire_count,

    input logic                 alloc_req,
    input logic [ RAM_CODE_W-1:0] alloc_ram,
    input logic [  CLASS_W-1:0] alloc_class,
    input logic                 alloc_reserve,
    input logic                 alloc_done,
    input logic                 alloc_ok,
    input logic [RES_PTR_W-1:0] alloc_addr,
    input logic                 free_req,
    input logic                 free_immediate,
    input logic [ RAM_CODE_W-1:0] free_ram,
    input logic [  CLASS_W-1:0] free_class,
    input logic [RES_PTR_W-1:0] free_addr,
    input logic                 free_ack,
    input logic                 holdback_empty,

    input logic                                     free_accept,
    input logic [HOLDBACK_DEPTH-1:0]                held_valid,
    input logic [         POOLS-1:0]                pool_transfer,
    input logic [         POOLS-1:0]                pool_settled,
    input logic [         POOLS-1:0][RES_PTR_W-1:0] pool_rel_addr,
    input logic [         POOLS-1:0][  CLASS_W-1:0] pool_rel_class,
    input logic [         POOLS-1:0][  RES_PTR_W:0] high_water,
    input logic [         POOLS-1:0][  RES_PTR_W:0] words_used,

    input logic [POOLS-1:0]                port_slot,
    input logic [POOLS-1:0]                port_req,
    input logic [POOLS-1:0]                port_write,
    input logic [POOLS-1:0][RES_PTR_W-1:0] port_addr,
    input logic [POOLS-1:0][   NODE_W-1:0] port_wdata,
    input logic [POOLS-1:0]                port_rvalid
);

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
  localparam int unsigned MAX_CLASSES[DS_POOLS] = '{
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

  // In flight are the pipeline stages and the two-entry output buffer
  localparam int unsigned MAX_IN_FLIGHT = st_push(DUAL_STACK) + 2;

  function automatic int unsigned largest_depth();
    int unsigned largest;
    largest = 0;
    for (int p = 0; p < POOLS; p++) if (DEPTHS[p] > largest) largest = DEPTHS[p];
    return largest;
  endfunction

  // The engine asks only for pools and classes of the build
  function automatic logic request_fits(logic [RAM_CODE_W-1:0] ram,
                                        logic [CLASS_W-1:0] block_class);
    logic fits;
    fits = 1'b0;
    for (int p = 0; p < POOLS; p++) begin
      if (ram == RAM_CODE_W'(p) && block_class <= CLASS_W'(MAX_CLASSES[p])) fits = 1'b1;
    end
    return fits;
  endfunction

  localparam int unsigned UNITS = largest_depth();
  localparam bit TRACK = UNITS <= OWNER_LIMIT;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Allocation handshake
  a_alloc_done_req :
  assert property (alloc_done |-> alloc_req);
  a_alloc_done_pulse :
  assert property (alloc_done && advance |=> !alloc_done);
  a_alloc_req_held :
  assert property (alloc_req && !alloc_done |=> alloc_req && $stable(
      {alloc_ram, alloc_class, alloc_reserve}
  ));
  a_alloc_class :
  assert property (alloc_req |-> request_fits(alloc_ram, alloc_class));

  // Free handshake
  a_free_ack_req :
  assert property (free_ack |-> free_req);
  a_free_ack_pulse :
  assert property (free_ack && advance |=> !free_ack);
  a_free_req_held :
  assert property (free_req && !free_ack |=> free_req && $stable(
      {free_ram, free_class, free_addr, free_immediate}
  ));
  a_free_class :
  assert property (free_req |-> request_fits(free_ram, free_class));

  // Hold-back queue bounds
  a_holdback_empty :
  assert property (holdback_empty == (held_valid == '0 && &pool_settled));
  a_holdback_full :
  assert property (free_accept |-> !(&held_valid));
  a_one_release :
  assert property ($onehot0(pool_transfer));

  // The retire window relies on a bounded number of lookups in flight
  a_in_flight :
  assert property (SEQ_W'(accept_count - retire_count) <= SEQ_W'(MAX_IN_FLIGHT));

  for (genvar p = 0; p < POOLS; p++) begin : g_port
    localparam int unsigned LATENCY = ram_code_latency(RAM_CODE_W'(p));

    logic [LATENCY-1:0] read_wait_q;
    logic read_wait;

    // A slot read returns as many advances later as its RAM's latency
    always_ff @(posedge clk) begin
      if (!rst_n) read_wait_q <= '0;
      else if (advance) read_wait_q <= LATENCY'({read_wait_q, port_slot[p] && port_req[p] && !port_write[p]});
    end

    assign read_wait = read_wait_q[LATENCY-1];

    a_req_held :
    assert property (port_req[p] && !(port_slot[p] && advance) |=> port_req[p] && $stable(
        {port_write[p], port_addr[p], port_wdata[p]}
    ));
    a_rvalid :
    assert property (read_wait && advance |-> port_rvalid[p]);
    a_release_shape :
    assert property (pool_transfer[p] |-> pool_rel_class[p] <= CLASS_W'(MAX_CLASSES[p]) &&
        (pool_rel_addr[p] & ((RES_PTR_W'(1) << pool_rel_class[p]) - 1'b1)) == '0 &&
        (RES_PTR_W + 1)'(pool_rel_addr[p]) < high_water[p]);
    a_high_water :
    assert property (high_water[p] <= (RES_PTR_W + 1)'(DEPTHS[p]));
    a_high_water_grows :
    assert property (##1 high_water[p] >= $past(high_water[p]));
    a_high_water_chunk :
    assert property ((high_water[p] & ((RES_PTR_W + 1)'(1 << MAX_CLASSES[p]) - 1'b1)) == '0);

    // An underflow wraps far above the high-water pointer
    a_words_used :
    assert property (words_used[p] <= high_water[p]);
    a_words_used_frozen :
    assert property (!advance |=> $stable(words_used[p]) && $stable(high_water[p]));
    a_alloc_in_range :
    assert property (alloc_done && alloc_ok && alloc_ram == RAM_CODE_W'(p) |->
        (RES_PTR_W + 1)'(alloc_addr) + (RES_PTR_W + 1)'(1 << alloc_class) <= high_water[p]);
    a_alloc_aligned :
    assert property (alloc_done && alloc_ok && alloc_ram == RAM_CODE_W'(p) |->
        (alloc_addr & ((RES_PTR_W'(1) << alloc_class) - 1'b1)) == '0);
  end

  // Ownership of every smallest block, at small sizes only
  if (TRACK) begin : g_owner
    logic owned[POOLS][UNITS];
    logic freed[POOLS][UNITS];
    logic held[POOLS][UNITS];
    logic reached[POOLS][UNITS];
    logic [SEQ_W-1:0] tag[POOLS][UNITS];
    int held_count;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int p = 0; p < POOLS; p++) begin
          for (int u = 0; u < UNITS; u++) begin
            owned[p][u] <= 1'b0;
            freed[p][u] <= 1'b0;
            held[p][u] <= 1'b0;
            reached[p][u] <= 1'b0;
          end
        end
      end else if (advance) begin
        automatic int count = 0;

        // Retire point of every held block
        for (int p = 0; p < POOLS; p++) begin
          for (int u = 0; u < UNITS; u++) begin
            logic [SEQ_W-1:0] distance;
            distance = retire_count - tag[p][u];
            if (held[p][u] && !distance[SEQ_W-1]) reached[p][u] <= 1'b1;
            if (held[p][u]) count++;
          end
        end
        held_count <= count;

        // Release into a pool, never before the retire point
        for (int p = 0; p < POOLS; p++) begin
          if (pool_transfer[p]) begin
            automatic int base = int'(pool_rel_addr[p]);
            automatic int size = 1 << pool_rel_class[p];
            a_release_freed :
            assert (freed[p][base])
            else $error("pool %0d: release of %0h that was not freed", p, base);
            a_release_early :
            assert (!held[p][base] || reached[p][base])
            else $error("pool %0d: block %0h released before its lookups retired", p, base);
            for (int u = base; u < base + size; u++) owned[p][u] <= 1'b0;
            freed[p][base] <= 1'b0;
            held[p][base]  <= 1'b0;
          end
        end

        // Accepted free
        if (free_accept && request_fits(free_ram, free_class)) begin
          automatic int base = int'(free_addr);
          automatic int size = 1 << free_class;
          for (int u = base; u < base + size; u++) begin
            a_free_owned :
            assert (owned[free_ram][u] && !freed[free_ram][base])
            else $error("pool %0d: free of %0h, unit %0h not allocated", free_ram, base, u);
          end
          freed[free_ram][base] <= 1'b1;
          if (!free_immediate) begin
            held[free_ram][base] <= 1'b1;
            reached[free_ram][base] <= 1'b0;
            tag[free_ram][base] <= accept_count;
          end
        end

        // Handed out once while allocated
        if (alloc_done && alloc_ok) begin
          automatic int base = int'(alloc_addr);
          automatic int size = 1 << alloc_class;
          for (int u = base; u < base + size; u++) begin
            a_alloc_unowned :
            assert (!owned[alloc_ram][u])
            else $error("pool %0d: unit %0h handed out twice", alloc_ram, u);
            owned[alloc_ram][u] <= 1'b1;
          end
        end
      end
    end

    a_held_count :
    assert property (held_count <= HOLDBACK_DEPTH);
  end

endmodule

bind plm_allocator plm_allocator_check #(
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
) u_check (
    .clk(clk),
    .rst_n(rst_n),
    .advance(pipe.advance),
    .accept_count(pipe.accept_count),
    .retire_count(pipe.retire_count),
    .alloc_req(alloc.alloc_req),
    .alloc_ram(alloc.alloc_ram),
    .alloc_class(alloc.alloc_class),
    .alloc_reserve(alloc.alloc_reserve),
    .alloc_done(alloc.alloc_done),
    .alloc_ok(alloc.alloc_ok),
    .alloc_addr(alloc.alloc_addr),
    .free_req(alloc.free_req),
    .free_immediate(alloc.free_immediate),
    .free_ram(alloc.free_ram),
    .free_class(alloc.free_class),
    .free_addr(alloc.free_addr),
    .free_ack(alloc.free_ack),
    .holdback_empty(alloc.holdback_empty),
    .free_accept(free_accept),
    .held_valid(held_valid),
    .pool_transfer(pool_transfer),
    .pool_settled(pool_settled),
    .pool_rel_addr(pool_rel_addr),
    .pool_rel_class(pool_rel_class),
    .high_water(high_water),
    .words_used(words_used),
    .port_slot(port_slot[POOLS-1:0]),
    .port_req(port_req[POOLS-1:0]),
    .port_write(port_write[POOLS-1:0]),
    .port_addr(port_addr[POOLS-1:0]),
    .port_wdata(port_wdata[POOLS-1:0]),
    .port_rvalid(port_rvalid[POOLS-1:0])
);
