// Assertions for plm_update_root
module plm_update_root_check
  import plm_pkg::*;
#(
    parameter int unsigned QL1_ADDR_W = 15,
    parameter int unsigned COUNT_W = 12,
    parameter int unsigned STATE_W = 5,
    localparam int unsigned QL1_REQ_W = 1 + QL1_ADDR_W + NODE_W,
    localparam int unsigned ANSWER_W = $bits(status_e) + 2 + CHILD_PTR_W
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           advance,
    input logic                                           fence_reached,
    input logic [               STATE_W-1:0]              state,
    input logic                                           op_req,
    input logic                                           op_done,
    input logic [              ANSWER_W-1:0]              op_answer,
    input logic                                           root_req,
    input logic [                       1:0]              root_opcode,
    input logic [ROOT_KEY_W+ROOT_DATA_W-1:0]              root_request,
    input logic [            LINK_SLOTS-1:0][  LEN_W-1:0] root_links,
    input logic [           CHILD_PTR_W-1:0]              root_ql1_ptr,
    input logic                                           root_done,
    input logic                                           link_req,
    input logic [                       1:0]              link_opcode,
    input logic [       LINK_KEY_W+NH_W+1:0]              link_request,
    input logic [            LINK_KEY_W-1:0]              link_key,
    input logic                                           link_done,
    input logic                                           mem_req,
    input logic                                           mem_slot,
    input logic                                           mem_write,
    input logic                                           mem_rvalid,
    input logic [             QL1_REQ_W-1:0]              ql1_request,
    input logic [            QL1_ADDR_W-1:0]              ql1_addr,
    input logic                                           count_en,
    input logic                                           count_write,
    input logic [            QL1_ADDR_W-1:0]              count_addr,
    input logic [            LINK_SLOTS-1:0][COUNT_W-1:0] count_wdata,
    input logic [            LINK_SLOTS-1:0][COUNT_W-1:0] count_rdata,
    input logic                                           alloc_req,
    input logic [            RAM_CODE_W-1:0]              alloc_ram,
    input logic [               CLASS_W-1:0]              alloc_class,
    input logic                                           alloc_reserve,
    input logic                                           alloc_done,
    input logic                                           free_req,
    input logic                                           free_immediate,
    input logic [            RAM_CODE_W-1:0]              free_ram,
    input logic [               CLASS_W-1:0]              free_class,
    input logic [             RES_PTR_W-1:0]              free_addr,
    input logic                                           free_ack,
    input logic                                           holdback_empty
);

  localparam logic [1:0] BANK_FIND = 2'd0;
  localparam logic [1:0] BANK_PLACE = 2'd1;
  localparam logic [1:0] BANK_REMOVE = 2'd2;

  typedef logic [LINK_SLOTS-1:0][COUNT_W-1:0] count_word_t;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Independent count of reads in flight
  logic read_pending_q;
  logic root_req_past_q;
  logic link_req_past_q;
  logic alloc_req_past_q;
  logic holdback_empty_past_q;

  always_ff @(posedge clk) begin
    root_req_past_q       <= root_req;
    link_req_past_q       <= link_req;
    alloc_req_past_q      <= alloc_req;
    holdback_empty_past_q <= holdback_empty;
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (advance) begin
      if (mem_rvalid) read_pending_q <= 1'b0;
      if (mem_slot && mem_req && !mem_write) read_pending_q <= 1'b1;
    end
  end

  // Last count word read or written, the node write that a clear follows,
  // and the last link bank op
  logic                         count_read_q;
  logic        [QL1_ADDR_W-1:0] count_read_addr_q;
  logic                         count_known_q;
  logic        [QL1_ADDR_W-1:0] count_addr_q;
  count_word_t                  count_word_q;
  logic                         node_written_q;
  logic        [QL1_ADDR_W-1:0] node_addr_q;
  logic        [           1:0] last_link_op_q;
  logic        [QL1_ADDR_W-1:0] count_seen_addr;
  count_word_t                  count_word;
  logic                         count_stepped;
  logic                         count_step_up;

  assign count_seen_addr = count_read_q ? count_read_addr_q : count_addr_q;
  assign count_word = count_read_q ? count_rdata : count_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_read_q   <= 1'b0;
      count_known_q  <= 1'b0;
      node_written_q <= 1'b0;
      last_link_op_q <= BANK_FIND;
    end else begin
      count_read_q <= count_en && !count_write;
      if (count_en && !count_write) count_read_addr_q <= count_addr;
      if (count_read_q) begin
        count_known_q <= 1'b1;
        count_addr_q  <= count_read_addr_q;
        count_word_q  <= count_rdata;
      end
      if (count_en && count_write) begin
        count_known_q  <= 1'b1;
        count_addr_q   <= count_addr;
        count_word_q   <= count_wdata;
        node_written_q <= 1'b0;
      end
      if (advance && mem_slot && mem_req && mem_write) begin
        node_written_q <= 1'b1;
        node_addr_q    <= ql1_addr;
      end
      if (advance && link_req && link_done) last_link_op_q <= link_opcode;
    end
  end

  // Exactly one count differs from the word last seen, by one
  always_comb begin
    int unsigned changed;
    changed = 0;
    count_stepped = 1'b0;
    count_step_up = 1'b0;
    for (int slot = 0; slot < LINK_SLOTS; slot++) begin
      if (count_wdata[slot] != count_word[slot]) begin
        changed++;
        if ((COUNT_W + 1)'(count_wdata[slot]) == (COUNT_W + 1)'(count_word[slot]) + 1) begin
          count_stepped = 1'b1;
          count_step_up = 1'b1;
        end
        if ((COUNT_W + 1)'(count_wdata[slot]) + 1 == (COUNT_W + 1)'(count_word[slot])) begin
          count_stepped = 1'b1;
        end
      end
    end
    if (changed != 1) count_stepped = 1'b0;
  end

  // Answer
  a_done_pulse :
  assert property (op_done && advance |=> !op_done);

  a_done_held :
  assert property (op_done && !advance |=> op_done && $stable(op_answer));

  a_done_requested :
  assert property (op_done |-> op_req);

  // Completion comes after the last access and request of the command
  a_done_quiet :
  assert property (op_done |-> !mem_req && !read_pending_q && !root_req && !link_req
      && !alloc_req && !free_req);

  a_frozen :
  assert property (!advance |=> $stable(state));

  // Slot accesses are held until taken, one at a time
  a_ql1_held :
  assert property (mem_req && !mem_slot |=> mem_req && $stable(ql1_request));

  a_read_outstanding :
  assert property (read_pending_q |-> !mem_req);

  a_no_slot_frozen :
  assert property (!advance |-> !mem_slot);

  // One sub-unit request or access at a time
  a_one_request :
  assert property ($onehot0({root_req, link_req, alloc_req, free_req, mem_req || read_pending_q}));

  // Bank requests are held until done
  a_root_held :
  assert property (root_req && !(root_done && advance) |=> root_req && $stable(
      {root_opcode, root_request}
  ));

  a_root_released :
  assert property (root_req && root_done && advance |=> !root_req);

  a_link_held :
  assert property (link_req && !(link_done && advance) |=> link_req && $stable(
      {link_opcode, link_request}
  ));

  a_link_released :
  assert property (link_req && link_done && advance |=> !link_req);

  // A root entry is placed and removed with every link slot free
  a_place_no_links :
  assert property (root_req && root_opcode == BANK_PLACE |-> root_links == '0);

  a_remove_no_links :
  assert property (root_req && root_opcode == BANK_REMOVE |-> root_links == '0);

  // Link keys carry a length above /64 and no address bits past it
  a_link_key :
  assert property (link_req |-> link_key[LEN_W-1:0] >= LEN_W'(LINK_FIRST_LEN)
      && link_key[LEN_W-1:0] <= LEN_W'(KEY_W)
      && key_mask(
      link_key[LINK_KEY_W-1:LEN_W], int'(link_key[LEN_W-1:0])
  ) == link_key[LINK_KEY_W-1:LEN_W]);

  // Nothing visible is written before the command fence
  a_fence_mem :
  assert property (advance && mem_req && mem_slot && mem_write |-> fence_reached);

  a_fence_root :
  assert property (root_req && !root_req_past_q && root_opcode != BANK_FIND |-> fence_reached);

  a_fence_link :
  assert property (link_req && !link_req_past_q && link_opcode != BANK_FIND |-> fence_reached);

  // The count word of a new node is cleared right after the node is written.
  // Any other count write moves one count of the word last read by one, up
  // after a link place and down after a link remove.
  a_count_clear :
  assert property (count_en && count_write && node_written_q |-> count_wdata == '0
      && count_addr == node_addr_q);

  a_count_step :
  assert property (count_en && count_write && !node_written_q |-> (count_known_q || count_read_q)
      && count_addr == count_seen_addr && count_stepped
      && count_step_up == (last_link_op_q == BANK_PLACE)
      && (count_step_up || last_link_op_q == BANK_REMOVE));

  // A root entry leaves only with all four counts of its node at zero
  a_remove_counts_zero :
  assert property (root_req && !root_req_past_q && root_opcode == BANK_REMOVE |-> count_known_q
      && CHILD_PTR_W'(count_addr_q) == root_ql1_ptr && count_word_q == '0);

  // Allocations follow a drained hold-back queue, and only QL1 nodes are
  // taken or given back
  a_alloc_drained :
  assert property (alloc_req && !alloc_req_past_q |-> holdback_empty_past_q);

  a_alloc_held :
  assert property (alloc_req && !(alloc_done && advance) |=> alloc_req && $stable(
      {alloc_ram, alloc_class, alloc_reserve}
  ));

  a_alloc_kind :
  assert property (alloc_req |-> !alloc_reserve && alloc_ram == RAM_QL1 && alloc_class == '0);

  a_free_held :
  assert property (free_req && !(free_ack && advance) |=> free_req && $stable(
      {free_immediate, free_ram, free_class, free_addr}
  ));

  a_free_kind :
  assert property (free_req |-> free_ram == RAM_QL1 && free_class == '0);

endmodule

bind plm_update_root plm_update_root_check #(
    .QL1_ADDR_W(QL1_ADDR_W),
    .COUNT_W   (COUNT_W),
    .STATE_W   ($bits(state_q))
) u_update_root_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .advance       (pipe.advance),
    .fence_reached (fence_reached),
    .state         (state_q),
    .op_req        (op.req),
    .op_done       (op.done),
    .op_answer     ({op.status, op.found, op.created, op.ql1_ptr}),
    .root_req      (root_bank_op.req),
    .root_opcode   (root_bank_op.op),
    .root_request  ({root_bank_op.key, root_bank_op.data}),
    .root_links    (root_bank_op.data[LINK_SLOTS*LEN_W-1:0]),
    .root_ql1_ptr  (root_bank_op.data[LINK_SLOTS*LEN_W+:CHILD_PTR_W]),
    .root_done     (root_bank_op.done),
    .link_req      (link_bank_op.req),
    .link_opcode   (link_bank_op.op),
    .link_request  ({link_bank_op.bank, link_bank_op.key, link_bank_op.data}),
    .link_key      (link_bank_op.key),
    .link_done     (link_bank_op.done),
    .mem_req       (ql1_port.req),
    .mem_slot      (ql1_port.slot),
    .mem_write     (ql1_port.write),
    .mem_rvalid    (ql1_port.rvalid),
    .ql1_request   ({ql1_port.write, ql1_port.addr, ql1_port.wdata}),
    .ql1_addr      (ql1_port.addr),
    .count_en      (count_en_q),
    .count_write   (count_write_q),
    .count_addr    (count_addr_q),
    .count_wdata   (count_wdata_q),
    .count_rdata   (count_rdata),
    .alloc_req     (alloc.alloc_req),
    .alloc_ram     (alloc.alloc_ram),
    .alloc_class   (alloc.alloc_class),
    .alloc_reserve (alloc.alloc_reserve),
    .alloc_done    (alloc.alloc_done),
    .free_req      (alloc.free_req),
    .free_immediate(alloc.free_immediate),
    .free_ram      (alloc.free_ram),
    .free_class    (alloc.free_class),
    .free_addr     (alloc.free_addr),
    .free_ack      (alloc.free_ack),
    .holdback_empty(alloc.holdback_empty)
);
