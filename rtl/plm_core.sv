// Lookup core: the lookup pipeline, the update units and the allocator, with
// the command and completion streams as ports. The front end feeds every
// pipeline unit from one stage-1 record, and the segment, the trie walker and
// the hash probes each own their RAMs and hand their candidates to the
// resolver. With DUAL_STACK set the IPv6 stages, the root hash and link banks
// and the extra node RAMs are added, and every shared unit runs the plm_ds
// schedule. Every unit steps with its own copy of the advance, slot phase and
// initialization registers, and resets from its own register of rst_n. Update
// writers share each node and result RAM slot port through plm_mem_mux, the
// engine first and the allocator last.
module plm_core
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    parameter int unsigned PL1_DEPTH = 30720,
    parameter int unsigned PL2_DEPTH = 157696,
    parameter int unsigned PL3_DEPTH = 16384,
    parameter int unsigned PL4_DEPTH = 32768,
    parameter int unsigned QL1_DEPTH = 32768,
    parameter int unsigned QL2_DEPTH = 49152,
    parameter int unsigned QL3_DEPTH = 65536,
    parameter int unsigned QL4_DEPTH = 98304,
    parameter int unsigned RESULT_DEPTH = 288768,
    parameter int unsigned BANK_BUCKETS = 1 << H3_V4_INDEX_W,
    parameter int unsigned V6_BANK_BUCKETS = 1 << H3_V6_INDEX_W,
    parameter int unsigned ROOT_BUCKETS = 1 << H3_ROOT_INDEX_W,
    parameter int unsigned LINK_BUCKETS = 1 << H3_LINK_INDEX_W,
    parameter int unsigned HOLDBACK_DEPTH = 16,
    localparam int unsigned BANKS = DUAL_STACK ? DS_BANK_COUNT : V4_BANKS,
    localparam int unsigned POOLS = DUAL_STACK ? DS_POOLS : V4_POOLS
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 req_valid,
    output logic                                 req_ready,
    input  logic [KEY_W-1:0]                     req_key,
    input  logic                                 req_family,
    input  logic [TAG_W-1:0]                     req_tag,
    output logic                                 resp_valid,
    input  logic                                 resp_ready,
    output logic [TAG_W-1:0]                     resp_tag,
    output logic                                 resp_hit,
    output logic [ NH_W-1:0]                     resp_nh,
    output logic [LEN_W-1:0]                     resp_len,
    input  logic                                 cmd_valid,
    output logic                                 cmd_ready,
    input  cmd_t                                 cmd,
    output logic                                 cpl_valid,
    input  logic                                 cpl_ready,
    output cpl_t                                 cpl,
    output logic                                 init_busy,
    output logic [BANKS-1:0][     STASH_IDX_W:0] stash_used,
    output logic [POOLS-1:0][       RES_PTR_W:0] pool_high_water,
    output logic [POOLS-1:0][       RES_PTR_W:0] pool_words_used,
    output logic [BANKS-1:0][BANK_ENTRIES_W-1:0] bank_entries
);

  localparam int unsigned SEG_ADDR_W = SEG_BITS + int'(DUAL_STACK);
  localparam int unsigned PL1_ADDR_W = $clog2(PL1_DEPTH);
  localparam int unsigned PL2_ADDR_W = $clog2(PL2_DEPTH);
  localparam int unsigned PL3_ADDR_W = $clog2(PL3_DEPTH);
  localparam int unsigned PL4_ADDR_W = $clog2(PL4_DEPTH);
  localparam int unsigned QL1_ADDR_W = $clog2(QL1_DEPTH);
  localparam int unsigned QL2_ADDR_W = $clog2(QL2_DEPTH);
  localparam int unsigned QL3_ADDR_W = $clog2(QL3_DEPTH);
  localparam int unsigned QL4_ADDR_W = $clog2(QL4_DEPTH);
  localparam int unsigned RESULT_ADDR_W = $clog2(RESULT_DEPTH);
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_BUCKETS);
  localparam int unsigned BANK_COUNT_W = $clog2(2 * BUCKET_WAYS * BANK_BUCKETS + 1);

  if (BANK_COUNT_W > BANK_ENTRIES_W) begin : g_bad_banks
    $error("plm_core: bank_entries is too narrow for BANK_BUCKETS");
  end

  // Pipe copies, one per unit besides the front end
  localparam int unsigned COPY_SEGMENT = 0;
  localparam int unsigned COPY_WALKER = 1;
  localparam int unsigned COPY_PROBE = 2;
  localparam int unsigned COPY_RESOLVER = 3;
  localparam int unsigned COPY_ENGINE = 4;
  localparam int unsigned COPY_EXPAND = 5;
  localparam int unsigned COPY_BANK = 6;
  localparam int unsigned COPY_ALLOCATOR = 7;
  localparam int unsigned COPY_PART2 = 8;
  localparam int unsigned COPY_PROBE_V6 = 9;
  localparam int unsigned COPY_ROOT = 10;
  localparam int unsigned COPY_BANK_V6 = 11;
  localparam int unsigned COPY_BANK_ROOT = 12;
  localparam int unsigned COPY_BANK_LINK = 13;
  localparam int unsigned COPIES = DUAL_STACK ? 14 : 8;

  // Reset copies: the units above by their pipe copy index, then the rest
  localparam int unsigned RESET_FRONTEND = COPIES;
  localparam int unsigned RESET_PL1_MUX = COPIES + 1;
  localparam int unsigned RESET_PL2_MUX = COPIES + 2;
  localparam int unsigned RESET_RESULT_MUX = COPIES + 3;
  localparam int unsigned RESET_ALLOC_MUX = COPIES + 4;
  localparam int unsigned RESET_PL3_MUX = COPIES + 5;
  localparam int unsigned RESET_PL4_MUX = COPIES + 6;
  localparam int unsigned RESET_QL2_MUX = COPIES + 7;
  localparam int unsigned RESET_QL3_MUX = COPIES + 8;
  localparam int unsigned RESET_QL4_MUX = COPIES + 9;
  localparam int unsigned RESET_QL1_UPDATE_MUX = COPIES + 10;
  localparam int unsigned RESET_QL1_MUX = COPIES + 11;
  localparam int unsigned RESETS = DUAL_STACK ? COPIES + 12 : COPIES + 4;

  // Pipeline control and records
  plm_pipe_if frontend_pipe ();
  plm_pipe_if unit_pipe[COPIES] ();
  plm_lookup_if lookup ();
  plm_cand_if seg_cand ();
  plm_cand_if trie_cand ();
  plm_cand_if hash_cand ();
  plm_cand_if v6_cand ();
  plm_root_if seg_root ();
  plm_gate_if gate ();
  plm_match_if part2_match ();

  // Shared RAM slot ports
  plm_mem_if #(.ADDR_W(SEG_ADDR_W), .DATA_W(SEG_PREFIX_W)) prefix_mem ();
  plm_mem_if #(.ADDR_W(SEG_ADDR_W), .DATA_W(SEG_ROOT_W)) root_mem ();
  plm_mem_if #(.ADDR_W(PL1_ADDR_W), .DATA_W(NODE_W)) pl1_mem ();
  plm_mem_if #(.ADDR_W(PL2_ADDR_W), .DATA_W(NODE_W)) pl2_mem ();
  plm_mem_if #(.ADDR_W(PL3_ADDR_W), .DATA_W(NODE_W)) pl3_mem ();
  plm_mem_if #(.ADDR_W(PL4_ADDR_W), .DATA_W(NODE_W)) pl4_mem ();
  plm_mem_if #(.ADDR_W(RESULT_ADDR_W), .DATA_W(RESULT_W)) result_mem ();
  plm_mem_if #(.ADDR_W(BANK_ADDR_W), .DATA_W(V4_BUCKET_W)) bank_mem[2*V4_BANKS] ();
  plm_stash_if stash[V4_BANKS] ();

  // Update engine side of the node and result RAMs
  plm_mem_if #(.ADDR_W(PL1_ADDR_W), .DATA_W(NODE_W)) pl1_engine ();
  plm_mem_if #(.ADDR_W(PL2_ADDR_W), .DATA_W(NODE_W)) pl2_engine ();
  plm_mem_if #(.ADDR_W(PL3_ADDR_W), .DATA_W(NODE_W)) pl3_engine ();
  plm_mem_if #(.ADDR_W(PL4_ADDR_W), .DATA_W(NODE_W)) pl4_engine ();
  plm_mem_if #(.ADDR_W(QL1_ADDR_W), .DATA_W(NODE_W)) ql1_engine ();
  plm_mem_if #(.ADDR_W(QL2_ADDR_W), .DATA_W(NODE_W)) ql2_engine ();
  plm_mem_if #(.ADDR_W(QL3_ADDR_W), .DATA_W(NODE_W)) ql3_engine ();
  plm_mem_if #(.ADDR_W(QL4_ADDR_W), .DATA_W(NODE_W)) ql4_engine ();
  plm_mem_if #(.ADDR_W(RESULT_ADDR_W), .DATA_W(RESULT_W)) result_engine ();

  // Allocator side
  plm_mem_if #(.ADDR_W(PL1_ADDR_W), .DATA_W(NODE_W)) pl1_alloc ();
  plm_mem_if #(.ADDR_W(PL2_ADDR_W), .DATA_W(NODE_W)) pl2_alloc ();
  plm_mem_if #(.ADDR_W(PL3_ADDR_W), .DATA_W(NODE_W)) pl3_alloc ();
  plm_mem_if #(.ADDR_W(PL4_ADDR_W), .DATA_W(NODE_W)) pl4_alloc ();
  plm_mem_if #(.ADDR_W(QL1_ADDR_W), .DATA_W(NODE_W)) ql1_alloc ();
  plm_mem_if #(.ADDR_W(QL2_ADDR_W), .DATA_W(NODE_W)) ql2_alloc ();
  plm_mem_if #(.ADDR_W(QL3_ADDR_W), .DATA_W(NODE_W)) ql3_alloc ();
  plm_mem_if #(.ADDR_W(QL4_ADDR_W), .DATA_W(NODE_W)) ql4_alloc ();
  plm_mem_if #(.ADDR_W(RESULT_ADDR_W), .DATA_W(RESULT_W)) result_alloc ();

  // Update unit links
  plm_alloc_if alloc ();
  plm_alloc_if pool_alloc ();
  plm_short_op_if short_op ();
  plm_bank_op_if bank_op ();
  plm_bank_op_if #(.BANKS(V6_BANKS), .KEY_BITS(V6_BANK_KEY_W), .DATA_BITS(NH_W)) v6_bank_op ();
  plm_root_op_if root_op ();
  logic fence_reached;
  logic short_sweep_busy;
  logic v4_sweep_busy;
  logic bank_sweep_busy;
  logic [V4_BANKS-1:0][BANK_COUNT_W-1:0] bank_count;

  // Unit resets, and the handshakes of the units before the port gates
  logic [RESETS-1:0] unit_rst_n;
  logic frontend_req_ready;
  logic resolver_resp_valid;
  logic engine_cmd_ready;
  logic engine_cpl_valid;

  // Single sources of the shared counts and the initialization flag
  logic [SEQ_W-1:0] accept_count;
  logic [SEQ_W-1:0] retire_count;
  logic init_next;

  // Every copy side by side for the bound copy checker. Nothing in the design
  // reads them, hence the lint waiver.
  // verilator lint_off UNUSEDSIGNAL
  logic [COPIES-1:0] copy_advance;
  logic [COPIES-1:0][1:0] copy_phase;
  logic [COPIES-1:0] copy_init;
  // verilator lint_on UNUSEDSIGNAL

  // Reset distribution. Every copy is one register from rst_n, so all units
  // enter and leave reset together, one cycle after the port. A copy has no
  // reset of its own and simply loads rst_n.
  for (genvar i = 0; i < RESETS; i++) begin : g_reset
    plm_keep_reg u_reset (
        .clk  (clk),
        .rst_n(1'b1),
        .en   (1'b1),
        .d    (rst_n),
        .q    (unit_rst_n[i])
    );
  end

  // The units see reset one cycle late, so rst_n itself holds the handshakes
  // low from the first cycle of reset
  assign req_ready  = rst_n && frontend_req_ready;
  assign resp_valid = rst_n && resolver_resp_valid;
  assign cmd_ready  = rst_n && engine_cmd_ready;
  assign cpl_valid  = rst_n && engine_cpl_valid;

  // Pipeline control
  assign accept_count = frontend_pipe.accept_count;
  assign retire_count = unit_pipe[COPY_RESOLVER].retire_count;
  assign init_next = unit_pipe[COPY_ENGINE].init_next;

  assign frontend_pipe.retire_count = retire_count;

  for (genvar i = 0; i < COPIES; i++) begin : g_pipe
    plm_pipe_copy u_pipe_copy (
        .clk         (clk),
        .rst_n       (unit_rst_n[i]),
        .output_ready(frontend_pipe.output_ready),
        .next_phase  (frontend_pipe.next_phase),
        .init_next   (init_next),
        .pipe        (unit_pipe[i])
    );

    assign unit_pipe[i].accept_count = accept_count;

    if (i != COPY_RESOLVER) begin : g_retire
      assign unit_pipe[i].retire_count = retire_count;
    end

    assign copy_advance[i] = unit_pipe[i].advance;
    assign copy_phase[i]   = unit_pipe[i].phase;
    assign copy_init[i]    = unit_pipe[i].init_busy;
  end

  // Initialization flag of the front end, and of the status output to plm_csr
  plm_keep_reg #(
      .WIDTH      (1),
      .RESET      (1'b1),
      .RESET_VALUE(1'b1)
  ) u_frontend_init (
      .clk  (clk),
      .rst_n(unit_rst_n[RESET_FRONTEND]),
      .en   (1'b1),
      .d    (init_next),
      .q    (frontend_pipe.init_busy)
  );

  plm_keep_reg #(
      .WIDTH      (1),
      .RESET      (1'b1),
      .RESET_VALUE(1'b1)
  ) u_status_init (
      .clk  (clk),
      .rst_n(unit_rst_n[RESET_FRONTEND]),
      .en   (1'b1),
      .d    (init_next),
      .q    (init_busy)
  );

  // Lookup pipeline
  plm_frontend u_frontend (
      .clk       (clk),
      .rst_n     (unit_rst_n[RESET_FRONTEND]),
      .req_valid (req_valid),
      .req_ready (frontend_req_ready),
      .req_key   (req_key),
      .req_family(req_family),
      .req_tag   (req_tag),
      .resp_valid(resolver_resp_valid),
      .resp_ready(resp_ready),
      .pipe      (frontend_pipe),
      .lookup    (lookup)
  );

  plm_segment #(
      .DUAL_STACK(DUAL_STACK)
  ) u_segment (
      .clk        (clk),
      .rst_n      (unit_rst_n[COPY_SEGMENT]),
      .pipe       (unit_pipe[COPY_SEGMENT]),
      .lookup     (lookup),
      .prefix_port(prefix_mem),
      .root_port  (root_mem),
      .cand       (seg_cand),
      .root       (seg_root)
  );

  plm_trie_walker #(
      .DUAL_STACK  (DUAL_STACK),
      .PL1_DEPTH   (PL1_DEPTH),
      .PL2_DEPTH   (PL2_DEPTH),
      .PL3_DEPTH   (PL3_DEPTH),
      .PL4_DEPTH   (PL4_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_trie_walker (
      .clk        (clk),
      .rst_n      (unit_rst_n[COPY_WALKER]),
      .pipe       (unit_pipe[COPY_WALKER]),
      .lookup     (lookup),
      .root       (seg_root),
      .pl1_port   (pl1_mem),
      .pl2_port   (pl2_mem),
      .pl3_port   (pl3_mem),
      .pl4_port   (pl4_mem),
      .result_port(result_mem),
      .part2_match(part2_match),
      .gate       (gate),
      .cand       (trie_cand)
  );

  plm_hash_probe #(
      .DUAL_STACK  (DUAL_STACK),
      .BANK_BUCKETS(BANK_BUCKETS)
  ) u_hash_probe (
      .clk      (clk),
      .rst_n    (unit_rst_n[COPY_PROBE]),
      .pipe     (unit_pipe[COPY_PROBE]),
      .lookup   (lookup),
      .gate     (gate),
      .bank_port(bank_mem),
      .stash    (stash),
      .cand     (hash_cand)
  );

  plm_resolver #(
      .DUAL_STACK(DUAL_STACK)
  ) u_resolver (
      .clk       (clk),
      .rst_n     (unit_rst_n[COPY_RESOLVER]),
      .pipe      (unit_pipe[COPY_RESOLVER]),
      .lookup    (lookup),
      .seg_cand  (seg_cand),
      .trie_cand (trie_cand),
      .hash_cand (hash_cand),
      .v6_cand   (v6_cand),
      .resp_valid(resolver_resp_valid),
      .resp_ready(resp_ready),
      .resp_tag  (resp_tag),
      .resp_hit  (resp_hit),
      .resp_nh   (resp_nh),
      .resp_len  (resp_len)
  );

  // Update path
  plm_update_engine #(
      .DUAL_STACK  (DUAL_STACK),
      .PL1_DEPTH   (PL1_DEPTH),
      .PL2_DEPTH   (PL2_DEPTH),
      .PL3_DEPTH   (PL3_DEPTH),
      .PL4_DEPTH   (PL4_DEPTH),
      .QL1_DEPTH   (QL1_DEPTH),
      .QL2_DEPTH   (QL2_DEPTH),
      .QL3_DEPTH   (QL3_DEPTH),
      .QL4_DEPTH   (QL4_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_update_engine (
      .clk             (clk),
      .rst_n           (unit_rst_n[COPY_ENGINE]),
      .pipe            (unit_pipe[COPY_ENGINE]),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (engine_cmd_ready),
      .cmd             (cmd),
      .cpl_valid       (engine_cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl             (cpl),
      .root_port       (root_mem),
      .pl1_port        (pl1_engine),
      .pl2_port        (pl2_engine),
      .pl3_port        (pl3_engine),
      .pl4_port        (pl4_engine),
      .ql1_port        (ql1_engine),
      .ql2_port        (ql2_engine),
      .ql3_port        (ql3_engine),
      .ql4_port        (ql4_engine),
      .result_port     (result_engine),
      .alloc           (alloc),
      .short_op        (short_op),
      .bank_op         (bank_op),
      .v6_bank_op      (v6_bank_op),
      .root_op         (root_op),
      .fence_reached   (fence_reached),
      .short_sweep_busy(short_sweep_busy),
      .bank_sweep_busy (bank_sweep_busy)
  );

  plm_update_expand #(
      .DUAL_STACK(DUAL_STACK)
  ) u_update_expand (
      .clk        (clk),
      .rst_n      (unit_rst_n[COPY_EXPAND]),
      .pipe       (unit_pipe[COPY_EXPAND]),
      .op         (short_op),
      .prefix_port(prefix_mem),
      .sweep_busy (short_sweep_busy)
  );

  plm_update_bank #(
      .GROUP       (GROUP_V4),
      .BANKS       (V4_BANKS),
      .KEY_BITS    (V4_KEY_W),
      .DATA_BITS   (NH_W),
      .BANK_BUCKETS(BANK_BUCKETS)
  ) u_update_bank (
      .clk         (clk),
      .rst_n       (unit_rst_n[COPY_BANK]),
      .pipe        (unit_pipe[COPY_BANK]),
      .op          (bank_op),
      .bank_port   (bank_mem),
      .stash       (stash),
      .sweep_busy  (v4_sweep_busy),
      .bank_entries(bank_count)
  );

  plm_allocator #(
      .DUAL_STACK    (DUAL_STACK),
      .PL1_DEPTH     (PL1_DEPTH),
      .PL2_DEPTH     (PL2_DEPTH),
      .PL3_DEPTH     (PL3_DEPTH),
      .PL4_DEPTH     (PL4_DEPTH),
      .QL1_DEPTH     (QL1_DEPTH),
      .QL2_DEPTH     (QL2_DEPTH),
      .QL3_DEPTH     (QL3_DEPTH),
      .QL4_DEPTH     (QL4_DEPTH),
      .RESULT_DEPTH  (RESULT_DEPTH),
      .HOLDBACK_DEPTH(HOLDBACK_DEPTH)
  ) u_allocator (
      .clk        (clk),
      .rst_n      (unit_rst_n[COPY_ALLOCATOR]),
      .pipe       (unit_pipe[COPY_ALLOCATOR]),
      .alloc      (pool_alloc),
      .pl1_port   (pl1_alloc),
      .pl2_port   (pl2_alloc),
      .pl3_port   (pl3_alloc),
      .pl4_port   (pl4_alloc),
      .ql1_port   (ql1_alloc),
      .ql2_port   (ql2_alloc),
      .ql3_port   (ql3_alloc),
      .ql4_port   (ql4_alloc),
      .result_port(result_alloc),
      .high_water (pool_high_water),
      .words_used (pool_words_used)
  );

  // Engine first on the part-one node and result RAMs of both builds
  plm_mem_mux u_pl1_mux (
      .clk      (clk),
      .rst_n    (unit_rst_n[RESET_PL1_MUX]),
      .primary  (pl1_engine),
      .secondary(pl1_alloc),
      .ram      (pl1_mem)
  );

  plm_mem_mux u_pl2_mux (
      .clk      (clk),
      .rst_n    (unit_rst_n[RESET_PL2_MUX]),
      .primary  (pl2_engine),
      .secondary(pl2_alloc),
      .ram      (pl2_mem)
  );

  plm_mem_mux u_result_mux (
      .clk      (clk),
      .rst_n    (unit_rst_n[RESET_RESULT_MUX]),
      .primary  (result_engine),
      .secondary(result_alloc),
      .ram      (result_mem)
  );

  if (DUAL_STACK) begin : g_ds
    localparam int unsigned V6_BANK_ADDR_W = $clog2(V6_BANK_BUCKETS);
    localparam int unsigned ROOT_ADDR_W = $clog2(ROOT_BUCKETS);
    localparam int unsigned LINK_ADDR_W = $clog2(LINK_BUCKETS);
    localparam int unsigned V6_BUCKET_W = BUCKET_WAYS * V6_ENTRY_W;
    localparam int unsigned ROOT_BUCKET_W = BUCKET_WAYS * ROOT_ENTRY_W;
    localparam int unsigned LINK_BUCKET_W = BUCKET_WAYS * LINK_ENTRY_W;
    localparam int unsigned V6_COUNT_W = $clog2(2 * BUCKET_WAYS * V6_BANK_BUCKETS + 1);
    localparam int unsigned ROOT_COUNT_W = $clog2(2 * BUCKET_WAYS * ROOT_BUCKETS + 1);
    localparam int unsigned LINK_COUNT_W = $clog2(2 * BUCKET_WAYS * LINK_BUCKETS + 1);

    if (ROOT_COUNT_W > BANK_ENTRIES_W) begin : g_bad_root_buckets
      $error("plm_core: bank_entries is too narrow for ROOT_BUCKETS");
    end

    // IPv6 lookup links
    plm_part2_if part2_root ();
    plm_gate_if #(.BANKS(V6_BANKS)) v6_gate ();

    // Part-two node RAMs, and QL1 behind the root unit
    plm_mem_if #(.ADDR_W(QL1_ADDR_W), .DATA_W(NODE_W)) ql1_mem ();
    plm_mem_if #(.ADDR_W(QL2_ADDR_W), .DATA_W(NODE_W)) ql2_mem ();
    plm_mem_if #(.ADDR_W(QL3_ADDR_W), .DATA_W(NODE_W)) ql3_mem ();
    plm_mem_if #(.ADDR_W(QL4_ADDR_W), .DATA_W(NODE_W)) ql4_mem ();
    plm_mem_if #(.ADDR_W(QL1_ADDR_W), .DATA_W(NODE_W)) ql1_root ();
    plm_mem_if #(.ADDR_W(QL1_ADDR_W), .DATA_W(NODE_W)) ql1_update ();

    // IPv6, root and link bank groups
    plm_mem_if #(.ADDR_W(V6_BANK_ADDR_W), .DATA_W(V6_BUCKET_W)) v6_bank_mem[2*V6_BANKS] ();
    plm_mem_if #(.ADDR_W(ROOT_ADDR_W), .DATA_W(ROOT_BUCKET_W)) root_bank_mem[2] ();
    plm_mem_if #(.ADDR_W(LINK_ADDR_W), .DATA_W(LINK_BUCKET_W)) link_bank_mem[2*LINK_SLOTS] ();
    plm_stash_if #(.KEY_BITS(V6_BANK_KEY_W), .DATA_BITS(NH_W)) v6_stash[V6_BANKS] ();
    plm_stash_if #(.KEY_BITS(ROOT_KEY_W), .DATA_BITS(ROOT_DATA_W)) root_stash[1] ();
    plm_stash_if #(.KEY_BITS(LINK_KEY_W), .DATA_BITS(NH_W)) link_stash[LINK_SLOTS] ();
    plm_bank_op_if #(.BANKS(1), .KEY_BITS(ROOT_KEY_W), .DATA_BITS(ROOT_DATA_W)) root_bank_op ();
    plm_bank_op_if #(.BANKS(LINK_SLOTS), .KEY_BITS(LINK_KEY_W), .DATA_BITS(NH_W)) link_bank_op ();
    plm_alloc_if root_alloc ();

    logic v6_sweep_busy;
    logic root_sweep_busy;
    logic link_sweep_busy;
    logic [V6_BANKS-1:0][V6_COUNT_W-1:0] v6_count;
    logic [0:0][ROOT_COUNT_W-1:0] root_count;
    logic [LINK_SLOTS-1:0][LINK_COUNT_W-1:0] link_count;

    // IPv6 lookup stages
    plm_trie_part2 #(
        .QL1_DEPTH(QL1_DEPTH),
        .QL2_DEPTH(QL2_DEPTH),
        .QL3_DEPTH(QL3_DEPTH),
        .QL4_DEPTH(QL4_DEPTH)
    ) u_trie_part2 (
        .clk     (clk),
        .rst_n   (unit_rst_n[COPY_PART2]),
        .pipe    (unit_pipe[COPY_PART2]),
        .lookup  (lookup),
        .root    (part2_root),
        .ql1_port(ql1_mem),
        .ql2_port(ql2_mem),
        .ql3_port(ql3_mem),
        .ql4_port(ql4_mem),
        .gate    (v6_gate),
        .match   (part2_match)
    );

    plm_hash_probe_v6 #(
        .V6_BANK_BUCKETS(V6_BANK_BUCKETS),
        .ROOT_BUCKETS   (ROOT_BUCKETS),
        .LINK_BUCKETS   (LINK_BUCKETS)
    ) u_hash_probe_v6 (
        .clk         (clk),
        .rst_n       (unit_rst_n[COPY_PROBE_V6]),
        .pipe        (unit_pipe[COPY_PROBE_V6]),
        .lookup      (lookup),
        .gate        (v6_gate),
        .part2       (part2_root),
        .v6_bank_port(v6_bank_mem),
        .v6_stash    (v6_stash),
        .root_port   (root_bank_mem),
        .root_stash  (root_stash),
        .link_port   (link_bank_mem),
        .link_stash  (link_stash),
        .cand        (v6_cand)
    );

    // Root hash and link commands
    plm_update_root #(
        .QL1_DEPTH   (QL1_DEPTH),
        .LINK_BUCKETS(LINK_BUCKETS)
    ) u_update_root (
        .clk          (clk),
        .rst_n        (unit_rst_n[COPY_ROOT]),
        .pipe         (unit_pipe[COPY_ROOT]),
        .fence_reached(fence_reached),
        .op           (root_op),
        .root_bank_op (root_bank_op),
        .link_bank_op (link_bank_op),
        .ql1_port     (ql1_root),
        .alloc        (root_alloc)
    );

    plm_update_bank #(
        .GROUP       (GROUP_V6),
        .BANKS       (V6_BANKS),
        .KEY_BITS    (V6_BANK_KEY_W),
        .DATA_BITS   (NH_W),
        .BANK_BUCKETS(V6_BANK_BUCKETS)
    ) u_update_bank_v6 (
        .clk         (clk),
        .rst_n       (unit_rst_n[COPY_BANK_V6]),
        .pipe        (unit_pipe[COPY_BANK_V6]),
        .op          (v6_bank_op),
        .bank_port   (v6_bank_mem),
        .stash       (v6_stash),
        .sweep_busy  (v6_sweep_busy),
        .bank_entries(v6_count)
    );

    plm_update_bank #(
        .GROUP       (GROUP_ROOT),
        .BANKS       (1),
        .KEY_BITS    (ROOT_KEY_W),
        .DATA_BITS   (ROOT_DATA_W),
        .BANK_BUCKETS(ROOT_BUCKETS)
    ) u_update_bank_root (
        .clk         (clk),
        .rst_n       (unit_rst_n[COPY_BANK_ROOT]),
        .pipe        (unit_pipe[COPY_BANK_ROOT]),
        .op          (root_bank_op),
        .bank_port   (root_bank_mem),
        .stash       (root_stash),
        .sweep_busy  (root_sweep_busy),
        .bank_entries(root_count)
    );

    plm_update_bank #(
        .GROUP       (GROUP_LINK),
        .BANKS       (LINK_SLOTS),
        .KEY_BITS    (LINK_KEY_W),
        .DATA_BITS   (NH_W),
        .BANK_BUCKETS(LINK_BUCKETS)
    ) u_update_bank_link (
        .clk         (clk),
        .rst_n       (unit_rst_n[COPY_BANK_LINK]),
        .pipe        (unit_pipe[COPY_BANK_LINK]),
        .op          (link_bank_op),
        .bank_port   (link_bank_mem),
        .stash       (link_stash),
        .sweep_busy  (link_sweep_busy),
        .bank_entries(link_count)
    );

    assign bank_sweep_busy = v4_sweep_busy || v6_sweep_busy || root_sweep_busy || link_sweep_busy;

    // The engine and the root unit share the allocator, the engine first
    plm_alloc_mux u_alloc_mux (
        .clk      (clk),
        .rst_n    (unit_rst_n[RESET_ALLOC_MUX]),
        .primary  (alloc),
        .secondary(root_alloc),
        .allocator(pool_alloc)
    );

    // Slot ports of the RAMs that only plm_ds has
    plm_mem_mux u_pl3_mux (
        .clk      (clk),
        .rst_n    (unit_rst_n[RESET_PL3_MUX]),
        .primary  (pl3_engine),
        .secondary(pl3_alloc),
        .ram      (pl3_mem)
    );

    plm_mem_mux u_pl4_mux (
        .clk      (clk),
        .rst_n    (unit_rst_n[RESET_PL4_MUX]),
        .primary  (pl4_engine),
        .secondary(pl4_alloc),
        .ram      (pl4_mem)
    );

    plm_mem_mux u_ql2_mux (
        .clk      (clk),
        .rst_n    (unit_rst_n[RESET_QL2_MUX]),
        .primary  (ql2_engine),
        .secondary(ql2_alloc),
        .ram      (ql2_mem)
    );

    plm_mem_mux u_ql3_mux (
        .clk      (clk),
        .rst_n    (unit_rst_n[RESET_QL3_MUX]),
        .primary  (ql3_engine),
        .secondary(ql3_alloc),
        .ram      (ql3_mem)
    );

    plm_mem_mux u_ql4_mux (
        .clk      (clk),
        .rst_n    (unit_rst_n[RESET_QL4_MUX]),
        .primary  (ql4_engine),
        .secondary(ql4_alloc),
        .ram      (ql4_mem)
    );

    // QL1: engine, then the root unit, then the allocator
    plm_mem_mux u_ql1_update_mux (
        .clk      (clk),
        .rst_n    (unit_rst_n[RESET_QL1_UPDATE_MUX]),
        .primary  (ql1_engine),
        .secondary(ql1_root),
        .ram      (ql1_update)
    );

    plm_mem_mux u_ql1_mux (
        .clk      (clk),
        .rst_n    (unit_rst_n[RESET_QL1_MUX]),
        .primary  (ql1_update),
        .secondary(ql1_alloc),
        .ram      (ql1_mem)
    );

    // Occupancy of the IPv6, root and link banks
    for (genvar b = 0; b < V6_BANKS; b++) begin : g_v6_occupancy
      assign stash_used[DS_BANK_V6_BASE+b]   = v6_stash[b].used;
      assign bank_entries[DS_BANK_V6_BASE+b] = BANK_ENTRIES_W'(v6_count[b]);
    end

    assign stash_used[DS_BANK_ROOT]   = root_stash[0].used;
    assign bank_entries[DS_BANK_ROOT] = BANK_ENTRIES_W'(root_count[0]);

    for (genvar j = 0; j < LINK_SLOTS; j++) begin : g_link_occupancy
      assign stash_used[DS_BANK_LINK_BASE+j]   = link_stash[j].used;
      assign bank_entries[DS_BANK_LINK_BASE+j] = BANK_ENTRIES_W'(link_count[j]);
    end
  end else begin : g_v4
    // The engine is the only requester of the allocator
    assign pool_alloc.alloc_req      = alloc.alloc_req;
    assign pool_alloc.alloc_ram      = alloc.alloc_ram;
    assign pool_alloc.alloc_class    = alloc.alloc_class;
    assign pool_alloc.alloc_reserve  = alloc.alloc_reserve;
    assign pool_alloc.free_req       = alloc.free_req;
    assign pool_alloc.free_immediate = alloc.free_immediate;
    assign pool_alloc.free_ram       = alloc.free_ram;
    assign pool_alloc.free_class     = alloc.free_class;
    assign pool_alloc.free_addr      = alloc.free_addr;
    assign alloc.alloc_done          = pool_alloc.alloc_done;
    assign alloc.alloc_ok            = pool_alloc.alloc_ok;
    assign alloc.alloc_addr          = pool_alloc.alloc_addr;
    assign alloc.free_ack            = pool_alloc.free_ack;
    assign alloc.holdback_empty      = pool_alloc.holdback_empty;

    assign bank_sweep_busy           = v4_sweep_busy;

    // No IPv6 stage answers
    assign part2_match.hit  = 1'b0;
    assign part2_match.len  = '0;
    assign part2_match.addr = '0;
    assign part2_match.lane = '0;
    assign v6_cand.cand     = '0;

    // No IPv6 update unit answers. The engine never asks them for an IPv4
    // command, so the requests below are left unread.
    assign v6_bank_op.done       = 1'b0;
    assign v6_bank_op.found      = 1'b0;
    assign v6_bank_op.found_data = '0;
    assign v6_bank_op.full       = 1'b0;
    assign root_op.done          = 1'b0;
    assign root_op.status        = ST_OK;
    assign root_op.found         = 1'b0;
    assign root_op.created       = 1'b0;
    assign root_op.ql1_ptr       = '0;

    // PL3 and PL4 exist only in plm_ds, so no writer reaches their walker ports
    assign pl3_mem.req   = 1'b0;
    assign pl3_mem.write = 1'b0;
    assign pl3_mem.addr  = '0;
    assign pl3_mem.wdata = '0;
    assign pl4_mem.req   = 1'b0;
    assign pl4_mem.write = 1'b0;
    assign pl4_mem.addr  = '0;
    assign pl4_mem.wdata = '0;

    // The engine and the allocator never get a slot on the plm_ds RAMs
    assign pl3_engine.slot   = 1'b0;
    assign pl3_engine.rvalid = 1'b0;
    assign pl3_engine.rdata  = '0;
    assign pl3_alloc.slot   = 1'b0;
    assign pl3_alloc.rvalid = 1'b0;
    assign pl3_alloc.rdata  = '0;
    assign pl4_engine.slot   = 1'b0;
    assign pl4_engine.rvalid = 1'b0;
    assign pl4_engine.rdata  = '0;
    assign pl4_alloc.slot   = 1'b0;
    assign pl4_alloc.rvalid = 1'b0;
    assign pl4_alloc.rdata  = '0;
    assign ql1_engine.slot   = 1'b0;
    assign ql1_engine.rvalid = 1'b0;
    assign ql1_engine.rdata  = '0;
    assign ql1_alloc.slot   = 1'b0;
    assign ql1_alloc.rvalid = 1'b0;
    assign ql1_alloc.rdata  = '0;
    assign ql2_engine.slot   = 1'b0;
    assign ql2_engine.rvalid = 1'b0;
    assign ql2_engine.rdata  = '0;
    assign ql2_alloc.slot   = 1'b0;
    assign ql2_alloc.rvalid = 1'b0;
    assign ql2_alloc.rdata  = '0;
    assign ql3_engine.slot   = 1'b0;
    assign ql3_engine.rvalid = 1'b0;
    assign ql3_engine.rdata  = '0;
    assign ql3_alloc.slot   = 1'b0;
    assign ql3_alloc.rvalid = 1'b0;
    assign ql3_alloc.rdata  = '0;
    assign ql4_engine.slot   = 1'b0;
    assign ql4_engine.rvalid = 1'b0;
    assign ql4_engine.rdata  = '0;
    assign ql4_alloc.slot   = 1'b0;
    assign ql4_alloc.rvalid = 1'b0;
    assign ql4_alloc.rdata  = '0;

    // The IPv6 links of the shared units lead nowhere in plm_v4. Whether a unit
    // still reads or drives them there is its own choice, so both ends are
    // collected here to keep the lint quiet either way.
    // verilator lint_off UNUSEDSIGNAL
    logic unused_ipv6;
    assign unused_ipv6 = ^{
        pl3_mem.slot, pl3_mem.rvalid, pl3_mem.rdata, pl4_mem.slot, pl4_mem.rvalid, pl4_mem.rdata,
        pl3_engine.slot, pl3_engine.rvalid, pl3_engine.rdata, pl3_engine.req, pl3_engine.write,
        pl3_engine.addr, pl3_engine.wdata, pl3_alloc.slot, pl3_alloc.rvalid, pl3_alloc.rdata,
        pl3_alloc.req, pl3_alloc.write, pl3_alloc.addr, pl3_alloc.wdata, pl4_engine.slot,
        pl4_engine.rvalid, pl4_engine.rdata, pl4_engine.req, pl4_engine.write, pl4_engine.addr,
        pl4_engine.wdata, pl4_alloc.slot, pl4_alloc.rvalid, pl4_alloc.rdata, pl4_alloc.req,
        pl4_alloc.write, pl4_alloc.addr, pl4_alloc.wdata, ql1_engine.slot, ql1_engine.rvalid,
        ql1_engine.rdata, ql1_engine.req, ql1_engine.write, ql1_engine.addr, ql1_engine.wdata,
        ql1_alloc.slot, ql1_alloc.rvalid, ql1_alloc.rdata, ql1_alloc.req, ql1_alloc.write,
        ql1_alloc.addr, ql1_alloc.wdata, ql2_engine.slot, ql2_engine.rvalid, ql2_engine.rdata,
        ql2_engine.req, ql2_engine.write, ql2_engine.addr, ql2_engine.wdata, ql2_alloc.slot,
        ql2_alloc.rvalid, ql2_alloc.rdata, ql2_alloc.req, ql2_alloc.write, ql2_alloc.addr,
        ql2_alloc.wdata, ql3_engine.slot, ql3_engine.rvalid, ql3_engine.rdata, ql3_engine.req,
        ql3_engine.write, ql3_engine.addr, ql3_engine.wdata, ql3_alloc.slot, ql3_alloc.rvalid,
        ql3_alloc.rdata, ql3_alloc.req, ql3_alloc.write, ql3_alloc.addr, ql3_alloc.wdata,
        ql4_engine.slot, ql4_engine.rvalid, ql4_engine.rdata, ql4_engine.req, ql4_engine.write,
        ql4_engine.addr, ql4_engine.wdata, ql4_alloc.slot, ql4_alloc.rvalid, ql4_alloc.rdata,
        ql4_alloc.req, ql4_alloc.write, ql4_alloc.addr, ql4_alloc.wdata, v6_bank_op.req,
        v6_bank_op.op, v6_bank_op.bank, v6_bank_op.key, v6_bank_op.data, v6_bank_op.done,
        v6_bank_op.found, v6_bank_op.found_data, v6_bank_op.full, root_op.req, root_op.op,
        root_op.opcode, root_op.key, root_op.len, root_op.nh, root_op.done, root_op.status,
        root_op.found, root_op.created, root_op.ql1_ptr, part2_match.hit, part2_match.len,
        part2_match.addr, part2_match.lane, v6_cand.cand, fence_reached
    };
    // verilator lint_on UNUSEDSIGNAL
  end

  // Status
  for (genvar b = 0; b < V4_BANKS; b++) begin : g_v4_occupancy
    assign stash_used[b]   = stash[b].used;
    assign bank_entries[b] = BANK_ENTRIES_W'(bank_count[b]);
  end

endmodule
