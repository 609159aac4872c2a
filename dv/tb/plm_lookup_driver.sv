// Lookup request driver and response ready pattern
module plm_lookup_driver
  import plm_pkg::*;
(
    input  logic             clk,
    output logic             req_valid,
    input  logic             req_ready,
    output logic [KEY_W-1:0] req_key,
    output logic             req_family,
    output logic [TAG_W-1:0] req_tag,
    input  logic             resp_valid,
    output logic             resp_ready
);

  typedef struct {
    bit [KEY_W-1:0] key;
    bit             family;
    bit [TAG_W-1:0] tag;
  } request_t;

  request_t                pending       [$];
  int unsigned             valid_percent;
  int unsigned             ready_percent;
  bit          [TAG_W-1:0] next_tag;

  // With sink_waits set, resp_ready rises 0 to 3 cycles after resp_valid is
  // seen and falls after the transfer, as a sink that waits for valid does
  bit                      sink_waits;
  int unsigned             sink_delay;

  // A planned resp_ready pattern, one value per cycle, overrides both. With
  // plan_armed set it starts at the next lookup handshake, so its first value
  // is resp_ready in the cycle after the acceptance.
  bit                      ready_plan    [$];
  bit                      plan_armed;

  // With hold_off set, req_valid is low from the next edge even while a
  // request waits, as a source may do from the first cycle of reset
  bit                      hold_off;

  initial begin
    req_valid = 0;
    req_key = '0;
    req_family = 0;
    req_tag = '0;
    resp_ready = 1;
    valid_percent = 100;
    ready_percent = 100;
    next_tag = '0;
    sink_waits = 0;
    sink_delay = 0;
    plan_armed = 0;
    hold_off = 0;
  end

  function automatic void send(bit [KEY_W-1:0] key, bit family);
    request_t request;
    request.key = key;
    request.family = family;
    request.tag = next_tag;
    next_tag++;
    pending.push_back(request);
  endfunction

  function automatic void plan_ready(bit value, int unsigned cycles);
    repeat (cycles) ready_plan.push_back(value);
  endfunction

  function automatic bit plan_running();
    return plan_armed || ready_plan.size() > 0;
  endfunction

  function automatic int unsigned queued();
    return pending.size();
  endfunction

  // The head may already be presented, so it stays
  function automatic void flush();
    while (pending.size() > 1) void'(pending.pop_back());
  endfunction

  always @(posedge clk) begin
    if (req_valid && req_ready) void'(pending.pop_front());

    if (req_valid && !req_ready && !hold_off) begin
      req_valid <= 1;
    end else if (!hold_off && pending.size() > 0 && $urandom_range(99) < valid_percent) begin
      req_valid <= 1;
      req_key <= pending[0].key;
      req_family <= pending[0].family;
      req_tag <= pending[0].tag;
    end else begin
      req_valid <= 0;
      req_key <= {$urandom, $urandom, $urandom, $urandom};
      req_family <= 1'($urandom);
      req_tag <= TAG_W'($urandom);
    end

    if (plan_armed && req_valid && req_ready) plan_armed = 0;

    if (!plan_armed && ready_plan.size() > 0) begin
      resp_ready <= ready_plan.pop_front();
    end else if (!sink_waits) begin
      resp_ready <= $urandom_range(99) < ready_percent;
    end else if (resp_valid && resp_ready) begin
      resp_ready <= 0;
      sink_delay = $urandom_range(3);
    end else if (resp_valid && sink_delay == 0) begin
      resp_ready <= 1;
    end else begin
      if (resp_valid) sink_delay--;
      resp_ready <= 0;
    end
  end

endmodule
