// Command stream driver and completion ready pattern
module plm_cmd_bfm
  import plm_pkg::*;
(
    input  logic clk,
    output logic cmd_valid,
    input  logic cmd_ready,
    output cmd_t cmd,
    output logic cpl_ready
);

  cmd_t        pending       [$];
  int unsigned valid_percent;
  int unsigned ready_percent;

  initial begin
    cmd_valid = 0;
    cmd = '0;
    cpl_ready = 1;
    valid_percent = 100;
    ready_percent = 100;
  end

  function automatic void send(cmd_t command);
    pending.push_back(command);
  endfunction

  function automatic int unsigned queued();
    return pending.size();
  endfunction

  // The head may already be presented, so it stays
  function automatic void flush();
    while (pending.size() > 1) void'(pending.pop_back());
  endfunction

  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) void'(pending.pop_front());

    if (cmd_valid && !cmd_ready) begin
      cmd_valid <= 1;
    end else if (pending.size() > 0 && $urandom_range(99) < valid_percent) begin
      cmd_valid <= 1;
      cmd <= pending[0];
    end else begin
      cmd_valid <= 0;
      cmd <= $bits(cmd_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end

    cpl_ready <= $urandom_range(99) < ready_percent;
  end

endmodule
