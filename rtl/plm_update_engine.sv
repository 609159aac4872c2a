// Update engine front. It takes one route command at a time, sorts it by
// family and length, and hands it to the expansion unit, the bank units, the
// root unit or the trie path unit, which it serves with the RAM, allocator
// and bank handshakes. The first write of a command waits at the command
// fence until every lookup that could have seen the previous command has
// retired, and a command completes only after its last visible write.
module plm_update_engine
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    parameter int unsigned PL1_DEPTH = 30720,
    parameter int unsigned PL2_DEPTH = 157696,
    parameter int unsigned RESULT_DEPTH = 288768,
    parameter int unsigned PL3_DEPTH = 16384,
    parameter int unsigned PL4_DEPTH = 32768,
    parameter int unsigned QL1_DEPTH = 32768,
    parameter int unsigned QL2_DEPTH = 49152,
    parameter int unsigned QL3_DEPTH = 65536,
    parameter int unsigned QL4_DEPTH = 98304
) (
    input  logic                  clk,
    input  logic                  rst_n,
           plm_pipe_if.engine     pipe,
    input  logic                  cmd_valid,
    output logic                  cmd_ready,
    input  cmd_t                  cmd,
    output logic                  cpl_valid,
    input  logic                  cpl_ready,
    output cpl_t                  cpl,
           plm_mem_if.master      root_port,
           plm_mem_if.master      pl1_port,
           plm_mem_if.master      pl2_port,
           plm_mem_if.master      result_port,
           plm_mem_if.master      pl3_port,
           plm_mem_if.master      pl4_port,
           plm_mem_if.master      ql1_port,
           plm_mem_if.master      ql2_port,
           plm_mem_if.master      ql3_port,
           plm_mem_if.master      ql4_port,
           plm_alloc_if.engine    alloc,
           plm_short_op_if.engine short_op,
           plm_bank_op_if.engine  bank_op,
           plm_bank_op_if.engine  v6_bank_op,
           plm_root_op_if.engine  root_op,
    output logic                  fence_reached,
    input  logic                  short_sweep_busy,
    input  logic                  bank_sweep_busy
);

  localparam int unsigned ACCESS_RAMS = DS_POOLS + 1;
  localparam int unsigned V4_BANK_W = $clog2(V4_BANKS);
  localparam int unsigned V6_BANK_W = $clog2(V6_BANKS);
  localparam int unsigned FIRST_TRIE_LEN = SEG_BITS + 1;
  localparam int unsigned FIRST_LINK_LEN = LINK_FIRST_LEN;

  localparam logic [1:0] BANK_FIND = 2'd0;
  localparam logic [1:0] BANK_MODIFY = 2'd3;

  typedef enum logic [3:0] {
    E_IDLE,
    E_SHORT,
    E_ROOT,
    E_BANK_MODIFY,
    E_PATH,
    E_PATH_WAIT,
    E_RELEASE,
    E_COMPLETE
  } state_e;

  // Command and completion
  cmd_t                        cmd_q;
  logic                        cmd_held_q;
  logic                        cpl_valid_q;
  cpl_t                        cpl_q;

  logic     [             2:0] opcode_q;
  logic                        family_q;
  logic                        v6_q;
  logic                        part2_q;
  logic                        long_q;
  logic     [       LEN_W-1:0] len_q;
  logic     [       KEY_W-1:0] key_q;
  logic     [        NH_W-1:0] nh_q;
  logic     [   CMD_TAG_W-1:0] tag_q;
  status_e                     status_q;
  state_e                      state_q;

  // Fence and initialization
  logic     [       SEQ_W-1:0] fence_q;
  logic                        fence_reached_q;
  logic                        sweep_busy;

  // Decode
  logic                        decode_v6;
  logic                        decode_bad;
  logic                        decode_long;
  logic                        decode_part2;

  // Root unit
  logic                        root_req_q;
  logic     [             1:0] root_opcode_q;
  logic                        root_finish;
  logic                        created_q;
  logic     [ CHILD_PTR_W-1:0] ql1_ptr_q;

  // Trie path unit
  logic                        path_finish;
  status_e                     path_status;
  logic                        path_ql1_empty;
  logic                        want_valid;
  logic     [ ACCESS_RAMS-1:0] want_ram;
  logic                        want_write;
  logic     [   RES_PTR_W-1:0] want_addr;
  logic     [      NODE_W-1:0] want_wdata;
  logic                        access_done;
  logic     [      NODE_W-1:0] mem_rdata;
  logic                        path_alloc_want;
  logic     [  RAM_CODE_W-1:0] path_alloc_ram;
  logic     [     CLASS_W-1:0] path_alloc_class;
  logic                        path_alloc_reserve;
  logic                        path_free_want;
  logic                        path_free_immediate;
  logic     [  RAM_CODE_W-1:0] path_free_ram;
  logic     [     CLASS_W-1:0] path_free_class;
  logic     [   RES_PTR_W-1:0] path_free_addr;
  logic                        path_bank_want;
  logic     [             1:0] path_bank_opcode;

  // Sub-unit requests
  logic                        short_req_q;
  logic                        bank_req_q;
  logic     [             1:0] bank_opcode_q;
  logic                        bank_want;
  logic     [             1:0] bank_want_opcode;
  logic                        bank_done;
  logic                        bank_found;
  logic                        bank_full;
  logic                        bank_finish;
  logic                        alloc_req_q;
  logic     [  RAM_CODE_W-1:0] alloc_ram_q;
  logic     [     CLASS_W-1:0] alloc_class_q;
  logic                        alloc_reserve_q;
  logic                        alloc_finish;
  logic                        free_req_q;
  logic                        free_immediate_q;
  logic     [  RAM_CODE_W-1:0] free_ram_q;
  logic     [     CLASS_W-1:0] free_class_q;
  logic     [   RES_PTR_W-1:0] free_addr_q;
  logic                        free_finish;

  // Decode
  assign decode_v6 = DUAL_STACK && cmd_q.family == 1'(FAMILY_V6);
  assign decode_bad = !(cmd_q.opcode inside {OP_INSERT, OP_DELETE, OP_MODIFY})
      || (cmd_q.family == 1'(FAMILY_V6) && !DUAL_STACK)
      || cmd_q.len > LEN_W'(decode_v6 ? KEY_W : V4_KEY_W);
  assign decode_long = decode_v6 ? cmd_q.len >= LEN_W'(V6_BANK_FIRST_LEN)
      : cmd_q.len >= LEN_W'(V4_BANK_FIRST_LEN);
  assign decode_part2 = decode_v6 && cmd_q.len > LEN_W'(PART2_BASE_LEN);

  // Stream ports, quiet from the first cycle of reset
  assign cmd_ready = rst_n && state_q == E_IDLE && !cmd_held_q && !cpl_valid_q && !pipe.init_busy;
  assign cpl_valid = rst_n && cpl_valid_q;
  assign cpl = cpl_q;
  assign pipe.init_next = sweep_busy || short_sweep_busy || bank_sweep_busy;
  assign fence_reached = fence_reached_q;

  // Expansion unit
  assign short_op.req = short_req_q;
  assign short_op.cmd = '{
          opcode: opcode_q,
          family: family_q,
          len: len_q,
          prefix: key_q,
          nh: nh_q,
          tag: tag_q
      };

  // Bank units, IPv4 and IPv6 groups
  assign bank_op.req = bank_req_q && !v6_q;
  assign bank_op.op = bank_opcode_q;
  assign bank_op.bank = V4_BANK_W'(len_q - LEN_W'(V4_BANK_FIRST_LEN));
  assign bank_op.key = key_q[KEY_W-1-:V4_KEY_W];
  assign bank_op.data = nh_q;

  assign v6_bank_op.req = DUAL_STACK && bank_req_q && v6_q;
  assign v6_bank_op.op = bank_opcode_q;
  assign v6_bank_op.bank = V6_BANK_W'(len_q - LEN_W'(V6_BANK_FIRST_LEN));
  assign v6_bank_op.key = key_q[KEY_W-1-:V6_BANK_KEY_W];
  assign v6_bank_op.data = nh_q;

  assign bank_done = DUAL_STACK && v6_q ? v6_bank_op.done : bank_op.done;
  assign bank_found = DUAL_STACK && v6_q ? v6_bank_op.found : bank_op.found;
  assign bank_full = DUAL_STACK && v6_q ? v6_bank_op.full : bank_op.full;
  assign bank_finish = pipe.advance && bank_req_q && bank_done;

  // Root unit
  assign root_op.req = DUAL_STACK && root_req_q;
  assign root_op.op = root_opcode_q;
  assign root_op.opcode = opcode_q;
  assign root_op.key = key_q;
  assign root_op.len = len_q;
  assign root_op.nh = nh_q;
  assign root_finish = DUAL_STACK && pipe.advance && root_req_q && root_op.done;

  // Allocator
  assign alloc.alloc_req = alloc_req_q;
  assign alloc.alloc_ram = alloc_ram_q;
  assign alloc.alloc_class = alloc_class_q;
  assign alloc.alloc_reserve = alloc_reserve_q;
  assign alloc.free_req = free_req_q;
  assign alloc.free_immediate = free_immediate_q;
  assign alloc.free_ram = free_ram_q;
  assign alloc.free_class = free_class_q;
  assign alloc.free_addr = free_addr_q;
  assign alloc_finish = pipe.advance && alloc_req_q && alloc.alloc_done;
  assign free_finish = pipe.advance && free_req_q && alloc.free_ack;

  // Bank requests, FIND ahead of the fence, everything else behind it
  assign bank_want = state_q == E_BANK_MODIFY || path_bank_want;
  assign bank_want_opcode = state_q == E_BANK_MODIFY ? BANK_MODIFY : path_bank_opcode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_req_q    <= 1'b0;
      bank_opcode_q <= BANK_FIND;
    end else if (pipe.advance) begin
      if (!bank_req_q) begin
        if (bank_want && (bank_want_opcode == BANK_FIND || fence_reached_q)) begin
          bank_req_q    <= 1'b1;
          bank_opcode_q <= bank_want_opcode;
        end
      end else if (bank_done) begin
        bank_req_q <= 1'b0;
      end
    end
  end

  // Allocations wait until the blocks freed by earlier commands have left
  // hold-back, so that the allocator sees the same order of requests, and
  // gives the same answers, whatever the lookup traffic.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_req_q      <= 1'b0;
      alloc_ram_q      <= '0;
      alloc_class_q    <= '0;
      alloc_reserve_q  <= 1'b0;
      free_req_q       <= 1'b0;
      free_immediate_q <= 1'b0;
      free_ram_q       <= '0;
      free_class_q     <= '0;
      free_addr_q      <= '0;
    end else if (pipe.advance) begin
      if (!alloc_req_q) begin
        if (path_alloc_want) begin
          alloc_req_q     <= alloc.holdback_empty;
          alloc_ram_q     <= path_alloc_ram;
          alloc_class_q   <= path_alloc_class;
          alloc_reserve_q <= path_alloc_reserve;
        end
      end else if (alloc.alloc_done) begin
        alloc_req_q <= 1'b0;
      end

      if (!free_req_q) begin
        if (path_free_want) begin
          free_req_q       <= 1'b1;
          free_immediate_q <= path_free_immediate;
          free_ram_q       <= path_free_ram;
          free_class_q     <= path_free_class;
          free_addr_q      <= path_free_addr;
        end
      end else if (alloc.free_ack) begin
        free_req_q <= 1'b0;
      end
    end
  end

  // Command state machine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= E_IDLE;
      status_q      <= ST_OK;
      short_req_q   <= 1'b0;
      root_req_q    <= 1'b0;
      root_opcode_q <= root_op.ROOT_FIND;
      created_q     <= 1'b0;
    end else if (pipe.advance) begin
      unique case (state_q)
        E_IDLE: begin
          if (cmd_held_q) begin
            opcode_q  <= cmd_q.opcode;
            family_q  <= cmd_q.family;
            v6_q      <= decode_v6;
            part2_q   <= decode_part2;
            long_q    <= decode_long;
            len_q     <= cmd_q.len;
            key_q     <= key_mask(cmd_q.prefix, int'(cmd_q.len));
            nh_q      <= cmd_q.nh;
            tag_q     <= cmd_q.tag;
            status_q  <= ST_OK;
            created_q <= 1'b0;
            ql1_ptr_q <= '0;
            if (decode_bad) begin
              status_q <= ST_BAD_CMD;
              state_q  <= E_COMPLETE;
            end else if (cmd_q.len < LEN_W'(FIRST_TRIE_LEN)) begin
              state_q <= E_SHORT;
            end else if (decode_v6 && cmd_q.len >= LEN_W'(FIRST_LINK_LEN)) begin
              root_opcode_q <= root_op.ROOT_LINK;
              state_q       <= E_ROOT;
            end else if (decode_part2) begin
              root_opcode_q <= cmd_q.opcode == OP_INSERT ? root_op.ROOT_ENSURE : root_op.ROOT_FIND;
              state_q       <= E_ROOT;
            end else if (decode_long && cmd_q.opcode == OP_MODIFY) begin
              state_q <= E_BANK_MODIFY;
            end else begin
              state_q <= E_PATH;
            end
          end
        end

        // Whole command handed over
        E_SHORT: begin
          if (!short_req_q) begin
            short_req_q <= fence_reached_q;
          end else if (short_op.done) begin
            short_req_q <= 1'b0;
            status_q    <= short_op.status;
            state_q     <= E_COMPLETE;
          end
        end

        // Root entry found or ensured ahead of a part-two change, or a whole
        // link command. The root unit waits for the fence itself.
        E_ROOT: begin
          if (!root_req_q) begin
            root_req_q <= 1'b1;
          end else if (root_finish) begin
            root_req_q <= 1'b0;
            created_q  <= root_op.created;
            ql1_ptr_q  <= root_op.ql1_ptr;
            if (root_opcode_q == root_op.ROOT_LINK) begin
              status_q <= root_op.status;
              state_q  <= E_COMPLETE;
            end else if (root_opcode_q == root_op.ROOT_ENSURE && root_op.status != ST_OK) begin
              status_q <= root_op.status;
              state_q  <= E_COMPLETE;
            end else if (root_opcode_q == root_op.ROOT_FIND && !root_op.found) begin
              status_q <= ST_NOT_FOUND;
              state_q  <= E_COMPLETE;
            end else if (long_q && opcode_q == OP_MODIFY) begin
              state_q <= E_BANK_MODIFY;
            end else begin
              state_q <= E_PATH;
            end
          end
        end

        E_BANK_MODIFY: begin
          if (bank_finish) begin
            status_q <= bank_found ? ST_OK : ST_NOT_FOUND;
            state_q  <= E_COMPLETE;
          end
        end

        E_PATH: state_q <= E_PATH_WAIT;

        // A delete that empties the QL1 node, and a failed insert that
        // created the root entry, release the entry again
        E_PATH_WAIT: begin
          if (path_finish) begin
            status_q <= path_status;
            if (part2_q && (opcode_q == OP_DELETE && path_status == ST_OK && path_ql1_empty
                            || created_q && path_status != ST_OK)) begin
              root_opcode_q <= root_op.ROOT_RELEASE;
              state_q       <= E_RELEASE;
            end else begin
              state_q <= E_COMPLETE;
            end
          end
        end

        E_RELEASE: begin
          if (!root_req_q) begin
            root_req_q <= 1'b1;
          end else if (root_finish) begin
            root_req_q <= 1'b0;
            state_q    <= E_COMPLETE;
          end
        end

        E_COMPLETE: begin
          state_q <= E_IDLE;
        end

        default: state_q <= E_IDLE;
      endcase
    end
  end

  // Fence, latched every cycle so that a long idle time cannot wrap it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_q         <= '0;
      fence_reached_q <= 1'b1;
    end else if (pipe.advance && state_q == E_COMPLETE) begin
      fence_q         <= pipe.accept_count;
      fence_reached_q <= 1'b0;
    end else if (!fence_reached_q && !(pipe.retire_count - fence_q >= SEQ_W'(128))) begin
      fence_reached_q <= 1'b1;
    end
  end

  // Stream handshakes take effect in any cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_held_q  <= 1'b0;
      cpl_valid_q <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) cmd_held_q <= 1'b1;
      else if (pipe.advance && state_q == E_IDLE) cmd_held_q <= 1'b0;
      if (pipe.advance && state_q == E_COMPLETE) cpl_valid_q <= 1'b1;
      else if (cpl_ready) cpl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) cmd_q <= cmd;
    if (pipe.advance && state_q == E_COMPLETE) cpl_q <= '{status: status_q, tag: tag_q};
  end

  plm_update_trie #(
      .DUAL_STACK(DUAL_STACK)
  ) u_trie (
      .clk             (clk),
      .rst_n           (rst_n),
      .advance         (pipe.advance),
      .start           (state_q == E_PATH),
      .start_opcode    (opcode_q),
      .start_family    (family_q),
      .start_len       (len_q),
      .start_key       (key_q),
      .start_nh        (nh_q),
      .start_ql1_ptr   (ql1_ptr_q),
      .finish          (path_finish),
      .finish_status   (path_status),
      .finish_ql1_empty(path_ql1_empty),
      .want_valid      (want_valid),
      .want_ram        (want_ram),
      .want_write      (want_write),
      .want_addr       (want_addr),
      .want_wdata      (want_wdata),
      .access_done     (access_done),
      .mem_rdata       (mem_rdata),
      .alloc_want      (path_alloc_want),
      .alloc_ram       (path_alloc_ram),
      .alloc_class     (path_alloc_class),
      .alloc_reserve   (path_alloc_reserve),
      .alloc_finish    (alloc_finish),
      .alloc_ok        (alloc.alloc_ok),
      .alloc_addr      (alloc.alloc_addr),
      .free_want       (path_free_want),
      .free_immediate  (path_free_immediate),
      .free_ram        (path_free_ram),
      .free_class      (path_free_class),
      .free_addr       (path_free_addr),
      .free_finish     (free_finish),
      .bank_want       (path_bank_want),
      .bank_opcode     (path_bank_opcode),
      .bank_finish     (bank_finish),
      .bank_found      (bank_found),
      .bank_full       (bank_full)
  );

  plm_update_access #(
      .DUAL_STACK  (DUAL_STACK),
      .PL1_DEPTH   (PL1_DEPTH),
      .PL2_DEPTH   (PL2_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH),
      .PL3_DEPTH   (PL3_DEPTH),
      .PL4_DEPTH   (PL4_DEPTH),
      .QL1_DEPTH   (QL1_DEPTH),
      .QL2_DEPTH   (QL2_DEPTH),
      .QL3_DEPTH   (QL3_DEPTH),
      .QL4_DEPTH   (QL4_DEPTH)
  ) u_access (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (pipe.advance),
      .fence_reached(fence_reached_q),
      .want_valid   (want_valid),
      .want_ram     (want_ram),
      .want_write   (want_write),
      .want_addr    (want_addr),
      .want_wdata   (want_wdata),
      .done         (access_done),
      .rdata        (mem_rdata),
      .sweep_busy   (sweep_busy),
      .root_port    (root_port),
      .pl1_port     (pl1_port),
      .pl2_port     (pl2_port),
      .result_port  (result_port),
      .pl3_port     (pl3_port),
      .pl4_port     (pl4_port),
      .ql1_port     (ql1_port),
      .ql2_port     (ql2_port),
      .ql3_port     (ql3_port),
      .ql4_port     (ql4_port)
  );

endmodule
