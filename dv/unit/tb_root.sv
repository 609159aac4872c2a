// Unit testbench for plm_update_root with behavioural banks and allocator
module tb_root;
  import plm_pkg::*;

  localparam int unsigned QL1_DEPTH = 64;
  localparam int unsigned QL1_ADDR_W = $clog2(QL1_DEPTH);
  localparam int unsigned LINK_BUCKETS = 8;
  localparam int unsigned COUNT_W = $clog2(2 * BUCKET_WAYS * LINK_BUCKETS + STASH_DEPTH + 1);
  localparam int unsigned ROOT_POOL = 16;
  localparam int unsigned SUFFIX_POOL = 4;
  localparam int unsigned LENGTHS = 8;
  localparam int OP_TIMEOUT = 20000;
  localparam logic [1:0] BANK_FIND = 2'd0;
  localparam logic [1:0] BANK_PLACE = 2'd1;
  localparam logic [1:0] BANK_REMOVE = 2'd2;
  localparam logic [1:0] BANK_MODIFY = 2'd3;
  localparam logic [1:0] ROOT_FIND = 2'd0;
  localparam logic [1:0] ROOT_ENSURE = 2'd1;
  localparam logic [1:0] ROOT_RELEASE = 2'd2;
  localparam logic [1:0] ROOT_LINK = 2'd3;

  typedef logic [LINK_KEY_W-1:0] link_key_t;
  typedef logic [LINK_KEY_W+1:0] link_slot_key_t;

  // Root entry as the model keeps it, with its QL1 node
  typedef struct {
    logic [CHILD_PTR_W-1:0]           ptr;
    logic [LINK_SLOTS-1:0][LEN_W-1:0] link_len;
    node_t                            node;
  } root_t;

  typedef struct {
    bit live;
    bit published;
  } block_t;

  // Visible writes, in the order the unit makes them
  typedef enum int {
    W_COUNT,
    W_QL1,
    W_ROOT_PLACE,
    W_ROOT_MODIFY,
    W_ROOT_REMOVE,
    W_LINK_PLACE,
    W_LINK_MODIFY,
    W_LINK_REMOVE
  } write_e;

  typedef struct {
    int ram;
    int addr;
    int wait_advances;
  } held_t;

  // Knobs
  int seed = 1;
  int ops_target = 4000;
  int advance_pct = 70;
  int ql1_nodes = 6;
  int root_cap = 8;
  int link_cap = 10;
  int insert_pct = 35;
  int roots = 12;
  int min_status[8];

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  plm_pipe_if pipe ();
  plm_root_op_if command ();
  plm_bank_op_if #(
      .BANKS    (1),
      .KEY_BITS (ROOT_KEY_W),
      .DATA_BITS(ROOT_DATA_W)
  ) root_bank_op ();
  plm_bank_op_if #(
      .BANKS    (LINK_SLOTS),
      .KEY_BITS (LINK_KEY_W),
      .DATA_BITS(NH_W)
  ) link_bank_op ();
  plm_mem_if #(
      .ADDR_W(QL1_ADDR_W),
      .DATA_W(NODE_W)
  ) ql1_port ();
  plm_alloc_if alloc ();

  logic fence_reached;
  logic banks_ready;

  plm_update_root #(
      .QL1_DEPTH   (QL1_DEPTH),
      .LINK_BUCKETS(LINK_BUCKETS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pipe         (pipe),
      .fence_reached(fence_reached),
      .op           (command),
      .root_bank_op (root_bank_op),
      .link_bank_op (link_bank_op),
      .ql1_port     (ql1_port),
      .alloc        (alloc)
  );

  // Pipeline, with random freezes
  assign pipe.init_busy = 1'b0;
  assign pipe.accept_count = '0;
  assign pipe.retire_count = '0;

  // The RAMs' advance copies load the output-ready term a cycle ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe.advance      <= 1'b0;
      pipe.output_ready <= 1'b0;
      pipe.phase        <= '0;
    end else begin
      pipe.advance      <= pipe.output_ready;
      pipe.output_ready <= $urandom_range(99) < advance_pct;
      if (pipe.advance) pipe.phase <= pipe.phase + 2'd1;
    end
  end

  // QL1 RAM at the latency of the product. Lookup reads fill the other
  // advancing cycles, so read data is only good with the LAT_QL1-th advance
  // after the slot.
  logic                     ql1_noise;
  logic [   QL1_ADDR_W-1:0] ql1_noise_addr;
  logic [      LAT_QL1-1:0] ql1_pending;

  always_ff @(posedge clk) begin
    ql1_noise      <= 1'($urandom_range(1));
    ql1_noise_addr <= QL1_ADDR_W'($urandom);
  end

  assign ql1_port.slot = pipe.advance && pipe.phase == 2'd1;

  plm_ram #(
      .DEPTH  (QL1_DEPTH),
      .WIDTH  (NODE_W),
      .LATENCY(LAT_QL1)
  ) u_ql1_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance_next(pipe.output_ready),
      .en     (ql1_port.slot ? ql1_port.req : pipe.advance && ql1_noise),
      .write  (ql1_port.slot && ql1_port.write),
      .addr   (ql1_port.slot ? ql1_port.addr : ql1_noise_addr),
      .wdata  (ql1_port.wdata),
      .rdata  (ql1_port.rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) ql1_pending <= '0;
    else if (pipe.advance)
      ql1_pending <= (ql1_pending << 1)
          | LAT_QL1'(ql1_port.slot && ql1_port.req && !ql1_port.write);
  end

  assign ql1_port.rvalid = ql1_pending[LAT_QL1-1] && pipe.advance;

  function automatic node_t ql1_word(int addr);
    return node_t'(u_ql1_ram.g_pipelined.g_group[0].g_flops.mem[addr]);
  endfunction

  // Link counts, read straight from the private RAM of the unit
  function automatic int link_count(int addr, int slot);
    return int'(u_dut.u_count_ram.g_direct.g_flops.mem[addr][slot*COUNT_W+:COUNT_W]);
  endfunction

  function automatic bit node_has_bits(node_t node);
    return node.int_bm != '0 || node.hash_bm != '0 || node.ext_bm != '0;
  endfunction

  // Bench state
  int errors = 0;
  int cycles = 0;
  int status_seen[8];
  int created_seen = 0;
  int released_seen = 0;
  int last_links_seen = 0;
  int root_full_seen = 0;
  int create_release_seen = 0;
  int min_root_full = 0;
  int min_create_release = 0;
  int min_released = 0;
  int grow_seen = 0;
  int shrink_seen = 0;

  logic [ROOT_DATA_W-1:0] root_store[logic [ROOT_KEY_W-1:0]];
  logic [NH_W-1:0] link_store[link_slot_key_t];
  block_t blocks[int];
  int ql1_free[$];
  held_t held[$];
  int settle;
  int last_ql1_alloc;

  root_t m_root[logic [ROOT_KEY_W-1:0]];
  logic [NH_W-1:0] m_link[link_key_t];

  write_e writes[$];

  always @(posedge clk) begin
    if (rst_n && ql1_port.slot && ql1_port.req && ql1_port.write) begin
      if (!fence_reached) fail("QL1 write before the fence");
      writes.push_back(W_QL1);
    end
    if (rst_n && u_dut.u_count_ram.en && u_dut.u_count_ram.write) writes.push_back(W_COUNT);
  end

  // Command in flight, for the visibility check
  bit cur_active;
  link_key_t cur_key;
  bit cur_before_present;
  logic [NH_W-1:0] cur_before_nh;
  bit cur_after_present;
  logic [NH_W-1:0] cur_after_nh;

  function automatic int block_key(int ram, int addr);
    return ram * 65536 + addr;
  endfunction

  function automatic logic [ROOT_KEY_W-1:0] root_of(link_key_t key);
    return key[LINK_KEY_W-1-:ROOT_KEY_W];
  endfunction

  function automatic int slot_of(root_t root, logic [LEN_W-1:0] len);
    for (int slot = 0; slot < LINK_SLOTS; slot++) if (root.link_len[slot] == len) return slot;
    return -1;
  endfunction

  function automatic int model_count(logic [ROOT_KEY_W-1:0] root, logic [LEN_W-1:0] len);
    int count = 0;
    foreach (m_link[key]) if (root_of(key) == root && key[LEN_W-1:0] == len) count++;
    return count;
  endfunction

  function automatic int model_bank_count(int bank);
    int count = 0;
    foreach (m_link[key]) begin
      if (slot_of(m_root[root_of(key)], key[LEN_W-1:0]) == bank) count++;
    end
    return count;
  endfunction

  function automatic bit model_node_empty(root_t root);
    return !node_has_bits(root.node) && root.link_len == '0;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycles, message);
  endtask

  // Bank requests as they are made: fence, write order, and a new root
  // entry only after its QL1 node and link counts
  logic root_req_past;
  logic link_req_past;

  task automatic root_request();
    root_data_t data;
    node_t      node;
    data = root_data_t'(root_bank_op.data);
    if (root_bank_op.op != BANK_FIND && !fence_reached) fail("root bank write before the fence");
    if (root_bank_op.op == BANK_PLACE) writes.push_back(W_ROOT_PLACE);
    if (root_bank_op.op == BANK_MODIFY) writes.push_back(W_ROOT_MODIFY);
    if (root_bank_op.op == BANK_REMOVE) writes.push_back(W_ROOT_REMOVE);
    if (root_bank_op.op == BANK_PLACE) begin
      if (root_store.exists(root_bank_op.key)) fail("root place of a present key");
      node = ql1_word(int'(data.ql1_ptr));
      if (node != '0) fail("root entry placed before its empty QL1 node was written");
      for (int slot = 0; slot < LINK_SLOTS; slot++) begin
        if (link_count(int'(data.ql1_ptr), slot) != 0) begin
          fail("root entry placed before its link counts were cleared");
        end
      end
      if (!blocks.exists(block_key(RAM_QL1, int'(data.ql1_ptr)))
          || !blocks[block_key(RAM_QL1, int'(data.ql1_ptr))].live) begin
        fail("root entry points to a QL1 node that is not allocated");
      end
    end
  endtask

  task automatic link_request();
    if (link_bank_op.op != BANK_FIND && !fence_reached) fail("link bank write before the fence");
    if (link_bank_op.op == BANK_PLACE) writes.push_back(W_LINK_PLACE);
    if (link_bank_op.op == BANK_MODIFY) writes.push_back(W_LINK_MODIFY);
    if (link_bank_op.op == BANK_REMOVE) writes.push_back(W_LINK_REMOVE);
    if (link_bank_op.op == BANK_PLACE && link_store.exists({link_bank_op.bank, link_bank_op.key}))
      fail("link place of a present key");
  endtask

  always @(posedge clk) begin
    root_req_past <= rst_n && root_bank_op.req;
    link_req_past <= rst_n && link_bank_op.req;
    if (rst_n && root_bank_op.req && !root_req_past) root_request();
    if (rst_n && link_bank_op.req && !link_req_past) link_request();
  end

  // Nodes that a root entry has made reachable
  task automatic mark_published();
    foreach (root_store[root]) begin
      root_data_t data;
      data = root_data_t'(root_store[root]);
      if (blocks.exists(block_key(RAM_QL1, int'(data.ql1_ptr)))) begin
        blocks[block_key(RAM_QL1, int'(data.ql1_ptr))].published = 1'b1;
      end
    end
  endtask

`ifdef TB_ROOT_REAL_BANKS
  // Root and link groups of plm_update_bank, with small bucket RAMs behind
  // slot ports and a stash model in flops. The stores are read back from
  // the RAMs and stashes after every cycle.
  localparam int unsigned BANK_BUCKETS = 8;
  localparam int unsigned BANK_INDEX_W = $clog2(BANK_BUCKETS);
  localparam int unsigned BANK_COUNT_W = $clog2(2 * BUCKET_WAYS * BANK_BUCKETS + 1);
  localparam int unsigned ROOT_ENTRY_BITS = 1 + ROOT_KEY_W + ROOT_DATA_W;
  localparam int unsigned LINK_ENTRY_BITS = 1 + LINK_KEY_W + NH_W;

  plm_mem_if #(
      .ADDR_W(BANK_INDEX_W),
      .DATA_W(BUCKET_WAYS * ROOT_ENTRY_BITS)
  ) root_mem[2] ();
  plm_mem_if #(
      .ADDR_W(BANK_INDEX_W),
      .DATA_W(BUCKET_WAYS * LINK_ENTRY_BITS)
  ) link_mem[2*LINK_SLOTS] ();
  plm_stash_if #(
      .KEY_BITS (ROOT_KEY_W),
      .DATA_BITS(ROOT_DATA_W)
  ) root_stash[1] ();
  plm_stash_if #(
      .KEY_BITS (LINK_KEY_W),
      .DATA_BITS(NH_W)
  ) link_stash[LINK_SLOTS] ();

  logic                                     root_sweep_busy;
  logic                                     link_sweep_busy;
  logic [         0:0][BANK_COUNT_W-1:0]    root_entries;
  logic [LINK_SLOTS-1:0][BANK_COUNT_W-1:0]  link_entries;

  assign banks_ready = !root_sweep_busy && !link_sweep_busy;

  plm_update_bank #(
      .GROUP       (GROUP_ROOT),
      .BANKS       (1),
      .KEY_BITS    (ROOT_KEY_W),
      .DATA_BITS   (ROOT_DATA_W),
      .BANK_BUCKETS(BANK_BUCKETS)
  ) u_root_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .op          (root_bank_op),
      .bank_port   (root_mem),
      .stash       (root_stash),
      .sweep_busy  (root_sweep_busy),
      .bank_entries(root_entries)
  );

  plm_update_bank #(
      .GROUP       (GROUP_LINK),
      .BANKS       (LINK_SLOTS),
      .KEY_BITS    (LINK_KEY_W),
      .DATA_BITS   (NH_W),
      .BANK_BUCKETS(BANK_BUCKETS)
  ) u_link_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .op          (link_bank_op),
      .bank_port   (link_mem),
      .stash       (link_stash),
      .sweep_busy  (link_sweep_busy),
      .bank_entries(link_entries)
  );

  for (genvar port = 0; port < 2; port++) begin : g_root_ram
    logic [LAT_BANK-1:0] pending;
    assign root_mem[port].slot = pipe.advance && pipe.phase == 2'd2;
    plm_ram #(
        .DEPTH  (BANK_BUCKETS),
        .WIDTH  (BUCKET_WAYS * ROOT_ENTRY_BITS),
        .LATENCY(LAT_BANK)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .advance_next(pipe.output_ready),
        .en     (root_mem[port].slot && root_mem[port].req),
        .write  (root_mem[port].slot && root_mem[port].write),
        .addr   (root_mem[port].addr),
        .wdata  (root_mem[port].wdata),
        .rdata  (root_mem[port].rdata)
    );
    always_ff @(posedge clk) begin
      if (!rst_n) pending <= '0;
      else if (pipe.advance)
        pending <= (pending << 1)
            | LAT_BANK'(root_mem[port].slot && root_mem[port].req && !root_mem[port].write);
    end
    assign root_mem[port].rvalid = pending[LAT_BANK-1] && pipe.advance;
  end

  for (genvar port = 0; port < 2 * LINK_SLOTS; port++) begin : g_link_ram
    logic [LAT_BANK-1:0] pending;
    assign link_mem[port].slot = pipe.advance && pipe.phase == 2'd2;
    plm_ram #(
        .DEPTH  (BANK_BUCKETS),
        .WIDTH  (BUCKET_WAYS * LINK_ENTRY_BITS),
        .LATENCY(LAT_BANK)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .advance_next(pipe.output_ready),
        .en     (link_mem[port].slot && link_mem[port].req),
        .write  (link_mem[port].slot && link_mem[port].write),
        .addr   (link_mem[port].addr),
        .wdata  (link_mem[port].wdata),
        .rdata  (link_mem[port].rdata)
    );
    always_ff @(posedge clk) begin
      if (!rst_n) pending <= '0;
      else if (pipe.advance)
        pending <= (pending << 1)
            | LAT_BANK'(link_mem[port].slot && link_mem[port].req && !link_mem[port].write);
    end
    assign link_mem[port].rvalid = pending[LAT_BANK-1] && pipe.advance;
  end

  logic [STASH_DEPTH-1:0]                 root_stash_valid;
  logic [STASH_DEPTH-1:0][ROOT_KEY_W-1:0] root_stash_key;
  logic [STASH_DEPTH-1:0][ROOT_DATA_W-1:0] root_stash_data;
  logic [LINK_SLOTS-1:0][STASH_DEPTH-1:0] link_stash_valid;
  logic [LINK_SLOTS-1:0][STASH_DEPTH-1:0][LINK_KEY_W-1:0] link_stash_key;
  logic [LINK_SLOTS-1:0][STASH_DEPTH-1:0][NH_W-1:0] link_stash_data;

  // The banks answer a stash query while their compare stage holds no lookup,
  // and hold that answer for one advance. The models answer in the slot's
  // bubble, LAT_BANK advances after the slot, and in the stage after it, and
  // give noise in every other cycle.
  logic        stash_answer;
  logic [63:0] stash_noise_q;

  assign stash_answer = pipe.phase == 2'd2 + 2'(LAT_BANK) || pipe.phase == 2'd3 + 2'(LAT_BANK);

  always_ff @(posedge clk) stash_noise_q <= {$urandom, $urandom};

  always_comb begin
    root_stash[0].query_valid = stash_answer;
    root_stash[0].query_hit = 1'b0;
    root_stash[0].query_index = '0;
    root_stash[0].query_data = '0;
    root_stash[0].free_found = 1'b0;
    root_stash[0].free_index = '0;
    root_stash[0].used = '0;
    for (int entry = STASH_DEPTH - 1; entry >= 0; entry--) begin
      if (root_stash_valid[entry] && root_stash_key[entry] == root_stash[0].query_key) begin
        root_stash[0].query_hit = 1'b1;
        root_stash[0].query_index = STASH_IDX_W'(entry);
        root_stash[0].query_data = root_stash_data[entry];
      end
      if (!root_stash_valid[entry]) begin
        root_stash[0].free_found = 1'b1;
        root_stash[0].free_index = STASH_IDX_W'(entry);
      end
      root_stash[0].used = root_stash[0].used + (STASH_IDX_W + 1)'(root_stash_valid[entry]);
    end
    if (!stash_answer) begin
      root_stash[0].query_hit = stash_noise_q[0];
      root_stash[0].query_index = stash_noise_q[1+:STASH_IDX_W];
      root_stash[0].query_data = stash_noise_q[8+:ROOT_DATA_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_stash_valid <= '0;
    end else if (root_stash[0].write) begin
      root_stash_valid[root_stash[0].write_index] <= root_stash[0].write_valid;
      root_stash_key[root_stash[0].write_index] <= root_stash[0].write_key;
      root_stash_data[root_stash[0].write_index] <= root_stash[0].write_data;
    end
  end

  for (genvar bank = 0; bank < LINK_SLOTS; bank++) begin : g_link_stash
    always_comb begin
      link_stash[bank].query_valid = stash_answer;
      link_stash[bank].query_hit = 1'b0;
      link_stash[bank].query_index = '0;
      link_stash[bank].query_data = '0;
      link_stash[bank].free_found = 1'b0;
      link_stash[bank].free_index = '0;
      link_stash[bank].used = '0;
      for (int entry = STASH_DEPTH - 1; entry >= 0; entry--) begin
        if (link_stash_valid[bank][entry]
            && link_stash_key[bank][entry] == link_stash[bank].query_key) begin
          link_stash[bank].query_hit = 1'b1;
          link_stash[bank].query_index = STASH_IDX_W'(entry);
          link_stash[bank].query_data = link_stash_data[bank][entry];
        end
        if (!link_stash_valid[bank][entry]) begin
          link_stash[bank].free_found = 1'b1;
          link_stash[bank].free_index = STASH_IDX_W'(entry);
        end
        link_stash[bank].used = link_stash[bank].used
            + (STASH_IDX_W + 1)'(link_stash_valid[bank][entry]);
      end
      if (!stash_answer) begin
        link_stash[bank].query_hit = stash_noise_q[0];
        link_stash[bank].query_index = stash_noise_q[1+:STASH_IDX_W];
        link_stash[bank].query_data = stash_noise_q[8+:NH_W];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        link_stash_valid[bank] <= '0;
      end else if (link_stash[bank].write) begin
        link_stash_valid[bank][link_stash[bank].write_index] <= link_stash[bank].write_valid;
        link_stash_key[bank][link_stash[bank].write_index] <= link_stash[bank].write_key;
        link_stash_data[bank][link_stash[bank].write_index] <= link_stash[bank].write_data;
      end
    end
  end

  // Stores read back from every bucket and stash entry
  task automatic refresh_stores();
    root_store.delete();
    link_store.delete();
    for (int port = 0; port < 2; port++) begin
      for (int index = 0; index < BANK_BUCKETS; index++) begin
        logic [BUCKET_WAYS*ROOT_ENTRY_BITS-1:0] word;
        word = port == 0 ? g_root_ram[0].u_ram.g_pipelined.g_group[0].g_flops.mem[index]
                         : g_root_ram[1].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
        for (int way = 0; way < BUCKET_WAYS; way++) begin
          logic [ROOT_ENTRY_BITS-1:0] stored;
          stored = word[way*ROOT_ENTRY_BITS+:ROOT_ENTRY_BITS];
          if (stored[ROOT_ENTRY_BITS-1]) begin
            if (root_store.exists(stored[ROOT_DATA_W+:ROOT_KEY_W])) fail("root key stored twice");
            root_store[stored[ROOT_DATA_W+:ROOT_KEY_W]] = stored[ROOT_DATA_W-1:0];
          end
        end
      end
    end
    for (int entry = 0; entry < STASH_DEPTH; entry++) begin
      if (root_stash_valid[entry]) begin
        if (root_store.exists(root_stash_key[entry])) fail("root key stored twice");
        root_store[root_stash_key[entry]] = root_stash_data[entry];
      end
    end
    for (int bank = 0; bank < LINK_SLOTS; bank++) begin
      for (int sub = 0; sub < 2; sub++) begin
        for (int index = 0; index < BANK_BUCKETS; index++) begin
          logic [BUCKET_WAYS*LINK_ENTRY_BITS-1:0] word;
          word = link_ram_word(2 * bank + sub, index);
          for (int way = 0; way < BUCKET_WAYS; way++) begin
            logic [LINK_ENTRY_BITS-1:0] stored;
            stored = word[way*LINK_ENTRY_BITS+:LINK_ENTRY_BITS];
            if (stored[LINK_ENTRY_BITS-1]) begin
              if (link_store.exists({2'(bank), stored[NH_W+:LINK_KEY_W]})) fail("link key stored twice");
              link_store[{2'(bank), stored[NH_W+:LINK_KEY_W]}] = stored[NH_W-1:0];
            end
          end
        end
      end
      for (int entry = 0; entry < STASH_DEPTH; entry++) begin
        if (link_stash_valid[bank][entry]) begin
          if (link_store.exists({2'(bank), link_stash_key[bank][entry]})) fail("link key stored twice");
          link_store[{2'(bank), link_stash_key[bank][entry]}] = link_stash_data[bank][entry];
        end
      end
    end
  endtask

  function automatic logic [BUCKET_WAYS*LINK_ENTRY_BITS-1:0] link_ram_word(int port, int index);
    unique case (port)
      0: return g_link_ram[0].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
      1: return g_link_ram[1].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
      2: return g_link_ram[2].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
      3: return g_link_ram[3].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
      4: return g_link_ram[4].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
      5: return g_link_ram[5].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
      6: return g_link_ram[6].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
      default: return g_link_ram[7].u_ram.g_pipelined.g_group[0].g_flops.mem[index];
    endcase
  endfunction
`else
  // Root bank responder
  int root_wait;
  bit root_busy;

  task automatic root_respond();
    logic [ROOT_KEY_W-1:0] key;
    root_data_t            data;
    key  = root_bank_op.key;
    data = root_data_t'(root_bank_op.data);
    root_bank_op.found <= root_store.exists(key);
    root_bank_op.found_data <= root_store.exists(key) ? root_store[key] : ROOT_DATA_W'($urandom);
    root_bank_op.full <= 1'b0;
    unique case (root_bank_op.op)
      BANK_PLACE: begin
        if (root_store.size() >= root_cap) root_bank_op.full <= 1'b1;
        else root_store[key] = data;
      end
      BANK_MODIFY: if (root_store.exists(key)) root_store[key] = data;
      BANK_REMOVE: if (root_store.exists(key)) root_store.delete(key);
      default: ;
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      root_bank_op.done <= 1'b0;
      root_bank_op.found <= 1'b0;
      root_bank_op.full <= 1'b0;
      root_bank_op.found_data <= '0;
      root_busy = 1'b0;
    end else if (pipe.advance) begin
      root_bank_op.done <= 1'b0;
      if (root_busy) begin
        if (root_wait == 0) begin
          root_respond();
          root_bank_op.done <= 1'b1;
          root_busy = 1'b0;
        end else begin
          root_wait--;
        end
      end else if (root_bank_op.req && !root_bank_op.done) begin
        root_busy = 1'b1;
        root_wait = $urandom_range(3);
      end
    end
  end

  // Link bank responder
  int link_wait;
  bit link_busy;

  task automatic link_respond();
    link_slot_key_t key;
    int             bank_count;
    key = {link_bank_op.bank, link_bank_op.key};
    link_bank_op.found <= link_store.exists(key);
    link_bank_op.found_data <= link_store.exists(key) ? link_store[key] : NH_W'($urandom);
    link_bank_op.full <= 1'b0;
    bank_count = 0;
    foreach (link_store[stored]) if (stored[LINK_KEY_W+:2] == link_bank_op.bank) bank_count++;
    unique case (link_bank_op.op)
      BANK_PLACE: begin
        if (bank_count >= link_cap) link_bank_op.full <= 1'b1;
        else link_store[key] = link_bank_op.data;
      end
      BANK_MODIFY: if (link_store.exists(key)) link_store[key] = link_bank_op.data;
      BANK_REMOVE: if (link_store.exists(key)) link_store.delete(key);
      default: ;
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      link_bank_op.done <= 1'b0;
      link_bank_op.found <= 1'b0;
      link_bank_op.full <= 1'b0;
      link_bank_op.found_data <= '0;
      link_busy = 1'b0;
    end else if (pipe.advance) begin
      link_bank_op.done <= 1'b0;
      if (link_busy) begin
        if (link_wait == 0) begin
          link_respond();
          link_bank_op.done <= 1'b1;
          link_busy = 1'b0;
        end else begin
          link_wait--;
        end
      end else if (link_bank_op.req && !link_bank_op.done) begin
        link_busy = 1'b1;
        link_wait = $urandom_range(3);
      end
    end
  end


  assign banks_ready = 1'b1;

  task automatic refresh_stores();
  endtask
`endif

  // Allocator. Held blocks return after a random number of advances, and
  // holdback_empty waits a little longer, as merges would.
  int alloc_wait;
  bit alloc_busy;
  int free_wait;
  bit free_busy;

  task automatic alloc_respond();
    int addr;
    alloc.alloc_ok <= 1'b0;
    alloc.alloc_addr <= RES_PTR_W'($urandom);
    if (held.size() != 0 || settle != 0) fail("allocation while hold-back was not empty");
    if (alloc.alloc_reserve) fail("root unit asked for a reserve block");
    if (alloc.alloc_ram == RAM_QL1 && alloc.alloc_class == '0) begin
      if (ql1_free.size() != 0) begin
        addr = ql1_free.pop_front();
        alloc.alloc_ok <= 1'b1;
        alloc.alloc_addr <= RES_PTR_W'(addr);
        blocks[block_key(RAM_QL1, addr)] = '{live: 1'b1, published: 1'b0};
        last_ql1_alloc = addr;

        // Stale node and counts, which creation must overwrite
        u_ql1_ram.g_pipelined.g_group[0].g_flops.mem[addr] = {$urandom, $urandom, $urandom, $urandom};
        u_dut.u_count_ram.g_direct.g_flops.mem[addr] = {$urandom, $urandom};
      end
    end else begin
      fail($sformatf("allocation in RAM %0d class %0d", alloc.alloc_ram, alloc.alloc_class));
    end
  endtask

  // A published block may only be freed once no root entry leads to it
  task automatic free_accept();
    int  ram;
    int  addr;
    bit  reachable;
    ram  = int'(alloc.free_ram);
    addr = int'(alloc.free_addr);
    reachable = 1'b0;
    foreach (root_store[root]) begin
      root_data_t data;
      data = root_data_t'(root_store[root]);
      if (ram == RAM_QL1 && int'(data.ql1_ptr) == addr) reachable = 1'b1;
    end
    if (!(ram == RAM_QL1 && alloc.free_class == '0)) begin
      fail($sformatf("free in RAM %0d class %0d at %0d", ram, alloc.free_class, addr));
    end else if (!blocks.exists(block_key(ram, addr)) || !blocks[block_key(ram, addr)].live) begin
      fail($sformatf("free of RAM %0d block %0d that is not allocated", ram, addr));
    end else begin
      if (reachable) fail($sformatf("free of RAM %0d block %0d still reachable", ram, addr));
      if (alloc.free_immediate == blocks[block_key(ram, addr)].published) begin
        fail($sformatf("free of RAM %0d block %0d with immediate %0d, published %0d", ram, addr,
                       alloc.free_immediate, blocks[block_key(ram, addr)].published));
      end
      blocks[block_key(ram, addr)].live = 1'b0;
      if (alloc.free_immediate) begin
        ql1_free.push_back(addr);
      end else begin
        held.push_back('{ram: ram, addr: addr, wait_advances: $urandom_range(30)});
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc.alloc_done <= 1'b0;
      alloc.alloc_ok <= 1'b0;
      alloc.alloc_addr <= '0;
      alloc.free_ack <= 1'b0;
      alloc.holdback_empty <= 1'b1;
      alloc_busy = 1'b0;
      free_busy = 1'b0;
      settle = 0;
    end else if (pipe.advance) begin
      alloc.alloc_done <= 1'b0;
      alloc.free_ack <= 1'b0;

      if (alloc_busy) begin
        if (alloc_wait == 0) begin
          alloc_respond();
          alloc.alloc_done <= 1'b1;
          alloc_busy = 1'b0;
        end else begin
          alloc_wait--;
        end
      end else if (alloc.alloc_req && !alloc.alloc_done) begin
        alloc_busy = 1'b1;
        alloc_wait = $urandom_range(2);
      end

      if (free_busy) begin
        if (free_wait == 0) begin
          free_accept();
          alloc.free_ack <= 1'b1;
          free_busy = 1'b0;
        end else begin
          free_wait--;
        end
      end else if (alloc.free_req && !alloc.free_ack) begin
        free_busy = 1'b1;
        free_wait = $urandom_range(2);
      end

      if (settle != 0) settle--;
      if (held.size() != 0) begin
        if (held[0].wait_advances == 0) begin
          ql1_free.push_back(held[0].addr);
          void'(held.pop_front());
          settle = $urandom_range(4);
        end else begin
          held[0].wait_advances--;
        end
      end
      alloc.holdback_empty <= held.size() == 0 && settle == 0;
    end
  end

  // Every route of the table is reachable at every moment, and the one in
  // flight shows either its old or its new next hop
  task automatic check_visible();
    int reachable_routes;
    reachable_routes = 0;
    foreach (link_store[stored]) begin
      link_key_t             key;
      int                    bank;
      logic [ROOT_KEY_W-1:0] root;
      root_data_t            data;
      key  = stored[LINK_KEY_W-1:0];
      bank = int'(stored[LINK_KEY_W+:2]);
      root = root_of(key);
      if (root_store.exists(root)) begin
        data = root_data_t'(root_store[root]);
        if (data.link_len[bank] == key[LEN_W-1:0]) begin
          if (cur_active && key == cur_key) begin
            if (!((cur_before_present && link_store[stored] == cur_before_nh)
                || (cur_after_present && link_store[stored] == cur_after_nh))) begin
              fail($sformatf("route /%0d in flight shows next hop %0d", key[LEN_W-1:0],
                             link_store[stored]));
            end
          end else if (!m_link.exists(key) || m_link[key] != link_store[stored]) begin
            fail($sformatf("reachable link entry /%0d in bank %0d is not in the table",
                           key[LEN_W-1:0], bank));
          end else begin
            reachable_routes++;
          end
        end
      end
    end
    if (reachable_routes != m_link.size() - ((cur_active && cur_before_present) ? 1 : 0)) begin
      fail($sformatf("%0d of %0d routes reachable", reachable_routes, m_link.size()));
    end

    // A listed length always has a count of at least one
    foreach (root_store[root]) begin
      root_data_t data;
      data = root_data_t'(root_store[root]);
      for (int slot = 0; slot < LINK_SLOTS; slot++) begin
        if (data.link_len[slot] != '0) begin
          if (link_count(int'(data.ql1_ptr), slot) == 0) begin
            fail($sformatf("root %08h lists /%0d in slot %0d with a zero count", root,
                           data.link_len[slot], slot));
          end
          for (int other = slot + 1; other < LINK_SLOTS; other++) begin
            if (data.link_len[other] == data.link_len[slot]) fail("length in two link slots");
          end
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && banks_ready) begin
      cycles++;
      refresh_stores();
      mark_published();
      check_visible();
    end
  end

  // Whole state against the model
  task automatic check_state();
    if (root_store.size() != m_root.size()) begin
      fail($sformatf("root bank holds %0d entries, model %0d", root_store.size(), m_root.size()));
    end
    foreach (m_root[root]) begin
      root_data_t data;
      node_t      node;
      if (!root_store.exists(root)) begin
        fail($sformatf("root %08h missing", root));
        continue;
      end
      data = root_data_t'(root_store[root]);
      if (data.ql1_ptr != m_root[root].ptr || data.link_len != m_root[root].link_len) begin
        fail($sformatf("root %08h holds ptr %0d links %08h, model ptr %0d links %08h", root,
                       data.ql1_ptr, data.link_len, m_root[root].ptr, m_root[root].link_len));
      end
      node = ql1_word(int'(m_root[root].ptr));
      if (node != m_root[root].node) fail($sformatf("QL1 node of root %08h differs", root));
      for (int slot = 0; slot < LINK_SLOTS; slot++) begin
        int expected;
        expected = m_root[root].link_len[slot] == '0 ? 0 :
            model_count(root, m_root[root].link_len[slot]);
        if (link_count(int'(m_root[root].ptr), slot) != expected) begin
          fail($sformatf("root %08h link count %0d is %0d, model %0d", root, slot,
                         link_count(int'(m_root[root].ptr), slot), expected));
        end
      end
      for (int slot = 0; slot < LINK_SLOTS; slot++) begin
        if (m_root[root].link_len[slot] != '0
            && model_count(root, m_root[root].link_len[slot]) == 0) begin
          fail("model lists a length without routes");
        end
      end
    end

    if (link_store.size() != m_link.size()) begin
      fail($sformatf("link banks hold %0d entries, model %0d", link_store.size(), m_link.size()));
    end
    foreach (m_link[key]) begin
      int slot;
      slot = slot_of(m_root[root_of(key)], key[LEN_W-1:0]);
      if (slot < 0) fail("model route without a slot");
      else if (!link_store.exists({2'(slot), key}) || link_store[{2'(slot), key}] != m_link[key])
        fail($sformatf("route /%0d not in link bank %0d", key[LEN_W-1:0], slot));
    end

    // Every live block of the unit belongs to a root entry
    foreach (blocks[block]) begin
      if (blocks[block].live) begin
        bit owned;
        owned = 1'b0;
        foreach (m_root[root]) begin
          if (block == block_key(RAM_QL1, int'(m_root[root].ptr))) owned = 1'b1;
        end
        if (!owned) fail($sformatf("block %0d leaked", block));
      end
    end
  endtask

  // One operation through the unit, compared with the model
  task automatic run_op(logic [1:0] op, logic [2:0] opcode, logic [KEY_W-1:0] key,
                        logic [LEN_W-1:0] len, logic [NH_W-1:0] nh);
    logic [ROOT_KEY_W-1:0] root;
    link_key_t             link_key;
    status_e               expected;
    bit                    expected_found;
    bit                    create;
    bit                    root_exists;
    bit                    release_root;
    int                    slot;
    int                    waited;
    root_t                 entry;
    bit                    new_slot;
    bit                    last_of_length;
    write_e                want[$];

    root = key[KEY_W-1-:ROOT_KEY_W];
    link_key = {key_mask(key, int'(len)), len};
    root_exists = m_root.exists(root);
    expected = ST_OK;
    expected_found = root_exists;
    create = 1'b0;
    release_root = 1'b0;
    slot = -1;

    if (op == ROOT_LINK && (!(opcode inside {OP_INSERT, OP_DELETE, OP_MODIFY})
        || len < LEN_W'(LINK_FIRST_LEN) || len > LEN_W'(KEY_W))) begin
      expected = ST_BAD_CMD;
      expected_found = 1'b0;
    end

    // Creation of a missing root entry
    if (expected == ST_OK && !root_exists
        && (op == ROOT_ENSURE || (op == ROOT_LINK && opcode == OP_INSERT))) begin
      if (m_root.size() >= ql1_nodes) expected = ST_NO_SPACE;
      else if (m_root.size() >= root_cap) expected = ST_BANK_FULL;
      else create = 1'b1;
      if (expected == ST_BANK_FULL) root_full_seen++;
      if (expected == ST_OK || expected == ST_BANK_FULL) want = '{W_QL1, W_COUNT, W_ROOT_PLACE};
    end

    cur_active = 1'b0;
    if (op == ROOT_LINK) begin
      if (expected == ST_OK) begin
        if (root_exists) entry = m_root[root];
        else entry = '{ptr: '0, link_len: '0, node: '0};
        slot = slot_of(entry, len);
        cur_key = link_key;
        cur_before_present = m_link.exists(link_key);
        cur_before_nh = cur_before_present ? m_link[link_key] : '0;
        cur_after_present = cur_before_present;
        cur_after_nh = cur_before_nh;
        cur_active = 1'b1;
        new_slot = slot < 0;
        unique case (opcode)
          OP_INSERT: begin
            if (slot < 0) begin
              // First free slot from the start the /32 picks
              for (int offset = LINK_SLOTS - 1; offset >= 0; offset--) begin
                int free;
                free = (plm_ref_pkg::link_slot_start(root) + offset) % LINK_SLOTS;
                if (entry.link_len[free] == '0) slot = free;
              end
            end
            if (slot < 0) expected = ST_LINK_FULL;
            else if (cur_before_present) expected = ST_EXISTS;
            else if (model_bank_count(slot) >= link_cap) expected = ST_BANK_FULL;
            else begin
              cur_after_present = 1'b1;
              cur_after_nh = nh;
            end
            if (slot >= 0 && !cur_before_present) want.push_back(W_LINK_PLACE);
            if (expected == ST_OK) want.push_back(W_COUNT);
            if (expected == ST_OK && new_slot) want.push_back(W_ROOT_MODIFY);
            release_root = create && expected != ST_OK;
            if (release_root) want.push_back(W_ROOT_REMOVE);
          end
          OP_DELETE: begin
            if (!root_exists || slot < 0 || !cur_before_present) begin
              expected = ST_NOT_FOUND;
            end else begin
              cur_after_present = 1'b0;
              last_of_length = model_count(root, len) == 1;
              if (last_of_length) want.push_back(W_ROOT_MODIFY);
              want.push_back(W_LINK_REMOVE);
              want.push_back(W_COUNT);
              entry.link_len[slot] = last_of_length ? '0 : entry.link_len[slot];
              if (last_of_length && model_node_empty(entry)) want.push_back(W_ROOT_REMOVE);
            end
          end
          default: begin
            if (root_exists && slot >= 0) want.push_back(W_LINK_MODIFY);
            if (!root_exists || slot < 0 || !cur_before_present) expected = ST_NOT_FOUND;
            else cur_after_nh = nh;
          end
        endcase
      end
    end

    if (op == ROOT_RELEASE && root_exists && model_node_empty(m_root[root])) begin
      want.push_back(W_ROOT_REMOVE);
    end

    // Request, held until done
    @(negedge clk);
    writes.delete();
    command.req <= 1'b1;
    command.op <= op;
    command.opcode <= opcode;
    command.key <= key;
    command.len <= len;
    command.nh <= nh;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > OP_TIMEOUT) begin
        fail($sformatf("op %0d opcode %0d /%0d never finished", op, opcode, len));
        $display("FAIL tb_root: %0d errors", errors);
        $finish;
      end
    end while (!(command.done && pipe.advance));

    // Answer
    status_seen[expected]++;
    if (command.status != expected) begin
      fail($sformatf("op %0d opcode %0d /%0d root %08h: status %0d, model %0d", op, opcode, len,
                     root, command.status, expected));
    end
    if (op != ROOT_LINK && command.found != expected_found) begin
      fail($sformatf("op %0d root %08h: found %0d, model %0d", op, root, command.found,
                     expected_found));
    end
    if (op == ROOT_ENSURE && expected == ST_OK && command.created != create) begin
      fail($sformatf("ensure root %08h: created %0d, model %0d", root, command.created, create));
    end
    if ((op == ROOT_FIND || op == ROOT_ENSURE) && root_exists
        && command.ql1_ptr != m_root[root].ptr) begin
      fail($sformatf("root %08h: QL1 pointer %0d, model %0d", root, command.ql1_ptr,
                     m_root[root].ptr));
    end
    if (op == ROOT_ENSURE && create && command.ql1_ptr != CHILD_PTR_W'(last_ql1_alloc)) begin
      fail("ensure answered a QL1 pointer other than the one allocated");
    end
    @(posedge clk);
    @(negedge clk);
    command.req <= 1'b0;
    cur_active = 1'b0;
    if (writes != want) begin
      string seen_list;
      string want_list;
      seen_list = "";
      want_list = "";
      foreach (writes[i]) seen_list = {seen_list, " ", writes[i].name()};
      foreach (want[i]) want_list = {want_list, " ", want[i].name()};
      fail($sformatf("op %0d opcode %0d /%0d wrote%s, model%s", op, opcode, len, seen_list,
                     want_list));
    end

    // Model update
    if (create && !release_root) begin
      created_seen++;
      m_root[root] = '{ptr: CHILD_PTR_W'(last_ql1_alloc), link_len: '0, node: '0};
    end
    if (release_root) create_release_seen++;
    if (op == ROOT_RELEASE && root_exists && model_node_empty(m_root[root])) begin
      m_root.delete(root);
      released_seen++;
    end
    if (op == ROOT_LINK && expected == ST_OK) begin
      unique case (opcode)
        OP_INSERT: begin
          m_link[link_key] = nh;
          m_root[root].link_len[slot] = len;
        end
        OP_DELETE: begin
          m_link.delete(link_key);
          if (model_count(root, len) == 0) begin
            m_root[root].link_len[slot] = '0;
            last_links_seen++;
            if (model_node_empty(m_root[root])) begin
              m_root.delete(root);
              released_seen++;
            end
          end
        end
        default: m_link[link_key] = nh;
      endcase
    end

    check_state();
  endtask

  // Trie changes of the update engine, done here directly in the QL1 RAM: the
  // node gains bits and a bucket, or loses every bit and its bucket.
  task automatic trie_change(logic [ROOT_KEY_W-1:0] root, bit grow);
    root_t new_entry;
    new_entry = m_root[root];
    if (grow) begin
      new_entry.node.int_bm = INT_BM_W'({$urandom, $urandom}) & INT_BM_W'({$urandom, $urandom});
      new_entry.node.hash_bm = HASH_BM_W'({$urandom, $urandom}) & HASH_BM_W'({$urandom, $urandom});
      new_entry.node.ext_bm = EXT_BM_W'($urandom_range(3) == 0 ? $urandom : 0);

      // Sometimes only children, which must also keep the root entry
      if ($urandom_range(3) == 0) begin
        new_entry.node.int_bm = '0;
        new_entry.node.hash_bm = '0;
        new_entry.node.ext_bm = EXT_BM_W'(1 << $urandom_range(EXT_BM_W - 1));
      end
      new_entry.node.child_ptr = CHILD_PTR_W'($urandom);
      new_entry.node.result_ptr = RES_PTR_W'($urandom);
      grow_seen++;
    end else begin
      new_entry.node = '0;
      shrink_seen++;
    end
    u_ql1_ram.g_pipelined.g_group[0].g_flops.mem[new_entry.ptr] = new_entry.node;
    m_root[root] = new_entry;
    check_state();
  endtask

  // Keys from a small pool of /32s, lengths and address tails, so that
  // commands meet on the same slots and entries
  logic [ROOT_KEY_W-1:0] root_pool[ROOT_POOL];
  logic [KEY_W-ROOT_KEY_W-1:0] suffix_pool[SUFFIX_POOL];
  logic [LEN_W-1:0] length_pool[LENGTHS] = '{65, 66, 80, 96, 100, 112, 127, 128};

  function automatic logic [KEY_W-1:0] random_key();
    logic [KEY_W-ROOT_KEY_W-1:0] suffix;
    suffix = suffix_pool[$urandom_range(SUFFIX_POOL-1)];
    if ($urandom_range(3) == 0) suffix = suffix ^ (KEY_W - ROOT_KEY_W)'(1 << $urandom_range(95));
    return {root_pool[$urandom_range(roots-1)], suffix};
  endfunction

  task automatic wait_holdback();
    while (held.size() != 0 || settle != 0) @(negedge clk);
  endtask

  initial begin
    int ops_done;
    int choice;
    logic [KEY_W-1:0] key;
    logic [LEN_W-1:0] len;

    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    void'($value$plusargs("ops=%d", ops_target));
    void'($value$plusargs("advance_pct=%d", advance_pct));
    void'($value$plusargs("ql1_nodes=%d", ql1_nodes));
    void'($value$plusargs("root_cap=%d", root_cap));
    void'($value$plusargs("link_cap=%d", link_cap));
    void'($value$plusargs("insert_pct=%d", insert_pct));
    void'($value$plusargs("roots=%d", roots));
    for (int status = 0; status < 8; status++) min_status[status] = 0;
    void'($value$plusargs("min_ok=%d", min_status[ST_OK]));
    void'($value$plusargs("min_exists=%d", min_status[ST_EXISTS]));
    void'($value$plusargs("min_not_found=%d", min_status[ST_NOT_FOUND]));
    void'($value$plusargs("min_no_space=%d", min_status[ST_NO_SPACE]));
    void'($value$plusargs("min_bank_full=%d", min_status[ST_BANK_FULL]));
    void'($value$plusargs("min_link_full=%d", min_status[ST_LINK_FULL]));
    void'($value$plusargs("min_root_full=%d", min_root_full));
    void'($value$plusargs("min_create_release=%d", min_create_release));
    void'($value$plusargs("min_released=%d", min_released));

    for (int i = 0; i < ROOT_POOL; i++) root_pool[i] = $urandom;
    for (int i = 0; i < SUFFIX_POOL; i++) suffix_pool[i] = {$urandom, $urandom, $urandom};

    // QL1 nodes at scattered addresses
    begin
      int order[$];
      for (int addr = 0; addr < QL1_DEPTH; addr++) order.push_back(addr);
      order.shuffle();
      for (int i = 0; i < ql1_nodes; i++) ql1_free.push_back(order[i]);
    end

    command.req = 1'b0;
    command.op = '0;
    command.opcode = '0;
    command.key = '0;
    command.len = '0;
    command.nh = '0;
    fence_reached = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    while (!banks_ready) @(negedge clk);

    ops_done = 0;
    while (ops_done < ops_target) begin
      key = random_key();
      len = length_pool[$urandom_range(LENGTHS-1)];

      // Deletes and modifies mostly hit a route of the table, inserts less often
      choice = $urandom_range(99);
      if (m_link.size() != 0 && $urandom_range(99) < ((choice < insert_pct) ? 25 : 80)) begin
        int pick;
        int index;
        pick = $urandom_range(m_link.size() - 1);
        index = 0;
        foreach (m_link[stored]) begin
          if (index == pick) begin
            len = stored[LEN_W-1:0];
            key = stored[LINK_KEY_W-1:LEN_W];
            if ($urandom_range(1) == 0) begin
              key = key | ({$urandom, $urandom, $urandom, $urandom} & ({KEY_W{1'b1}} >> len));
            end
          end
          index++;
        end
      end

      if (choice < insert_pct) begin
        run_op(ROOT_LINK, OP_INSERT, key, len, NH_W'($urandom));
      end else if (choice < 62) begin
        run_op(ROOT_LINK, OP_DELETE, key, len, NH_W'($urandom));
      end else if (choice < 70) begin
        run_op(ROOT_LINK, OP_MODIFY, key, len, NH_W'($urandom));
      end else if (choice < 78) begin
        run_op(ROOT_ENSURE, OP_INSERT, key, len, '0);
      end else if (choice < 86) begin
        run_op(ROOT_RELEASE, OP_DELETE, key, len, '0);
      end else if (choice < 90) begin
        run_op(ROOT_FIND, OP_NOP, key, len, '0);
      end else if (choice < 91) begin
        run_op(ROOT_LINK, $urandom_range(1) ? OP_NOP : OP_INSERT, key,
               $urandom_range(1) ? LEN_W'(64) : LEN_W'(129 + $urandom_range(100)), '0);
      end else if (m_root.size() != 0) begin
        int pick;
        int index;
        logic [ROOT_KEY_W-1:0] chosen;
        wait_holdback();
        pick = $urandom_range(m_root.size() - 1);
        index = 0;
        foreach (m_root[root]) begin
          if (index == pick) chosen = root;
          index++;
        end
        @(negedge clk);
        trie_change(chosen, !node_has_bits(m_root[chosen].node) || $urandom_range(2) == 0);
      end

      // The fence falls at a completion and rises while the next command runs
      if (fence_reached && $urandom_range(1) == 0) begin
        fence_reached = 1'b0;
        fork
          begin
            repeat ($urandom_range(40)) @(negedge clk);
            fence_reached = 1'b1;
          end
        join_none
      end
      ops_done++;
    end

    $display("statuses: ok %0d, exists %0d, not found %0d, no space %0d, bank full %0d, link full %0d, bad %0d",
             status_seen[ST_OK], status_seen[ST_EXISTS], status_seen[ST_NOT_FOUND],
             status_seen[ST_NO_SPACE], status_seen[ST_BANK_FULL], status_seen[ST_LINK_FULL],
             status_seen[ST_BAD_CMD]);
    $display("created %0d, released %0d, last of a length %0d, grown %0d, shrunk %0d",
             created_seen, released_seen, last_links_seen, grow_seen, shrink_seen);
    $display("root bank full %0d, created then released %0d", root_full_seen,
             create_release_seen);
    if (root_full_seen < min_root_full) fail("too few full root banks");
    if (create_release_seen < min_create_release) fail("too few created root entries released");
    if (released_seen < min_released) fail("too few released root entries");
    for (int status = 0; status < 8; status++) begin
      if (status_seen[status] < min_status[status]) begin
        fail($sformatf("status %0d seen %0d times, want %0d", status, status_seen[status],
                       min_status[status]));
      end
    end
    if (errors == 0) $display("PASS tb_root: %0d ops in %0d cycles", ops_done, cycles);
    else $display("FAIL tb_root: %0d errors", errors);
    $finish;
  end

endmodule
