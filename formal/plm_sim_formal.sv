// Random stimulus for the proof wrappers, so their assertions also run in Verilator
module plm_sim_formal
  import plm_pkg::*;
#(
    parameter bit HELPERS = 1'b1
);

  localparam int unsigned CYCLES_DEFAULT = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles = CYCLES_DEFAULT;
  int unsigned cycle = 0;
  int unsigned ready_pct = 80;
  int unsigned valid_pct = 70;
  bit sink_waits = 1'b0;

  always #5 clk = ~clk;

  // Response path
  logic              req_valid;
  logic  [KEY_W-1:0] req_key;
  logic              req_family;
  logic  [TAG_W-1:0] req_tag;
  logic              resp_ready;
  logic              init_busy;
  cand_t             seg_cand;
  cand_t             trie_cand;
  cand_t             hash_cand;
  cand_t             v6_cand;
  cand_t             hash_cand_ds;
  cand_t             v6_cand_ds;
  logic  [TAG_W-1:0] next_tag;

  // Dual-stack requests and sink
  logic              req_valid_ds;
  logic  [KEY_W-1:0] req_key_ds;
  logic              req_family_ds;
  logic  [TAG_W-1:0] req_tag_ds;
  logic              resp_ready_ds;
  logic  [TAG_W-1:0] next_tag_ds;

  // Tags count up and the watched one comes round once every 2^24 requests
  localparam logic [TAG_W-1:0] WATCH_TAG = TAG_W'(40);

  plm_response_formal #(
      .HELPERS(HELPERS)
  ) u_response (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_key   (req_key),
      .req_family(req_family),
      .req_tag   (req_tag),
      .resp_ready(resp_ready),
      .init_busy (init_busy),
      .seg_cand  (seg_cand),
      .trie_cand (trie_cand),
      .hash_cand (hash_cand),
      .v6_cand   (v6_cand),
      .watch_tag (WATCH_TAG)
  );

  plm_response_formal #(
      .DUAL_STACK(1'b1),
      .HELPERS   (HELPERS)
  ) u_response_ds (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid_ds),
      .req_key   (req_key_ds),
      .req_family(req_family_ds),
      .req_tag   (req_tag_ds),
      .resp_ready(resp_ready_ds),
      .init_busy (init_busy),
      .seg_cand  (seg_cand),
      .trie_cand (trie_cand),
      .hash_cand (hash_cand_ds),
      .v6_cand   (v6_cand_ds),
      .watch_tag (WATCH_TAG)
  );

  // Each family reaches only its own banks, as plm_resolver_check expects
  assign hash_cand_ds = u_response_ds.u_resolver.resolve_record.family ? '0 : hash_cand;
  assign v6_cand_ds = u_response_ds.u_resolver.resolve_record.family ? v6_cand : '0;

  // Allocator
  logic                  advance;
  logic                  accept;
  logic                  retire;
  logic [  DS_POOLS-1:0] slot;
  logic [  DS_POOLS-1:0] engine_write;
  logic [    NODE_W-1:0] scribble;
  logic                  alloc_start;
  logic [RAM_CODE_W-1:0] alloc_ram;
  logic [RAM_CODE_W-1:0] alloc_ram_ds;
  logic [   CLASS_W-1:0] alloc_class;
  logic                  alloc_reserve;
  logic                  free_start;
  logic [           1:0] free_pick;
  logic                  free_immediate;
  logic                  root_alloc_start;
  logic                  root_free_start;
  logic [           1:0] root_free_pick;
  logic                  root_free_immediate;
  logic                  watch;
  logic                  watch_root;

  plm_holdback_formal #(
      .PL1_DEPTH     (4),
      .PL2_DEPTH     (32),
      .RESULT_DEPTH  (64),
      .HOLDBACK_DEPTH(2),
      .LIVE          (3),
      .HELPERS       (HELPERS)
  ) u_holdback (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            (advance),
      .accept             (accept),
      .retire             (retire),
      .accept_burst       ('0),
      .retire_burst       ('0),
      .slot               (slot),
      .engine_write       (engine_write),
      .scribble           (scribble),
      .alloc_start        (alloc_start),
      .alloc_ram          (alloc_ram),
      .alloc_class        (alloc_class),
      .alloc_reserve      (alloc_reserve),
      .free_start         (free_start),
      .free_pick          (free_pick),
      .free_immediate     (free_immediate),
      .root_alloc_start   (root_alloc_start),
      .root_free_start    (root_free_start),
      .root_free_pick     (root_free_pick),
      .root_free_immediate(root_free_immediate),
      .watch              (watch),
      .watch_root         (watch_root)
  );

  plm_holdback_formal #(
      .DUAL_STACK    (1'b1),
      .PL1_DEPTH     (4),
      .PL2_DEPTH     (32),
      .RESULT_DEPTH  (64),
      .HOLDBACK_DEPTH(2),
      .LIVE          (3),
      .HELPERS       (HELPERS)
  ) u_holdback_ds (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            (advance),
      .accept             (accept),
      .retire             (retire),
      .accept_burst       ('0),
      .retire_burst       ('0),
      .slot               (slot),
      .engine_write       (engine_write),
      .scribble           (scribble),
      .alloc_start        (alloc_start),
      .alloc_ram          (alloc_ram_ds),
      .alloc_class        (alloc_class),
      .alloc_reserve      (alloc_reserve),
      .free_start         (free_start),
      .free_pick          (free_pick),
      .free_immediate     (free_immediate),
      .root_alloc_start   (root_alloc_start),
      .root_free_start    (root_free_start),
      .root_free_pick     (root_free_pick),
      .root_free_immediate(root_free_immediate),
      .watch              (watch),
      .watch_root         (watch_root)
  );

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Stimulus
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= cycle >= 3;

    if (cycle % 5000 == 0) begin
      ready_pct <= $urandom_range(20, 100);
      valid_pct <= $urandom_range(10, 100);
      sink_waits <= cycle == 0 || chance(50);
    end

    if (cycle < 3) begin
      req_valid <= 1'b0;
      next_tag  <= '0;
    end else if (!req_valid || u_response.req_ready) begin
      req_valid <= chance(valid_pct);
      req_key <= {$urandom, $urandom, $urandom, $urandom};
      req_family <= chance(10);
      req_tag <= next_tag;
      next_tag <= next_tag + 1'b1;
    end

    if (cycle < 3) begin
      req_valid_ds <= 1'b0;
      next_tag_ds  <= '0;
    end else if (!req_valid_ds || u_response_ds.req_ready) begin
      req_valid_ds <= chance(valid_pct);
      req_key_ds <= {$urandom, $urandom, $urandom, $urandom};
      req_family_ds <= chance(50);
      req_tag_ds <= next_tag_ds;
      next_tag_ds <= next_tag_ds + 1'b1;
    end

    // A waiting sink raises ready only after it has seen valid, and drops it
    // after the transfer. The first window always waits, to start from reset.
    if (sink_waits) begin
      resp_ready <= u_response.resp_valid && !resp_ready && chance(ready_pct);
      resp_ready_ds <= u_response_ds.resp_valid && !resp_ready_ds && chance(ready_pct);
    end else begin
      resp_ready <= chance(ready_pct);
      resp_ready_ds <= chance(ready_pct);
    end

    init_busy <= cycle < 40 || chance(2);
    seg_cand <= '{hit: chance(50), len: LEN_W'($urandom_range(16)), nh: NH_W'($urandom)};
    trie_cand <= '{hit: chance(30), len: LEN_W'($urandom_range(17, 24)), nh: NH_W'($urandom)};
    hash_cand <= '{hit: chance(20), len: LEN_W'($urandom_range(25, 32)), nh: NH_W'($urandom)};
    v6_cand <= '{hit: chance(20), len: LEN_W'($urandom_range(49, 128)), nh: NH_W'($urandom)};

    advance <= chance(ready_pct);
    accept <= chance(60);
    retire <= chance(60);
    for (int p = 0; p < DS_POOLS; p++) begin
      slot[p] <= chance(30);
      engine_write[p] <= chance(20);
    end
    scribble <= {$urandom, $urandom, $urandom, $urandom};
    alloc_start <= chance(20);
    alloc_ram <= RAM_CODE_W'($urandom_range(V4_POOLS - 1));
    alloc_ram_ds <= RAM_CODE_W'($urandom_range(DS_POOLS - 1));
    alloc_class <= CLASS_W'($urandom_range(5));
    alloc_reserve <= chance(30);
    free_start <= chance(15);
    free_pick <= 2'($urandom_range(3));
    free_immediate <= chance(20);
    root_alloc_start <= chance(20);
    root_free_start <= chance(15);
    root_free_pick <= 2'($urandom_range(1));
    root_free_immediate <= chance(20);
    watch <= chance(50);
    watch_root <= chance(50);

    if (cycle == cycles) begin
      $display("plm_v4: responses %0d, allocations %0d, held frees %0d", responses[0],
               allocations[0], held_frees[0]);
      $display("plm_ds: responses %0d, allocations %0d, held frees %0d, root held frees %0d",
               responses[1], allocations[1], held_frees[1], root_held_frees);
      if (responses[0] > cycles / 10 && responses[1] > cycles / 10 &&
          allocations[0] > cycles / 200 && allocations[1] > cycles / 200 &&
          held_frees[0] > cycles / 400 && held_frees[1] > cycles / 400 &&
          root_held_frees > cycles / 2000) begin
        $display("PASS plm_sim_formal %0d cycles", cycles);
      end else begin
        $display("FAIL plm_sim_formal: too little activity");
      end
      $finish;
    end
  end

  initial void'($value$plusargs("cycles=%d", cycles));

  // Activity, so a quiet run does not pass unnoticed
  int unsigned responses[2] = '{0, 0};
  int unsigned allocations[2] = '{0, 0};
  int unsigned held_frees[2] = '{0, 0};
  int unsigned root_held_frees = 0;

  always_ff @(posedge clk) begin
    if (u_response.resp_valid && resp_ready) responses[0] <= responses[0] + 1;
    if (u_response_ds.resp_valid && resp_ready_ds) responses[1] <= responses[1] + 1;
    if (u_holdback.alloc.alloc_req && u_holdback.alloc.alloc_done && u_holdback.alloc.alloc_ok &&
        advance) begin
      allocations[0] <= allocations[0] + 1;
    end
    if (u_holdback_ds.alloc.alloc_req && u_holdback_ds.alloc.alloc_done &&
        u_holdback_ds.alloc.alloc_ok && advance) begin
      allocations[1] <= allocations[1] + 1;
    end
    if (u_holdback.alloc.free_req && u_holdback.alloc.free_ack && advance &&
        !u_holdback.alloc.free_immediate) begin
      held_frees[0] <= held_frees[0] + 1;
    end
    if (u_holdback_ds.alloc.free_req && u_holdback_ds.alloc.free_ack && advance &&
        !u_holdback_ds.alloc.free_immediate) begin
      held_frees[1] <= held_frees[1] + 1;
    end
    if (u_holdback_ds.root_alloc.free_req && u_holdback_ds.root_alloc.free_ack && advance &&
        !u_holdback_ds.root_alloc.free_immediate) begin
      root_held_frees <= root_held_frees + 1;
    end
  end

endmodule
