// Unit testbench of plm_ram against a memory model and the read timing of its latency
module tb_ram
  import plm_pkg::*;
#(
    parameter int unsigned DEPTH   = 70000,
    parameter int unsigned WIDTH   = 60,
    parameter int unsigned LATENCY = 3
);

  // Tiling, used only to aim addresses at row and group edges and to count
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned ROWS = (DEPTH + RAM_MACRO_DEPTH - 1) / RAM_MACRO_DEPTH;
  localparam int unsigned GROUP_WORDS = RAM_GROUP_ROWS * RAM_MACRO_DEPTH;
  localparam int unsigned GROUPS = (DEPTH + GROUP_WORDS - 1) / GROUP_WORDS;
  localparam int unsigned LAST_ROW_BASE = (ROWS - 1) * RAM_MACRO_DEPTH;
  localparam bit PIPELINED = LATENCY > 1;

  localparam int unsigned HOT = 512;
  localparam int unsigned LONG_FREEZE = 32;
  localparam int unsigned MAX_REPORTS = 10;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  logic              rst_n = 1'b0;
  logic              advance = 1'b0;
  logic              advance_next = 1'b0;
  logic              en = 1'b0;
  logic              write = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [ WIDTH-1:0] wdata = '0;
  logic [ WIDTH-1:0] rdata;

  plm_ram #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .LATENCY(LATENCY)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance_next(advance_next),
      .en          (en),
      .write       (write),
      .addr        (addr),
      .wdata       (wdata),
      .rdata       (rdata)
  );

  // Reference memory, in issue order
  logic [WIDTH-1:0] memory[DEPTH];
  bit known[DEPTH];

  typedef struct {
    int               where;
    logic [WIDTH-1:0] word;
    bit               known;
    longint           issue_cycle;
    bit               write_one_before;
    bit               write_four_before;
    bit               write_behind;
    bit               after_reset;
    bit               checked;
  } read_t;

  // Reads in flight, by the stage whose rdata holds their word
  read_t pending[longint];

  // Latency 1: the last read, held until the next one
  read_t held_read;
  bit held_valid = 1'b0;
  bit held_written = 1'b0;
  bit held_reset = 1'b0;
  int previous_held_row = -1;

  int seed = 1;
  int run_cycles = 100000;
  int errors = 0;
  longint cycle = 0;
  longint stages = 0;
  longint stage_start[longint];
  bit previous_advance = 1'b0;
  bit reset_done = 1'b0;

  // Last write of every address, in advances, and the write the next
  // advance still has to carry to the macros at latency 3
  longint last_write[int];
  bit write_in_flight = 1'b0;
  int write_in_flight_at;

  // Previous stage with a checked read, for back-to-back and switch counts
  longint previous_read_stage = -10;
  int previous_read_where;

  // Reads issued shortly after a reset that dropped accesses in flight
  int after_reset_left = 0;
  int resets_in_flight = 0;

  // Check counts
  int count_word = 0;
  int count_first = 0;
  int count_frozen = 0;
  int count_freeze_before = 0;
  int count_freeze_every = 0;
  int count_long_freeze = 0;
  int count_back_to_back = 0;
  int count_write_read_one = 0;
  int count_write_read_four = 0;
  int count_read_write = 0;
  int count_row_switch = 0;
  int count_group_switch = 0;
  int count_last_row = 0;
  int count_after_reset = 0;
  int count_zero = 0;
  int count_held_written = 0;
  int count_held_reset = 0;
  int skipped_reads = 0;

  function automatic int row_of(int where);
    return where / int'(RAM_MACRO_DEPTH);
  endfunction

  function automatic int group_of(int where);
    return where / int'(GROUP_WORDS);
  endfunction

  task automatic report_mismatch(string what, int where, logic [WIDTH-1:0] expected);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("FAIL tb_ram: cycle %0d stage %0d, %s of address %0d gave %h, expected %h", cycle,
               stages, what, where, rdata, expected);
    end
  endtask

  // Every stage between the issue and the word lasted more than a cycle
  function automatic bit frozen_between(longint stage);
    for (longint k = stage - LATENCY + 1; k < stage; k++) begin
      if (!stage_start.exists(k) || stage_start[k+1] - stage_start[k] < 2) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Output checks
  task automatic check_pipelined();
    read_t  read;
    bit     first;
    longint done  [$];
    foreach (pending[stage]) if (stage < stages) done.push_back(stage);
    foreach (done[i]) pending.delete(done[i]);
    first = previous_advance;

    if (!pending.exists(stages)) begin
      count_zero++;
      if (rdata !== '0) report_mismatch("stage without a read", -1, '0);
      return;
    end

    read = pending[stages];
    if (!read.known) begin
      if (first) skipped_reads++;
      return;
    end

    count_word++;
    if (rdata !== read.word) report_mismatch("read", read.where, read.word);

    if (!first) count_frozen++;
    if (cycle - read.issue_cycle >= LONG_FREEZE + LATENCY) count_long_freeze++;
    if (!read.checked) begin
      count_first++;
      if (cycle - read.issue_cycle > LATENCY) count_freeze_before++;
      if (frozen_between(stages)) count_freeze_every++;
      if (read.write_one_before) count_write_read_one++;
      if (read.write_four_before) count_write_read_four++;
      if (read.write_behind) count_read_write++;
      if (read.after_reset) count_after_reset++;
      if (read.where >= int'(LAST_ROW_BASE)) count_last_row++;
      if (previous_read_stage == stages - 1) begin
        if (cycle - read.issue_cycle == LATENCY) count_back_to_back++;
        if (row_of(read.where) != row_of(previous_read_where)) count_row_switch++;
        if (group_of(read.where) != group_of(previous_read_where)) count_group_switch++;
      end
      previous_read_stage = stages;
      previous_read_where = read.where;
      read.checked = 1'b1;
      pending[stages] = read;
    end
  endtask

  task automatic check_direct();
    if (!held_valid || !held_read.known) return;
    count_word++;
    if (rdata !== held_read.word) report_mismatch("read", held_read.where, held_read.word);
    if (!held_read.checked) begin
      count_first++;
      if (held_read.where >= int'(LAST_ROW_BASE)) count_last_row++;
      if (previous_held_row >= 0 && row_of(held_read.where) != previous_held_row) begin
        count_row_switch++;
      end
      previous_held_row = row_of(held_read.where);
      held_read.checked = 1'b1;
    end else begin
      count_frozen++;
      if (held_written) count_held_written++;
      if (held_reset) count_held_reset++;
    end
  endtask

  // Stimulus
  typedef struct {
    bit is_write;
    int where;
  } access_t;

  typedef enum int {
    MODE_FULL,
    MODE_RANDOM,
    MODE_STRIDE,
    MODE_LONG
  } mode_e;

  access_t planned[longint];
  int hot[HOT];
  int hot_next = 0;
  mode_e mode = MODE_FULL;
  int mode_left = 0;
  int advance_percent = 50;
  int stride = 2;
  int stride_count = 0;
  int freeze_left = 0;
  int reset_left = 0;
  int next_reset = 2000;

  function automatic logic [WIDTH-1:0] random_word();
    logic [127:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom};
    return bits[WIDTH-1:0];
  endfunction

  function automatic int clip(int value);
    if (value < 0) return 0;
    if (value >= int'(DEPTH)) return int'(DEPTH) - 1;
    return value;
  endfunction

  // Hot addresses: a few macro offsets in every row, so that a wrong row or
  // group select returns another written word, and the words written lately
  task automatic fill_hot();
    int offset;
    for (int i = 0; i < HOT; i++) hot[i] = int'($urandom_range(DEPTH - 1));
    for (int k = 0; k < 4; k++) begin
      offset = int'($urandom_range(RAM_MACRO_DEPTH - 1));
      for (int r = 0; r < int'(ROWS) && hot_next < HOT / 2; r++) begin
        hot[hot_next] = clip(r * int'(RAM_MACRO_DEPTH) + offset);
        hot_next++;
      end
    end
  endtask

  function automatic int random_addr();
    int unsigned pick;
    int          edge_base;
    pick = $urandom_range(99);
    if (pick < 25) return int'($urandom_range(DEPTH - 1));
    if (pick < 65) return hot[$urandom_range(HOT-1)];
    if (pick < 80) begin
      if ($urandom_range(1) == 0) edge_base = int'($urandom_range(ROWS)) * int'(RAM_MACRO_DEPTH);
      else edge_base = int'($urandom_range(GROUPS)) * int'(GROUP_WORDS);
      return clip(edge_base + int'($urandom_range(3)) - 2);
    end
    if (pick < 95) return int'($urandom_range(DEPTH - 1, LAST_ROW_BASE));
    return int'(DEPTH) - 1;
  endfunction

  function automatic bit pick_advance();
    if (mode_left == 0) begin
      mode = mode_e'($urandom_range(3));
      mode_left = int'($urandom_range(2000, 200));
      advance_percent = int'($urandom_range(90, 20));
      stride = int'($urandom_range(4, 2));
    end
    mode_left--;

    unique case (mode)
      MODE_FULL:   return 1'b1;
      MODE_RANDOM: return $urandom_range(99) < advance_percent;
      MODE_STRIDE: begin
        stride_count = (stride_count + 1) % stride;
        return stride_count == 0;
      end
      default: begin
        if (freeze_left > 0) begin
          freeze_left--;
          return 1'b0;
        end
        if ($urandom_range(99) < 3) freeze_left = int'($urandom_range(100, LONG_FREEZE + 4));
        return 1'b1;
      end
    endcase
  endfunction

  // An access now, and sometimes another to the same word 1 to 4 advances later
  function automatic bit pick_access(output access_t access);
    longint later;
    if (planned.exists(stages)) begin
      access = planned[stages];
      planned.delete(stages);
      return 1'b1;
    end
    if ($urandom_range(99) >= 70) return 1'b0;
    access.is_write = $urandom_range(99) < 40;
    access.where = random_addr();
    if ($urandom_range(99) < 30) begin
      later = stages + (($urandom_range(1) == 0) ? 64'(1) : 64'(4));
      if ($urandom_range(3) == 0) later = stages + 64'($urandom_range(3, 2));
      if (!planned.exists(later)) begin
        planned[later] = '{is_write: $urandom_range(1) == 0, where: access.where};
      end
    end
    return 1'b1;
  endfunction

  task automatic drive_idle();
    en = 1'b0;
    write = $urandom_range(1) == 1;
    addr = ADDR_W'($urandom_range(DEPTH - 1));
    wdata = random_word();
  endtask

  task automatic drive_cycle();
    access_t access;
    bit      in_flight;

    // Reset pulses, started with accesses in flight, with the advance low as
    // the product's advance registers reset low
    if (reset_left == 0 && cycle >= next_reset) begin
      in_flight = pending.num() != 0 || write_in_flight;
      if (in_flight || !PIPELINED || cycle >= next_reset + 500) begin
        reset_left = int'($urandom_range(4, 1));
        if (in_flight) resets_in_flight++;
        next_reset = int'(cycle) + int'($urandom_range(8000, 2000));
      end
    end
    if (reset_left > 0) begin
      reset_left--;
      rst_n        = 1'b0;
      advance      = 1'b0;
      advance_next = 1'b0;
      drive_idle();
      return;
    end

    // The RAM's own advance copies load the output-ready term a cycle ahead
    rst_n        = 1'b1;
    advance      = advance_next;
    advance_next = pick_advance();
    if ((advance || !PIPELINED) && pick_access(access)) begin
      en = 1'b1;
      write = access.is_write;
      addr = ADDR_W'(access.where);
      wdata = random_word();
    end else begin
      drive_idle();
    end
  endtask

  // Model of the edge that ends this cycle
  task automatic model_pipelined();
    read_t read;
    int    where;
    where = int'(addr);

    if (!rst_n) begin
      if (pending.num() != 0 || write_in_flight) after_reset_left = 8;
      pending.delete();
      if (write_in_flight) known[write_in_flight_at] = 1'b0;
      write_in_flight = 1'b0;
      previous_read_stage = -10;
      reset_done = 1'b1;
      return;
    end
    if (!advance) return;

    write_in_flight = 1'b0;
    if (en && write) begin
      memory[where] = wdata;
      known[where] = 1'b1;
      last_write[where] = stages;
      foreach (pending[stage])
      if (pending[stage].where == where) pending[stage].write_behind = 1'b1;
      if (LATENCY > 2) begin
        write_in_flight = 1'b1;
        write_in_flight_at = where;
      end
      hot[hot_next] = where;
      hot_next = (hot_next + 1) % HOT;
    end
    if (en && !write) begin
      read = '{
          where: where,
          word: memory[where],
          known: known[where],
          issue_cycle: cycle,
          write_one_before: last_write.exists(where) && last_write[where] == stages - 1,
          write_four_before: last_write.exists(where) && last_write[where] == stages - 4,
          write_behind: 1'b0,
          after_reset: after_reset_left > 0,
          checked: 1'b0
      };
      pending[stages+LATENCY] = read;
    end
    if (after_reset_left > 0) after_reset_left--;
    stages++;
    stage_start[stages] = cycle + 1;
    if (stage_start.exists(stages - 16)) stage_start.delete(stages - 16);
  endtask

  task automatic model_direct();
    int where;
    where = int'(addr);
    if (!rst_n) begin
      reset_done = 1'b1;
      if (held_valid) held_reset = 1'b1;
    end
    if (en && write) begin
      memory[where] = wdata;
      known[where]  = 1'b1;
      if (held_valid && held_read.where == where) held_written = 1'b1;
      hot[hot_next] = where;
      hot_next = (hot_next + 1) % HOT;
    end
    if (en && !write) begin
      held_read = '{
          where: where,
          word: memory[where],
          known: known[where],
          issue_cycle: cycle,
          default: 1'b0
      };
      if (!known[where]) skipped_reads++;
      held_valid   = 1'b1;
      held_written = 1'b0;
      held_reset   = 1'b0;
    end
    stages++;
  endtask

  task automatic require(string name, int count);
    if (count == 0) begin
      $display("FAIL tb_ram: no %s check ran", name);
      errors++;
    end
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    $display("tb_ram: DEPTH %0d WIDTH %0d LATENCY %0d, %0d rows in %0d groups", DEPTH, WIDTH,
             LATENCY, ROWS, GROUPS);
    fill_hot();
    reset_left = 3;

    repeat (run_cycles) begin
      @(negedge clk);
      cycle++;
      if (reset_done && rst_n) begin
        if (PIPELINED) check_pipelined();
        else check_direct();
      end
      drive_cycle();
      if (PIPELINED) model_pipelined();
      else model_direct();
      previous_advance = rst_n && advance;
    end

    if (PIPELINED) begin
      $display("tb_ram: %0d word checks, %0d in the first cycle of their stage, %0d while frozen",
               count_word, count_first, count_frozen);
      $display("tb_ram: %0d with a freeze before the return, %0d in every stage before it",
               count_freeze_before, count_freeze_every);
      $display("tb_ram: %0d after a freeze of %0d cycles", count_long_freeze, LONG_FREEZE);
      $display("tb_ram: %0d back to back, %0d row switch, %0d group switch, %0d last row",
               count_back_to_back, count_row_switch, count_group_switch, count_last_row);
      $display("tb_ram: %0d read one advance after a write, %0d four after, %0d write behind",
               count_write_read_one, count_write_read_four, count_read_write);
      $display("tb_ram: %0d resets with accesses in flight, %0d checks after them",
               resets_in_flight, count_after_reset);
      $display("tb_ram: %0d stages without a read, %0d reads of unwritten words skipped",
               count_zero, skipped_reads);
      require("frozen", count_frozen);
      require("freeze before return", count_freeze_before);
      require("freeze in every stage", count_freeze_every);
      require("long freeze", count_long_freeze);
      require("back to back", count_back_to_back);
      require("write then read", count_write_read_one);
      require("write then read four advances later", count_write_read_four);
      require("read then write", count_read_write);
      require("after reset", count_after_reset);
      require("zero", count_zero);
      if (GROUPS > 1) require("group switch", count_group_switch);
    end else begin
      $display("tb_ram: %0d word checks, %0d in the cycle after the read, %0d later", count_word,
               count_first, count_frozen);
      $display("tb_ram: %0d held after a write to the word, %0d across a reset",
               count_held_written, count_held_reset);
      $display("tb_ram: %0d row switch, %0d last row, %0d reads of unwritten words skipped",
               count_row_switch, count_last_row, skipped_reads);
      require("held", count_frozen);
      require("held after a write", count_held_written);
      require("held across a reset", count_held_reset);
    end
    require("first", count_first);
    require("last row", count_last_row);
    if (ROWS > 1) require("row switch", count_row_switch);

    if (errors != 0) begin
      $display("FAIL tb_ram: %0d errors in %0d cycles", errors, cycle);
      $fatal(1, "tb_ram failed");
    end
    $display("PASS tb_ram: DEPTH %0d WIDTH %0d LATENCY %0d, %0d checks in %0d cycles", DEPTH,
             WIDTH, LATENCY, count_word + count_zero, cycle);
    $finish;
  end

endmodule
