// Root hash and link banks of plm_ds. The unit finds, creates and releases the
// root entry of a /32 together with its QL1 node, and runs whole /65 to /128
// commands: link slot choice, link bank entry, link count and link length in
// the root entry. The link counts sit in a private RAM with one word of four
// counts per QL1 node address, which no lookup reads. The unit makes one slot
// access or sub-unit request at a time, and every visible write waits for the
// fence.
module plm_update_root
  import plm_pkg::*;
#(
    parameter int unsigned QL1_DEPTH = 32768,
    parameter int unsigned LINK_BUCKETS = 256
) (
    input logic                 clk,
    input logic                 rst_n,
          plm_pipe_if.stage     pipe,
    input logic                 fence_reached,
          plm_root_op_if.unit   op,
          plm_bank_op_if.engine root_bank_op,
          plm_bank_op_if.engine link_bank_op,
          plm_mem_if.master     ql1_port,
          plm_alloc_if.engine   alloc
);

  localparam int unsigned QL1_ADDR_W = $clog2(QL1_DEPTH);
  localparam int unsigned SLOT_W = $clog2(LINK_SLOTS);
  localparam int unsigned LINK_LAST_LEN = KEY_W;
  localparam int unsigned NODE_BM_W = INT_BM_W + EXT_BM_W + HASH_BM_W;

  // A slot count must hold every entry of one link bank and its stash
  localparam int unsigned COUNT_W = $clog2(2 * BUCKET_WAYS * LINK_BUCKETS + STASH_DEPTH + 1);
  localparam int unsigned COUNT_WORD_W = LINK_SLOTS * COUNT_W;

  typedef logic [LINK_SLOTS-1:0][COUNT_W-1:0] count_word_t;

  typedef enum logic [4:0] {
    S_IDLE,
    S_ROOT_FIND,
    S_NODE_ALLOC,
    S_NODE_WRITE,
    S_ROOT_PLACE,
    S_SLOT_PICK,
    S_LINK_FIND,
    S_COUNT_READ,
    S_COUNT_LOAD,
    S_COUNT_CHECK,
    S_LINK_PLACE,
    S_LINK_REMOVE,
    S_LINK_MODIFY,
    S_COUNT_WRITE,
    S_ROOT_LINK,
    S_NODE_READ,
    S_RELEASE_CHECK,
    S_ROOT_REMOVE,
    S_FREE,
    S_DONE
  } state_e;

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_ISSUED,
    ACC_READ
  } access_e;

  // Command
  state_e                       state_q;
  logic        [           1:0] op_q;
  logic        [           2:0] opcode_q;
  logic        [     LEN_W-1:0] len_q;
  logic        [      NH_W-1:0] nh_q;
  logic        [ROOT_KEY_W-1:0] root_key_q;
  logic        [LINK_KEY_W-1:0] link_key_q;
  status_e                      status_q;
  logic                         found_q;
  logic                         created_q;
  logic                         bad_command;
  logic                         link_insert;
  logic                         link_delete;

  // Root entry, QL1 node and link counts
  root_data_t                   root_q;
  logic        [ NODE_BM_W-1:0] node_bm_q;
  count_word_t                  counts_q;
  count_word_t                  counts_updated;
  logic        [    SLOT_W-1:0] slot_q;
  logic                         slot_new_q;
  logic                         count_last_q;
  logic                         node_empty;
  logic                         immediate_q;

  // Slot choice
  logic                         slot_match;
  logic        [    SLOT_W-1:0] slot_match_index;
  logic                         slot_free;
  logic        [    SLOT_W-1:0] slot_start;
  logic        [    SLOT_W-1:0] slot_free_index;

  // QL1 slot accesses
  access_e                      access_q;
  logic                         port_req_q;
  logic                         write_q;
  logic                         want_access;
  logic                         want_write;
  logic                         taken;
  logic                         returned;
  logic                         access_done;
  logic        [ NODE_BM_W-1:0] read_bm;

  // Count RAM
  logic                         count_read;
  logic                         count_write;
  logic                         count_en_q;
  logic                         count_write_q;
  logic        [QL1_ADDR_W-1:0] count_addr_q;
  count_word_t                  count_wdata_q;
  count_word_t                  count_rdata;

  // Bank, allocation and free requests
  logic                         root_req_q;
  logic        [           1:0] root_opcode_q;
  logic                         root_want;
  logic        [           1:0] root_want_opcode;
  logic                         root_finish;
  logic                         link_req_q;
  logic        [           1:0] link_opcode_q;
  logic                         link_want;
  logic        [           1:0] link_want_opcode;
  logic                         link_finish;

  logic                         alloc_req_q;
  logic                         free_req_q;

  assign bad_command = op.op == op.ROOT_LINK && (op.len < LEN_W'(LINK_FIRST_LEN)
      || op.len > LEN_W'(LINK_LAST_LEN) || !(op.opcode inside {OP_INSERT, OP_DELETE, OP_MODIFY}));
  assign link_insert = op_q == op.ROOT_LINK && opcode_q == OP_INSERT;
  assign link_delete = op_q == op.ROOT_LINK && opcode_q == OP_DELETE;

  // Answer
  assign op.done = state_q == S_DONE;
  assign op.status = status_q;
  assign op.found = found_q;
  assign op.created = created_q;
  assign op.ql1_ptr = root_q.ql1_ptr;

  // Bank ports
  assign root_bank_op.req = root_req_q;
  assign root_bank_op.op = root_opcode_q;
  assign root_bank_op.bank = '0;
  assign root_bank_op.key = root_key_q;
  assign root_bank_op.data = root_q;

  assign link_bank_op.req = link_req_q;
  assign link_bank_op.op = link_opcode_q;
  assign link_bank_op.bank = slot_q;
  assign link_bank_op.key = link_key_q;
  assign link_bank_op.data = nh_q;

  assign root_finish = pipe.advance && root_req_q && root_bank_op.done;
  assign link_finish = pipe.advance && link_req_q && link_bank_op.done;

  // Allocator port, QL1 nodes only
  assign alloc.alloc_req = alloc_req_q;
  assign alloc.alloc_ram = RAM_QL1;
  assign alloc.alloc_class = '0;
  assign alloc.alloc_reserve = 1'b0;
  assign alloc.free_req = free_req_q;
  assign alloc.free_immediate = immediate_q;
  assign alloc.free_ram = RAM_QL1;
  assign alloc.free_class = '0;
  assign alloc.free_addr = RES_PTR_W'(root_q.ql1_ptr);

  // QL1 port. The only node the unit writes is an empty one.
  assign ql1_port.req = port_req_q;
  assign ql1_port.write = write_q;
  assign ql1_port.addr = QL1_ADDR_W'(root_q.ql1_ptr);
  assign ql1_port.wdata = '0;

  assign taken = pipe.advance && ql1_port.slot && port_req_q;
  assign returned = pipe.advance && ql1_port.rvalid;
  assign access_done = (access_q == ACC_ISSUED && taken && write_q)
      || (access_q == ACC_READ && returned);

  // Internal, external and hash bitmaps of the node read
  assign read_bm = ql1_port.rdata[CHILD_PTR_W+RES_PTR_W+:NODE_BM_W];

  assign want_access = state_q == S_NODE_WRITE || state_q == S_NODE_READ;
  assign want_write = state_q == S_NODE_WRITE;

  // Free slots are searched from a start that the /32 picks. With a fixed
  // start every /32 with one long length would put it in link bank 0.
  always_comb begin
    slot_start = '0;
    for (int i = 0; i < ROOT_KEY_W / SLOT_W; i++) begin
      slot_start = slot_start ^ root_key_q[i*SLOT_W+:SLOT_W];
    end
  end

  // Link slot of the length, and the first free one from the start
  always_comb begin
    slot_match = 1'b0;
    slot_match_index = '0;
    slot_free = 1'b0;
    slot_free_index = '0;
    for (int slot = LINK_SLOTS - 1; slot >= 0; slot--) begin
      if (root_q.link_len[slot] == len_q) begin
        slot_match = 1'b1;
        slot_match_index = SLOT_W'(slot);
      end
    end
    for (int offset = LINK_SLOTS - 1; offset >= 0; offset--) begin
      if (root_q.link_len[slot_start+SLOT_W'(offset)] == '0) begin
        slot_free = 1'b1;
        slot_free_index = slot_start + SLOT_W'(offset);
      end
    end
  end

  assign node_empty = node_bm_q == '0 && counts_q == '0;

  // Count of the slot one up or one down
  always_comb begin
    counts_updated = counts_q;
    for (int slot = 0; slot < LINK_SLOTS; slot++) begin
      if (slot_q == SLOT_W'(slot)) begin
        counts_updated[slot] = link_insert ? counts_q[slot] + COUNT_W'(1)
                                           : counts_q[slot] - COUNT_W'(1);
      end
    end
  end

  // Count RAM. A link command reads its word while the link bank searches,
  // creation clears the word once the node is written, and the command writes
  // the changed count after its bank entry. The RAM is private, so none of
  // this waits for the fence.
  assign count_read  = state_q == S_SLOT_PICK || state_q == S_COUNT_READ;
  assign count_write = (state_q == S_NODE_WRITE && access_done) || state_q == S_COUNT_WRITE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_en_q    <= 1'b0;
      count_write_q <= 1'b0;
    end else begin
      count_en_q    <= pipe.advance && (count_read || count_write);
      count_write_q <= count_write;
    end
    count_addr_q  <= QL1_ADDR_W'(root_q.ql1_ptr);
    count_wdata_q <= state_q == S_COUNT_WRITE ? counts_updated : '0;
  end

  plm_ram #(
      .DEPTH(QL1_DEPTH),
      .WIDTH(COUNT_WORD_W)
  ) u_count_ram (
      .clk  (clk),
      .rst_n  (rst_n),
      .advance_next(pipe.output_ready),
      .en   (count_en_q),
      .write(count_write_q),
      .addr (count_addr_q),
      .wdata(count_wdata_q),
      .rdata(count_rdata)
  );

  // Bank op of the current state
  always_comb begin
    root_want        = 1'b0;
    root_want_opcode = root_bank_op.BANK_FIND;
    link_want        = 1'b0;
    link_want_opcode = link_bank_op.BANK_FIND;
    unique case (state_q)
      S_ROOT_FIND: root_want = 1'b1;
      S_ROOT_PLACE: begin
        root_want        = 1'b1;
        root_want_opcode = root_bank_op.BANK_PLACE;
      end
      S_ROOT_LINK: begin
        root_want        = 1'b1;
        root_want_opcode = root_bank_op.BANK_MODIFY;
      end
      S_ROOT_REMOVE: begin
        root_want        = 1'b1;
        root_want_opcode = root_bank_op.BANK_REMOVE;
      end
      S_LINK_FIND: link_want = 1'b1;
      S_LINK_PLACE: begin
        link_want        = 1'b1;
        link_want_opcode = link_bank_op.BANK_PLACE;
      end
      S_LINK_REMOVE: begin
        link_want        = 1'b1;
        link_want_opcode = link_bank_op.BANK_REMOVE;
      end
      S_LINK_MODIFY: begin
        link_want        = 1'b1;
        link_want_opcode = link_bank_op.BANK_MODIFY;
      end
      default:     ;
    endcase
  end

  // QL1 accesses, one at a time. The write waits for the command fence.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q   <= ACC_IDLE;
      port_req_q <= 1'b0;
      write_q    <= 1'b0;
    end else if (pipe.advance) begin
      unique case (access_q)
        ACC_IDLE: begin
          if (want_access && (!want_write || fence_reached)) begin
            access_q   <= ACC_ISSUED;
            port_req_q <= 1'b1;
            write_q    <= want_write;
          end
        end
        ACC_ISSUED: begin
          if (taken) begin
            access_q   <= write_q ? ACC_IDLE : ACC_READ;
            port_req_q <= 1'b0;
          end
        end
        default: begin
          if (returned) access_q <= ACC_IDLE;
        end
      endcase
    end
  end

  // Bank requests are held until done. Everything but a find waits for the fence.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_req_q    <= 1'b0;
      root_opcode_q <= root_bank_op.BANK_FIND;
      link_req_q    <= 1'b0;
      link_opcode_q <= link_bank_op.BANK_FIND;
    end else if (pipe.advance) begin
      if (!root_req_q) begin
        if (root_want && (root_want_opcode == root_bank_op.BANK_FIND || fence_reached)) begin
          root_req_q    <= 1'b1;
          root_opcode_q <= root_want_opcode;
        end
      end else if (root_bank_op.done) begin
        root_req_q <= 1'b0;
      end

      if (!link_req_q) begin
        if (link_want && (link_want_opcode == link_bank_op.BANK_FIND || fence_reached)) begin
          link_req_q    <= 1'b1;
          link_opcode_q <= link_want_opcode;
        end
      end else if (link_bank_op.done) begin
        link_req_q <= 1'b0;
      end
    end
  end

  // Command state machine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      op_q        <= '0;
      opcode_q    <= '0;
      status_q    <= ST_OK;
      found_q     <= 1'b0;
      created_q   <= 1'b0;
      root_q      <= '0;
      node_bm_q   <= '0;
      counts_q    <= '0;
      immediate_q <= 1'b0;
      alloc_req_q <= 1'b0;
      free_req_q  <= 1'b0;
    end else if (pipe.advance) begin
      unique case (state_q)
        S_IDLE: begin
          if (op.req) begin
            op_q       <= op.op;
            opcode_q   <= op.opcode;
            len_q      <= op.len;
            nh_q       <= op.nh;
            root_key_q <= op.key[KEY_W-1-:ROOT_KEY_W];
            link_key_q <= {key_mask(op.key, int'(op.len)), op.len};
            status_q   <= ST_OK;
            found_q    <= 1'b0;
            created_q  <= 1'b0;
            if (bad_command) begin
              status_q <= ST_BAD_CMD;
              state_q  <= S_DONE;
            end else begin
              state_q <= S_ROOT_FIND;
            end
          end
        end

        S_ROOT_FIND: begin
          if (root_finish) begin
            found_q <= root_bank_op.found;
            root_q  <= root_bank_op.found ? root_data_t'(root_bank_op.found_data) : '0;
            unique case (op_q)
              op.ROOT_ENSURE: state_q <= root_bank_op.found ? S_DONE : S_NODE_ALLOC;
              op.ROOT_RELEASE: state_q <= root_bank_op.found ? S_COUNT_READ : S_DONE;
              op.ROOT_LINK: begin
                if (root_bank_op.found) begin
                  state_q <= S_SLOT_PICK;
                end else if (opcode_q == OP_INSERT) begin
                  state_q <= S_NODE_ALLOC;
                end else begin
                  status_q <= ST_NOT_FOUND;
                  state_q  <= S_DONE;
                end
              end
              default: state_q <= S_DONE;
            endcase
          end
        end

        // Root entry creation. The allocation waits until hold-back has
        // drained, so that its answer never depends on lookup traffic.
        S_NODE_ALLOC: begin
          if (!alloc_req_q) begin
            alloc_req_q <= alloc.holdback_empty;
          end else if (alloc.alloc_done) begin
            alloc_req_q <= 1'b0;
            if (!alloc.alloc_ok) begin
              status_q <= ST_NO_SPACE;
              state_q  <= S_DONE;
            end else begin
              root_q.ql1_ptr <= CHILD_PTR_W'(alloc.alloc_addr);
              node_bm_q      <= '0;
              counts_q       <= '0;
              state_q        <= S_NODE_WRITE;
            end
          end
        end

        S_NODE_WRITE: begin
          if (access_done) state_q <= S_ROOT_PLACE;
        end

        // Publish write of the new root entry
        S_ROOT_PLACE: begin
          if (root_finish) begin
            if (root_bank_op.full) begin
              status_q    <= ST_BANK_FULL;
              immediate_q <= 1'b1;
              state_q     <= S_FREE;
            end else begin
              created_q <= 1'b1;
              state_q   <= op_q == op.ROOT_LINK ? S_SLOT_PICK : S_DONE;
            end
          end
        end

        // Link command
        S_SLOT_PICK: begin
          slot_new_q <= !slot_match;
          slot_q     <= slot_match ? slot_match_index : slot_free_index;
          if (opcode_q == OP_INSERT && !slot_match && !slot_free) begin
            status_q <= ST_LINK_FULL;
            state_q  <= created_q ? S_RELEASE_CHECK : S_DONE;
          end else if (opcode_q != OP_INSERT && !slot_match) begin
            status_q <= ST_NOT_FOUND;
            state_q  <= S_DONE;
          end else begin
            state_q <= opcode_q == OP_MODIFY ? S_LINK_MODIFY : S_LINK_FIND;
          end
        end

        S_LINK_FIND: begin
          if (link_finish) begin
            if (link_bank_op.found == link_insert) begin
              status_q <= link_insert ? ST_EXISTS : ST_NOT_FOUND;
              state_q  <= created_q ? S_RELEASE_CHECK : S_DONE;
            end else begin
              state_q <= S_COUNT_LOAD;
            end
          end
        end

        S_COUNT_READ: state_q <= S_COUNT_LOAD;

        // Read data is good once no count read is in flight
        S_COUNT_LOAD: begin
          if (!count_en_q) begin
            counts_q <= count_rdata;
            state_q  <= op_q == op.ROOT_RELEASE ? S_NODE_READ : S_COUNT_CHECK;
          end
        end

        S_COUNT_CHECK: begin
          count_last_q <= counts_q[slot_q] == COUNT_W'(1);
          if (link_insert) begin
            state_q <= S_LINK_PLACE;
          end else if (counts_q[slot_q] == COUNT_W'(1)) begin
            // The last prefix of its length leaves the root entry first
            root_q.link_len[slot_q] <= '0;
            state_q <= S_ROOT_LINK;
          end else begin
            state_q <= S_LINK_REMOVE;
          end
        end

        S_LINK_PLACE: begin
          if (link_finish) begin
            if (link_bank_op.full) begin
              status_q <= ST_BANK_FULL;
              state_q  <= created_q ? S_RELEASE_CHECK : S_DONE;
            end else begin
              state_q <= S_COUNT_WRITE;
            end
          end
        end

        S_LINK_REMOVE: begin
          if (link_finish) state_q <= S_COUNT_WRITE;
        end

        S_LINK_MODIFY: begin
          if (link_finish) begin
            if (!link_bank_op.found) status_q <= ST_NOT_FOUND;
            state_q <= S_DONE;
          end
        end

        // A new length enters the root entry last
        S_COUNT_WRITE: begin
          counts_q <= counts_updated;
          if (link_insert && slot_new_q) begin
            root_q.link_len[slot_q] <= len_q;
            state_q <= S_ROOT_LINK;
          end else if (link_delete && count_last_q) begin
            state_q <= S_NODE_READ;
          end else begin
            state_q <= S_DONE;
          end
        end

        S_ROOT_LINK: begin
          if (root_finish) state_q <= link_insert ? S_DONE : S_LINK_REMOVE;
        end

        S_NODE_READ: begin
          if (access_done) begin
            node_bm_q <= read_bm;
            state_q   <= S_RELEASE_CHECK;
          end
        end

        // Root entry and QL1 node leave together, the node through hold-back
        S_RELEASE_CHECK: begin
          immediate_q <= 1'b0;
          state_q     <= node_empty ? S_ROOT_REMOVE : S_DONE;
        end

        S_ROOT_REMOVE: begin
          if (root_finish) state_q <= S_FREE;
        end

        S_FREE: begin
          if (!free_req_q) begin
            free_req_q <= 1'b1;
          end else if (alloc.free_ack) begin
            free_req_q <= 1'b0;
            state_q    <= S_DONE;
          end
        end

        S_DONE: state_q <= S_IDLE;

        default: state_q <= S_IDLE;
      endcase
    end
  end

endmodule
