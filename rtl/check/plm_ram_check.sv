// Assertions for plm_ram
module plm_ram_check #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned LATENCY = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             advance_next,
    input logic             en,
    input logic             write,
    input logic [WIDTH-1:0] rdata
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The advance every group copy must hold
  logic advance;

  always_ff @(posedge clk) begin
    if (!rst_n) advance <= 1'b0;
    else advance <= advance_next;
  end

  if (LATENCY == 1) begin : g_direct_checks
    // verilator lint_off UNUSEDSIGNAL
    logic unused_advance;
    assign unused_advance = advance;
    // verilator lint_on UNUSEDSIGNAL

    // The word of a read holds until the next read
    a_held :
    assert property (!(en && !write) |=> $stable(rdata));
  end else begin : g_pipelined_checks
    // Stages holding a read, from the issue up to the word
    logic [LATENCY:1] stage_read;

    always_ff @(posedge clk) begin
      if (!rst_n) stage_read <= '0;
      else if (advance) stage_read <= LATENCY'({stage_read, en && !write});
    end

    // Accesses only at an advance
    a_access_at_advance :
    assert property (en |-> advance);

    // The word stays for its whole stage, and a stage without a read reads zero
    a_stage_stable :
    assert property (!advance |=> $stable(rdata));
    a_zero_without_read :
    assert property (!stage_read[LATENCY] |-> rdata == '0);

    // One group answers a read, none answers a stage without one
    logic group_hit_one;
    logic group_hit_any;

    assign group_hit_one = $onehot0(g_pipelined.group_hit_q);
    assign group_hit_any = |g_pipelined.group_hit_q;

    a_group_hit :
    assert property (group_hit_one && group_hit_any == stage_read[LATENCY]);

    // Every group copy equals the unit's advance
    logic copies_all;
    logic copies_any;

    assign copies_all = &g_pipelined.group_advance;
    assign copies_any = |g_pipelined.group_advance;

    a_group_advance :
    assert property (copies_all == advance && copies_any == advance);

    // The output registers load only at an advance
    a_group_hit_hold :
    assert property (!advance |=> $stable(g_pipelined.group_hit_q));
    a_group_word_hold :
    assert property (!advance |=> $stable(g_pipelined.group_out_q));
  end

endmodule

bind plm_ram plm_ram_check #(
    .WIDTH  (WIDTH),
    .LATENCY(LATENCY)
) u_plm_ram_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance_next(advance_next),
    .en          (en),
    .write       (write),
    .rdata       (rdata)
);
