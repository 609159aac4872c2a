// Buddy allocator for one shared RAM. Each class keeps a doubly linked free
// list through the first word of its free blocks, with the head and its
// successor in registers, so an allocation is answered without a RAM access
// and the list is repaired afterwards through the update slot. Fresh memory is
// taken a whole top-class chunk at a time, which leaves no alignment gap and
// keeps every buddy below the high-water pointer. A released block climbs one
// class per pass while its buddy is free, and one block per class is held back
// in reserve for deletes.
module plm_allocator_pool
  import plm_pkg::*;
#(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned MAX_CLASS = 0,
    parameter int unsigned DATA_W = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned CIDX_W = (MAX_CLASS > 0) ? $clog2(MAX_CLASS + 1) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input  logic              alloc_req,
    input  logic [CIDX_W-1:0] alloc_class,
    input  logic              alloc_reserve,
    output logic              alloc_done,
    output logic              alloc_ok,
    output logic [ADDR_W-1:0] alloc_addr,

    input  logic              release_valid,
    output logic              release_ready,
    input  logic [ADDR_W-1:0] release_addr,
    input  logic [CIDX_W-1:0] release_class,
    input  logic              holdback_pending,
    output logic              settled,

    output logic [ADDR_W:0] high_water,
    output logic [ADDR_W:0] words_used,

    plm_mem_if.master port
);

  localparam int unsigned CLASSES = MAX_CLASS + 1;
  localparam int unsigned CHUNK = 1 << MAX_CLASS;
  localparam int unsigned HW_W = ADDR_W + 1;

  // Free state RAM, eight 4-bit entries {free, class} per word
  localparam int unsigned STATE_PER_WORD = 8;
  localparam int unsigned STATE_SEL_W = 3;
  localparam int unsigned ENTRY_W = 1 + CLASS_W;
  localparam int unsigned STATE_W = STATE_PER_WORD * ENTRY_W;
  localparam int unsigned STATE_DEPTH = (DEPTH + STATE_PER_WORD - 1) / STATE_PER_WORD;
  localparam int unsigned STATE_AW = (STATE_DEPTH > 1) ? $clog2(STATE_DEPTH) : 1;
  localparam int unsigned CURSOR_W = (MAX_CLASS + 2 > 5) ? MAX_CLASS + 2 : 5;

  typedef logic [CIDX_W-1:0] cidx_t;

  // First word of a free block. The head's word is stale, its successor
  // lives in head_next.
  typedef struct packed {
    logic              next_valid;
    logic [ADDR_W-1:0] next;
    logic [ADDR_W-1:0] prev;
  } link_t;

  localparam int unsigned LINK_W = $bits(link_t);

  typedef enum logic [3:0] {
    S_IDLE,
    S_REFRESH,
    S_STATE_CHECK,
    S_UNLINK,
    S_PREV_READ,
    S_PREV_WRITE,
    S_NEXT_READ,
    S_NEXT_WRITE,
    S_PUSH,
    S_PUSH_WAIT
  } state_e;

  if (DEPTH % CHUNK != 0) begin : g_bad_depth
    $error("plm_allocator_pool: DEPTH must be a multiple of the top class size");
  end
  if (LINK_W > DATA_W) begin : g_bad_width
    $error("plm_allocator_pool: free list links do not fit in one word");
  end

  state_e                           state;

  // Free lists
  logic   [CLASSES-1:0]             head_valid;
  logic   [CLASSES-1:0]             next_valid;
  logic   [CLASSES-1:0][ADDR_W-1:0] head;
  logic   [CLASSES-1:0][ADDR_W-1:0] head_next;

  // Release in progress
  logic                             rel_active;
  logic   [ ADDR_W-1:0]             rel_addr;
  cidx_t                            rel_class;
  logic   [ ADDR_W-1:0]             buddy;
  cidx_t                            work_class;
  link_t                            unlinked;
  logic                             alloc_blocked;

  // Slot port
  logic                             mem_req;
  logic                             mem_write;
  logic   [ ADDR_W-1:0]             mem_addr;
  link_t                            mem_link;
  logic                             read_wait;
  logic                             mem_taken;
  logic                             write_done;
  logic                             read_done;
  link_t                            read_link;
  // verilator lint_off UNUSEDSIGNAL
  // A free block keeps its links in the low bits, the rest of the word is don't-care
  logic   [ DATA_W-1:0]             read_word;
  // verilator lint_on UNUSEDSIGNAL

  // Allocation choice
  cidx_t                            want_class;
  logic   [CLASSES-1:0]             usable;
  logic                             found;
  cidx_t                            take_class;
  cidx_t                            split_top;
  logic                             fresh_ok;
  logic   [ ADDR_W-1:0]             block;
  logic                             pending;
  logic                             alloc_go;
  logic                             idle_free;
  logic                             idle_refill;
  logic                             idle_alloc;
  logic                             idle_take;

  // Reserve blocks for deletes, one per class
  logic   [CLASSES-1:0]             reserve_valid;
  logic   [CLASSES-1:0][ADDR_W-1:0] reserve_addr;
  logic                             refill_go;
  cidx_t                            refill_class;
  logic                             idle_merge;
  logic                             idle_push;

  // Free state bookkeeping
  logic                             mark_busy;
  logic                             buddy_free;

  // Occupancy
  logic   [MAX_CLASS:0]             taken_words;
  logic   [MAX_CLASS:0]             returned_words;

  assign port.req = mem_req;
  assign port.write = mem_write;
  assign port.addr = mem_addr;
  assign port.wdata = DATA_W'(mem_link);

  assign mem_taken = advance && port.slot && mem_req;
  assign write_done = mem_taken && mem_write;
  assign read_done = advance && read_wait && port.rvalid;
  assign read_word = port.rdata;
  assign read_link = read_word[LINK_W-1:0];

  assign release_ready = !rel_active;
  assign pending = holdback_pending || rel_active;

  // Nothing left to merge, push, repair, mark or refill
  assign settled = state == S_IDLE && !mark_busy && !rel_active && !refill_go;

  // An empty reserve is refilled whenever memory for it is at hand. The largest
  // class goes first, because a small refill could split the only block that
  // fits a larger one.
  always_comb begin
    refill_go = 1'b0;
    refill_class = '0;
    for (int j = 0; j < CLASSES; j++) begin
      if (!reserve_valid[j] && (fresh_ok || (head_valid >> j) != '0)) begin
        refill_go = 1'b1;
        refill_class = cidx_t'(j);
      end
    end
  end

  // Smallest usable class at or above the request
  assign want_class = refill_go ? refill_class : alloc_class;

  always_comb begin
    for (int j = 0; j < CLASSES; j++) usable[j] = head_valid[j] && (j >= int'(want_class));
    found = 1'b0;
    take_class = '0;
    for (int j = CLASSES - 1; j >= 0; j--) begin
      if (usable[j]) begin
        found = 1'b1;
        take_class = cidx_t'(j);
      end
    end
    fresh_ok = high_water <= HW_W'(DEPTH - CHUNK);
    split_top = found ? take_class : cidx_t'(MAX_CLASS);
    block = found ? head[take_class] : high_water[ADDR_W-1:0];
  end

  // Idle dispatch, refill first
  assign alloc_go = alloc_req && !alloc_done && (!alloc_blocked || !pending);
  assign idle_free = state == S_IDLE && !mark_busy;
  assign idle_refill = idle_free && refill_go;
  assign idle_alloc = idle_free && !refill_go && alloc_go;
  assign idle_take = idle_refill || idle_alloc;
  assign idle_merge = idle_free && !refill_go && !alloc_go && rel_active &&
      rel_class != cidx_t'(MAX_CLASS);
  assign idle_push = idle_free && !refill_go && !alloc_go && rel_active &&
      rel_class == cidx_t'(MAX_CLASS);
  assign buddy = rel_addr ^ (ADDR_W'(1) << rel_class);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      head_valid <= '0;
      next_valid <= '0;
      head <= '0;
      head_next <= '0;
      reserve_valid <= '0;
      reserve_addr <= '0;
      high_water <= '0;
      rel_active <= 1'b0;
      rel_addr <= '0;
      rel_class <= '0;
      work_class <= '0;
      unlinked <= '0;
      alloc_blocked <= 1'b0;
      alloc_done <= 1'b0;
      alloc_ok <= 1'b0;
      alloc_addr <= '0;
      mem_req <= 1'b0;
      mem_write <= 1'b0;
      mem_addr <= '0;
      mem_link <= '0;
      read_wait <= 1'b0;
      taken_words <= '0;
      returned_words <= '0;
      words_used <= '0;
    end else if (advance) begin
      alloc_done <= 1'b0;

      // Reserve refills count as taken like allocations, and a freed block
      // counts as returned only when it reaches the pool. The count is applied
      // one advance later to keep the add off the allocation path.
      taken_words <= (idle_take && (found || fresh_ok)) ? (MAX_CLASS + 1)'(1) << want_class : '0;
      returned_words <= (release_valid && !rel_active) ? (MAX_CLASS + 1)'(1) << release_class : '0;
      words_used <= words_used + HW_W'(taken_words) - HW_W'(returned_words);

      // Slot port bookkeeping
      if (mem_taken) begin
        mem_req   <= 1'b0;
        read_wait <= !mem_write;
      end
      if (read_done) read_wait <= 1'b0;

      // New release
      if (release_valid && !rel_active) begin
        rel_active <= 1'b1;
        rel_addr   <= release_addr;
        rel_class  <= release_class;
      end

      case (state)
        S_IDLE: begin
          if (idle_take) begin
            if (found || fresh_ok) begin
              if (idle_refill) begin
                reserve_valid[want_class] <= 1'b1;
                reserve_addr[want_class]  <= block;
              end else begin
                alloc_done <= 1'b1;
                alloc_ok   <= 1'b1;
                alloc_addr <= block;
              end

              // Upper halves of a split go onto lists that are empty
              for (int j = 0; j < int'(MAX_CLASS); j++) begin
                if (j >= int'(want_class) && j < int'(split_top)) begin
                  head[j] <= block | (ADDR_W'(1) << j);
                  head_valid[j] <= 1'b1;
                  next_valid[j] <= 1'b0;
                end
              end

              if (found) begin
                head[take_class] <= head_next[take_class];
                head_valid[take_class] <= next_valid[take_class];
                if (next_valid[take_class]) begin
                  mem_req <= 1'b1;
                  mem_write <= 1'b0;
                  mem_addr <= head_next[take_class];
                  work_class <= take_class;
                  state <= S_REFRESH;
                end
              end else begin
                high_water <= high_water + HW_W'(CHUNK);
              end
            end else if (alloc_reserve && reserve_valid[want_class]) begin
              alloc_done <= 1'b1;
              alloc_ok <= 1'b1;
              alloc_addr <= reserve_addr[want_class];
              reserve_valid[want_class] <= 1'b0;
            end else if (pending) begin
              alloc_blocked <= 1'b1;
            end else begin
              alloc_done <= 1'b1;
              alloc_ok <= 1'b0;
              alloc_blocked <= 1'b0;
            end
          end else if (idle_merge) begin
            state <= S_STATE_CHECK;
          end else if (idle_push) begin
            state <= S_PUSH;
          end
        end

        // Successor of a new head
        S_REFRESH: begin
          if (read_done) begin
            head_next[work_class] <= read_link.next;
            next_valid[work_class] <= read_link.next_valid;
            state <= S_IDLE;
          end
        end

        // Merge with a free buddy
        S_STATE_CHECK: begin
          if (buddy_free) begin
            work_class <= rel_class;
            rel_addr   <= rel_addr & ~(ADDR_W'(1) << rel_class);
            rel_class  <= rel_class + cidx_t'(1);
            if (head_valid[rel_class] && head[rel_class] == buddy) begin
              head[rel_class] <= head_next[rel_class];
              head_valid[rel_class] <= next_valid[rel_class];
              if (next_valid[rel_class]) begin
                mem_req <= 1'b1;
                mem_write <= 1'b0;
                mem_addr <= head_next[rel_class];
                state <= S_REFRESH;
              end else begin
                state <= S_IDLE;
              end
            end else begin
              mem_req <= 1'b1;
              mem_write <= 1'b0;
              mem_addr <= buddy;
              state <= S_UNLINK;
            end
          end else begin
            state <= S_PUSH;
          end
        end

        S_UNLINK: begin
          if (read_done) begin
            unlinked <= read_link;
            if (read_link.prev == head[work_class]) begin
              head_next[work_class]  <= read_link.next;
              next_valid[work_class] <= read_link.next_valid;
              if (read_link.next_valid) begin
                mem_req <= 1'b1;
                mem_write <= 1'b0;
                mem_addr <= read_link.next;
                state <= S_NEXT_READ;
              end else begin
                state <= S_IDLE;
              end
            end else begin
              mem_req <= 1'b1;
              mem_write <= 1'b0;
              mem_addr <= read_link.prev;
              state <= S_PREV_READ;
            end
          end
        end

        // Predecessor skips the unlinked block
        S_PREV_READ: begin
          if (read_done) begin
            mem_req <= 1'b1;
            mem_write <= 1'b1;
            mem_addr <= unlinked.prev;
            mem_link <= '{
                next_valid: unlinked.next_valid,
                next: unlinked.next,
                prev: read_link.prev
            };
            state <= S_PREV_WRITE;
          end
        end

        S_PREV_WRITE: begin
          if (write_done) begin
            if (unlinked.next_valid) begin
              mem_req <= 1'b1;
              mem_write <= 1'b0;
              mem_addr <= unlinked.next;
              state <= S_NEXT_READ;
            end else begin
              state <= S_IDLE;
            end
          end
        end

        // Successor links back to the predecessor
        S_NEXT_READ: begin
          if (read_done) begin
            mem_req <= 1'b1;
            mem_write <= 1'b1;
            mem_addr <= unlinked.next;
            mem_link <= '{
                next_valid: read_link.next_valid,
                next: read_link.next,
                prev: unlinked.prev
            };
            state <= S_NEXT_WRITE;
          end
        end

        S_NEXT_WRITE: begin
          if (write_done) state <= S_IDLE;
        end

        // Push onto the front
        S_PUSH: begin
          head[rel_class] <= rel_addr;
          head_valid[rel_class] <= 1'b1;
          if (head_valid[rel_class]) begin
            head_next[rel_class] <= head[rel_class];
            next_valid[rel_class] <= 1'b1;
            mem_req <= 1'b1;
            mem_write <= 1'b1;
            mem_addr <= head[rel_class];
            mem_link <= '{
                next_valid: next_valid[rel_class],
                next: head_next[rel_class],
                prev: rel_addr
            };
            state <= S_PUSH_WAIT;
          end else begin
            next_valid[rel_class] <= 1'b0;
            state <= S_IDLE;
          end
          rel_active <= 1'b0;
          alloc_blocked <= 1'b0;
        end

        S_PUSH_WAIT: begin
          if (write_done) state <= S_IDLE;
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  if (MAX_CLASS > 0) begin : g_state
    logic                 state_en;
    logic                 state_write;
    logic  [STATE_AW-1:0] state_addr;
    logic  [ STATE_W-1:0] state_wdata;
    logic  [ STATE_W-1:0] state_rdata;
    logic  [ ENTRY_W-1:0] buddy_entry;

    logic                 mark_start;
    logic  [  ADDR_W-1:0] mark_start_base;
    cidx_t                mark_start_low;
    cidx_t                mark_start_top;
    logic                 mark_start_free;
    logic                 mark_write;
    logic  [  ADDR_W-1:0] mark_base;
    cidx_t                mark_low;
    cidx_t                mark_top;
    logic                 mark_free;
    logic  [CURSOR_W-1:0] mark_cursor;
    logic  [CURSOR_W-1:0] mark_next;
    logic  [  ADDR_W-1:0] mark_unit;
    logic  [  ADDR_W-1:0] top_mask;

    plm_ram #(
        .DEPTH(STATE_DEPTH),
        .WIDTH(STATE_W)
    ) u_state_ram (
        .clk  (clk),
        .rst_n  (rst_n),
        .advance_next(1'b0),
        .en   (state_en),
        .write(state_write),
        .addr (state_addr),
        .wdata(state_wdata),
        .rdata(state_rdata)
    );

    assign mark_start = (idle_take && (found || fresh_ok)) || state == S_PUSH;
    assign mark_start_base = idle_take ? block : rel_addr;
    assign mark_start_low = idle_take ? want_class : rel_class;
    assign mark_start_top = idle_take ? split_top : rel_class;
    assign mark_start_free = !idle_take;

    // Read-modify-write of one state word per two advances
    assign mark_unit = mark_base | ADDR_W'(mark_cursor);
    assign top_mask = (ADDR_W'(1) << mark_top) - ADDR_W'(1);
    assign mark_next = (mark_cursor == '0) ?
        ((mark_low >= cidx_t'(STATE_SEL_W)) ? CURSOR_W'(1) << mark_low : CURSOR_W'(STATE_PER_WORD)) :
        mark_cursor << 1;

    always_comb begin
      state_en = 1'b0;
      state_write = 1'b0;
      state_addr = STATE_AW'(buddy >> STATE_SEL_W);
      state_wdata = state_rdata;
      if (mark_busy) begin
        state_en = advance;
        state_write = mark_write;
        state_addr = STATE_AW'(mark_unit >> STATE_SEL_W);
      end else if (idle_merge) begin
        state_en = advance;
      end

      // Block start gets {free, class}, each upper half of a split its own class
      for (int e = 0; e < STATE_PER_WORD; e++) begin
        logic [ADDR_W-1:0] unit;
        logic [ADDR_W-1:0] offset;
        unit   = {mark_unit[ADDR_W-1:STATE_SEL_W], STATE_SEL_W'(e)};
        offset = unit & top_mask;
        if (((unit ^ mark_base) & ~top_mask) == '0) begin
          if (offset == '0) state_wdata[e*ENTRY_W+:ENTRY_W] = {mark_free, CLASS_W'(mark_low)};
          for (int j = 0; j < MAX_CLASS; j++) begin
            if (j >= int'(mark_low) && j < int'(mark_top) && offset == (ADDR_W'(1) << j)) begin
              state_wdata[e*ENTRY_W+:ENTRY_W] = {1'b1, CLASS_W'(j)};
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mark_busy <= 1'b0;
        mark_write <= 1'b0;
        mark_base <= '0;
        mark_low <= '0;
        mark_top <= '0;
        mark_free <= 1'b0;
        mark_cursor <= '0;
      end else if (advance) begin
        if (mark_busy) begin
          mark_write <= !mark_write;
          if (mark_write) begin
            mark_cursor <= mark_next;
            if (mark_next >= (CURSOR_W'(1) << mark_top)) mark_busy <= 1'b0;
          end
        end else if (mark_start) begin
          mark_busy <= 1'b1;
          mark_write <= 1'b0;
          mark_base <= mark_start_base;
          mark_low <= mark_start_low;
          mark_top <= mark_start_top;
          mark_free <= mark_start_free;
          mark_cursor <= '0;
        end
      end
    end

    assign buddy_entry = state_rdata[buddy[STATE_SEL_W-1:0]*ENTRY_W+:ENTRY_W];
    assign buddy_free  = buddy_entry == {1'b1, CLASS_W'(rel_class)};
  end else begin : g_no_state
    // Single-node pools never split or merge
    assign mark_busy  = 1'b0;
    assign buddy_free = 1'b0;
  end

endmodule
