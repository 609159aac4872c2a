// AXI4-Lite master with queued writes and reads and per-transfer channel gaps
module plm_axi_master
  import plm_tb_pkg::*;
#(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  longint                cycle,
    output logic                  awvalid,
    input  logic                  awready,
    output logic   [  ADDR_W-1:0] awaddr,
    output logic                  wvalid,
    input  logic                  wready,
    output logic   [  DATA_W-1:0] wdata,
    output logic   [DATA_W/8-1:0] wstrb,
    input  logic                  bvalid,
    output logic                  bready,
    input  logic   [         1:0] bresp,
    output logic                  arvalid,
    input  logic                  arready,
    output logic   [  ADDR_W-1:0] araddr,
    input  logic                  rvalid,
    output logic                  rready,
    input  logic   [  DATA_W-1:0] rdata,
    input  logic   [         1:0] rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // A gap is the number of cycles a channel waits after the transfer starts
  typedef struct {
    int unsigned       id;
    bit [ADDR_W-1:0]   addr;
    bit [DATA_W-1:0]   data;
    bit [DATA_W/8-1:0] strb;
    int unsigned       addr_gap;
    int unsigned       data_gap;
  } write_req_t;

  typedef struct {
    int unsigned     id;
    bit [ADDR_W-1:0] addr;
    int unsigned     addr_gap;
  } read_req_t;

  typedef struct {
    bit              done;
    bit              lost;
    bit [1:0]        resp;
    bit [DATA_W-1:0] data;
    longint          start_cycle;
    longint          addr_cycle;
    longint          data_cycle;
    longint          resp_cycle;
  } result_t;

  write_req_t  write_queue    [$];
  read_req_t   read_queue     [$];
  result_t     write_results  [int unsigned];
  result_t     read_results   [int unsigned];
  int unsigned next_id;
  result_t     last_write;
  result_t     last_read;

  // Channel state. A transfer leaves the busy slot once the slave has taken
  // it, and its id waits in the held list for the response.
  bit          write_busy;
  write_req_t  write_now;
  bit          aw_done;
  bit          w_done;
  int unsigned aw_wait;
  int unsigned w_wait;
  int unsigned write_held     [$];
  bit          read_busy;
  read_req_t   read_now;
  int unsigned ar_wait;
  int unsigned read_held      [$];

  // Response backpressure, percent of cycles with ready high
  int unsigned bready_percent;
  int unsigned rready_percent;

  // With issue_ahead set, the next write or read is presented while the
  // response of the last one is still awaited. With hold_off set, every
  // valid is low from the next edge, so that a test can lower them in the
  // edge that lowers rst_n.
  bit          issue_ahead;
  bit          hold_off;

  // Counts since the last abort
  int unsigned writes_done;
  int unsigned reads_done;

  initial begin
    awvalid = 0;
    awaddr = '0;
    wvalid = 0;
    wdata = '0;
    wstrb = '0;
    bready = 1;
    arvalid = 0;
    araddr = '0;
    rready = 1;
    next_id = 1;
    write_busy = 0;
    read_busy = 0;
    bready_percent = 100;
    rready_percent = 100;
    issue_ahead = 0;
    hold_off = 0;
    writes_done = 0;
    reads_done = 0;
  end

  // Queueing
  function automatic int unsigned write_start(bit [ADDR_W-1:0] addr, bit [DATA_W-1:0] data,
                                              bit [DATA_W/8-1:0] strb = '1,
                                              int unsigned addr_gap = 0, int unsigned data_gap = 0);
    write_req_t request;
    request.id = next_id++;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    request.addr_gap = addr_gap;
    request.data_gap = data_gap;
    write_results[request.id] = '{default: 0};
    write_queue.push_back(request);
    return request.id;
  endfunction

  function automatic int unsigned read_start(bit [ADDR_W-1:0] addr, int unsigned addr_gap = 0);
    read_req_t request;
    request.id = next_id++;
    request.addr = addr;
    request.addr_gap = addr_gap;
    read_results[request.id] = '{default: 0};
    read_queue.push_back(request);
    return request.id;
  endfunction

  function automatic bit write_finished(int unsigned id);
    return write_results[id].done || write_results[id].lost;
  endfunction

  function automatic bit read_finished(int unsigned id);
    return read_results[id].done || read_results[id].lost;
  endfunction

  function automatic int unsigned writes_queued();
    return write_queue.size() + int'(write_busy) + write_held.size();
  endfunction

  function automatic int unsigned reads_queued();
    return read_queue.size() + int'(read_busy) + read_held.size();
  endfunction

  // Waiting
  task automatic write_wait(int unsigned id, output result_t result);
    longint start;
    start = cycle;
    while (!write_finished(
        id
    )) begin
      @(posedge clk);
      if (cycle - start > 100_000) begin
        board.error(cycle, $sformatf("AXI write id %0d got no response", id));
        $fatal(1, "FAIL AXI write stalled");
      end
    end
    result = write_results[id];
    last_write = result;
    write_results.delete(id);
  endtask

  task automatic read_wait(int unsigned id, output result_t result);
    longint start;
    start = cycle;
    while (!read_finished(
        id
    )) begin
      @(posedge clk);
      if (cycle - start > 100_000) begin
        board.error(cycle, $sformatf("AXI read id %0d got no data", id));
        $fatal(1, "FAIL AXI read stalled");
      end
    end
    result = read_results[id];
    last_read = result;
    read_results.delete(id);
  endtask

  task automatic write_response(int unsigned id, output bit [1:0] resp, output bit lost);
    result_t result;
    write_wait(id, result);
    resp = result.resp;
    lost = result.lost;
  endtask

  task automatic read_response(int unsigned id, output bit [DATA_W-1:0] data, output bit [1:0] resp,
                               output bit lost);
    result_t result;
    read_wait(id, result);
    data = result.data;
    resp = result.resp;
    lost = result.lost;
  endtask

  task automatic write(bit [ADDR_W-1:0] addr, bit [DATA_W-1:0] data, output bit [1:0] resp,
                       input bit [DATA_W/8-1:0] strb = '1, input int unsigned addr_gap = 0,
                       input int unsigned data_gap = 0);
    result_t result;
    write_wait(write_start(addr, data, strb, addr_gap, data_gap), result);
    resp = result.resp;
  endtask

  task automatic read(bit [ADDR_W-1:0] addr, output bit [DATA_W-1:0] data, output bit [1:0] resp,
                      input int unsigned addr_gap = 0);
    result_t result;
    read_wait(read_start(addr, addr_gap), result);
    data = result.data;
    resp = result.resp;
  endtask

  // Writes and reads that must return OKAY
  task automatic write_ok(bit [ADDR_W-1:0] addr, bit [DATA_W-1:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != RESP_OKAY)
      board.error(cycle, $sformatf(
                  "write %03h = %08h: response %0d, expected OKAY", addr, data, resp));
  endtask

  task automatic read_ok(bit [ADDR_W-1:0] addr, output bit [DATA_W-1:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != RESP_OKAY)
      board.error(cycle, $sformatf("read %03h: response %0d, expected OKAY", addr, resp));
  endtask

  // Drop every queued and running transfer, for a reset of the slave
  function automatic void abort();
    foreach (write_queue[i]) write_results[write_queue[i].id].lost = 1;
    foreach (read_queue[i]) read_results[read_queue[i].id].lost = 1;
    if (write_busy) write_results[write_now.id].lost = 1;
    if (read_busy) read_results[read_now.id].lost = 1;
    foreach (write_held[i]) write_results[write_held[i]].lost = 1;
    foreach (read_held[i]) read_results[read_held[i]].lost = 1;
    write_queue.delete();
    read_queue.delete();
    write_held.delete();
    read_held.delete();
    write_busy  = 0;
    read_busy   = 0;
    writes_done = 0;
    reads_done  = 0;
  endfunction

  // Nothing moves in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (awready || wready || arready) board.error(cycle, "AXI ready high in reset");
      if (bvalid || rvalid) board.error(cycle, "AXI response valid high in reset");
    end
  end

  // Write channels
  always @(posedge clk) begin
    if (rst_n && bvalid && write_held.size() == 0) begin
      if (write_busy && (awvalid && awready || wvalid && wready))
        board.error(cycle, "BVALID in the cycle of the write");
      else board.error(cycle, "BVALID with no write held");
    end

    if (rst_n && bvalid && bready && write_held.size() > 0) begin
      int unsigned id;
      id = write_held.pop_front();
      write_results[id].done = 1;
      write_results[id].resp = bresp;
      write_results[id].resp_cycle = cycle;
      writes_done++;
    end
    if (rst_n && write_busy) begin
      if (awvalid && awready) begin
        aw_done = 1;
        write_results[write_now.id].addr_cycle = cycle;
      end
      if (wvalid && wready) begin
        w_done = 1;
        write_results[write_now.id].data_cycle = cycle;
      end
      if (aw_done && w_done) begin
        write_held.push_back(write_now.id);
        write_busy = 0;
      end
    end

    if (!write_busy && write_queue.size() > 0 && (issue_ahead || write_held.size() == 0)) begin
      write_now = write_queue.pop_front();
      write_busy = 1;
      aw_done = 0;
      w_done = 0;
      aw_wait = write_now.addr_gap;
      w_wait = write_now.data_gap;
      write_results[write_now.id].start_cycle = cycle;
    end

    if (write_busy && !aw_done && aw_wait == 0 && !hold_off) begin
      awvalid <= 1;
      awaddr  <= write_now.addr;
    end else begin
      awvalid <= 0;
      awaddr  <= ADDR_W'($urandom);
    end
    if (write_busy && !w_done && w_wait == 0 && !hold_off) begin
      wvalid <= 1;
      wdata  <= write_now.data;
      wstrb  <= write_now.strb;
    end else begin
      wvalid <= 0;
      wdata  <= DATA_W'($urandom);
      wstrb  <= (DATA_W / 8)'($urandom);
    end
    if (aw_wait > 0) aw_wait--;
    if (w_wait > 0) w_wait--;
    bready <= $urandom_range(99) < bready_percent;
  end

  // Read channels
  always @(posedge clk) begin
    if (rst_n && rvalid && read_held.size() == 0) board.error(cycle, "RVALID with no read held");

    if (rst_n && rvalid && rready && read_held.size() > 0) begin
      int unsigned id;
      id = read_held.pop_front();
      read_results[id].done = 1;
      read_results[id].resp = rresp;
      read_results[id].data = rdata;
      read_results[id].resp_cycle = cycle;
      reads_done++;
    end
    if (rst_n && read_busy && arvalid && arready) begin
      read_results[read_now.id].addr_cycle = cycle;
      read_held.push_back(read_now.id);
      read_busy = 0;
    end

    if (!read_busy && read_queue.size() > 0 && (issue_ahead || read_held.size() == 0)) begin
      read_now = read_queue.pop_front();
      read_busy = 1;
      ar_wait = read_now.addr_gap;
      read_results[read_now.id].start_cycle = cycle;
    end

    if (read_busy && ar_wait == 0 && !hold_off) begin
      arvalid <= 1;
      araddr  <= read_now.addr;
    end else begin
      arvalid <= 0;
      araddr  <= ADDR_W'($urandom);
    end
    if (ar_wait > 0) ar_wait--;
    rready <= $urandom_range(99) < rready_percent;
  end

endmodule
